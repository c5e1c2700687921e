#pragma once

#include <cstddef>
#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "tk_program.h"

namespace harness {

class Bench;

// FETCH CONTEXT
struct Context {
  uint16_t asid = 0;
  bool xlate = false;

  bool operator==(const Context& other) const {
    return asid == other.asid && xlate == other.xlate;
  }
  bool operator!=(const Context& other) const { return !(*this == other); }
};

// RANDOM NUMBERS
class Random {
 public:
  explicit Random(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t seed) { engine_.seed(seed); }
  bool chance(double probability) {
    if (probability <= 0) return false;
    if (probability >= 1) return true;
    return std::uniform_real_distribution<double>(0, 1)(engine_) < probability;
  }
  uint64_t range(uint64_t low, uint64_t high) {  // both inclusive
    return std::uniform_int_distribution<uint64_t>(low, high)(engine_);
  }
  uint64_t bits() { return engine_(); }

 private:
  std::mt19937_64 engine_;
};

// TRACE
// An entry that does not simply retire. With exc set, the instruction is
// replaced by that exception micro-op and is not retired; otherwise it retires
// and the core then redirects (fence.i, a context switch). Either way the
// next entry is where the core redirects to.
struct Special {
  unsigned exc = 0;
  int exc_high = -1;  // expected exc_high, -1 when not checked
  bool set_context = false;
  Context context;
  std::function<void(Bench&)> action;  // runs before the redirect
  bool fence_i = false;                 // the action issues a fence.i
  std::string name;
};

struct Trace {
  std::vector<uint64_t> pc;
  std::vector<uint8_t> length;
  std::map<size_t, Special> special;
  Context initial;

  size_t size() const { return pc.size(); }
  void add(uint64_t address, unsigned bytes) {
    pc.push_back(address);
    length.push_back(uint8_t(bytes));
  }
  Context context_at(size_t index) const;
  bool check(std::string& error) const;  // entries follow one another or break at a special
};

// Commit order of a program with patches replayed, so lengths are those in
// force at each commit.
Trace trace_from_program(const tk::Program& program);

// Follows a directed program from start: jal, c.j and auipc/jalr pairs are
// taken, a conditional branch is taken when choose returns true, and the walk
// ends at an ecall, an unresolved jalr or after limit instructions.
using BranchChoice = std::function<bool(uint64_t pc, uint64_t target)>;
// Returns the PC the walk would continue at.
uint64_t walk(Trace& trace, const tk::Program& program, uint64_t start, size_t limit,
              const BranchChoice& choose, uint64_t stop_at = ~uint64_t(0));

// CONTROL FLOW
// How a predictor sees one instruction. Calls and returns through a register
// are indirect jumps, and jal is a direct jump whatever its link register.
struct Flow {
  enum Kind { kPlain, kBranch, kJump, kIndirect };
  Kind kind = kPlain;
  uint64_t target = 0;  // branches and direct jumps
};
Flow flow_of(uint32_t raw, uint64_t pc);

// Targets that every indirect jump and return took in the commit order.
class IndirectTargets {
 public:
  using Read = std::function<uint32_t(uint64_t pc)>;
  void build(const Trace& trace, const Read& read);
  // Distinct targets the jump at pc took before commit index, except avoid
  std::vector<uint64_t> earlier(uint64_t pc, size_t index, uint64_t avoid) const;
  // Its most recent target before commit index, or none
  bool last(uint64_t pc, size_t index, uint64_t& target) const;

 private:
  std::unordered_map<uint64_t, std::vector<std::pair<size_t, uint64_t>>> targets_;
};

// A fetch block cut from the code as a predictor would, with direct jumps
// and backward branches taken, forward branches not taken and indirect jumps
// sent where the guess says (not taken when it gives no target). The
// block starts at start and its first instruction is at first, which lies
// one halfword below start for a straddler carried in. Both are left at the
// next block.
struct PredictedBlock {
  uint64_t start_pc = 0;
  unsigned end_hw = 15;
  bool taken = false;
  uint64_t next_pc = 0;
};
using IndirectGuess = std::function<bool(uint64_t pc, uint64_t& target)>;
PredictedBlock predict_block(uint64_t& start, uint64_t& first, const IndirectTargets::Read& read,
                             const IndirectGuess& indirect);

// ELF symbols of a directed program
bool elf_symbols(const std::string& path, std::map<std::string, uint64_t>& symbols,
                 std::string& error);

}  // namespace harness
