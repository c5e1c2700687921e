#include <exception>
#include <fstream>
#include <iostream>
#include <string>

#include "tk_program.h"

namespace {

bool parse_hex(const std::string& text, uint64_t& value) {
  size_t used = 0;
  try {
    value = std::stoull(text, &used, 16);
  } catch (const std::exception&) {
    return false;
  }
  return used == text.size();
}

bool parse_exec(const std::string& line, uint64_t& pc) {
  size_t open = line.find('[');
  size_t slash = line.find('/', open);
  size_t end = line.find('/', slash + 1);
  if (open == std::string::npos || slash == std::string::npos || end == std::string::npos)
    return false;
  return parse_hex(line.substr(slash + 1, end - slash - 1), pc);
}

bool parse_translation(const std::string& line, uint64_t& address, std::vector<uint8_t>& bytes) {
  size_t colon = line.find(':');
  if (colon == std::string::npos || !parse_hex(line.substr(0, colon), address)) return false;

  size_t start = line.find_first_not_of(' ', colon + 1);
  size_t end = line.find(' ', start);
  if (start == std::string::npos || end == std::string::npos) return false;
  std::string word = line.substr(start, end - start);
  if (word.size() != 4 && word.size() != 8) return false;

  uint64_t value = 0;
  if (!parse_hex(word, value)) return false;
  bytes.clear();
  for (size_t i = 0; i < word.size() / 2; ++i) bytes.push_back(uint8_t(value >> (8 * i)));
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) {
    std::cerr << "usage: qemu_commits ELF QEMU_LOG COMMITS\n";
    return 2;
  }

  tk::Program program;
  std::string error;
  if (!tk::load_elf(argv[1], program, error)) {
    std::cerr << error << '\n';
    return 1;
  }
  std::ifstream log(argv[2]);
  if (!log) {
    std::cerr << argv[2] << ": cannot open\n";
    return 1;
  }

  std::string line;
  bool fenced = false;
  size_t fence = 0;
  while (std::getline(log, line)) {
    uint64_t address = 0;
    std::vector<uint8_t> bytes;

    // EXECUTED INSTRUCTION
    if (line.compare(0, 6, "Trace ") == 0) {
      if (!parse_exec(line, address)) {
        std::cerr << argv[2] << ": bad exec line: " << line << '\n';
        return 1;
      }
      program.commits.push_back(address);
      if (tk::is_fence_i(program.instruction(address))) {
        fenced = true;
        fence = program.commits.size() - 1;
      }
      continue;
    }

    // TRANSLATED INSTRUCTION
    // A translation whose bytes differ from memory shows code the program
    // wrote. The write is charged to the latest fence.i, because the log has
    // no stores.
    if (line.compare(0, 2, "0x") != 0) continue;
    if (!parse_translation(line, address, bytes)) {
      std::cerr << argv[2] << ": bad in_asm line: " << line << '\n';
      return 1;
    }
    bool changed = false;
    for (size_t i = 0; i < bytes.size(); ++i) changed |= program.byte(address + i) != bytes[i];
    if (!changed) continue;
    if (!fenced) {
      std::cerr << argv[2] << ": code at 0x" << std::hex << address
                << " changed before any fence.i\n";
      return 1;
    }
    program.write(address, bytes);
    program.patches.push_back({fence, address, bytes});
  }

  if (program.commits.empty()) {
    std::cerr << argv[2] << ": no exec lines, was the log made with -d exec?\n";
    return 1;
  }
  if (!tk::write_commits(argv[3], program, error)) {
    std::cerr << error << '\n';
    return 1;
  }
  return 0;
}
