#include <cstdio>
#include <map>
#include <string>

#include "tk_program.h"

namespace {

constexpr uint64_t kHotCount = 64;  // executions that make an instruction part of a loop body
constexpr uint64_t kWindowBytes = 32;

struct Summary {
  size_t hot = 0;
  size_t straddle = 0;
  size_t page = 0;
  size_t nops = 0;
  size_t pairs = 0;
};

uint64_t page_of(uint64_t address) { return address / tk::kPageBytes; }

bool check(const char* elf, const char* commits, Summary& summary, std::string& error) {
  tk::Program program;
  if (!tk::load_program(elf, commits, program, error)) return false;

  if (program.commits.front() != program.entry) {
    error = "first commit is not the entry point";
    return false;
  }

  // PATCHES
  bool writable_code = false;
  for (const tk::Segment& segment : program.segments)
    writable_code |= (segment.flags & tk::kSegmentWrite) && (segment.flags & tk::kSegmentExecute);
  if (writable_code && program.patches.empty()) {
    error = "writable code segment but no patch in the commit log";
    return false;
  }
  for (const tk::Patch& patch : program.patches) {
    uint32_t fence = program.instruction(program.commits[patch.commit]);
    if (!writable_code || !program.executable(patch.address) || !tk::is_fence_i(fence)) {
      char text[96];
      std::snprintf(text, sizeof text, "patch at 0x%llx after commit %zu is not allowed",
                    (unsigned long long)patch.address, patch.commit);
      error = text;
      return false;
    }
  }

  // COMMIT ORDER
  std::map<uint64_t, uint64_t> executions;
  auto patch = program.patches.begin();
  for (size_t i = 0; i < program.commits.size(); ++i) {
    uint64_t pc = program.commits[i];
    uint32_t instruction = program.instruction(pc);
    unsigned length = tk::instruction_length(instruction);
    bool fetchable = pc % 2 == 0 && program.executable(pc) && program.executable(pc + length - 1);
    bool last = i + 1 == program.commits.size();
    bool follows =
        last || program.commits[i + 1] == pc + length || tk::is_control_transfer(instruction);
    if (!fetchable || !follows) {
      char text[128];
      std::snprintf(text, sizeof text, "commit %zu at 0x%llx (0x%08x) %s", i,
                    (unsigned long long)pc, instruction,
                    fetchable ? "is not followed by its successor" : "is not in code");
      error = text;
      return false;
    }
    ++executions[pc];

    for (; patch != program.patches.end() && patch->commit == i; ++patch)
      program.write(patch->address, patch->bytes);
  }

  // LOOP BODY SHAPE
  for (const auto& [pc, count] : executions) {
    if (count < kHotCount) continue;
    uint32_t instruction = program.instruction(pc);
    uint64_t next = pc + tk::instruction_length(instruction);
    uint32_t following = program.instruction(next);
    uint64_t end = next + tk::instruction_length(following);
    auto successor = executions.find(next);
    bool next_hot = successor != executions.end() && successor->second >= kHotCount;
    bool one_window = pc / kWindowBytes == (end - 1) / kWindowBytes;

    ++summary.hot;
    summary.straddle +=
        tk::instruction_length(instruction) == 4 && pc % kWindowBytes == kWindowBytes - 2;
    summary.page += page_of(pc) != page_of(next - 1) || (next_hot && page_of(pc) != page_of(next));
    summary.nops += tk::is_canonical_nop(instruction);
    summary.pairs += next_hot && one_window && tk::is_fusible_pair(instruction, following);
  }

  std::string name = elf;
  name = name.substr(name.find_last_of('/') + 1);
  name = name.substr(0, name.find('.'));
  std::printf("%-12s %9zu %5zu %9zu %5zu %5zu %6zu %8zu\n", name.c_str(), program.commits.size(),
              summary.hot, summary.straddle, summary.page, summary.nops, summary.pairs,
              program.patches.size());
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3 || argc % 2 == 0) {
    std::fprintf(stderr, "usage: program_check ELF COMMITS [ELF COMMITS ...]\n");
    return 2;
  }

  std::printf("%-12s %9s %5s %9s %5s %5s %6s %8s\n", "program", "commits", "hot", "straddle",
              "page", "nops", "pairs", "patches");
  int passed = 0;
  int failed = 0;
  for (int i = 1; i < argc; i += 2) {
    Summary summary;
    std::string error;
    if (check(argv[i], argv[i + 1], summary, error)) {
      ++passed;
    } else {
      ++failed;
      std::printf("FAIL %s: %s\n", argv[i], error.c_str());
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
