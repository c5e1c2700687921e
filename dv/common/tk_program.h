#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace tk {

constexpr uint64_t kPageBytes = 4096;

// ELF program header flags
constexpr uint32_t kSegmentExecute = 1;
constexpr uint32_t kSegmentWrite = 2;
constexpr uint32_t kSegmentRead = 4;

struct Segment {
  uint64_t address;
  uint64_t size;  // memory size, bytes past the file image read as zero
  uint32_t flags;
};

// Bytes that are in memory once the fence.i at commits[commit] retires. The
// stores that wrote them retire earlier, at some point after the previous
// fence.i, so the testbench may apply them any time in that interval.
struct Patch {
  size_t commit;
  uint64_t address;
  std::vector<uint8_t> bytes;
};

struct Program {
  uint64_t entry = 0;
  std::vector<Segment> segments;
  std::map<uint64_t, std::array<uint8_t, kPageBytes>> pages;  // keyed by page address
  std::vector<uint64_t> commits;
  std::vector<Patch> patches;

  bool mapped(uint64_t address) const;
  bool executable(uint64_t address) const;
  uint8_t byte(uint64_t address) const;
  uint16_t halfword(uint64_t address) const;
  uint32_t instruction(uint64_t address) const;  // upper half is zero for a 16-bit instruction
  void write(uint64_t address, const std::vector<uint8_t>& bytes);
};

bool load_elf(const std::string& path, Program& program, std::string& error);
bool load_commits(const std::string& path, Program& program, std::string& error);
bool write_commits(const std::string& path, const Program& program, std::string& error);
bool load_program(const std::string& elf, const std::string& commits, Program& program,
                  std::string& error);

// INSTRUCTION CLASSES
unsigned instruction_length(uint32_t instruction);
bool is_control_transfer(uint32_t instruction);
bool is_fence_i(uint32_t instruction);
bool is_canonical_nop(uint32_t instruction);
uint32_t expand(uint32_t instruction);  // 32-bit form of the compressed instructions that can fuse
bool is_fusible_pair(uint32_t first, uint32_t second);

}  // namespace tk
