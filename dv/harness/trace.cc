#include "trace.h"

#include <algorithm>
#include <cstring>
#include <fstream>
#include <iterator>

namespace harness {

namespace {

int64_t sign_extend(uint64_t value, unsigned bits) {
  uint64_t mask = uint64_t(1) << (bits - 1);
  value &= (mask << 1) - 1;
  return int64_t(value ^ mask) - int64_t(mask);
}

uint32_t field(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((uint32_t(1) << (high - low + 1)) - 1);
}

uint64_t little(const std::vector<uint8_t>& data, size_t offset, unsigned bytes) {
  uint64_t value = 0;
  for (unsigned i = 0; i < bytes; i++) value |= uint64_t(data[offset + i]) << (8 * i);
  return value;
}

}  // namespace

Context Trace::context_at(size_t index) const {
  Context context = initial;
  for (const auto& [at, entry] : special) {
    if (at >= index) break;
    if (entry.set_context) context = entry.context;
  }
  return context;
}

bool Trace::check(std::string& error) const {
  for (size_t i = 0; i + 1 < pc.size(); i++) {
    if (pc[i] & 1) {
      error = "odd pc in trace";
      return false;
    }
  }
  if (pc.empty()) {
    error = "empty trace";
    return false;
  }
  return true;
}

Trace trace_from_program(const tk::Program& program) {
  Trace trace;
  tk::Program memory = program;
  size_t next_patch = 0;
  trace.pc.reserve(program.commits.size());
  trace.length.reserve(program.commits.size());
  for (size_t i = 0; i < program.commits.size(); i++) {
    // Patches listed at commit c are in force from commit c + 1 on.
    while (next_patch < program.patches.size() && program.patches[next_patch].commit < i) {
      memory.write(program.patches[next_patch].address, program.patches[next_patch].bytes);
      next_patch++;
    }
    uint64_t pc = program.commits[i];
    trace.add(pc, tk::instruction_length(memory.halfword(pc)));
  }
  return trace;
}

uint64_t walk(Trace& trace, const tk::Program& program, uint64_t start, size_t limit,
              const BranchChoice& choose, uint64_t stop_at) {
  uint64_t pc = start;
  bool auipc_valid = false;
  unsigned auipc_rd = 0;
  uint64_t auipc_value = 0;
  for (size_t count = 0; count < limit; count++) {
    uint32_t raw = program.instruction(pc);
    unsigned length = tk::instruction_length(raw);
    trace.add(pc, length);
    if (pc == stop_at) return pc;
    uint64_t next = pc + length;
    bool was_auipc = false;
    if (length == 4) {
      unsigned opcode = raw & 0x7f;
      unsigned rd = field(raw, 11, 7);
      unsigned rs1 = field(raw, 19, 15);
      if (opcode == 0x6f) {
        int64_t offset = sign_extend((field(raw, 31, 31) << 20) | (field(raw, 19, 12) << 12) |
                                         (field(raw, 20, 20) << 11) | (field(raw, 30, 21) << 1),
                                     21);
        next = pc + offset;
      } else if (opcode == 0x67) {
        if (!auipc_valid || auipc_rd != rs1) return 0;
        next = (auipc_value + sign_extend(field(raw, 31, 20), 12)) & ~uint64_t(1);
      } else if (opcode == 0x63) {
        int64_t offset = sign_extend((field(raw, 31, 31) << 12) | (field(raw, 7, 7) << 11) |
                                         (field(raw, 30, 25) << 5) | (field(raw, 11, 8) << 1),
                                     13);
        if (choose(pc, pc + offset)) next = pc + offset;
      } else if (opcode == 0x17) {
        was_auipc = true;
        auipc_rd = rd;
        auipc_value = pc + uint64_t(sign_extend(raw & 0xfffff000u, 32));
      } else if (raw == 0x00000073) {
        return 0;
      }
    } else {
      unsigned quadrant = raw & 3;
      unsigned funct3 = field(raw, 15, 13);
      if (quadrant == 1 && funct3 == 5) {
        int64_t offset = sign_extend((field(raw, 12, 12) << 11) | (field(raw, 8, 8) << 10) |
                                         (field(raw, 10, 9) << 8) | (field(raw, 6, 6) << 7) |
                                         (field(raw, 7, 7) << 6) | (field(raw, 2, 2) << 5) |
                                         (field(raw, 11, 11) << 4) | (field(raw, 5, 3) << 1),
                                     12);
        next = pc + offset;
      } else if (quadrant == 1 && (funct3 == 6 || funct3 == 7)) {
        int64_t offset = sign_extend((field(raw, 12, 12) << 8) | (field(raw, 6, 5) << 6) |
                                         (field(raw, 2, 2) << 5) | (field(raw, 11, 10) << 3) |
                                         (field(raw, 4, 3) << 1),
                                     9);
        if (choose(pc, pc + offset)) next = pc + offset;
      } else if (quadrant == 2 && funct3 == 4 && field(raw, 6, 2) == 0 && field(raw, 11, 7) != 0) {
        // c.jr or c.jalr, followed only when an auipc set its register
        if (!auipc_valid || auipc_rd != field(raw, 11, 7)) return 0;
        next = auipc_value & ~uint64_t(1);
      }
    }
    auipc_valid = was_auipc;
    pc = next;
  }
  return pc;
}

// CONTROL FLOW
Flow flow_of(uint32_t raw, uint64_t pc) {
  constexpr uint64_t kVaMask = (uint64_t(1) << 39) - 1;
  Flow flow;
  if (tk::instruction_length(raw) == 4) {
    unsigned opcode = raw & 0x7f;
    if (opcode == 0x6f) {
      flow.kind = Flow::kJump;
      flow.target = pc + sign_extend((field(raw, 31, 31) << 20) | (field(raw, 19, 12) << 12) |
                                         (field(raw, 20, 20) << 11) | (field(raw, 30, 21) << 1),
                                     21);
    } else if (opcode == 0x67) {
      flow.kind = Flow::kIndirect;
    } else if (opcode == 0x63) {
      flow.kind = Flow::kBranch;
      flow.target = pc + sign_extend((field(raw, 31, 31) << 12) | (field(raw, 7, 7) << 11) |
                                         (field(raw, 30, 25) << 5) | (field(raw, 11, 8) << 1),
                                     13);
    }
  } else {
    unsigned quadrant = raw & 3;
    unsigned funct3 = field(raw, 15, 13);
    if (quadrant == 1 && funct3 == 5) {
      flow.kind = Flow::kJump;
      flow.target = pc + sign_extend((field(raw, 12, 12) << 11) | (field(raw, 8, 8) << 10) |
                                         (field(raw, 10, 9) << 8) | (field(raw, 6, 6) << 7) |
                                         (field(raw, 7, 7) << 6) | (field(raw, 2, 2) << 5) |
                                         (field(raw, 11, 11) << 4) | (field(raw, 5, 3) << 1),
                                     12);
    } else if (quadrant == 1 && (funct3 == 6 || funct3 == 7)) {
      flow.kind = Flow::kBranch;
      flow.target = pc + sign_extend((field(raw, 12, 12) << 8) | (field(raw, 6, 5) << 6) |
                                         (field(raw, 2, 2) << 5) | (field(raw, 11, 10) << 3) |
                                         (field(raw, 4, 3) << 1),
                                     9);
    } else if (quadrant == 2 && funct3 == 4 && field(raw, 6, 2) == 0 && field(raw, 11, 7) != 0) {
      flow.kind = Flow::kIndirect;  // c.jr, c.jalr
    }
  }
  flow.target &= kVaMask;
  return flow;
}

void IndirectTargets::build(const Trace& trace, const Read& read) {
  targets_.clear();
  for (size_t i = 0; i + 1 < trace.size(); i++) {
    if (trace.special.count(i)) continue;
    uint64_t pc = trace.pc[i];
    if (flow_of(read(pc), pc).kind == Flow::kIndirect) targets_[pc].push_back({i, trace.pc[i + 1]});
  }
}

std::vector<uint64_t> IndirectTargets::earlier(uint64_t pc, size_t index, uint64_t avoid) const {
  std::vector<uint64_t> targets;
  auto found = targets_.find(pc);
  if (found == targets_.end()) return targets;
  for (const auto& [at, target] : found->second) {
    if (at >= index) break;
    if (target != avoid && std::find(targets.begin(), targets.end(), target) == targets.end())
      targets.push_back(target);
  }
  return targets;
}

bool IndirectTargets::last(uint64_t pc, size_t index, uint64_t& target) const {
  auto found = targets_.find(pc);
  if (found == targets_.end()) return false;
  const auto& list = found->second;
  auto after = std::lower_bound(list.begin(), list.end(), std::make_pair(index, uint64_t(0)));
  if (after == list.begin()) return false;
  target = std::prev(after)->second;
  return true;
}

PredictedBlock predict_block(uint64_t& start, uint64_t& first, const IndirectTargets::Read& read,
                             const IndirectGuess& indirect) {
  PredictedBlock block;
  block.start_pc = start;
  uint64_t base = start & ~uint64_t(31);
  uint64_t pc = first;
  while (true) {
    uint32_t raw = read(pc);
    uint64_t end = pc + tk::instruction_length(raw);
    if (end > base + 32) {
      // straddler, left for the next block
      start = base + 32;
      first = pc;
      return block;
    }
    Flow flow = flow_of(raw, pc);
    uint64_t target = flow.target;
    bool taken = flow.kind == Flow::kJump || (flow.kind == Flow::kBranch && target <= pc) ||
                 (flow.kind == Flow::kIndirect && indirect(pc, target));
    if (taken) {
      block.end_hw = unsigned((end - base) / 2 - 1);
      block.taken = true;
      block.next_pc = target & ~uint64_t(1);
      start = first = block.next_pc;
      return block;
    }
    pc = end;
    if (pc == base + 32) {
      start = first = pc;
      return block;
    }
  }
}

bool elf_symbols(const std::string& path, std::map<std::string, uint64_t>& symbols,
                 std::string& error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < 64 || std::memcmp(data.data(), "\x7f" "ELF", 4) != 0 || data[4] != 2) {
    error = path + " is not a 64-bit ELF file";
    return false;
  }
  uint64_t section_offset = little(data, 0x28, 8);
  unsigned section_size = unsigned(little(data, 0x3a, 2));
  unsigned sections = unsigned(little(data, 0x3c, 2));
  auto section = [&](unsigned index, unsigned offset, unsigned bytes) {
    return little(data, section_offset + uint64_t(index) * section_size + offset, bytes);
  };
  if (section_offset + uint64_t(sections) * section_size > data.size()) {
    error = path + " has a truncated section table";
    return false;
  }
  for (unsigned index = 0; index < sections; index++) {
    if (section(index, 4, 4) != 2) continue;  // SHT_SYMTAB
    uint64_t offset = section(index, 0x18, 8);
    uint64_t size = section(index, 0x20, 8);
    unsigned link = unsigned(section(index, 0x28, 4));
    uint64_t strings = section(link, 0x18, 8);
    for (uint64_t entry = offset; entry + 24 <= offset + size && entry + 24 <= data.size();
         entry += 24) {
      uint64_t name = strings + little(data, entry, 4);
      if (name >= data.size()) continue;
      std::string text(reinterpret_cast<const char*>(&data[name]));
      if (!text.empty()) symbols[text] = little(data, entry + 8, 8);
    }
  }
  return true;
}

}  // namespace harness
