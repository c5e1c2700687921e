#include "tk_program.h"

#include <cerrno>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iterator>
#include <sstream>

namespace tk {

namespace {

// ELF64 LAYOUT
constexpr size_t kElfHeaderBytes = 64;
constexpr size_t kProgramHeaderBytes = 56;
constexpr uint16_t kMachineRiscv = 243;
constexpr uint32_t kTypeLoad = 1;

uint64_t little(const std::vector<uint8_t>& data, size_t offset, unsigned bytes) {
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; ++i) value |= uint64_t(data[offset + i]) << (8 * i);
  return value;
}

bool parse_hex(const std::string& text, uint64_t& value) {
  if (text.empty()) return false;
  errno = 0;
  char* end = nullptr;
  value = std::strtoull(text.c_str(), &end, 16);
  return errno == 0 && *end == '\0';
}

uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}

}  // namespace

// MEMORY

bool Program::mapped(uint64_t address) const {
  for (const Segment& segment : segments)
    if (address >= segment.address && address - segment.address < segment.size) return true;
  return false;
}

bool Program::executable(uint64_t address) const {
  for (const Segment& segment : segments)
    if (address >= segment.address && address - segment.address < segment.size &&
        (segment.flags & kSegmentExecute))
      return true;
  return false;
}

uint8_t Program::byte(uint64_t address) const {
  auto page = pages.find(address & ~(kPageBytes - 1));
  return page == pages.end() ? 0 : page->second[address & (kPageBytes - 1)];
}

uint16_t Program::halfword(uint64_t address) const {
  return uint16_t(byte(address) | byte(address + 1) << 8);
}

uint32_t Program::instruction(uint64_t address) const {
  uint32_t low = halfword(address);
  if (instruction_length(low) == 2) return low;
  return low | uint32_t(halfword(address + 2)) << 16;
}

void Program::write(uint64_t address, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i) {
    uint64_t at = address + i;
    auto inserted = pages.try_emplace(at & ~(kPageBytes - 1));
    if (inserted.second) inserted.first->second.fill(0);
    inserted.first->second[at & (kPageBytes - 1)] = bytes[i];
  }
}

// ELF LOADER

bool load_elf(const std::string& path, Program& program, std::string& error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = path + ": cannot open";
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)),
                            std::istreambuf_iterator<char>());

  if (data.size() < kElfHeaderBytes || std::memcmp(data.data(),
                                                   "\x7f"
                                                   "ELF",
                                                   4) != 0) {
    error = path + ": not an ELF file";
    return false;
  }
  if (data[4] != 2 || data[5] != 1 || little(data, 18, 2) != kMachineRiscv) {
    error = path + ": not a little-endian ELF64 RISC-V file";
    return false;
  }

  program.entry = little(data, 24, 8);
  uint64_t table = little(data, 32, 8);
  uint64_t entry_bytes = little(data, 54, 2);
  uint64_t count = little(data, 56, 2);
  if (entry_bytes < kProgramHeaderBytes || table + count * entry_bytes > data.size()) {
    error = path + ": program header table out of range";
    return false;
  }

  for (uint64_t i = 0; i < count; ++i) {
    size_t header = table + i * entry_bytes;
    if (little(data, header, 4) != kTypeLoad) continue;
    uint32_t flags = uint32_t(little(data, header + 4, 4));
    uint64_t offset = little(data, header + 8, 8);
    uint64_t address = little(data, header + 16, 8);
    uint64_t file_size = little(data, header + 32, 8);
    uint64_t memory_size = little(data, header + 40, 8);
    if (memory_size == 0) continue;
    if (file_size > memory_size || offset + file_size > data.size()) {
      error = path + ": segment out of range";
      return false;
    }

    std::vector<uint8_t> image(memory_size, 0);
    std::memcpy(image.data(), data.data() + offset, file_size);
    program.write(address, image);
    program.segments.push_back({address, memory_size, flags});
  }

  if (program.segments.empty()) {
    error = path + ": no loadable segment";
    return false;
  }
  return true;
}

// COMMIT LOG

bool load_commits(const std::string& path, Program& program, std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = path + ": cannot open";
    return false;
  }

  std::string line;
  size_t number = 0;
  while (std::getline(file, line)) {
    ++number;
    std::istringstream fields(line);
    std::string first;
    if (!(fields >> first) || first[0] == '#') continue;
    std::string where = path + ":" + std::to_string(number) + ": ";

    uint64_t value = 0;
    if (first != "patch") {
      if (!parse_hex(first, value)) {
        error = where + "bad pc '" + first + "'";
        return false;
      }
      program.commits.push_back(value);
      continue;
    }

    std::string address, bytes;
    Patch patch;
    if (program.commits.empty() || !(fields >> address >> bytes) ||
        !parse_hex(address, patch.address) || bytes.size() % 2 != 0) {
      error = where + "bad patch line";
      return false;
    }
    patch.commit = program.commits.size() - 1;
    for (size_t i = 0; i < bytes.size(); i += 2) {
      if (!parse_hex(bytes.substr(i, 2), value)) {
        error = where + "bad patch bytes";
        return false;
      }
      patch.bytes.push_back(uint8_t(value));
    }
    program.patches.push_back(patch);
  }

  if (program.commits.empty()) {
    error = path + ": no commits";
    return false;
  }
  return true;
}

bool write_commits(const std::string& path, const Program& program, std::string& error) {
  std::ofstream file(path);
  if (!file) {
    error = path + ": cannot create";
    return false;
  }

  char text[8];
  auto patch = program.patches.begin();
  file << std::hex;
  for (size_t i = 0; i < program.commits.size(); ++i) {
    file << program.commits[i] << '\n';
    for (; patch != program.patches.end() && patch->commit == i; ++patch) {
      file << "patch " << patch->address << ' ';
      for (uint8_t value : patch->bytes) {
        std::snprintf(text, sizeof text, "%02x", value);
        file << text;
      }
      file << '\n';
    }
  }

  if (patch != program.patches.end()) {
    error = path + ": patch after the last commit";
    return false;
  }
  file.flush();
  if (!file) {
    error = path + ": write failed";
    return false;
  }
  return true;
}

bool load_program(const std::string& elf, const std::string& commits, Program& program,
                  std::string& error) {
  program = Program();
  return load_elf(elf, program, error) && load_commits(commits, program, error);
}

// INSTRUCTION CLASSES

unsigned instruction_length(uint32_t instruction) { return (instruction & 3) == 3 ? 4 : 2; }

bool is_control_transfer(uint32_t instruction) {
  if (instruction_length(instruction) == 4) {
    uint32_t opcode = bits(instruction, 6, 0);
    // ecall, ebreak, xret, wfi, sfence.vma
    bool system = opcode == 0x73 && bits(instruction, 14, 12) == 0;
    return opcode == 0x63 || opcode == 0x67 || opcode == 0x6f || system;
  }

  uint32_t quadrant = bits(instruction, 1, 0);
  uint32_t funct3 = bits(instruction, 15, 13);
  if (quadrant == 1) return funct3 >= 5;                                  // c.j, c.beqz, c.bnez
  if (quadrant == 2 && funct3 == 4) return bits(instruction, 6, 2) == 0;  // c.jr, c.jalr, c.ebreak
  return false;
}

bool is_fence_i(uint32_t instruction) {
  return bits(instruction, 6, 0) == 0x0f && bits(instruction, 14, 12) == 1;
}

bool is_canonical_nop(uint32_t instruction) {
  return instruction == 0x00000013 || instruction == 0x0001;
}

uint32_t expand(uint32_t instruction) {
  if (instruction_length(instruction) == 4) return instruction;

  uint32_t quadrant = bits(instruction, 1, 0);
  uint32_t funct3 = bits(instruction, 15, 13);
  uint32_t rd = bits(instruction, 11, 7);
  uint32_t compact = 8 + bits(instruction, 9, 7);
  uint32_t low = bits(instruction, 12, 12) << 5 | bits(instruction, 6, 2);
  uint32_t immediate = bits(instruction, 12, 12) ? low | 0xfffffc0 : low;  // sign-extended
  bool register_jump = quadrant == 2 && funct3 == 4 && rd != 0 && bits(instruction, 6, 2) == 0;

  if (quadrant == 1 && funct3 == 0 && rd != 0)  // c.addi
    return (immediate & 0xfff) << 20 | rd << 15 | rd << 7 | 0x13;
  if (quadrant == 1 && funct3 == 3 && rd != 0 && rd != 2)  // c.lui
    return (immediate & 0xfffff) << 12 | rd << 7 | 0x37;
  if (quadrant == 2 && funct3 == 0 && rd != 0)  // c.slli
    return low << 20 | rd << 15 | 1 << 12 | rd << 7 | 0x13;
  if (quadrant == 1 && funct3 == 4 && bits(instruction, 11, 10) == 0)  // c.srli
    return low << 20 | compact << 15 | 5 << 12 | compact << 7 | 0x13;
  if (register_jump)  // c.jr, c.jalr
    return rd << 15 | bits(instruction, 12, 12) << 7 | 0x67;
  return instruction;
}

// Pairs are matched on expanded forms, so a compressed instruction can be
// either half.
bool is_fusible_pair(uint32_t first, uint32_t second) {
  first = expand(first);
  second = expand(second);
  if (instruction_length(first) != 4 || instruction_length(second) != 4) return false;

  uint32_t rd = bits(first, 11, 7);
  uint32_t second_rd = bits(second, 11, 7);
  uint32_t second_rs1 = bits(second, 19, 15);
  uint32_t first_opcode = bits(first, 6, 0);
  uint32_t second_opcode = bits(second, 6, 0);
  bool second_addi = second_opcode == 0x13 && bits(second, 14, 12) == 0;
  if (rd == 0 || second_rs1 != rd) return false;

  bool lui = first_opcode == 0x37;
  bool auipc = first_opcode == 0x17;
  if ((lui || auipc) && second_addi) return second_rd == rd;
  if (auipc && second_opcode == 0x67 && bits(second, 14, 12) == 0)
    return second_rd == rd || second_rd == 0;

  bool slli32 = first_opcode == 0x13 && bits(first, 14, 12) == 1 && bits(first, 31, 20) == 32;
  bool srli32 = second_opcode == 0x13 && bits(second, 14, 12) == 5 && bits(second, 31, 20) == 32;
  return slli32 && srli32 && second_rd == rd;
}

}  // namespace tk
