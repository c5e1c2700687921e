#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_aligner.h"
#include "../common/testbench.h"
#include "tk_model.h"
#include "verilated.h"

namespace {

using tk::list_source;
using Result = tk::TestResults;

constexpr unsigned kAlignWidth = 5;
constexpr unsigned kDecodeWidth = 4;
constexpr unsigned kFetchWidth = 2;
constexpr unsigned kSeqModulo = 64;
constexpr unsigned kMaxReports = 4;  // mismatches reported per test before it stops
constexpr unsigned kStallLimit = 64;

// PORT FIELDS
// Packed arrays of the testbench top arrive as plain integers or as wide
// word arrays, depending on their width.
template <typename T>
void put_bits(T& signal, unsigned offset, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    T bit = T(1) << (offset + i);
    signal = (value >> i) & 1 ? T(signal | bit) : T(signal & ~bit);
  }
}
template <std::size_t N>
void put_bits(VlWide<N>& signal, unsigned offset, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    unsigned at = offset + i;
    uint32_t bit = uint32_t(1) << (at % 32);
    if ((value >> i) & 1) signal[at / 32] |= bit;
    else signal[at / 32] &= ~bit;
  }
}

// ENCODINGS
uint32_t r_type(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, unsigned rs2,
                unsigned funct7) {
  return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}
uint32_t i_type(unsigned opcode, unsigned rd, unsigned funct3, unsigned rs1, int imm) {
  return (uint32_t(imm) & 0xfff) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode;
}
uint32_t c_ci(unsigned funct3, unsigned rd, unsigned imm6, unsigned quadrant) {
  return funct3 << 13 | ((imm6 >> 5) & 1) << 12 | rd << 7 | (imm6 & 31) << 2 | quadrant;
}

constexpr uint32_t kNop = 0x00000013;
constexpr uint32_t kCNop = 0x0001;

// MEMORY
// Generated code regions over a hashed background, so every VA reads the
// same halfword every time.
class Memory {
 public:
  explicit Memory(uint64_t salt) : salt_(salt) {}

  uint16_t read(uint64_t va) const {
    auto found = halfwords_.find(va);
    if (found != halfwords_.end()) return found->second;
    uint64_t x = (va ^ salt_) * 0x9e3779b97f4a7c15ull;
    x ^= x >> 29;
    x *= 0xbf58476d1ce4e5b9ull;
    x ^= x >> 32;
    return uint16_t(x);
  }
  void put(uint64_t va, uint32_t raw) {
    halfwords_[va] = uint16_t(raw);
    if ((raw & 3) == 3) halfwords_[va + 2] = uint16_t(raw >> 16);
  }
  uint64_t code(uint64_t va, std::initializer_list<uint32_t> program) {
    for (uint32_t raw : program) {
      put(va, raw);
      va += (raw & 3) == 3 ? 4 : 2;
    }
    return va;
  }
  Model::Fetch fetch() const {
    return [this](uint64_t va) { return read(va & Model::kVaMask); };
  }

 private:
  uint64_t salt_;
  std::unordered_map<uint64_t, uint16_t> halfwords_;
};

struct Mix {
  unsigned compressed = 40;  // percent of single instructions
  unsigned pairs = 15;       // percent of pair slots
  unsigned nops = 8;
  unsigned illegal = 2;
};

class CodeWriter {
 public:
  CodeWriter(Memory& memory, std::mt19937_64& random) : memory_(memory), random_(random) {}

  unsigned pick(unsigned bound) { return unsigned(random_() % bound); }
  unsigned reg() { return 1 + pick(31); }
  unsigned short_reg() { return 8 + pick(8); }

  uint32_t single_32() {
    switch (pick(6)) {
      case 0: return r_type(0x33, reg(), 0, reg(), reg(), pick(2) ? 0x20 : 0);
      case 1: return i_type(0x03, reg(), 3, reg(), int(pick(4096)) - 2048);
      case 2: return i_type(0x13, reg(), 4, reg(), int(pick(4096)) - 2048);
      case 3: return r_type(0x23, pick(32), 3, reg(), reg(), pick(128));
      case 4: return (uint32_t(random_()) << 12) | reg() << 7 | 0x37;
      default: return r_type(0x63, pick(32), pick(2), reg(), reg(), pick(128));
    }
  }
  uint32_t single_16() {
    switch (pick(4)) {
      case 0: return c_ci(0, reg(), 1 + pick(31), 1);                      // c.addi
      case 1: return 4u << 13 | reg() << 7 | reg() << 2 | 2;               // c.mv
      case 2: return 2u << 13 | pick(32) << 7 | (short_reg() - 8) << 2;    // c.lw
      default: return 0xa001 | pick(0x800) << 2;                           // c.j
    }
  }
  std::vector<uint32_t> pair() {
    unsigned rd = reg();
    unsigned crd = short_reg();
    switch (pick(9)) {
      case 0: return {(uint32_t(random_()) << 12) | rd << 7 | 0x37, i_type(0x13, rd, 0, rd, int(pick(4096)))};
      case 1: return {(uint32_t(random_()) << 12) | rd << 7 | 0x17, i_type(0x13, rd, 0, rd, int(pick(4096)))};
      case 2: return {(uint32_t(random_()) << 12) | rd << 7 | 0x17, i_type(0x67, rd, 0, rd, int(pick(4096)))};
      case 3: return {(uint32_t(random_()) << 12) | rd << 7 | 0x17, 4u << 13 | rd << 7 | 2};  // c.jr
      case 4: return {i_type(0x13, rd, 1, reg(), 32), i_type(0x13, rd, 5, rd, 32)};
      case 5: return {c_ci(0, crd, 32, 2), 4u << 13 | 1u << 12 | (crd - 8) << 7 | 1};       // c.slli/c.srli
      case 6: return {(uint32_t(random_()) << 12) | rd << 7 | 0x37, c_ci(0, rd, 1 + pick(31), 1)};
      case 7: {
        unsigned lui_rd = rd == 2 ? 3 : rd;
        return {c_ci(3, lui_rd, 1 + pick(31), 1), c_ci(0, lui_rd, 1 + pick(31), 1)};
      }
      default: {
        // c.lui with zero is reserved, so this pair never fuses
        unsigned lui_rd = rd == 2 ? 3 : rd;
        return {c_ci(3, lui_rd, 0, 1), i_type(0x13, lui_rd, 0, lui_rd, 1)};
      }
    }
  }

  // Fills [va, end) with instructions and returns the starts written.
  std::vector<uint64_t> region(uint64_t va, uint64_t end, const Mix& mix) {
    std::vector<uint64_t> starts;
    while (va < end) {
      std::vector<uint32_t> program;
      unsigned roll = pick(100);
      if (roll < mix.pairs) {
        program = pair();
      } else if (roll < mix.pairs + mix.nops) {
        program = {pick(2) ? kNop : kCNop};
      } else if (roll < mix.pairs + mix.nops + mix.illegal) {
        program = {pick(2) ? 0x0000u : 0xffffffffu};
      } else {
        program = {pick(100) < mix.compressed ? single_16() : single_32()};
      }
      for (uint32_t raw : program) {
        starts.push_back(va);
        memory_.put(va, raw);
        va += (raw & 3) == 3 ? 4 : 2;
      }
    }
    return starts;
  }

 private:
  Memory& memory_;
  std::mt19937_64& random_;
};

// STIMULUS
struct BlockSpec {
  uint64_t start = 0;
  unsigned end_hw = 15;
  bool taken = false;
  unsigned translation_fault = kFaultNone;
  bool fill_error = false;
  bool legacy_only = false;
  bool other_path = false;  // delivered by the micro-op cache, never seen by the aligner
};

struct Item {
  enum Kind { kWindow, kFlush, kDrain, kReset, kIdle } kind = kWindow;
  BlockSpec block;
  unsigned cycles = 0;  // idle length
};

struct Window {
  ModelBlock block;
  bool sequential = false;
  uint32_t bkpt_mask = 0;
  unsigned fetch_fault = kFaultNone;
  unsigned window_fault = kFaultNone;
  bool legacy_only = false;
  bool other_path = false;
  bool after_uoc = false;
  bool uoc_carry = false;
  uint16_t uoc_carry_bits = 0;
  std::array<uint16_t, 16> data{};
  bool with_previous = false;  // second window of a pair, presented beside the first
};

struct Expected {
  ModelSlot slot;
  ModelBlock block;
  bool carry_in = false;
};

struct Settings {
  unsigned ready_percent = 100;  // chance that slot_ready_i is high
  unsigned stall_burst = 0;      // percent chance per cycle of a long stall
  unsigned window_percent = 100; // chance the cache sends when it can
  unsigned latency = 0;          // cycles from credit use to the window
  unsigned flush_in_flight = 0;  // percent chance that a flush cycle also carries a window
  unsigned pair_percent = 50;    // chance that the next window goes beside the first
  uint64_t max_cycles = 200000;
};

struct Stats {
  uint64_t groups = 0, slots = 0, windows = 0, fused = 0, straddlers = 0, partial = 0, empty = 0,
           faults = 0, breakpoints = 0, five = 0, two_blocks = 0, other_path = 0, handed_carry = 0,
           pairs = 0, pairs_written = 0, pair_straddlers = 0, double_credits = 0;
  unsigned max_blocks = 0;  // blocks with slots in one group
};

// BENCH
class Bench {
 public:
  Bench(const std::string& name, const Memory& memory, uint64_t seed)
      : name_(name), memory_(memory), random_(seed) {
    // Random initial state in every flop the reset does not reach
    context_.randReset(2);
    context_.randSeed(int(seed & 0x7fffffff));
    top_.reset(new Vtb_aligner(&context_));
    top_->eval();
    depth_ = top_->buffer_depth_o;
    credits_ = depth_;
  }
  ~Bench() {
    top_->final();
    tk::write_coverage(context_);
  }

  std::array<std::pair<bool, uint64_t>, Model::kBreakpoints> breakpoints{};
  Settings settings;
  Stats stats;
  unsigned errors = 0;

  void arm(int index, bool enable, uint64_t address) {
    breakpoints[index] = {enable, address & Model::kVaMask & ~uint64_t(1)};
    model_.set_breakpoint(index, enable, address);
  }

  // Runs a source of items to completion, then drains.
  bool run(const std::function<bool(Item&)>& source) {
    reset(3);
    Item item;
    bool have = source(item);
    uint64_t idle_until = 0;
    while (errors < kMaxReports && cycle_ < settings.max_cycles) {
      bool drained = expected_.empty() && pipe_.empty();
      bool flush = false;
      bool issue = false;
      Window window;

      if (have) {
        switch (item.kind) {
          case Item::kFlush:
            flush = true;
            have = source(item);
            break;
          case Item::kDrain:
            if (drained) have = source(item);
            break;
          case Item::kReset:
            reset(2 + pick(3));
            have = source(item);
            continue;
          case Item::kIdle:
            if (idle_until == 0) idle_until = cycle_ + item.cycles;
            if (cycle_ >= idle_until) {
              idle_until = 0;
              have = source(item);
            }
            break;
          case Item::kWindow:
            if (item.block.other_path) {
              // Blocks of the other path take no credit and reach the model in order
              pipe_.push_back({cycle_ + settings.latency, build(item.block)});
              have = source(item);
            } else if (credits_ > 0 && pick(100) < settings.window_percent) {
              window = build(item.block);
              issue = true;
              have = source(item);
              // The icache pairs two consecutive legacy blocks without a
              // translation fault, each on its own credit
              if (have && !flush && item.kind == Item::kWindow && !item.block.other_path &&
                  credits_ > 1 && window.fetch_fault == kFaultNone &&
                  item.block.translation_fault == kFaultNone &&
                  pick(100) < settings.pair_percent) {
                --credits_;
                Window second = build(item.block);
                second.with_previous = true;
                pending_second_ = second;
                have_second_ = true;
                have = source(item);
              }
            }
            break;
        }
      } else if (drained) {
        break;
      }
      if (flush && pick(100) < settings.flush_in_flight && credits_ > 0 && have &&
          item.kind == Item::kWindow && !item.block.other_path) {
        // A window that meets the flush is dropped with it
        window = build(item.block);
        issue = true;
      }
      if (issue) {
        --credits_;
        pipe_.push_back({cycle_ + settings.latency, window});
        if (have_second_) pipe_.push_back({cycle_ + settings.latency, pending_second_});
      }
      have_second_ = false;
      cycle(flush);
    }
    if (errors == 0 && (!expected_.empty() || !pipe_.empty()))
      report("stream did not drain: " + std::to_string(expected_.size()) +
             " slots still expected after " + std::to_string(cycle_) + " cycles" +
             (expected_.empty() ? std::string() : ", next " + expected_.front().slot.str()));
    if (errors == 0 && credits_ != depth_)
      report("credits after drain are " + std::to_string(credits_) + ", not " +
             std::to_string(depth_));
    return errors == 0;
  }

  uint64_t cycles() const { return cycle_; }
  uint64_t first_transfer = 0, last_transfer = 0;

 private:
  unsigned pick(unsigned bound) { return unsigned(random_() % bound); }

  Window build(const BlockSpec& spec) {
    Window window;
    uint64_t start = spec.start & Model::kVaMask & ~uint64_t(1);
    uint64_t base = start & ~uint64_t(31);
    window.block.start_pc = start;
    window.block.end_hw = spec.end_hw;
    window.block.taken = spec.taken;
    window.block.next_pc = 0;
    window.block.seq = seq_;
    window.block.fault = spec.translation_fault;
    window.block.fill_error = spec.fill_error;
    seq_ = (seq_ + 1) % kSeqModulo;
    window.sequential = issued_any_ && !last_issued_taken_;
    window.other_path = spec.other_path;
    window.after_uoc = window.sequential && last_issued_other_ && !spec.other_path;
    issued_any_ = true;
    last_issued_taken_ = spec.taken;
    last_issued_other_ = spec.other_path;
    window.fetch_fault = spec.translation_fault;
    window.window_fault = spec.translation_fault != kFaultNone ? spec.translation_fault
                          : spec.fill_error                    ? unsigned(kFaultAccess)
                                                               : unsigned(kFaultNone);
    window.legacy_only = spec.legacy_only;
    for (unsigned i = 0; i < 16; ++i)
      window.data[i] = window.window_fault != kFaultNone ? uint16_t(random_())
                                                         : memory_.read(base + 2 * i);
    // Mask over all 17 positions; bit 0 is halfword -1
    for (int position = -1; position < 16; ++position) {
      uint64_t address = (base + 2 * int64_t(position)) & Model::kVaMask;
      for (auto& [enable, at] : breakpoints)
        if (enable && at == address) window.bkpt_mask |= 1u << (position + 1);
    }
    return window;
  }

  void reset(unsigned length) {
    // Start from a high reset so the assertion is an edge even in cycle 0
    top_->rst_ni = 1;
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 0;
    top_->flush_i = 0;
    top_->window_valid_i = 0;
    top_->slot_ready_i = pick(2);
    for (unsigned i = 0; i < length; ++i) {
      top_->clk_i = 0;
      top_->eval();
      if (top_->slot_valid_o != 0) report("slot_valid_o is high in reset");
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
    }
    top_->rst_ni = 1;
    drop_stream();
  }

  void drop_stream() {
    expected_.clear();
    pipe_.clear();
    credits_ = depth_;
    issued_any_ = false;
    last_issued_taken_ = false;
    last_issued_other_ = false;
    model_.reset_stream();
    stall_ = 0;
    burst_ = 0;
  }

  void present(const Window& window, unsigned slot) {
    uint64_t base = window.block.start_pc & ~uint64_t(31);
    put_bits(top_->seq_i, 6 * slot, 6, window.block.seq);
    put_bits(top_->va_window_i, 34 * slot, 34, base >> 5);
    put_bits(top_->start_hw_i, 4 * slot, 4, (window.block.start_pc >> 1) & 15);
    put_bits(top_->end_hw_i, 4 * slot, 4, window.block.end_hw);
    put_bits(top_->taken_i, slot, 1, window.block.taken);
    put_bits(top_->sequential_i, slot, 1, window.sequential);
    put_bits(top_->bkpt_mask_i, 17 * slot, 17, window.bkpt_mask);
    put_bits(top_->fetch_fault_i, 2 * slot, 2, window.fetch_fault);
    put_bits(top_->window_fault_i, 2 * slot, 2, window.window_fault);
    put_bits(top_->legacy_only_i, slot, 1, window.legacy_only);
    put_bits(top_->after_uoc_i, slot, 1, window.after_uoc);
    put_bits(top_->uoc_carry_i, slot, 1, window.uoc_carry);
    put_bits(top_->uoc_carry_bits_i, 16 * slot, 16, window.uoc_carry_bits);
    for (unsigned i = 0; i < 8; ++i)
      top_->data_i[8 * slot + i] =
          uint32_t(window.data[2 * i]) | uint32_t(window.data[2 * i + 1]) << 16;
  }

  void accept(const Window& window) {
    std::vector<ModelSlot> slots = model_.split(window.block, memory_.fetch());
    if (!model_.error().empty()) report("stimulus breaks a predictor rule: " + model_.error());
    bool carry_in = window.sequential && !slots.empty() &&
                    (slots.front().straddler || slots.front().fault_high);
    for (const ModelSlot& slot : slots) expected_.push_back({slot, window.block, carry_in});
    ++stats.windows;
    stats.pairs += window.with_previous;
  }

  // A block of the other path advances the model's stream without slots.
  void pass_other(const Window& window) {
    model_.split(window.block, memory_.fetch());
    if (!model_.error().empty()) report("stimulus breaks a predictor rule: " + model_.error());
    ++stats.other_path;
  }

  // The dangling halfword that the other path hands over is the one the
  // model carries into a sequential block.
  void hand_over(Window& window) {
    Model probe = model_;
    ModelBlock block = window.block;
    block.start_pc &= ~uint64_t(31);
    block.end_hw = 15;
    block.taken = false;
    block.fault = kFaultNone;
    block.fill_error = false;
    std::vector<ModelSlot> slots = probe.split(block, memory_.fetch());
    window.uoc_carry = !slots.empty() && slots.front().straddler;
    uint64_t previous = (window.block.start_pc & ~uint64_t(31)) - 2;
    window.uoc_carry_bits = window.uoc_carry ? memory_.read(previous & Model::kVaMask)
                                             : uint16_t(random_());
    stats.handed_carry += window.uoc_carry;
  }

  void cycle(bool flush) {
    // Window of this cycle, after the other path's blocks ahead of it
    while (!pipe_.empty() && pipe_.front().first <= cycle_ && pipe_.front().second.other_path) {
      pass_other(pipe_.front().second);
      pipe_.pop_front();
    }
    std::array<Window, kFetchWidth> window;
    unsigned count = 0;
    while (count < kFetchWidth && !pipe_.empty() && pipe_.front().first <= cycle_ &&
           !pipe_.front().second.other_path && (count == 0) != pipe_.front().second.with_previous) {
      window[count] = pipe_.front().second;
      pipe_.pop_front();
      if (window[count].after_uoc) hand_over(window[count]);
      present(window[count], count);
      ++count;
    }
    top_->window_valid_i = (1u << count) - 1;
    top_->flush_i = flush;

    // Ready with stall bursts
    if (burst_ > 0) {
      --burst_;
    } else if (pick(100) < settings.stall_burst) {
      burst_ = 8 + pick(24);
    }
    bool ready = burst_ == 0 && pick(100) < settings.ready_percent;
    top_->slot_ready_i = ready;

    top_->clk_i = 0;
    top_->eval();

    if (!flush)
      for (unsigned i = 0; i < count; ++i) accept(window[i]);
    if (!flush) sample(ready);
    if (!flush) {
      stats.pairs_written += top_->mon_pair_written_o;
      stats.pair_straddlers += top_->mon_pair_straddler_o;
    }
    unsigned credit = top_->window_credit_o;
    if (credit == 2) report("second credit bit without the first");
    if (credit && !flush) {
      credits_ += credit == 3 ? 2 : 1;
      stats.double_credits += credit == 3;
      if (credits_ > depth_) report("more credits returned than windows sent");
    }

    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    if (flush) drop_stream();
  }

  void sample(bool ready) {
    unsigned valid = top_->slot_valid_o;
    unsigned count = 0;
    while (count < kAlignWidth && (valid >> count) & 1) ++count;
    if (valid >> count) report("slot valid bits are not contiguous: " + std::to_string(valid));

    bool waiting = !expected_.empty();
    if (!ready || count == 0) {
      if (ready && waiting && ++stall_ > kStallLimit)
        report("no group for " + std::to_string(kStallLimit) + " ready cycles with " +
               std::to_string(expected_.size()) + " slots due, next " +
               expected_.front().slot.str());
      return;
    }
    stall_ = 0;

    std::vector<ModelSlot> group;
    for (unsigned i = 0; i < count; ++i)
      group.push_back(model_unpack_slot(top_->slot_o.data(), i * kSlotBits));

    // Group rules
    unsigned pairs = 0, boundaries = 0;
    for (unsigned i = 0; i < count; ++i) {
      if (group[i].fuse_next) ++pairs;
      if (group[i].last && i + 1 < count) ++boundaries;
    }
    if (count - pairs > kDecodeWidth)
      report_group(group, "more than four micro-op units in a group");
    if (group[count - 1].fuse_next) report_group(group, "a pair is split across groups");
    if (count == kAlignWidth && !group[3].fuse_next)
      report_group(group, "fifth slot used without a pair starting in the fourth");
    for (unsigned i = 0; i + 1 < count; ++i) {
      if (group[i].last && group[i + 1].seq != (group[i].seq + 1) % kSeqModulo)
        report_group(group, "group joins blocks whose seq numbers are not consecutive");
    }

    // Slots against the model
    for (unsigned i = 0; i < count && errors < kMaxReports; ++i) {
      if (expected_.empty()) {
        report_group(group, "slot " + std::to_string(i) + " when none is expected");
        return;
      }
      Expected want = expected_.front();
      expected_.pop_front();
      std::string why = compare(want.slot, group[i]);
      if (!why.empty()) {
        char text[512];
        std::snprintf(text, sizeof text,
                      "%s\n    block seq=%u start=%llx [%u..%u] %s%s%s\n    want %s\n    seen %s",
                      why.c_str(), want.block.seq, (unsigned long long)want.block.start_pc,
                      unsigned((want.block.start_pc >> 1) & 15), want.block.end_hw,
                      want.block.taken ? "taken" : "not taken",
                      want.carry_in ? " carry-in" : "",
                      want.block.fault ? " fault" : want.block.fill_error ? " fill-error" : "",
                      want.slot.str().c_str(), group[i].str().c_str());
        report(text);
      }
      const ModelSlot& slot = want.slot;
      stats.fused += slot.fuse_next;
      stats.straddlers += slot.straddler;
      stats.partial += slot.kind == kSlotPartial;
      stats.empty += slot.kind == kSlotEmpty;
      stats.faults += slot.kind == kSlotFault;
      stats.breakpoints += slot.bkpt && slot.kind == kSlotInst;
    }
    ++stats.groups;
    stats.slots += count;
    stats.five += count == kAlignWidth;
    stats.two_blocks += boundaries == 1;
    stats.max_blocks = std::max(stats.max_blocks, boundaries + 1);
    if (first_transfer == 0) first_transfer = cycle_;
    last_transfer = cycle_;
  }

  // Fields that the slot kind defines
  static std::string compare(const ModelSlot& want, const ModelSlot& seen) {
    std::string why;
    auto check = [&](bool good, const char* field) {
      if (!good) why += std::string(why.empty() ? "" : ", ") + field;
    };
    check(want.kind == seen.kind, "kind");
    check(want.seq == seen.seq, "seq");
    check(want.last == seen.last, "last");
    check(want.fuse_next == seen.fuse_next, "fuse_next");
    switch (want.kind) {
      case kSlotInst:
        check(want.pc == seen.pc, "pc");
        check(want.compressed == seen.compressed, "compressed");
        check(want.compressed ? (want.bits & 0xffff) == (seen.bits & 0xffff) : want.bits == seen.bits,
              "bits");
        check(want.straddler == seen.straddler, "straddler");
        check(want.bkpt == seen.bkpt, "bkpt");
        check(seen.fault == kFaultNone && !seen.fault_high, "fault");
        break;
      case kSlotFault:
        check(want.pc == seen.pc, "pc");
        check(want.fault == seen.fault, "fault");
        check(want.fault_high == seen.fault_high, "fault_high");
        break;
      case kSlotPartial:
        check(want.pc == seen.pc, "pc");
        check(want.bkpt == seen.bkpt, "bkpt");
        check(!seen.straddler && !seen.compressed, "straddler or compressed");
        check(seen.fault == kFaultNone && !seen.fault_high, "fault");
        break;
      default:
        break;
    }
    return why.empty() ? why : "mismatch in " + why;
  }

  void report_group(const std::vector<ModelSlot>& group, const std::string& why) {
    std::string text = why;
    for (const ModelSlot& slot : group) text += "\n    slot " + slot.str();
    report(text);
  }

  void report(const std::string& text) {
    ++errors;
    if (errors <= kMaxReports)
      std::printf("FAIL %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_,
                  text.c_str());
  }

  std::string name_;
  const Memory& memory_;
  std::mt19937_64 random_;
  VerilatedContext context_;
  std::unique_ptr<Vtb_aligner> top_;
  Model model_;
  std::deque<Expected> expected_;
  std::deque<std::pair<uint64_t, Window>> pipe_;
  Window pending_second_;
  bool have_second_ = false;
  unsigned depth_ = 0;  // credits, from the package
  unsigned credits_ = 0;
  unsigned seq_ = 0;
  bool issued_any_ = false;
  bool last_issued_taken_ = false;
  bool last_issued_other_ = false;
  uint64_t cycle_ = 0;
  unsigned stall_ = 0;
  unsigned burst_ = 0;
};

// HELPERS FOR DIRECTED LISTS
Item window_item(uint64_t start, unsigned end_hw, bool taken, unsigned fault = kFaultNone,
                 bool fill_error = false) {
  Item item;
  item.kind = Item::kWindow;
  item.block.start = start;
  item.block.end_hw = end_hw;
  item.block.taken = taken;
  item.block.translation_fault = fault;
  item.block.fill_error = fill_error;
  return item;
}
Item other_item(uint64_t start, unsigned end_hw, bool taken) {
  Item item = window_item(start, end_hw, taken);
  item.block.other_path = true;
  return item;
}
Item marker(Item::Kind kind, unsigned cycles = 0) {
  Item item;
  item.kind = kind;
  item.cycles = cycles;
  return item;
}

// Runs sequential not-taken blocks from start to end.
void sequential_items(std::vector<Item>& items, uint64_t start, uint64_t end) {
  for (uint64_t at = start; at < end; at = (at & ~uint64_t(31)) + 32)
    items.push_back(window_item(at, 15, false));
}

// DIRECTED TESTS
void directed(Result& result, uint64_t seed) {
  const uint64_t w = 0x10000;

  // A requirement names what the run must have shown, beyond matching the model
  using Requirement = std::function<std::string(const Stats&)>;
  auto run_list = [&](const std::string& name, Memory& memory, std::vector<Item> items,
                      std::function<void(Bench&)> setup = nullptr,
                      Requirement requirement = nullptr) {
    Bench bench(name, memory, seed);
    bench.settings.ready_percent = 100;
    if (setup) setup(bench);
    bool good = bench.run(list_source(items));
    std::string missing = requirement ? requirement(bench.stats) : std::string();
    if (good && !missing.empty()) {
      std::printf("FAIL %s: %s\n", name.c_str(), missing.c_str());
      good = false;
    }
    std::printf("%-32s %s (%llu groups, %llu pairs sent, %llu written together, up to %u blocks "
                "in a group)\n", name.c_str(), good ? "pass" : "FAIL",
                (unsigned long long)bench.stats.groups, (unsigned long long)bench.stats.pairs,
                (unsigned long long)bench.stats.pairs_written, bench.stats.max_blocks);
    result.add(name, good);
  };

  Memory memory(seed);
  std::mt19937_64 random(seed);
  CodeWriter writer(memory, random);

  // Straddler across windows, then across a page with and without a fault
  memory.code(w + 30, {i_type(0x03, 10, 2, 11, 8)});
  memory.code(w + 0xffe, {i_type(0x03, 12, 3, 13, 16)});
  {
    std::vector<Item> items = {window_item(w + 20, 15, false), window_item(w + 32, 4, true)};
    run_list("straddler_window", memory, items);
  }

  // Pairs that must not fuse: a straddling lui, and auipc/addi across a page
  memory.code(w + 0x5e, {0x000124b7, 0x00148493});
  memory.code(w + 0x1ffc, {0x00001517, 0x00850513});
  {
    std::vector<Item> items = {window_item(w + 0x40, 15, false), window_item(w + 0x60, 2, true),
                               window_item(w + 0x1fe0, 15, false), window_item(w + 0x2000, 1, true)};
    run_list("pairs_across_boundaries", memory, items);
  }
  {
    std::vector<Item> items;
    sequential_items(items, w + 0xfc0, w + 0x1040);
    run_list("straddler_page", memory, items);
  }
  {
    std::vector<Item> items = {window_item(w + 0xfe0, 15, false),
                               window_item(w + 0x1000, 15, false, kFaultPage),
                               marker(Item::kDrain), marker(Item::kFlush),
                               window_item(w + 0x1000, 15, false)};
    run_list("straddler_page_fault", memory, items);
  }
  {
    std::vector<Item> items = {window_item(w + 0xfe0, 15, false),
                               window_item(w + 0x1000, 3, true, kFaultNone, true),
                               marker(Item::kDrain), marker(Item::kFlush),
                               window_item(w + 0x1000, 15, false)};
    run_list("straddler_fill_error", memory, items);
  }
  {
    std::vector<Item> items = {window_item(w + 6, 15, false, kFaultAccess), marker(Item::kDrain),
                               marker(Item::kFlush), window_item(w + 30, 15, false, kFaultPage),
                               marker(Item::kDrain), marker(Item::kFlush),
                               window_item(w + 64, 9, true, kFaultNone, true),
                               marker(Item::kFlush), window_item(w + 96, 15, false)};
    run_list("faults_without_carry", memory, items);
  }

  // Empty block, partial ends, taken end on a straddler
  {
    std::vector<Item> items = {window_item(w + 30, 15, false), window_item(w + 32, 0, true),
                               window_item(w + 30, 15, false), window_item(w + 32, 15, true),
                               window_item(w + 30, 15, true), window_item(w + 0xffe, 15, false),
                               window_item(w + 0x1000, 1, true)};
    run_list("empty_and_partial", memory, items);
  }
  {
    Memory local(seed + 1);
    local.code(w, {i_type(0x13, 1, 0, 1, 1), i_type(0x13, 2, 0, 2, 2), 0x0485, i_type(0x13, 3, 0, 3, 3)});
    std::vector<Item> items;
    for (unsigned end = 0; end < 8; ++end) items.push_back(window_item(w, end, true));
    run_list("taken_inside_instruction", local, items);
  }

  // Breakpoints on each half of a pair, on a straddler and inside an instruction
  {
    Memory local(seed + 2);
    uint64_t at = local.code(w, {0x000122b7, 0x00128293, 0x000123b7, 0x00138393, 0x8082});
    for (; at < w + 30; at += 2) local.put(at, 0x0485);
    local.code(w + 30, {0x000124b7, 0x00148493, 0x0485});
    std::vector<Item> items = {window_item(w, 15, false), window_item(w + 32, 4, true),
                               window_item(w + 0, 8, true)};
    run_list("breakpoints", local, items, [&](Bench& bench) {
      bench.arm(0, true, w);       // first of the first pair
      bench.arm(1, true, w + 12);  // second of the second pair
      bench.arm(2, true, w + 30);  // straddler
      bench.arm(3, true, w + 6);   // upper half of a 32-bit instruction
    });
  }

  // Flush with a dangling halfword, window in the flush cycle and right after it
  {
    std::vector<Item> items = {window_item(w + 20, 15, false), marker(Item::kDrain),
                               marker(Item::kFlush), window_item(w + 32, 4, true),
                               window_item(w + 20, 15, false), marker(Item::kFlush),
                               window_item(w + 32, 4, true), window_item(w + 20, 15, false),
                               window_item(w + 32, 15, false), marker(Item::kFlush),
                               window_item(w + 40, 15, false)};
    run_list("flush_drops_carry", memory, items,
             [](Bench& bench) { bench.settings.flush_in_flight = 100; });
  }

  // Reset in mid traffic and a window in the first cycle after it
  {
    std::vector<Item> items;
    sequential_items(items, w, w + 0x100);
    items.push_back(marker(Item::kReset));
    sequential_items(items, w + 0x20, w + 0x100);
    run_list("reset_traffic", memory, items,
             [](Bench& bench) { bench.settings.ready_percent = 60; });
  }

  // Pairs at the fourth slot and one-instruction blocks
  {
    Memory local(seed + 3);
    uint64_t at = w;
    for (unsigned shift = 0; shift < 6; ++shift) {
      for (unsigned i = 0; i < shift; ++i) at = local.code(at, {0x0485});
      at = local.code(at, {0x000122b7, 0x00128293});
    }
    std::vector<Item> items;
    sequential_items(items, w, at + 32);
    items.push_back(marker(Item::kFlush));
    for (unsigned i = 0; i < 40; ++i) items.push_back(window_item(w + 2 * (i % 14), (i % 14) + 1, true));
    run_list("group_packing", local, items);
  }

  // Blocks of the micro-op cache path between legacy blocks. Windows 0 and 2
  // end on the first half of a load, windows 1 and 3 do not dangle.
  {
    Memory local(seed + 4);
    const uint32_t load = i_type(0x03, 10, 3, 11, 8);
    for (uint64_t window = 0; window < 5; ++window) {
      uint64_t at = w + 32 * window + (window % 2 ? 2 : 0);
      uint64_t end = w + 32 * window + (window % 2 ? 32 : 30);
      for (; at < end; at += 2) local.put(at, 0x0485);
      if (window % 2 == 0) local.code(end, {load});
    }

    std::vector<Item> items = {other_item(w, 15, false), window_item(w + 32, 4, true),
                               marker(Item::kFlush), window_item(w, 15, false),
                               other_item(w + 32, 15, false), window_item(w + 64, 15, false),
                               other_item(w + 96, 15, false), window_item(w + 128, 15, false),
                               marker(Item::kFlush), other_item(w, 15, false),
                               window_item(w + 32, 15, false, kFaultPage)};
    run_list("handover_carry", local, items);

    std::vector<Item> armed = {other_item(w + 20, 15, false), window_item(w + 32, 4, true),
                               window_item(w + 40, 15, false), other_item(w + 64, 15, false),
                               window_item(w + 96, 15, false)};
    run_list("handover_carry_breakpoint", local, armed, [&](Bench& bench) {
      bench.arm(0, true, w + 30);  // straddler handed over
      bench.arm(1, true, w + 94);  // straddler handed over
    });

    std::vector<Item> gaps;
    for (unsigned i = 0; i < 60; ++i) {
      unsigned start_hw = (i * 5) % 14;
      Item item = window_item(w + 2 * start_hw, start_hw + 1 + i % 2, true);
      item.block.other_path = i % 3 == 1;
      gaps.push_back(item);
    }
    run_list("sequence_gaps", local, gaps,
             [](Bench& bench) { bench.settings.ready_percent = 30; });
  }

  auto paired = [](Bench& bench) { bench.settings.pair_percent = 100; };

  // Groups across three and four short blocks, with an empty block among
  // them. Window A holds one-instruction blocks and ends on the first half
  // of a load; window B starts with its second half.
  {
    Memory local(seed + 5);
    const uint64_t a = w + 0x200, b = a + 32;
    for (uint64_t at = a; at < a + 30; at += 2) local.put(at, 0x0485);
    local.code(a + 30, {i_type(0x03, 10, 3, 11, 8)});
    for (uint64_t at = b + 2; at < b + 32; at += 2) local.put(at, 0x0485);
    std::vector<Item> items;
    for (unsigned i = 0; i < 12; ++i) {
      items.push_back(window_item(a, 0, true));        // one instruction
      items.push_back(window_item(a + 4, 4, true));    // one instruction
      items.push_back(window_item(a + 12, 7, true));   // two instructions
      items.push_back(window_item(a + 30, 15, false)); // empty, dangling
      items.push_back(window_item(b, 0, true));        // the straddler only
      items.push_back(window_item(b + 6, 3, true));    // one instruction
    }
    auto spans_four = [](const Stats& stats) {
      return stats.max_blocks >= 4 ? std::string()
                                   : "no group held slots of four blocks (at most " +
                                         std::to_string(stats.max_blocks) + ")";
    };
    // Groups span many blocks when decode falls behind and the queue fills
    run_list("groups_across_blocks", local, items, [](Bench& bench) {
      bench.settings.pair_percent = 100;
      bench.settings.ready_percent = 40;
    }, spans_four);
    run_list("groups_across_blocks_stalls", local, items, [](Bench& bench) {
      bench.settings.pair_percent = 70;
      bench.settings.ready_percent = 50;
      bench.settings.stall_burst = 5;
      bench.settings.latency = 1;
    }, spans_four);
  }

  // A tight loop taken back to halfword 0 of its own window, with the first
  // half of a 32-bit instruction at halfword 15 after the loop. A pair of two
  // iterations must not pass that halfword to the second, which starts at a
  // taken target. The loop then falls through into the next window, which
  // carries the straddler.
  {
    Memory local(seed + 6);
    const uint64_t a = w + 0x400;
    uint64_t at = a;
    for (unsigned i = 0; i < 6; ++i) at = local.code(at, {0x0485});
    at = local.code(at, {r_type(0x63, 0, 1, 10, 0, 0x7f)});  // bne, halfwords 6 and 7
    local.code(at, {0x0485, 0x0485});                         // halfwords 8 and 9
    for (at = a + 20; at < a + 30; at += 2) local.put(at, 0x0485);
    local.code(a + 30, {(0x12345u << 12) | 5u << 7 | 0x37});  // lui at halfword 15
    for (at = a + 34; at < a + 64; at += 2) local.put(at, 0x0485);
    std::vector<Item> items;
    for (unsigned i = 0; i < 9; ++i) items.push_back(window_item(a, 9, true));
    items.push_back(window_item(a, 15, false));
    items.push_back(window_item(a + 32, 5, true));
    for (unsigned i = 0; i < 5; ++i) items.push_back(window_item(a, 7, true));
    items.push_back(window_item(a, 15, true));  // taken on the dangling half: partial
    items.push_back(window_item(a + 32, 15, true));
    run_list("carry_tight_loop", local, items, paired);
  }

  // A not-taken first block that ends on the first half of a 32-bit
  // instruction, paired with the block after it. The straddler must be found
  // in the pair's own cycle.
  {
    Memory local(seed + 7);
    const uint64_t a = w + 0x600, b = a + 32;
    for (uint64_t at = a + 20; at < a + 30; at += 2) local.put(at, 0x0485);
    local.code(a + 30, {i_type(0x13, 12, 0, 12, 5)});  // addi at halfword 15
    local.code(b + 2, {0x000122b7, 0x00128293});       // fusable pair after it
    for (uint64_t at = b + 10; at < b + 32; at += 2) local.put(at, 0x0485);
    std::vector<Item> items;
    for (unsigned i = 0; i < 10; ++i) {
      items.push_back(window_item(a + 20, 15, false));
      items.push_back(window_item(b, 5 + i % 3, true));
    }
    auto straddles = [](const Stats& stats) {
      return stats.pair_straddlers > 0
                 ? std::string()
                 : std::string("no straddler into the second window of a pair written together");
    };
    run_list("carry_into_pair", local, items, paired, straddles);
  }

  // Two windows per cycle on credits, with slow and late decode
  {
    Memory local(seed + 8);
    std::mt19937_64 local_random(seed + 8);
    CodeWriter local_writer(local, local_random);
    local_writer.region(w + 0x800, w + 0xa00, Mix{});
    std::vector<Item> items;
    for (unsigned round = 0; round < 4; ++round) {
      sequential_items(items, w + 0x800, w + 0xa00);
      items.push_back(marker(Item::kFlush));
      for (unsigned i = 0; i < 16; ++i)
        items.push_back(window_item(w + 0x800 + 32 * i + 2 * (i % 8), 8 + i % 8, true));
    }
    auto doubles = [](const Stats& stats) {
      return stats.double_credits > 0 && stats.pairs_written > 0
                 ? std::string()
                 : std::string("no cycle returned two credits or wrote a pair");
    };
    for (unsigned latency : {0u, 1u, 3u}) {
      run_list("two_windows_credits_latency" + std::to_string(latency), local, items,
               [latency](Bench& bench) {
                 bench.settings.pair_percent = 100;
                 bench.settings.latency = latency;
                 bench.settings.ready_percent = 60;
               },
               doubles);
    }
  }
}

// RANDOM TESTS
struct RandomConfig {
  const char* name;
  Mix mix;
  unsigned blocks;
  unsigned taken_percent;
  unsigned fault_percent;
  unsigned flush_percent;
  unsigned bkpt_percent;
  Settings settings;
  uint64_t region_bytes = 0x3000;
  unsigned other_path_percent = 0;  // blocks delivered by the micro-op cache path
};

void random_tests(Result& result, uint64_t seed) {
  Settings stalls;
  stalls.ready_percent = 70;
  stalls.stall_burst = 3;
  stalls.window_percent = 80;
  stalls.latency = 2;
  stalls.flush_in_flight = 50;
  Settings smooth;
  smooth.latency = 1;
  Settings slow;
  slow.ready_percent = 30;
  slow.latency = 3;
  slow.window_percent = 50;

  const std::vector<RandomConfig> configs = {
      {"random_mixed", Mix{}, 3000, 30, 1, 1, 20, stalls},
      {"random_compressed", Mix{90, 10, 10, 1}, 3000, 25, 1, 1, 20, stalls},
      {"random_wide", Mix{5, 10, 2, 0}, 3000, 20, 0, 0, 0, smooth},
      {"random_pairs", Mix{50, 60, 5, 2}, 3000, 30, 1, 1, 30, stalls},
      {"random_nops", Mix{50, 10, 50, 0}, 2000, 30, 0, 1, 10, slow},
      {"random_faults", Mix{}, 2000, 40, 8, 2, 20, stalls},
      {"random_short_blocks", Mix{60, 20, 5, 1}, 4000, 85, 1, 1, 20, smooth},
      {"random_breakpoints", Mix{40, 40, 5, 1}, 3000, 40, 1, 1, 100, stalls, 0x100},
      {"random_other_path", Mix{}, 3000, 30, 1, 1, 20, stalls, 0x3000, 35},
      {"random_other_path_short", Mix{60, 20, 5, 1}, 4000, 85, 0, 1, 20, smooth, 0x400, 50},
  };

  unsigned index = 0;
  for (const RandomConfig& config : configs) {
    uint64_t test_seed = seed * 1000003 + index++;
    std::mt19937_64 random(test_seed);
    Memory memory(test_seed);
    CodeWriter writer(memory, random);

    // One region at the bottom of VA and one at the top, each across pages
    const uint64_t low = 0x10000, high = (uint64_t(1) << 39) - 0x4000;
    const uint64_t size = config.region_bytes;
    std::vector<uint64_t> starts = writer.region(low, low + size, config.mix);
    std::vector<uint64_t> more = writer.region(high, high + size, config.mix);
    starts.insert(starts.end(), more.begin(), more.end());
    auto target = [&]() {
      if (random() % 4 == 0) return starts[random() % starts.size()];
      uint64_t base = random() % 2 ? low : high;
      return base + 2 * (random() % (size / 2));
    };

    Bench bench(config.name, memory, test_seed);
    bench.settings = config.settings;
    for (int i = 0; i < int(Model::kBreakpoints); ++i) {
      uint64_t address = random() % 3 ? starts[random() % starts.size()] : target();
      bench.arm(i, random() % 100 < config.bkpt_percent * 3, address);
    }

    // Generator state
    auto pc = std::make_shared<uint64_t>(target());
    auto left = std::make_shared<unsigned>(config.blocks);
    // After a fault nothing more is sent until a flush, which sometimes waits
    // for the fault slot to drain
    enum Phase { kRunning, kStopped, kDrained };
    auto phase = std::make_shared<Phase>(kRunning);
    auto source = [&, pc, left, phase](Item& item) {
      if (*left == 0) return false;
      --*left;
      if (*phase == kStopped && random() % 2) {
        item = marker(Item::kDrain);
        *phase = kDrained;
        return true;
      }
      if (*phase != kRunning || random() % 1000 < config.flush_percent * 10) {
        item = marker(Item::kFlush);
        *phase = kRunning;
        *pc = target();
        return true;
      }
      if (random() % 200 == 0) {
        item = marker(Item::kIdle, 1 + unsigned(random() % 20));
        return true;
      }
      unsigned start_hw = (*pc >> 1) & 15;
      bool taken = random() % 100 < config.taken_percent;
      unsigned end_hw = taken ? start_hw + unsigned(random() % (16 - start_hw)) : 15;
      item = window_item(*pc, end_hw, taken);
      if (random() % 1000 < config.fault_percent * 10) {
        unsigned kind = unsigned(random() % 3);
        if (kind == 2) item.block.fill_error = true;
        else item.block.translation_fault = kind + 1;
        *phase = kStopped;
      }
      item.block.legacy_only = random() % 2;
      if (config.other_path_percent && *phase == kRunning &&
          random() % 100 < config.other_path_percent) {
        item.block.other_path = true;
        item.block.legacy_only = false;
      }
      *pc = taken ? (random() % 8 == 0 ? ((*pc & ~uint64_t(31)) + 32) : target())
                  : (*pc & ~uint64_t(31)) + 32;
      return true;
    };

    bool good = bench.run(source);
    const Stats& s = bench.stats;
    std::printf("%-32s %s (%llu windows, %llu groups, %llu slots, %llu pairs, %llu straddlers, "
                "%llu partial, %llu empty, %llu faults, %llu breakpoints, %llu five-slot, "
                "%llu two-block, %llu other-path, %llu handed carries)\n",
                config.name, good ? "pass" : "FAIL", (unsigned long long)s.windows,
                (unsigned long long)s.groups, (unsigned long long)s.slots,
                (unsigned long long)s.fused, (unsigned long long)s.straddlers,
                (unsigned long long)s.partial, (unsigned long long)s.empty,
                (unsigned long long)s.faults, (unsigned long long)s.breakpoints,
                (unsigned long long)s.five, (unsigned long long)s.two_blocks,
                (unsigned long long)s.other_path, (unsigned long long)s.handed_carry);
    result.add(config.name, good);
  }
}

// THROUGHPUT
void throughput(Result& result, uint64_t seed) {
  const double kTarget = 3.95;
  for (unsigned offset : {0u, 2u}) {
    for (unsigned latency : {0u, 2u}) {
      std::mt19937_64 random(seed);
      Memory memory(seed);
      CodeWriter writer(memory, random);
      const uint64_t base = 0x20000;
      const uint64_t end = base + 32 * 1000;
      if (offset) memory.put(base, 0x0485);
      for (uint64_t at = base + offset; at < end + 32; at += 4)
        memory.put(at, r_type(0x33, 1 + at % 31, 0, 5, 6, 0));
      std::vector<Item> items;
      sequential_items(items, base, end);

      std::string name = "throughput_offset" + std::to_string(offset) + "_latency" +
                         std::to_string(latency);
      Bench bench(name, memory, seed);
      bench.settings.latency = latency;
      bool good = bench.run(list_source(items));
      double span = double(bench.last_transfer - bench.first_transfer + 1);
      double rate = double(bench.stats.slots) / span;
      std::printf("%-32s %s (%.3f instructions per cycle over %.0f cycles, target %.2f)\n",
                  name.c_str(), good && rate >= kTarget ? "pass" : "FAIL", rate, span, kTarget);
      if (good && rate < kTarget)
        std::printf("FAIL %s: %.3f instructions per cycle with slot_ready_i high\n", name.c_str(),
                    rate);
      result.add(name, good && rate >= kTarget);
    }
  }

  // Loops of short taken blocks, sent as pairs. One window per cycle gives
  // 3.5 instructions per cycle or less here.
  struct Loop {
    const char* name;
    std::vector<std::pair<unsigned, unsigned>> blocks;  // start and end halfword in one window
  };
  const std::vector<Loop> loops = {
      {"six_one", {{0, 11}, {12, 13}}},  // 6 and 1 instructions
      {"branchy", {{0, 3}, {4, 9}, {10, 15}}},  // 2, 3 and 3 instructions
  };
  for (const Loop& loop : loops) {
    for (unsigned latency : {0u, 2u}) {
      Memory memory(seed);
      const uint64_t base = 0x30000;
      for (uint64_t at = base; at < base + 32; at += 4)
        memory.put(at, r_type(0x33, 1 + at % 31, 0, 5, 6, 0));
      std::vector<Item> items;
      for (unsigned i = 0; i < 1000; ++i)
        for (auto [start, end] : loop.blocks)
          items.push_back(window_item(base + 2 * start, end, true));
      std::string name = std::string("throughput_") + loop.name + "_latency" +
                         std::to_string(latency);
      Bench bench(name, memory, seed);
      bench.settings.latency = latency;
      bench.settings.pair_percent = 100;
      bool good = bench.run(list_source(items));
      double span = double(bench.last_transfer - bench.first_transfer + 1);
      double rate = double(bench.stats.slots) / span;
      std::printf("%-32s %s (%.3f instructions per cycle over %.0f cycles, target %.2f)\n",
                  name.c_str(), good && rate >= kTarget ? "pass" : "FAIL", rate, span, kTarget);
      if (good && rate < kTarget)
        std::printf("FAIL %s: %.3f instructions per cycle with slot_ready_i high\n", name.c_str(),
                    rate);
      result.add(name, good && rate >= kTarget);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 11;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) seed = std::stoull(argv[++i]);
    else if (arg.rfind("+verilator", 0) == 0) continue;
    else {
      std::fprintf(stderr, "usage: %s [--seed N]\n", argv[0]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);

  Result result;
  directed(result, seed);
  random_tests(result, seed);
  throughput(result, seed);

  std::printf("test-aligner seed %llu: %d of %d tests pass\n", (unsigned long long)seed,
              result.tests - result.failed, result.tests);
  for (const std::string& name : result.failing) std::printf("  failing: %s\n", name.c_str());
  return result.failed ? 1 : 0;
}
