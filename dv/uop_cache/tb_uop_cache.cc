#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vtb_uop_cache.h"
#include "../common/testbench.h"
#include "uc_model.h"
#include "verilated.h"

#ifndef UC_SETS_PARAM
#define UC_SETS_PARAM 32
#endif
#ifndef UC_WAYS_PARAM
#define UC_WAYS_PARAM 8
#endif

// The RAM models ask the testbench before every read; this bench injects no upsets
extern "C" int tk_ram_upset(const char*, int, int) { return -1; }

namespace {

using uc::Entry;
using uc::Expect;
using uc::Key;
using uc::Pointer;
using uc::Tri;
using uc::Uop;
using tk::list_source;
using Result = tk::TestResults;

constexpr unsigned kSets = UC_SETS_PARAM;
constexpr unsigned kWays = UC_WAYS_PARAM;
constexpr unsigned kDecodeWidth = 4;
constexpr unsigned kDeliverWidth = 6;
constexpr unsigned kBuildWaitMax = 4;
constexpr unsigned kMaxReports = 6;
constexpr unsigned kMaxInFlight = 24;
constexpr uint64_t kVaMask = (uint64_t(1) << 39) - 1;
constexpr uint64_t kWindowMask = (uint64_t(1) << 34) - 1;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// BIT PACKING
// Structs are packed from their most significant field down, as in tk_pkg.
struct Bits {
  explicit Bits(unsigned width) : words((width + 31) / 32, 0) {}
  void set(unsigned lsb, unsigned width, uint64_t value) {
    for (unsigned i = 0; i < width; ++i) {
      unsigned bit = lsb + i;
      uint32_t mask = 1u << (bit % 32);
      if ((value >> i) & 1) words[bit / 32] |= mask;
      else words[bit / 32] &= ~mask;
    }
  }
  uint64_t get(unsigned lsb, unsigned width) const {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; ++i) {
      unsigned bit = lsb + i;
      if (bit / 32 < words.size() && ((words[bit / 32] >> (bit % 32)) & 1)) value |= uint64_t(1) << i;
    }
    return value;
  }
  std::vector<uint32_t> words;
};

class Writer {
 public:
  Writer(Bits& bits, unsigned top) : bits_(bits), position_(top) {}
  void put(unsigned width, uint64_t value) {
    position_ -= width;
    bits_.set(position_, width, value);
  }

 private:
  Bits& bits_;
  unsigned position_;
};

class Reader {
 public:
  Reader(const Bits& bits, unsigned top) : bits_(bits), position_(top) {}
  uint64_t take(unsigned width) {
    position_ -= width;
    return bits_.get(position_, width);
  }

 private:
  const Bits& bits_;
  unsigned position_;
};

template <std::size_t N>
void to_port(VlWide<N>& port, const Bits& bits) {
  for (std::size_t i = 0; i < N; ++i) port[i] = i < bits.words.size() ? bits.words[i] : 0;
}
void to_port(QData& port, const Bits& bits) { port = bits.get(0, 64); }
template <std::size_t N>
Bits from_port(const VlWide<N>& port, unsigned width) {
  Bits bits(width);
  for (std::size_t i = 0; i < N && i < bits.words.size(); ++i) bits.words[i] = port[i];
  return bits;
}

constexpr unsigned kUopBits = 134;
constexpr unsigned kKeyBits = 60;
constexpr unsigned kHitBits = 38;
constexpr unsigned kReadBits = 27;
constexpr unsigned kFetchBits = 155;
constexpr unsigned kWindowBits = 434;

void put_uop(Bits& bits, unsigned slot, const Uop& uop) {
  Writer w(bits, (slot + 1) * kUopBits);
  w.put(39, uop.pc);
  w.put(4, uop.length);
  w.put(5, uop.count);
  w.put(3, uop.fuse);
  w.put(4, uop.unit);
  w.put(8, uop.op);
  w.put(5, uop.rd);
  w.put(5, uop.rs1);
  w.put(5, uop.rs2);
  w.put(5, uop.rs3);
  w.put(2, uop.rd_file);
  w.put(2, uop.rs1_file);
  w.put(2, uop.rs2_file);
  w.put(2, uop.rs3_file);
  w.put(32, uop.imm);
  w.put(3, uop.exc);
  w.put(1, uop.exc_high);
  w.put(1, uop.path);
  w.put(6, uop.seq);
}

Uop get_uop(const Bits& bits, unsigned slot) {
  Reader r(bits, (slot + 1) * kUopBits);
  Uop uop;
  uop.pc = r.take(39);
  uop.length = unsigned(r.take(4));
  uop.count = unsigned(r.take(5));
  uop.fuse = unsigned(r.take(3));
  uop.unit = unsigned(r.take(4));
  uop.op = unsigned(r.take(8));
  uop.rd = unsigned(r.take(5));
  uop.rs1 = unsigned(r.take(5));
  uop.rs2 = unsigned(r.take(5));
  uop.rs3 = unsigned(r.take(5));
  uop.rd_file = unsigned(r.take(2));
  uop.rs1_file = unsigned(r.take(2));
  uop.rs2_file = unsigned(r.take(2));
  uop.rs3_file = unsigned(r.take(2));
  uop.imm = uint32_t(r.take(32));
  uop.exc = unsigned(r.take(3));
  uop.exc_high = r.take(1);
  uop.path = unsigned(r.take(1));
  uop.seq = unsigned(r.take(6));
  return uop;
}

void put_key(Bits& bits, unsigned slot, const Key& key) {
  Writer w(bits, (slot + 1) * kKeyBits);
  w.put(34, key.window);
  w.put(16, key.asid);
  w.put(1, key.xlate);
  w.put(4, key.start);
  w.put(4, key.end);
  w.put(1, key.taken);
}

struct HitInfo {
  unsigned lines = 0;
  std::array<unsigned, 3> way{};
  bool carry_out = false;
  unsigned carry_bits = 0;
  Pointer ptr;
};

HitInfo get_hit(const Bits& bits, unsigned slot) {
  Reader r(bits, (slot + 1) * kHitBits);
  HitInfo info;
  info.lines = unsigned(r.take(2));
  info.way[2] = unsigned(r.take(3));
  info.way[1] = unsigned(r.take(3));
  info.way[0] = unsigned(r.take(3));
  info.carry_out = r.take(1);
  info.carry_bits = unsigned(r.take(16));
  info.ptr.set = unsigned(r.take(8));
  info.ptr.way = unsigned(r.take(2));
  return info;
}

void put_read(Bits& bits, unsigned slot, unsigned seq, unsigned set, const HitInfo& info, unsigned end) {
  Writer w(bits, (slot + 1) * kReadBits);
  w.put(6, seq);
  w.put(6, set);
  w.put(2, info.lines);
  w.put(3, info.way[2]);
  w.put(3, info.way[1]);
  w.put(3, info.way[0]);
  w.put(4, end);
}

// BLOCKS AND CODE
struct Block {
  uint64_t window = 0;
  unsigned start = 0;
  unsigned end = 15;
  bool taken = false;
  bool carry = false;
  bool sequential = false;
  unsigned asid = 0;
  bool xlate = true;
  bool legacy_only = false;
  unsigned fault = 0;
  uint32_t bkpt_mask = 0;
  enum Route { kAuto, kLegacy, kUoc } route = kAuto;
  int inject_at = -1;  // micro-op that carries an injected exception
  unsigned inject_exc = 0;

  Key key() const {
    Key key;
    key.window = window;
    key.asid = asid;
    key.xlate = xlate;
    key.start = start;
    key.end = end;
    key.taken = taken;
    key.carry = carry;
    return key;
  }
};

// Instruction boundaries are fixed per window; the fields of each micro-op
// also depend on the version of its line, so that stale data shows.
class Code {
 public:
  explicit Code(uint64_t salt) : salt_(salt) {}

  unsigned chunk(uint64_t window, unsigned hw) const {
    auto forced = forced_.find({window, hw});
    unsigned length;
    if (forced != forced_.end()) {
      length = forced->second;
    } else {
      static const unsigned kTable[8] = {1, 1, 2, 2, 2, 1, 3, 4};
      length = kTable[mix(salt_ ^ (window * 0x100000001b3ull) ^ (hw * 0x7feb352dull)) % 8];
    }
    if (hw == 15) return length >= 2 ? 2 : 1;
    return std::min(length, 16 - hw);
  }

  // Lengths in halfwords from a halfword on; every later position keeps the pattern
  void force(uint64_t window, unsigned from, const std::vector<unsigned>& lengths) {
    unsigned hw = from;
    for (unsigned length : lengths) {
      if (hw > 15) break;
      forced_[{window, hw}] = length;
      hw += length;
    }
  }
  void force_uniform(uint64_t window, unsigned length) {
    for (unsigned hw = 0; hw < 16; ++hw) forced_[{window, hw}] = length;
  }

  // Ends of the instructions parsed from a block start
  std::vector<unsigned> ends(uint64_t window, unsigned start, bool carry) const {
    std::vector<unsigned> result;
    unsigned hw = carry ? 1 : start;
    if (carry) result.push_back(0);
    while (hw <= 15) {
      unsigned length = chunk(window, hw);
      if (hw + length - 1 > 15) break;
      result.push_back(hw + length - 1);
      hw += length;
    }
    return result;
  }
  // Ends that are no cut: the first instruction of a fused pair, and the
  // first halfword of a 32-bit instruction
  std::vector<unsigned> inner_ends(uint64_t window, unsigned start, bool carry) const {
    std::vector<unsigned> result;
    unsigned hw = carry ? 1 : start;
    while (hw <= 15) {
      unsigned length = chunk(window, hw);
      if (length >= 3 && hw + length - 3 <= 15) result.push_back(hw + length - 3);
      if (length == 2) result.push_back(hw);
      if (hw + length - 1 > 15) break;
      hw += length;
    }
    return result;
  }
  bool dangles(uint64_t window, unsigned start, bool carry) const {
    unsigned hw = carry ? 1 : start;
    while (hw <= 15) {
      unsigned length = chunk(window, hw);
      if (hw + length - 1 > 15) return true;
      hw += length;
    }
    return false;
  }

  uint16_t halfword(uint64_t window, unsigned index, unsigned version) const {
    return uint16_t(mix(salt_ ^ 0x5bd1e995ull ^ (window << 8) ^ (uint64_t(version) << 48) ^ index));
  }

  Uop make(uint64_t pc, unsigned halfwords, uint64_t seed) const {
    uint64_t r = mix(seed ^ salt_);
    Uop uop;
    uop.pc = pc & kVaMask;
    uop.length = 2 * halfwords;
    uop.fuse = halfwords >= 3 ? 1 + unsigned(r % 4) : 0;
    uop.count = (halfwords >= 3 ? 2 : 1) + ((r >> 3) % 8 == 0 ? unsigned((r >> 6) % 3) : 0);
    uop.unit = unsigned((r >> 8) % 13);
    uop.op = unsigned((r >> 12) % 167);
    uop.rd = unsigned((r >> 20) % 32);
    uop.rs1 = unsigned((r >> 25) % 32);
    uop.rs2 = unsigned((r >> 30) % 32);
    uop.rs3 = unsigned((r >> 35) % 32);
    uop.rd_file = unsigned((r >> 40) % 3);
    uop.rs1_file = unsigned((r >> 42) % 3);
    uop.rs2_file = unsigned((r >> 44) % 3);
    uop.rs3_file = unsigned((r >> 46) % 3);
    uop.imm = uint32_t(mix(r));
    return uop;
  }

  std::vector<Uop> uops(const Block& block, unsigned version, unsigned prev_version,
                        unsigned seq) const {
    std::vector<Uop> result;
    uint64_t base = block.window << 5;
    if (block.fault != 0) {
      Uop fault;
      fault.pc = (block.carry ? base - 2 : base + 2 * block.start) & kVaMask;
      fault.length = 2;
      fault.exc = block.fault;
      fault.exc_high = block.carry;
      fault.seq = seq;
      return {fault};
    }
    unsigned hw = block.start;
    if (block.carry) {
      result.push_back(make(base - 2, 2,
                            ((block.window - 1) << 20) ^ (uint64_t(prev_version) << 8) ^ version ^
                                0xabcdefull));
      hw = 1;
    }
    while (hw <= block.end) {
      unsigned length = chunk(block.window, hw);
      if (hw + length - 1 > block.end) {
        if (block.taken) {
          // A chunk of three or four halfwords is a fused pair whose first
          // instruction is 16 or 32 bits. A block that ends on that first
          // instruction delivers it unfused.
          unsigned first = length >= 3 ? length - 2 : length;
          if (hw + first - 1 <= block.end) {
            result.push_back(make(base + 2 * hw, first,
                                  (block.window << 20) ^ (hw << 12) ^ version ^ 0x5a5aull));
            hw += first;
          }
          if (hw <= block.end) {
            Uop partial;
            partial.pc = (base + 2 * hw) & kVaMask;
            partial.length = 4;
            partial.exc = uc::kExcPartial;
            result.push_back(partial);
          }
        }
        break;
      }
      result.push_back(make(base + 2 * hw, length, (block.window << 20) ^ (hw << 12) ^ version));
      hw += length;
    }
    for (size_t i = 0; i < result.size(); ++i) {
      result[i].seq = seq;
      result[i].path = 0;
      if (int(i) == block.inject_at) {
        result[i].exc = block.inject_exc;
        result[i].unit = result[i].op = 0;
      }
      if (block.bkpt_mask != 0 && i == 0) result[i].exc = uc::kExcBreakpoint;
    }
    return result;
  }

  Pointer ic_ptr(uint64_t window) const {
    auto forced = pointers_.find(window >> 1);
    if (forced != pointers_.end()) return forced->second;
    Pointer ptr;
    ptr.set = unsigned((window >> 1) & (uc::kIcSets - 1));
    ptr.way = unsigned(mix(salt_ ^ (window >> 9)) % uc::kIcWays);
    return ptr;
  }
  void force_way(uint64_t window, unsigned way) {
    Pointer ptr;
    ptr.set = unsigned((window >> 1) & (uc::kIcSets - 1));
    ptr.way = way;
    pointers_[window >> 1] = ptr;
  }

 private:
  uint64_t salt_;
  std::map<std::pair<uint64_t, unsigned>, unsigned> forced_;
  std::map<uint64_t, Pointer> pointers_;
};

// STIMULUS ITEMS
struct Probe {
  Key key0;  // its taken flag also drives lookup_taken_i
  bool two = false;
  Key key1;  // its carry is ignored; the unit derives it
  Tri expect0 = Tri::kMaybe;
  Tri expect1 = Tri::kMaybe;
};

class Bench;

struct Item {
  enum Kind {
    kBlock, kDrain, kIdle, kFlush, kEvict, kSfence, kFencei, kBkpt, kProbe, kReset, kCall,
    kHoldDecoder, kHoldWindows, kHoldGrant, kDecoderBudget, kHoldPacker
  } kind = kBlock;
  Block block;
  unsigned cycles = 0;
  bool redirect = false;
  unsigned set = 0, ways = 0;
  bool all = false;
  unsigned asid = 0;
  bool flag = false;
  int budget = -1;
  Probe probe;
  std::function<bool(Bench&)> call;  // runs every cycle until it returns true
  bool immediate = false;            // applies without waiting for U1 to take earlier blocks
};

struct Settings {
  unsigned pack_ready_percent = 100;
  unsigned decoder_percent = 100;
  unsigned window_delay_min = 2;
  unsigned window_delay_max = 4;
  unsigned miss_percent = 0;        // windows that take a long miss
  unsigned grant_late_percent = 0;  // grants held far past BUILD_WAIT_MAX
  unsigned u1_percent = 100;
  bool group_two_blocks = true;
  uint64_t max_cycles = 400000;
};

struct Stats {
  uint64_t groups = 0, uops = 0, empty_groups = 0, lookups = 0, hits = 0, reads = 0,
           legacy = 0, built = 0, aborted = 0, grants = 0, late_grants = 0, notices = 0,
           first_transfer = 0, last_transfer = 0, multi_block_groups = 0, two_block_reads = 0;
  // Lines of the reads sent and of the reads whose last micro-op was taken,
  // and the unit's line events
  uint64_t lines_sent = 0, lines_done = 0, lines_read = 0, bank_reads = 0, no_cut = 0,
           prefix_hits = 0;
};

// BENCH
class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, Code& code)
      : name_(name), random_(seed), code_(code), model_(kSets, kWays) {
    context_.randReset(2);
    context_.fatalOnError(false);
    context_.errorLimit(1 << 30);
    context_.randSeed(int(seed & 0x7fffffff));
    top_.reset(new Vtb_uop_cache(&context_));
    trace_ = std::getenv("UC_TRACE") != nullptr;
  }
  ~Bench() {
    top_->final();
    tk::write_coverage(context_);
  }

  Settings settings;
  Stats stats;
  unsigned errors = 0;
  uc::Model& model() { return model_; }
  uint64_t cycle() const { return cycle_; }
  Code& code() { return code_; }
  bool uoc_en = true;
  bool filter_en = false;
  unsigned filter_interval = 4096;

  void report(const std::string& text) {
    ++errors;
    if (errors <= kMaxReports)
      std::printf("FAIL %s cycle %llu: %s\n", name_.c_str(), (unsigned long long)cycle_,
                  text.c_str());
  }

  bool run(const std::function<bool(Item&)>& source) {
    reset(3);
    bool have = source(item_);
    idle_until_ = 0;
    while (errors < kMaxReports && cycle_ < settings.max_cycles) {
      bool busy = !pending_.empty() || !flights_.empty() || model_.build_busy();
      if (!have && !busy) break;
      events_ = Events{};
      while (have) {
        bool consumed = false, used = false;
        take_item(consumed, used);
        if (consumed) have = source(item_);
        if (!consumed || used) break;
      }
      step();
    }
    if (errors == 0 && cycle_ >= settings.max_cycles) report("did not finish within the cycle limit");
    if (errors == 0 && (!flights_.empty() || !pending_.empty()))
      report("stream did not drain: " + std::to_string(flights_.size()) + " blocks in flight");
    if (model_.stats.ambiguous_starts)
      report("bench: " + std::to_string(model_.stats.ambiguous_starts) +
             " captures started while the build buffer state was open");
    if (stats.lines_read < stats.lines_done || stats.lines_read > stats.lines_sent)
      report("lines_read_o counted " + std::to_string(stats.lines_read) +
             " lines, the served blocks need " + std::to_string(stats.lines_done) + " to " +
             std::to_string(stats.lines_sent));
    const uc::ModelStats& m = model_.stats;
    if (stats.no_cut < m.no_cut_min || stats.no_cut > m.no_cut_max)
      report("no_cut_o counted " + std::to_string(stats.no_cut) + " blocks, expected " +
             std::to_string(m.no_cut_min) + " to " + std::to_string(m.no_cut_max));
    return errors == 0;
  }

  // Directed checks use these
  unsigned built_count() const { return unsigned(stats.built); }
  unsigned aborted_count() const { return unsigned(stats.aborted); }
  bool slot_req() const { return slot_req_now_; }
  const HitInfo& last_info(unsigned slot) const { return last_info_[slot]; }
  uint64_t lines_read() const { return stats.lines_read; }
  uint64_t bank_reads() const { return stats.bank_reads; }
  uint64_t no_cut() const { return stats.no_cut; }
  bool last_hit(unsigned slot) const { return last_hit_[slot]; }

 private:
  struct Flight {
    Block block;
    unsigned seq = 0;
    bool uoc = false;
    // Legacy path
    uint64_t window_due = 0;
    bool window_sent = false;
    uint64_t window_cycle = 0;
    bool taken_sent = false;  // stage P took it
    uint64_t taken_cycle = 0;
    std::vector<Uop> uops;
    size_t emitted = 0;
    bool after_uoc = false;
    bool uoc_carry = false;
    unsigned uoc_carry_bits = 0;
    Pointer uoc_carry_ptr;
    // Micro-op cache path
    std::vector<Uop> expect;
    size_t delivered = 0;
    unsigned lines = 0;
  };

  struct Events {
    bool flush = false, redirect = false, evict = false, sfence = false, sfence_all = false,
         fencei = false, bkpt = false, probe = false, reset = false, grant_now = false;
    unsigned set = 0, ways = 0, asid = 0;
    Probe probe_item;
  };

  unsigned pick(unsigned bound) { return bound ? unsigned(random_() % bound) : 0; }
  bool chance(unsigned percent) { return pick(100) < percent; }

  // ITEMS
  void take_item(bool& consumed, bool& used) {
    Item& item = item_;
    if (item.kind == Item::kBlock) {
      if (pending_.size() < 4) {
        pending_.push_back(item.block);
        consumed = true;
      }
      return;
    }
    if (!item.immediate && !pending_.empty()) return;
    switch (item.kind) {
      case Item::kDrain:
        if (drained()) {
          if (drain_since_ == 0) drain_since_ = cycle_;
          if (cycle_ >= drain_since_ + 4) {
            drain_since_ = 0;
            consumed = true;
          }
        } else {
          drain_since_ = 0;
          if (++drain_wait_ > 3000) {
            report("drain timed out: " + std::to_string(flights_.size()) + " blocks in flight, build " +
                   (model_.build_busy() ? "busy" : "idle") + ", slot_req " +
                   std::to_string(slot_req_now_));
            drain_wait_ = 0;
            consumed = true;
          }
          return;
        }
        drain_wait_ = 0;
        return;
      case Item::kIdle:
        if (idle_until_ == 0) idle_until_ = cycle_ + item.cycles;
        if (cycle_ >= idle_until_) {
          idle_until_ = 0;
          consumed = true;
        }
        return;
      case Item::kFlush:
        events_.flush = true;
        events_.redirect = item.redirect;
        consumed = used = true;
        return;
      case Item::kEvict:
        events_.evict = true;
        events_.set = item.set;
        events_.ways = item.ways;
        consumed = used = true;
        return;
      case Item::kSfence:
        events_.sfence = true;
        events_.sfence_all = item.all;
        events_.asid = item.asid;
        consumed = used = true;
        return;
      case Item::kFencei:
        events_.fencei = true;
        consumed = used = true;
        return;
      case Item::kBkpt:
        events_.bkpt = true;
        consumed = used = true;
        return;
      case Item::kProbe:
        events_.probe = true;
        events_.probe_item = item.probe;
        consumed = used = true;
        return;
      case Item::kReset:
        events_.reset = true;
        consumed = used = true;
        return;
      case Item::kCall:
        consumed = item.call(*this);
        return;
      case Item::kHoldDecoder:
        hold_decoder_ = item.flag;
        consumed = true;
        return;
      case Item::kHoldWindows:
        hold_windows_ = item.flag;
        consumed = true;
        return;
      case Item::kHoldGrant:
        hold_grant_ = item.flag;
        consumed = true;
        return;
      case Item::kHoldPacker:
        hold_packer_ = item.flag;
        consumed = true;
        return;
      case Item::kDecoderBudget:
        decoder_budget_ = item.budget;
        consumed = true;
        return;
      default:
        consumed = true;
        return;
    }
  }

 public:
  bool drained() const {
    return pending_.empty() && flights_.empty() && !model_.build_busy() && !slot_req_now_;
  }
  void grant_now() { grant_request_ = true; }

 private:
  // RESET
  void clear_inputs() {
    top_->flush_i = 0;
    top_->redirect_i = 0;
    top_->uoc_en_i = uoc_en;
    top_->filter_en_i = filter_en;
    top_->filter_interval_i = filter_interval;
    top_->lookup_valid_i = 0;
    top_->lookup_carry_i = 0;
    top_->lookup_taken_i = 0;
    top_->read_valid_i = 0;
    top_->legacy_valid_i = 0;
    top_->window_valid_i = 0;
    top_->taken_valid_i = 0;
    top_->taken_seq_i = 0;
    top_->taken_carry_i = 0;
    top_->build_valid_i = 0;
    top_->build_done_valid_i = 0;
    top_->build_done_seq_i = 0;
    top_->pack_ready_i = 0;
    top_->slot_grant_i = 0;
    top_->evict_valid_i = 0;
    top_->evict_set_i = 0;
    top_->evict_ways_i = 0;
    top_->fencei_i = 0;
    top_->sfence_valid_i = 0;
    top_->sfence_all_i = 0;
    top_->sfence_asid_i = 0;
    top_->bkpt_write_i = 0;
  }

  void reset(unsigned length) {
    clear_inputs();
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    for (unsigned i = 0; i < length; ++i) {
      if (top_->read_ready_o) report("read_ready_o high during reset");
      tick();
    }
    top_->rst_ni = 1;
    top_->eval();
    model_.begin(cycle_);
    model_.reset();
    pending_.clear();
    flights_.clear();
    next_seq_ = 0;
    stream_mode_ = true;
    last_uoc_carry_ = false;
    prev_block_.reset();
    last_window_valid_ = false;
    held_valid_ = false;
    grant_armed_ = true;
    grant_wait_ = 0;
    first_after_reset_ = true;
  }

  void tick() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    ++cycle_;
  }

  // VERSIONS
  unsigned version(const Pointer& ptr, uint64_t at) const {
    unsigned count = 0;
    auto found = notice_cycles_.find({ptr.set, ptr.way});
    if (found != notice_cycles_.end())
      for (uint64_t when : found->second)
        if (when + 2 <= at) ++count;
    for (uint64_t when : fencei_cycles_)
      if (when + 2 <= at) ++count;
    return count;
  }

  // CYCLE
  void step() {
    model_.filter_en = filter_en;
    model_.filter_interval = filter_interval;
    if (events_.reset) {
      reset(2 + pick(3));
      return;
    }
    clear_inputs();
    top_->eval();
    bool ready_at_start = top_->read_ready_o;
    bool slot_req_at_start = top_->slot_req_o;
    if (first_after_reset_ && !ready_at_start)
      report("read_ready_o low in the first cycle after reset");
    first_after_reset_ = false;
    model_.begin(cycle_);
    model_.set_uoc_en(uoc_en);

    // Invalidation inputs
    if (events_.evict) {
      top_->evict_valid_i = 1;
      top_->evict_set_i = events_.set;
      top_->evict_ways_i = events_.ways;
      model_.evict(events_.set, events_.ways);
      for (unsigned way = 0; way < uc::kIcWays; ++way)
        if ((events_.ways >> way) & 1) notice_cycles_[{events_.set, way}].push_back(cycle_);
      ++stats.notices;
    }
    if (events_.sfence) {
      top_->sfence_valid_i = 1;
      top_->sfence_all_i = events_.sfence_all;
      top_->sfence_asid_i = events_.asid;
      model_.sfence(events_.sfence_all, events_.asid);
    }
    if (events_.fencei) {
      top_->fencei_i = 1;
      model_.fencei();
      fencei_cycles_.push_back(cycle_);
    }
    if (events_.bkpt) {
      top_->bkpt_write_i = 1;
      model_.bkpt_write();
    }
    if (events_.fencei || events_.bkpt || events_.sfence || events_.flush) quiet_until_ = cycle_ + 1;

    // Write slot
    bool grant = false;
    if (slot_req_at_start && grant_armed_ && !events_.flush) {
      if (grant_wait_ == 0) {
        grant_delay_ = pending_.empty() ? pick(2) : pick(kBuildWaitMax + 1);
        if (chance(settings.grant_late_percent)) grant_delay_ += 8 + pick(24);
      }
      bool release = hold_grant_ ? grant_request_ : grant_wait_ >= grant_delay_;
      if (release) {
        grant = true;
        grant_armed_ = false;
        grant_request_ = false;
        if (grant_delay_ > kBuildWaitMax) ++stats.late_grants;
        ++stats.grants;
        grant_wait_ = 0;
      } else {
        ++grant_wait_;
      }
    }
    if (!slot_req_at_start) {
      grant_armed_ = true;
      grant_wait_ = 0;
    }
    top_->slot_grant_i = grant;
    if (trace_) {
      std::string text;
      if (events_.evict) text += " evict " + std::to_string(events_.set) + "/" + uc::hex(events_.ways);
      if (events_.sfence) text += std::string(" sfence ") + (events_.sfence_all ? "all" : std::to_string(events_.asid));
      if (events_.fencei) text += " fence.i";
      if (events_.bkpt) text += " bkpt";
      if (events_.flush) text += events_.redirect ? " redirect" : " flush";
      if (grant) text += " grant";
      if (slot_req_at_start) text += " (slot_req)";
      if (!text.empty()) trace("event" + text);
    }

    // U1
    if (events_.probe && !events_.flush) {
      probe(events_.probe_item);
    } else if (!events_.flush && !grant && !pending_.empty() && ready_at_start &&
               flights_.size() < kMaxInFlight && chance(settings.u1_percent)) {
      u1();
    }

    // Window leaving the instruction cache, and the oldest window not yet
    // taken by stage P
    if (!events_.flush) take_at_p();
    if (!events_.flush && !hold_windows_) send_window();

    // Decoder group
    if (!events_.flush && !hold_decoder_ && cycle_ > quiet_until_ &&
        chance(settings.decoder_percent))
      decode();

    // Packer
    bool front_uoc = !flights_.empty() && flights_.front().uoc;
    top_->pack_ready_i =
        !events_.flush && front_uoc && !hold_packer_ && chance(settings.pack_ready_percent);

    if (events_.flush) {
      top_->flush_i = 1;
      top_->redirect_i = events_.redirect;
      model_.flush(events_.redirect);
    }
    if (grant) model_.grant();

    top_->eval();
    if (context_.errorCount() != seen_errors_) {
      seen_errors_ = context_.errorCount();
      report("an assertion in the unit failed (message above)");
    }
    check_pack();
    bool built = top_->built_o, aborted = top_->aborted_o;
    unsigned lines = top_->lines_read_o, banks = top_->bank_reads_o, no_cut = top_->no_cut_o;
    if (banks > lines)
      report("bank_reads_o " + std::to_string(banks) + " above lines_read_o " + std::to_string(lines));
    if (lines > 2) report("lines_read_o " + std::to_string(lines) + " above two lines per cycle");
    stats.lines_read += lines;
    stats.bank_reads += banks;
    stats.no_cut += no_cut;
    if (lines) trace("lines read " + std::to_string(lines) + ", from banks " + std::to_string(banks));
    if (no_cut) trace("no_cut_o " + std::to_string(no_cut));
    slot_req_now_ = top_->slot_req_o;
    stats.built += built;
    stats.aborted += aborted;
    if (built || aborted || slot_req_now_ != slot_req_at_start)
      trace(std::string(built ? "built_o " : aborted ? "aborted_o " : "slot_req_o changes, ") + "model build " +
            model_.build_text());
    for (const std::string& text : model_.end(slot_req_now_, built, aborted)) report(text);

    if (events_.flush) {
      last_window_valid_ = false;
      pending_.clear();
      flights_.clear();
      held_valid_ = false;
      prev_block_.reset();
      stream_mode_ = true;
    }
    tick();
  }

  // LOOKUP CHECKS
  // Returns whether the unit hit and fills the entry it must have returned.
  bool check_lookup(unsigned slot, const Key& key, const Expect& expect, const HitInfo& info,
                    bool hit, const char* what) {
    std::string where = std::string(what) + " slot " + std::to_string(slot) + " " + key.str();
    if (hit && expect.hit == Tri::kNo) {
      report("lookup hit with no valid entry: " + where);
      return false;
    }
    if (!hit && expect.hit == Tri::kYes) {
      report("lookup missed a valid entry: " + where);
      return false;
    }
    if (!hit) return false;
    const Entry& entry = *expect.entry;
    // A prefix may name the lines it reads or the whole entry; lines_read_o
    // shows which are read
    if (info.lines != entry.lines && info.lines != expect.entry_lines)
      report("hit " + where + " gives " + std::to_string(info.lines) + " lines, expected " +
             std::to_string(entry.lines) + " or the entry's " + std::to_string(expect.entry_lines));
    // Only a block that is not taken hands its dangling halfword over
    if (!key.taken && info.carry_out != entry.carry_out)
      report("hit " + where + " gives carry_out " + std::to_string(info.carry_out));
    if (entry.carry_out && info.carry_bits != entry.carry_bits)
      report("hit " + where + " gives carry_bits " + uc::hex(info.carry_bits) + ", expected " +
             uc::hex(entry.carry_bits));
    if (!(info.ptr == entry.ptr))
      report("hit " + where + " gives icache pointer " + std::to_string(info.ptr.set) + "/" +
             std::to_string(info.ptr.way));
    for (unsigned line = 0; line < std::min(info.lines, 3u); ++line) {
      if (info.way[line] >= kWays) report("hit " + where + " names way " + std::to_string(info.way[line]));
      for (unsigned other = 0; other < line; ++other)
        if (info.way[line] == info.way[other]) report("hit " + where + " repeats a way");
    }
    return true;
  }

  void set_lookups(const Key& key0, bool two, const Key& key1) {
    Bits keys(2 * kKeyBits);
    put_key(keys, 0, key0);
    put_key(keys, 1, two ? key1 : key0);
    to_port(top_->lookup_key_i, keys);
    top_->lookup_valid_i = two ? 3 : 1;
    top_->lookup_carry_i = key0.carry;
    top_->lookup_taken_i = key0.taken;
    top_->eval();
    Bits infos = from_port(top_->lookup_info_o, 2 * kHitBits);
    for (unsigned slot = 0; slot < 2; ++slot) {
      last_hit_[slot] = (top_->lookup_hit_o >> slot) & 1;
      last_info_[slot] = get_hit(infos, slot);
    }
    stats.lookups += two ? 2 : 1;
  }

  void probe(const Probe& item) {
    set_lookups(item.key0, item.two, item.key1);
    Expect expect0 = open_when_disabled(model_.lookup(item.key0));
    bool hit0 = last_hit_[0];
    check_lookup(0, item.key0, expect0, last_info_[0], hit0, "probe");
    if (item.expect0 == Tri::kYes && !hit0) report("probe expected a hit on " + item.key0.str());
    if (item.expect0 == Tri::kNo && hit0) report("probe expected a miss on " + item.key0.str());
    if (item.expect0 != Tri::kMaybe && expect0.hit != Tri::kMaybe && expect0.hit != item.expect0)
      report("model and test disagree on " + item.key0.str());
    if (uoc_en) model_.lookup_result(item.key0, hit0);
    if (!item.two || !hit0) return;
    Key key1 = item.key1;
    key1.carry = !item.key0.taken && last_info_[0].carry_out;
    Expect expect1 = open_when_disabled(model_.lookup(key1));
    bool hit1 = last_hit_[1];
    check_lookup(1, key1, expect1, last_info_[1], hit1, "probe");
    if (item.expect1 == Tri::kYes && !hit1) report("probe expected a hit on block 1 " + key1.str());
    if (item.expect1 == Tri::kNo && hit1) report("probe expected a miss on block 1 " + key1.str());
    if (uoc_en) model_.lookup_result(key1, hit1);
  }

  // With UOC_EN clear the unit may report every lookup as a miss, and the
  // entries stay valid behind it
  Expect open_when_disabled(Expect expect) const {
    if (!uoc_en && expect.hit == Tri::kYes) expect.hit = Tri::kMaybe;
    return expect;
  }

  // U1: look up the presented blocks, choose their paths, send them
  void u1() {
    Block b0 = pending_[0];
    bool two = pending_.size() > 1;
    Block b1 = two ? pending_[1] : Block{};
    Key key0 = b0.key();
    set_lookups(key0, two, b1.key());
    bool eligible0 = uoc_en && !b0.legacy_only && b0.fault == 0;

    Expect expect0 = open_when_disabled(model_.lookup(key0));
    bool hit0 = check_lookup(0, key0, expect0, last_info_[0], last_hit_[0], "U1");
    if (uoc_en) model_.lookup_result(key0, last_hit_[0]);
    if (hit0) ++stats.hits;

    bool uoc0;
    switch (b0.route) {
      case Block::kLegacy: uoc0 = false; break;
      case Block::kUoc:
        uoc0 = hit0 && eligible0;
        if (!uoc0) report("block expected to hit was not served: " + key0.str());
        break;
      default:
        uoc0 = eligible0 && hit0 && (stream_mode_ || !b0.sequential);
        break;
    }

    bool send1 = false, uoc1 = false;
    Key key1 = b1.key();
    HitInfo info1;
    if (two && uoc0 && settings.u1_percent > 0) {
      key1.carry = !b0.taken && expect0.entry->carry_out;
      Expect expect1 = model_.lookup(key1);
      bool hit1 = check_lookup(1, key1, expect1, last_info_[1], last_hit_[1], "U1");
      model_.lookup_result(key1, last_hit_[1]);
      if (hit1) ++stats.hits;
      bool eligible1 = uoc_en && !b1.legacy_only && b1.fault == 0;
      if (b1.route == Block::kLegacy) {
        send1 = true;
      } else if (b1.route == Block::kUoc) {
        if (hit1 && eligible1) {
          send1 = uoc1 = true;
        } else if (key1.carry == b1.carry) {
          report("block 1 expected to hit was not served: " + key1.str());
        }
      } else {
        send1 = true;
        uoc1 = hit1 && eligible1;
      }
      // The legacy path takes the block with the carry it really has
      if (send1 && !uoc1 && key1.carry != b1.carry) send1 = false;
      if (uoc1) {
        b1.carry = key1.carry;
        info1 = last_info_[1];
      }
    }

    // Send
    Bits reads(2 * kReadBits);
    unsigned read_valid = 0;
    unsigned read_slot = 0;
    Bits legacy(2 * kFetchBits);
    unsigned legacy_valid = 0;

    auto send = [&](Block block, bool uoc, const HitInfo& info, const Expect* expect) {
      Flight flight;
      flight.block = block;
      flight.seq = next_seq_;
      next_seq_ = (next_seq_ + 1) % uc::kSeqModulo;
      flight.uoc = uoc;
      if (uoc) {
        put_read(reads, read_slot, flight.seq, model_.set_of(block.window), info, block.end);
        read_valid |= 1u << read_slot;
        ++read_slot;
        flight.expect = expect->entry->uops;
        for (Uop& uop : flight.expect) {
          uop.seq = flight.seq;
          uop.path = 1;
        }
        flight.lines = expect->entry->lines;
        stats.lines_sent += flight.lines;
        if (expect->prefix) ++stats.prefix_hits;
        ++stats.reads;
        model_.read_sent(flight.seq, expect->entry->key, expect->entry_lines);
        model_.uoc_block(flight.seq);
        stream_mode_ = true;
        last_uoc_carry_ = expect->entry->carry_out;
        last_uoc_ptr_ = expect->entry->ptr;
        last_uoc_bits_ = expect->entry->carry_bits;
      } else {
        flight.after_uoc = block.sequential && prev_block_ && prev_block_->uoc;
        flight.uoc_carry = flight.after_uoc && last_uoc_carry_;
        flight.uoc_carry_bits = flight.uoc_carry ? last_uoc_bits_ : 0;
        if (flight.uoc_carry) flight.uoc_carry_ptr = last_uoc_ptr_;
        put_fetch(legacy, 0, flight);
        legacy_valid = 1;
        unsigned delay = settings.window_delay_min +
                         pick(settings.window_delay_max - settings.window_delay_min + 1);
        if (chance(settings.miss_percent)) delay += 10 + pick(30);
        flight.window_due = cycle_ + delay;
        uc::LegacyBlock report_block;
        report_block.seq = flight.seq;
        report_block.key = block.key();
        report_block.taken = block.taken;
        report_block.legacy_only = block.legacy_only || block.bkpt_mask != 0;
        report_block.after_uoc = flight.after_uoc;
        report_block.carry_ptr_valid = flight.uoc_carry;
        report_block.carry_ptr = flight.uoc_carry_ptr;
        report_block.fault = block.fault;
        std::vector<Uop> uops = code_.uops(block, 0, 0, 0);
        report_block.ends_inside = block.taken && !uops.empty() && uops.back().exc == uc::kExcPartial;
        model_.legacy(report_block);
        ++stats.legacy;
        if (block.route == Block::kAuto || block.route == Block::kLegacy) stream_mode_ = false;
      }
      prev_block_ = flight;
      flights_.push_back(flight);
    };

    send(b0, uoc0, last_info_[0], &expect0);
    pending_.pop_front();
    if (send1) {
      Expect expect1 = model_.lookup(key1);
      if (uoc1 && !expect1.entry) {
        // The entry appeared only in this cycle; take the block next cycle
      } else {
        send(b1, uoc1, info1, &expect1);
        pending_.pop_front();
        if (uoc0 && uoc1) ++stats.two_block_reads;
      }
    }

    top_->read_valid_i = read_valid;
    to_port(top_->read_i, reads);
    if (trace_)
      for (size_t i = flights_.size() - (read_valid == 3 || (read_valid && legacy_valid) ? 2 : 1); i < flights_.size(); ++i)
        trace(std::string(flights_[i].uoc ? "read " : "legacy ") + std::to_string(flights_[i].seq) + " " +
              flights_[i].block.key().str() + (flights_[i].uoc ? " lines " + std::to_string(flights_[i].expect.size()) + " uops" : ""));
    top_->legacy_valid_i = legacy_valid;
    to_port(top_->legacy_i, legacy);
  }

  // The handoff fields are fixed when U1 sends the block
  void put_fetch_fields(Writer& w, const Flight& flight) {
    const Block& block = flight.block;
    w.put(6, flight.seq);
    w.put(34, block.window);
    w.put(39, block.window);
    w.put(4, block.start);
    w.put(4, block.end);
    w.put(1, block.taken);
    w.put(1, block.sequential);
    w.put(17, block.bkpt_mask);
    w.put(2, block.fault);
    w.put(1, block.legacy_only || block.bkpt_mask != 0);
    w.put(16, block.asid);
    w.put(1, block.xlate);
    w.put(1, 0);  // pair_next, read only by the instruction cache
    w.put(1, flight.after_uoc);
    w.put(1, flight.uoc_carry);
    w.put(16, flight.uoc_carry_bits);
    w.put(8, flight.uoc_carry_ptr.set);
    w.put(2, flight.uoc_carry_ptr.way);
  }

  void put_fetch(Bits& bits, unsigned slot, const Flight& flight) {
    Writer w(bits, (slot + 1) * kFetchBits);
    put_fetch_fields(w, flight);
  }

  // STAGE P
  // Stage P takes a legacy block in the cycle after its window and reports
  // the carry-in it found. Its first micro-op reaches the unit four cycles
  // later at the earliest, after X, D1, D2 and the queue.
  void take_at_p() {
    for (Flight& flight : flights_) {
      if (flight.uoc || flight.taken_sent) continue;
      if (!flight.window_sent || flight.window_cycle + 1 > cycle_) return;
      flight.taken_sent = true;
      flight.taken_cycle = cycle_;
      top_->taken_valid_i = 1;
      top_->taken_seq_i = flight.seq;
      top_->taken_carry_i = flight.block.carry;
      trace("stage P takes " + std::to_string(flight.seq) + (flight.block.carry ? " with carry-in" : ""));
      return;
    }
  }

  // WINDOW REPORT
  void send_window() {
    for (Flight& flight : flights_) {
      if (flight.uoc || flight.window_sent) continue;
      if (flight.window_due > cycle_) return;
      const Block& block = flight.block;
      Pointer ptr = code_.ic_ptr(block.window);
      bool prev_valid = block.sequential && (block.window & 1) == 0;
      Pointer prev = code_.ic_ptr((block.window - 1) & kWindowMask);
      unsigned v = version(ptr, cycle_);
      unsigned pv = version(flight.uoc_carry ? flight.uoc_carry_ptr : prev, cycle_);
      if (flight.after_uoc) {
        // The cache names the line of the last window it sent, which is not
        // the line of the cached block in front
        prev_valid = last_window_valid_ && last_window_line_ != (block.window >> 1);
        prev = prev_valid ? last_window_ptr_ : Pointer{};
      }
      last_window_valid_ = block.fault == 0;
      last_window_line_ = block.window >> 1;
      last_window_ptr_ = ptr;
      flight.uops = code_.uops(block, v, pv, flight.seq);
      flight.window_sent = true;
      flight.window_cycle = cycle_;

      Bits bits(kWindowBits);
      Writer w(bits, kWindowBits);
      put_fetch_fields(w, flight);
      std::array<uint16_t, 16> data{};
      for (unsigned i = 0; i < 16; ++i) data[i] = code_.halfword(block.window, i, v);
      for (int i = 15; i >= 0; --i) w.put(16, data[i]);
      w.put(2, block.fault);
      w.put(8, ptr.set);
      w.put(2, ptr.way);
      w.put(1, prev_valid);
      w.put(8, prev_valid ? prev.set : 0);
      w.put(2, prev_valid ? prev.way : 0);
      top_->window_valid_i = 1;
      to_port(top_->window_i, bits);
      trace("window " + std::to_string(flight.seq) + " ptr " + std::to_string(ptr.set) + "/" +
            std::to_string(ptr.way) + (prev_valid ? " prev " + std::to_string(prev.set) + "/" + std::to_string(prev.way) : "") +
            " " + std::to_string(flight.uops.size()) + " uops");

      uc::WindowReport report_window;
      report_window.seq = flight.seq;
      report_window.ptr = ptr;
      report_window.prev_valid = prev_valid;
      report_window.prev = prev;
      report_window.halfword15 = data[15];
      model_.window(report_window);
      return;
    }
  }

  // DECODER
  // Emits a group only when the oldest unwritten block is legacy, so that
  // the queue's write order holds. A candidate block starts only when the
  // build buffer state is settled.
  void decode() {
    if (flights_.empty() || flights_.front().uoc) return;
    unsigned width = pick(4) == 0 ? 1 + pick(kDecodeWidth) : kDecodeWidth;
    Bits uops(kDecodeWidth * kUopBits);
    unsigned count = 0, dones = 0;
    unsigned done_seq[2] = {0, 0};
    bool candidate_done = false;
    size_t index = 0;
    while (index < flights_.size() && dones < 2) {
      Flight& flight = flights_[index];
      if (flight.uoc || !flight.window_sent || flight.window_cycle + 3 > cycle_) break;
      if (!flight.taken_sent || flight.taken_cycle + 4 > cycle_) break;
      if (index > 0 && !settings.group_two_blocks) break;
      bool starts = flight.emitted == 0;
      bool candidate = model_.is_candidate(flight.seq);
      if (starts && candidate && (candidate_done || !model_.capture_settled())) break;
      if (starts && !flight.uops.empty() && count >= width) break;
      while (flight.emitted < flight.uops.size() && count < width && decoder_budget_ != 0) {
        Uop uop = flight.uops[flight.emitted++];
        put_uop(uops, count++, uop);
        model_.build_uop(uop);
        if (decoder_budget_ > 0) --decoder_budget_;
      }
      if (flight.emitted < flight.uops.size()) break;
      done_seq[dones++] = flight.seq;
      model_.build_done(flight.seq);
      candidate_done = candidate_done || candidate;
      ++index;
    }
    if (count == 0 && dones == 0) return;
    top_->build_valid_i = (1u << count) - 1;
    to_port(top_->build_uop_i, uops);
    top_->build_done_valid_i = (1u << dones) - 1;
    top_->build_done_seq_i = done_seq[0] | (done_seq[1] << 6);
    trace("decode " + std::to_string(count) + " uops of seq " + std::to_string(flights_.front().seq) +
          ", done " + (dones ? std::to_string(done_seq[0]) : "-") + (dones > 1 ? "," + std::to_string(done_seq[1]) : ""));
    for (unsigned i = 0; i < dones; ++i) flights_.pop_front();
  }

  // PACKER CHECK
  void check_pack() {
    bool valid = top_->pack_valid_o;
    unsigned uop_valid = top_->pack_uop_valid_o;
    unsigned done = top_->pack_done_o;
    Bits bits = from_port(top_->pack_uop_o, kDeliverWidth * kUopBits);
    bool flush = top_->flush_i;

    // A held group must not change
    if (held_valid_ && !flush) {
      if (!valid) report("pack_valid_o dropped before pack_ready_i");
      else if (uop_valid != held_uop_valid_ || done != held_done_) report("held group changed");
      else
        for (unsigned i = 0; i < kDeliverWidth; ++i)
          if (((uop_valid >> i) & 1) && get_uop(bits, i) != held_uops_[i])
            report("held group changed in slot " + std::to_string(i));
    }
    held_valid_ = valid && !top_->pack_ready_i && !flush;
    if (held_valid_) {
      held_uop_valid_ = uop_valid;
      held_done_ = done;
      for (unsigned i = 0; i < kDeliverWidth; ++i) held_uops_[i] = get_uop(bits, i);
    }
    if (!valid || !top_->pack_ready_i) return;

    unsigned count = 0;
    while (count < kDeliverWidth && ((uop_valid >> count) & 1)) ++count;
    if (uop_valid >> count) report("pack_uop_valid_o is not contiguous: " + uc::hex(uop_valid));

    ++stats.groups;
    trace("pack " + std::to_string(count) + " uops, done " + std::to_string(done) +
          (flights_.empty() ? "" : ", front seq " + std::to_string(flights_.front().seq)));
    if (stats.first_transfer == 0) stats.first_transfer = cycle_;
    stats.last_transfer = cycle_;
    stats.uops += count;

    if (count == 0) {
      ++stats.empty_groups;
      Flight& front = flights_.front();
      if (!front.expect.empty() || front.delivered != 0) {
        report("group with no micro-op while block seq " + std::to_string(front.seq) +
               " still has micro-ops to deliver");
      } else if (done != 1) {
        report("empty block's group reports " + std::to_string(done) + " blocks done");
      }
      stats.lines_done += front.lines;
      model_.read_done(front.seq);
      flights_.pop_front();
      return;
    }

    size_t index = 0;
    unsigned ended = 0;
    for (unsigned slot = 0; slot < count; ++slot) {
      if (index >= flights_.size() || !flights_[index].uoc) {
        report("group runs past the blocks sent to the micro-op cache (slot " +
               std::to_string(slot) + ")");
        return;
      }
      Flight& flight = flights_[index];
      if (flight.expect.empty()) {
        report("group merges the empty block seq " + std::to_string(flight.seq) +
               " with micro-ops of other blocks");
        return;
      }
      Uop seen = get_uop(bits, slot);
      const Uop& want = flight.expect[flight.delivered];
      if (seen != want) {
        report("packer slot " + std::to_string(slot) + " block seq " + std::to_string(flight.seq) +
               " micro-op " + std::to_string(flight.delivered) + ":\n    seen     " + seen.str() +
               "\n    expected " + want.str());
        return;
      }
      if (++flight.delivered == flight.expect.size()) {
        ++ended;
        ++index;
      }
    }
    if (done != ended)
      report("group reports " + std::to_string(done) + " blocks done, " + std::to_string(ended) +
             " ended in it");
    if (ended > 1 || (ended == 1 && index < flights_.size() && flights_[index].delivered)) ++stats.multi_block_groups;
    for (unsigned i = 0; i < ended; ++i) {
      stats.lines_done += flights_.front().lines;
      model_.read_done(flights_.front().seq);
      flights_.pop_front();
    }
  }

  std::string name_;
  std::mt19937_64 random_;
  Code& code_;
  uc::Model model_;
  VerilatedContext context_;
  std::unique_ptr<Vtb_uop_cache> top_;

  Item item_;
  Events events_;
  std::deque<Block> pending_;
  std::deque<Flight> flights_;
  std::optional<Flight> prev_block_;
  unsigned next_seq_ = 0;
  bool stream_mode_ = true;
  bool last_uoc_carry_ = false;
  Pointer last_uoc_ptr_;
  unsigned last_uoc_bits_ = 0;
  uint64_t cycle_ = 0;
  uint64_t idle_until_ = 0;
  uint64_t drain_since_ = 0;
  unsigned drain_wait_ = 0;
  uint64_t quiet_until_ = 0;
  bool hold_decoder_ = false, hold_windows_ = false, hold_grant_ = false, hold_packer_ = false;
  bool grant_request_ = false;
  int decoder_budget_ = -1;
  bool grant_armed_ = true;
  unsigned grant_wait_ = 0, grant_delay_ = 0;
  bool slot_req_now_ = false;
  bool first_after_reset_ = false;
  bool held_valid_ = false;
  unsigned held_uop_valid_ = 0, held_done_ = 0;
  std::array<Uop, kDeliverWidth> held_uops_{};
  std::array<bool, 2> last_hit_{};
  std::array<HitInfo, 2> last_info_{};
  std::map<std::pair<unsigned, unsigned>, std::vector<uint64_t>> notice_cycles_;
  std::vector<uint64_t> fencei_cycles_;
  bool trace_ = false;
  int seen_errors_ = 0;
  bool last_window_valid_ = false;
  uint64_t last_window_line_ = 0;
  Pointer last_window_ptr_;

 public:
  void trace(const std::string& text) {
    if (trace_) std::printf("  %6llu %s\n", (unsigned long long)cycle_, text.c_str());
  }
};

// HELPERS FOR DIRECTED LISTS
Item block_item(const Block& block) {
  Item item;
  item.kind = Item::kBlock;
  item.block = block;
  return item;
}
Item routed(Block block, Block::Route route) {
  block.route = route;
  return block_item(block);
}
Item marker(Item::Kind kind, unsigned cycles = 0) {
  Item item;
  item.kind = kind;
  item.cycles = cycles;
  return item;
}
Item flag_item(Item::Kind kind, bool flag) {
  Item item;
  item.kind = kind;
  item.flag = flag;
  return item;
}
Item flush_item(bool redirect) {
  Item item;
  item.kind = Item::kFlush;
  item.redirect = redirect;
  return item;
}
Item evict_item(const Pointer& ptr, unsigned extra_ways = 0) {
  Item item;
  item.kind = Item::kEvict;
  item.set = ptr.set;
  item.ways = (1u << ptr.way) | extra_ways;
  return item;
}
Item sfence_item(bool all, unsigned asid) {
  Item item;
  item.kind = Item::kSfence;
  item.all = all;
  item.asid = asid;
  return item;
}
Item budget_item(int budget) {
  Item item;
  item.kind = Item::kDecoderBudget;
  item.budget = budget;
  return item;
}
Item probe_item(const Key& key, Tri expect) {
  Item item;
  item.kind = Item::kProbe;
  item.probe.key0 = key;
  item.probe.expect0 = expect;
  return item;
}
Item probe_two(const Key& key0, const Key& key1, Tri expect0, Tri expect1) {
  Item item;
  item.kind = Item::kProbe;
  item.probe.key0 = key0;
  item.probe.two = true;
  item.probe.key1 = key1;
  item.probe.expect0 = expect0;
  item.probe.expect1 = expect1;
  return item;
}
Item call_item(std::function<bool(Bench&)> call) {
  Item item;
  item.kind = Item::kCall;
  item.call = std::move(call);
  return item;
}
Item wait_slot_req() {
  auto waited = std::make_shared<unsigned>(0);
  return call_item([waited](Bench& bench) {
    if (bench.slot_req()) return true;
    if (++*waited < 200) return false;
    bench.report("slot_req_o did not rise within 200 cycles");
    return true;
  });
}
Item grant_item() {
  return call_item([](Bench& bench) {
    bench.grant_now();
    return true;
  });
}

// Build and abort counts between two points of a list
struct Counts {
  unsigned built = 0, aborted = 0;
};
Item snapshot(std::shared_ptr<Counts> counts) {
  return call_item([counts](Bench& bench) {
    counts->built = bench.built_count();
    counts->aborted = bench.aborted_count();
    return true;
  });
}
Item expect_counts(std::shared_ptr<Counts> counts, unsigned built, unsigned aborted_min,
                   unsigned aborted_max, const std::string& what) {
  return call_item([=](Bench& bench) {
    unsigned b = bench.built_count() - counts->built;
    unsigned a = bench.aborted_count() - counts->aborted;
    if (b != built || a < aborted_min || a > aborted_max)
      bench.report(what + ": built_o " + std::to_string(b) + " (expected " + std::to_string(built) +
                   "), aborted_o " + std::to_string(a) + " (expected " + std::to_string(aborted_min) +
                   (aborted_max != aborted_min ? " to " + std::to_string(aborted_max) : "") + ")");
    return true;
  });
}
Item expect_bank(unsigned slot, unsigned bank, const std::string& what) {
  return call_item([=](Bench& bench) {
    if (!bench.last_hit(slot)) {
      bench.report(what + ": no hit to read the bank from");
    } else if ((bench.last_info(slot).way[0] & 1) != bank) {
      bench.report(what + ": first line in way " + std::to_string(bench.last_info(slot).way[0]) +
                   ", so bank " + std::to_string(bench.last_info(slot).way[0] & 1) +
                   ", the set's parity gives bank " + std::to_string(bank));
    }
    return true;
  });
}

Block make_block(uint64_t window, unsigned start, unsigned end, bool taken, bool carry = false,
                 bool sequential = false, unsigned asid = 1, bool xlate = true) {
  Block block;
  block.window = window & kWindowMask;
  block.start = start;
  block.end = end;
  block.taken = taken;
  block.carry = carry;
  block.sequential = sequential || carry;
  block.asid = asid;
  block.xlate = xlate;
  return block;
}

// Builds a block on the legacy path and waits until the unit is idle
void build(std::vector<Item>& items, const Block& block) {
  items.push_back(routed(block, Block::kLegacy));
  items.push_back(marker(Item::kDrain));
}
void deliver(std::vector<Item>& items, const Block& block) {
  items.push_back(routed(block, Block::kUoc));
  items.push_back(marker(Item::kDrain));
}

struct Context {
  Result& result;
  uint64_t seed;
  std::string only;
};

using Setup = std::function<void(Bench&)>;
using After = std::function<std::string(Bench&)>;

void run_list(Context& context, const std::string& name, Code& code, std::vector<Item> items,
              Setup setup = nullptr, After after = nullptr) {
  if (!context.only.empty() && name.find(context.only) == std::string::npos) return;
  uint64_t seed = context.seed * 1000003 + std::hash<std::string>{}(name) % 1000;
  Bench bench(name, seed, code);
  if (setup) setup(bench);
  bool good = bench.run(list_source(std::move(items)));
  std::string extra;
  if (after) extra = after(bench);
  good = good && bench.errors == 0;
  const Stats& s = bench.stats;
  std::printf("%-34s %s (seed %llu, %llu built, %llu aborted, %llu groups, %llu micro-ops%s%s)\n",
              name.c_str(), good ? "pass" : "FAIL", (unsigned long long)seed,
              (unsigned long long)s.built, (unsigned long long)s.aborted,
              (unsigned long long)s.groups, (unsigned long long)s.uops, extra.empty() ? "" : ", ",
              extra.c_str());
  context.result.add(name, good);
}

constexpr uint64_t kBase = 0x40000;  // window number, set 0 at every size
const unsigned kLimit = kWays < uc::kMaxLines ? kWays : uc::kMaxLines;

Key with(Key key, std::function<void(Key&)> change) {
  change(key);
  return key;
}

// LOOKUP
void test_lookup_key_fields(Context& context) {
  Code code(context.seed);
  uint64_t w = kBase;
  code.force_uniform(w, 1);
  code.force_uniform(w + kSets, 1);
  Block a = make_block(w, 2, 7, true);  // one line each, so both fit a 2-way set
  Block other = make_block(w + kSets, 2, 7, true);
  Key key = a.key();
  std::vector<Item> items;
  build(items, a);
  items.push_back(probe_item(key, Tri::kYes));
  items.push_back(probe_item(with(key, [](Key& k) { k.window += kSets; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.window += 1; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.asid += 1; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.asid ^= 0x8000; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.xlate = false; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.start = 3; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.start = 1; }), Tri::kNo));
  // The end is no part of the key: an earlier cut is a prefix, a later end misses
  items.push_back(probe_item(with(key, [](Key& k) { k.end = 6; }), Tri::kYes));
  items.push_back(probe_item(with(key, [](Key& k) { k.end = 2; }), Tri::kYes));
  items.push_back(probe_item(with(key, [](Key& k) { k.end = 8; }), Tri::kNo));
  items.push_back(probe_item(with(key, [](Key& k) { k.carry = true; }), Tri::kNo));
  // An entry with no dangling halfword serves the block taken or not
  items.push_back(probe_item(with(key, [](Key& k) { k.taken = false; }), Tri::kYes));
  items.push_back(probe_item(with(key, [](Key& k) { k.window ^= uint64_t(1) << 33; }), Tri::kNo));
  build(items, other);
  items.push_back(probe_item(key, Tri::kYes));
  items.push_back(probe_item(other.key(), Tri::kYes));
  // Block 1 after a taken block 0 is matched with carry-in clear
  items.push_back(probe_two(key, other.key(), Tri::kYes, Tri::kYes));
  items.push_back(probe_two(key, with(other.key(), [](Key& k) { k.asid = 9; }), Tri::kYes, Tri::kNo));
  items.push_back(probe_two(key, with(other.key(), [](Key& k) { k.xlate = false; }), Tri::kYes, Tri::kNo));
  items.push_back(probe_two(key, with(other.key(), [](Key& k) { k.start = 0; }), Tri::kYes, Tri::kNo));
  items.push_back(probe_two(key, with(other.key(), [](Key& k) { k.end = 9; }), Tri::kYes, Tri::kNo));
  deliver(items, a);
  deliver(items, other);
  run_list(context, "lookup_key_fields", code, items);
}

void test_two_block_carry(Context& context) {
  Code code(context.seed + 1);
  uint64_t w0 = kBase + 17, w1 = w0 + 1;  // w1 starts a new icache line
  code.force(w0, 0, {4, 4, 4, 2, 1, 2});
  code.force_uniform(w1, 1);
  Block x = make_block(w0, 0, 15, false);        // ends on a dangling halfword
  Block x_taken = make_block(w0, 0, 14, true);   // same window, taken before it
  Block y_carry = make_block(w1, 0, 5, true, true, true);
  Block y_clear = make_block(w1, 0, 5, true);
  std::vector<Item> items;
  build(items, x);
  build(items, y_carry);
  build(items, y_clear);
  build(items, x_taken);
  Key block1 = y_clear.key();
  items.push_back(probe_two(x.key(), block1, Tri::kYes, Tri::kYes));
  items.push_back(probe_item(with(x.key(), [](Key& k) { k.taken = true; }), Tri::kNo));
  items.push_back(probe_two(x_taken.key(), block1, Tri::kYes, Tri::kYes));
  // Each pair is taken by U1 in one cycle; the packer shows which entry block 1 hit
  for (int round = 0; round < 4; ++round) {
    items.push_back(routed(x, Block::kUoc));
    items.push_back(routed(y_carry, Block::kUoc));
    items.push_back(marker(Item::kDrain));
    items.push_back(routed(x_taken, Block::kUoc));
    items.push_back(routed(y_clear, Block::kUoc));
    items.push_back(marker(Item::kDrain));
  }
  run_list(context, "two_block_carry", code, items, nullptr, [](Bench& bench) {
    if (bench.stats.two_block_reads < 8) bench.report("U1 took fewer than 8 pairs in one cycle");
    return std::to_string(bench.stats.two_block_reads) + " pairs";
  });
}

// BANKS AND PACKER RATE
void stream_loop(std::vector<Item>& items, const Block& first, const Block& second,
                 unsigned iterations) {
  for (unsigned i = 0; i < iterations; ++i) {
    items.push_back(routed(first, Block::kUoc));
    items.push_back(routed(second, Block::kUoc));
  }
  items.push_back(marker(Item::kDrain));
}

double rate(const Stats& stats, double work) {
  double span = double(stats.last_transfer - stats.first_transfer + 1);
  return work / span;
}

void test_bank_opposite(Context& context) {
  Code code(context.seed + 2);
  uint64_t wa = kBase + 32, wb = wa + 1;
  code.force(wa, 4, {4, 4, 4});
  code.force(wb, 0, {4, 4, 4});
  Block a = make_block(wa, 4, 15, false);
  Block b = make_block(wb, 0, 11, true, false, true);
  const unsigned kIterations = 200;
  std::vector<Item> items;
  build(items, a);
  build(items, b);
  items.push_back(probe_item(a.key(), Tri::kYes));
  items.push_back(expect_bank(0, unsigned(wa & 1), "entry of the even set"));
  items.push_back(probe_item(b.key(), Tri::kYes));
  items.push_back(expect_bank(0, unsigned(wb & 1), "entry of the odd set"));
  stream_loop(items, a, b, kIterations);
  run_list(context, "bank_opposite_stream", code, items, nullptr, [=](Bench& bench) {
    double iterations = rate(bench.stats, kIterations);
    char text[96];
    std::snprintf(text, sizeof text, "%.3f iterations per cycle, target 0.90", iterations);
    if (iterations < 0.90) bench.report(std::string("two one-line entries in opposite banks: ") + text);
    return std::string(text);
  });
}

void test_bank_same(Context& context) {
  Code code(context.seed + 3);
  uint64_t wa = kBase + 64, wc = wa + 2;
  code.force(wa, 4, {4, 4, 4});
  code.force(wc, 0, {4, 4, 4});
  Block a = make_block(wa, 4, 15, true);
  Block c = make_block(wc, 0, 11, true);
  const unsigned kIterations = 200;
  std::vector<Item> items;
  build(items, a);
  build(items, c);
  items.push_back(probe_item(a.key(), Tri::kYes));
  items.push_back(expect_bank(0, unsigned(wa & 1), "first entry"));
  items.push_back(probe_item(c.key(), Tri::kYes));
  items.push_back(expect_bank(0, unsigned(wc & 1), "second entry"));
  stream_loop(items, a, c, kIterations);
  // Both lines stay in the line buffer, so the two reads of a cycle meet no bank
  run_list(context, "bank_same_buffered", code, items, nullptr, [=](Bench& bench) {
    double iterations = rate(bench.stats, kIterations);
    char text[96];
    std::snprintf(text, sizeof text, "%.3f iterations per cycle, target 0.90", iterations);
    if (iterations < 0.90) bench.report(std::string("two buffered one-line entries in one bank: ") + text);
    return std::string(text);
  });
}

void test_packer_rate(Context& context) {
  Code code(context.seed + 4);
  uint64_t w = kBase + 96;
  code.force(w, 0, {2, 2, 2, 2, 2, 1, 1, 1, 1, 2});
  Block p = make_block(w, 0, 15, true);
  const unsigned kIterations = 300;
  std::vector<Item> items;
  build(items, p);
  items.push_back(probe_item(p.key(), Tri::kYes));
  stream_loop(items, p, p, kIterations / 2);
  run_list(context, "packer_rate_6_4", code, items, nullptr, [=](Bench& bench) {
    double uops = rate(bench.stats, double(bench.stats.uops));
    char text[96];
    std::snprintf(text, sizeof text, "%.3f micro-ops per cycle, target 5.50", uops);
    if (uops < 5.5) bench.report(std::string("entries of lines 6 and 4: ") + text);
    return std::string(text);
  });
}

void test_empty_entry(Context& context) {
  Code code(context.seed + 5);
  uint64_t w = kBase + 128;
  code.force(w, 15, {2});
  code.force_uniform(w + 1, 1);
  Block e = make_block(w, 15, 15, false);
  Block f = make_block(w + 1, 0, 3, true, true, true);
  const unsigned kIterations = 30;
  std::vector<Item> items;
  build(items, e);
  items.push_back(probe_item(e.key(), Tri::kYes));
  build(items, f);
  items.push_back(probe_two(e.key(), f.key(), Tri::kYes, Tri::kYes));
  stream_loop(items, e, f, kIterations);
  // Alone, and behind a block whose micro-ops end in the same cycle
  for (unsigned i = 0; i < 4; ++i) deliver(items, e);
  run_list(context, "empty_entry", code, items, nullptr, [=](Bench& bench) {
    if (bench.stats.empty_groups != kIterations + 4)
      bench.report("saw " + std::to_string(bench.stats.empty_groups) + " empty groups, expected " +
                   std::to_string(kIterations + 4));
    return std::to_string(bench.stats.empty_groups) + " empty groups";
  });
}

// BUILD
void test_build_then_hit(Context& context) {
  Code code(context.seed + 6);
  std::mt19937_64 random(context.seed + 6);
  std::vector<Item> items;
  unsigned expected = 0;
  const std::vector<std::vector<unsigned>> shapes = {
      {}, {2, 2, 2, 2, 2, 2}, {1, 2, 2, 2, 2, 2, 2, 2}, {1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1},
      {4, 4, 4, 4}, {3, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}, {}, {}};
  for (unsigned i = 0; i < 24; ++i) {
    uint64_t w = kBase + 256 + 2 * i;
    const auto& shape = shapes[i % shapes.size()];
    if (i % 5 == 3) {
      code.force_uniform(w, 1);
    } else if (!shape.empty()) {
      code.force(w, 0, shape);
    }
    bool carry = i % 4 == 1;
    unsigned start = carry ? 0 : (i % 3 == 2 ? unsigned(random() % 6) : 0);
    std::vector<unsigned> ends = code.ends(w, start, carry);
    if (!carry && ends.empty()) start = 0, ends = code.ends(w, 0, false);
    bool taken = i % 2 == 0 && !ends.empty();
    unsigned end = taken ? ends[random() % ends.size()] : 15;
    Block block = make_block(w, start, end, taken, carry, carry, 1 + i % 3, i % 7 != 6);
    std::vector<Uop> uops = code.uops(block, 0, 0, 0);
    if (uc::Model::lines_for(uops.size()) <= kLimit) ++expected;
    if (carry) {
      // The halfword comes from a block that ends on it, fetched just before
      code.force(w - 1, 15, {2});
      Block lead = make_block(w - 1, 15, 15, false, false, false, block.asid, block.xlate);
      build(items, lead);
      Block only = lead;
      only.legacy_only = true;
      items.push_back(routed(only, Block::kLegacy));
      build(items, block);
      items.push_back(probe_item(block.key(), Tri::kMaybe));
      items.push_back(block_item(lead));
      items.push_back(block_item(block));
      items.push_back(marker(Item::kDrain));
      ++expected;
      continue;
    }
    build(items, block);
    items.push_back(probe_item(block.key(), Tri::kMaybe));
    items.push_back(block_item(block));
    items.push_back(marker(Item::kDrain));
  }
  run_list(context, "build_then_hit", code, items,
           [](Bench& bench) { bench.settings.grant_late_percent = 40; },
           [=](Bench& bench) {
             if (bench.stats.reads != expected)
               bench.report("served " + std::to_string(bench.stats.reads) + " blocks from the cache, expected " +
                            std::to_string(expected));
             return std::to_string(bench.stats.late_grants) + " late grants";
           });
}

void test_duplicate(Context& context) {
  Code code(context.seed + 7);
  uint64_t w = kBase + 160;
  Block t = make_block(w, 0, 15, false);
  Block h = make_block(w - 1, 0, 15, false);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, t);
  items.push_back(snapshot(counts));
  // The loop H, M, T: T follows a legacy block and is fetched again
  items.push_back(routed(h, Block::kLegacy));
  items.push_back(routed(t, Block::kLegacy));
  items.push_back(marker(Item::kDrain));
  // T is dropped at its slot, or never captured when it arrives behind H's waiting build
  items.push_back(expect_counts(counts, 1, 0, 1, "H built and T not built again"));
  items.push_back(probe_item(t.key(), Tri::kYes));
  items.push_back(snapshot(counts));
  build(items, t);
  items.push_back(expect_counts(counts, 0, 0, 0, "T fetched again alone, served at the aligner"));
  deliver(items, t);
  deliver(items, h);
  run_list(context, "duplicate_dropped", code, items);
}

// Builds the block under test with the given stimulus and expects no entry.
void abort_case(Context& context, const std::string& name, Code& code, const Block& block,
                std::vector<Item> middle, unsigned aborted_min, unsigned aborted_max,
                Setup setup = nullptr) {
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  items.push_back(snapshot(counts));
  for (Item& item : middle) items.push_back(item);
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 0, aborted_min, aborted_max, name));
  items.push_back(probe_item(block.key(), Tri::kNo));
  // The buffer must take the next build
  Block clean = block;
  clean.window += 4;
  clean.inject_at = -1;
  clean.legacy_only = false;
  clean.fault = 0;
  clean.bkpt_mask = 0;
  clean.carry = false;
  clean.sequential = false;
  items.push_back(call_item([](Bench& bench) {
    bench.uoc_en = true;
    return true;
  }));
  items.push_back(flush_item(true));
  items.push_back(snapshot(counts));
  // Random code could end the clean block in a partial marker, which aborts
  // the build, so its window must be forced to whole instructions
  std::vector<unsigned> ends = code.ends(clean.window, clean.start, false);
  if (std::find(ends.begin(), ends.end(), clean.end) == ends.end()) {
    items.push_back(call_item([name](Bench& bench) {
      bench.report("clean build after " + name + " does not end on an instruction");
      return true;
    }));
  }
  build(items, clean);
  items.push_back(expect_counts(counts, 1, 0, 0, "clean build after " + name));
  deliver(items, clean);
  run_list(context, name, code, items, setup);
}

void test_aborts(Context& context) {
  Code code(context.seed + 8);
  uint64_t w = kBase + 192;
  code.force_uniform(w, 2);
  code.force_uniform(w + 4, 2);
  Block g = make_block(w, 0, 15, false);  // eight micro-ops

  {
    Block bad = g;
    bad.inject_at = 3;
    bad.inject_exc = uc::kExcIllegal;
    abort_case(context, "abort_exception", code, bad, {routed(bad, Block::kLegacy)}, 1, 1);
  }
  {
    Block bad = g;
    bad.inject_at = 0;
    bad.inject_exc = uc::kExcBreakpoint;
    abort_case(context, "abort_breakpoint_micro_op", code, bad, {routed(bad, Block::kLegacy)}, 1, 1);
  }
  {
    Block only = g;
    only.legacy_only = true;
    abort_case(context, "not_built_legacy_only", code, only, {routed(only, Block::kLegacy)}, 0, 1);
  }
  {
    Block armed = g;
    armed.bkpt_mask = 1u << 5;
    abort_case(context, "not_built_breakpoint", code, armed, {routed(armed, Block::kLegacy)}, 0, 1);
  }
  {
    Block faulted = g;
    faulted.fault = uc::kExcPage;
    abort_case(context, "not_built_fault", code, faulted,
               {routed(faulted, Block::kLegacy), marker(Item::kIdle, 20), flush_item(true)}, 0, 1);
  }
  {
    Pointer ptr = code.ic_ptr(w);
    abort_case(context, "abort_notice_in_flight", code, g,
               {flag_item(Item::kHoldDecoder, true), routed(g, Block::kLegacy),
                marker(Item::kIdle, 10), evict_item(ptr), flag_item(Item::kHoldDecoder, false)},
               0, 1);
  }
  {
    Pointer ptr = code.ic_ptr(w);
    abort_case(context, "abort_notice_during_capture", code, g,
               {budget_item(3), routed(g, Block::kLegacy), marker(Item::kIdle, 12), evict_item(ptr),
                budget_item(-1)},
               0, 1);
  }
  {
    Pointer ptr = code.ic_ptr(w);
    abort_case(context, "abort_notice_cycle_before_window", code, g,
               {flag_item(Item::kHoldWindows, true), routed(g, Block::kLegacy),
                marker(Item::kIdle, 8), evict_item(ptr), flag_item(Item::kHoldWindows, false)},
               0, 1);
  }
  {
    // A notice two cycles before the window names the old line, so the block is built
    Pointer ptr = code.ic_ptr(w);
    auto counts = std::make_shared<Counts>();
    std::vector<Item> items = {snapshot(counts), flag_item(Item::kHoldWindows, true),
                               routed(g, Block::kLegacy), marker(Item::kIdle, 8), evict_item(ptr),
                               marker(Item::kIdle, 1), flag_item(Item::kHoldWindows, false),
                               marker(Item::kDrain), expect_counts(counts, 1, 0, 0, "notice two cycles early"),
                               probe_item(g.key(), Tri::kYes)};
    deliver(items, g);
    run_list(context, "notice_two_cycles_before_window", code, items);
  }
  {
    // Straddler whose first halfword lies in the line before
    uint64_t wp = kBase + 224;  // even, so its previous window is another line
    Code local(context.seed + 9);
    local.force(wp - 1, 15, {2});
    local.force_uniform(wp, 1);
    local.force_uniform(wp + 4, 1);
    Block a = make_block(wp - 1, 15, 15, false);
    a.legacy_only = true;
    Block b = make_block(wp, 0, 3, true, true, true);
    abort_case(context, "abort_previous_line_notice", local, b,
               {flag_item(Item::kHoldDecoder, true), routed(a, Block::kLegacy),
                routed(b, Block::kLegacy), marker(Item::kIdle, 12),
                evict_item(local.ic_ptr(wp - 1)), flag_item(Item::kHoldDecoder, false)},
               0, 1);
  }
  abort_case(context, "abort_fence_i", code, g,
             {budget_item(3), routed(g, Block::kLegacy), marker(Item::kIdle, 12),
              marker(Item::kFencei), flush_item(false), budget_item(-1)},
             1, 1);
  abort_case(context, "abort_breakpoint_write", code, g,
             {budget_item(3), routed(g, Block::kLegacy), marker(Item::kIdle, 12),
              marker(Item::kBkpt), flush_item(false), budget_item(-1)},
             1, 1);
  abort_case(context, "abort_flush_before_done", code, g,
             {budget_item(3), routed(g, Block::kLegacy), marker(Item::kIdle, 12), flush_item(false),
              budget_item(-1)},
             1, 1);
  abort_case(context, "abort_sfence_during_capture", code, g,
             {budget_item(3), routed(g, Block::kLegacy), marker(Item::kIdle, 12),
              sfence_item(false, g.asid), budget_item(-1)},
             1, 1);
  {
    // An sfence.vma of another ASID still drops the waiting build
    Block other = g;
    other.asid = 7;
    abort_case(context, "abort_sfence_waiting_build", code, other,
               {flag_item(Item::kHoldGrant, true), routed(other, Block::kLegacy), wait_slot_req(),
                sfence_item(false, 3), flag_item(Item::kHoldGrant, false), marker(Item::kIdle, 12)},
               1, 1);
  }
  {
    Code local(context.seed + 10);
    uint64_t wl = kBase + 240;
    local.force_uniform(wl, 1);
    local.force_uniform(wl + 4, 1);
    Block big = make_block(wl, 4, 15, false);  // 12 micro-ops, two lines
    Pointer ptr = local.ic_ptr(wl);
    abort_case(context, "abort_notice_during_write", local, big,
               {flag_item(Item::kHoldGrant, true), routed(big, Block::kLegacy), wait_slot_req(),
                grant_item(), marker(Item::kIdle, 1), evict_item(ptr),
                flag_item(Item::kHoldGrant, false)},
               1, 1);
    abort_case(context, "abort_notice_in_grant_cycle", local, big,
               {flag_item(Item::kHoldGrant, true), routed(big, Block::kLegacy), wait_slot_req(),
                grant_item(), evict_item(ptr), flag_item(Item::kHoldGrant, false)},
               1, 1);
  }
  {
    Block off = g;
    Item disable = call_item([](Bench& bench) {
      bench.uoc_en = false;
      return true;
    });
    abort_case(context, "not_built_uoc_disabled", code, off,
               {disable, routed(off, Block::kLegacy), marker(Item::kDrain)}, 0, 0);
  }
  {
    // A complete build survives a redirect
    auto counts = std::make_shared<Counts>();
    std::vector<Item> items = {snapshot(counts), flag_item(Item::kHoldGrant, true),
                               routed(g, Block::kLegacy), wait_slot_req(), flush_item(true),
                               marker(Item::kIdle, 3), grant_item(), flag_item(Item::kHoldGrant, false),
                               marker(Item::kDrain), expect_counts(counts, 1, 0, 0, "complete build after a flush"),
                               probe_item(g.key(), Tri::kYes)};
    deliver(items, g);
    run_list(context, "complete_build_survives_flush", code, items);
  }
}

// INVALIDATION
void test_invalidate_pointer(Context& context) {
  Code code(context.seed + 11);
  // One-line entries in sets that stay apart at four sets
  uint64_t w1 = kBase + 0x140, w2 = kBase + 0x145, wb = kBase + 0x14a, wc = kBase + 0x150;
  code.force_uniform(w1, 4);
  code.force(w2, 2, {4, 4, 4, 2});
  code.force(wb, 1, {4, 4, 4, 3});
  code.force_uniform(wc, 4);
  code.force_way(w1, 1);
  code.force_way(w2, 2);
  code.force(wb - 1, 15, {2});
  code.force(wc - 1, 15, {1});
  code.force_way(wb - 1, 3);
  code.force_way(wc - 1, 0);
  Block p1 = make_block(w1, 0, 15, false);
  Block p2 = make_block(w2, 2, 15, false);
  Block lead_b = make_block(wb - 1, 15, 15, false);
  lead_b.legacy_only = true;
  Block b = make_block(wb, 0, 15, false, true, true);  // straddler from the line before
  Block lead_c = make_block(wc - 1, 15, 15, false);
  lead_c.legacy_only = true;
  Block c = make_block(wc, 0, 15, false, false, true);  // sequential, no straddler
  std::vector<Item> items;
  build(items, p1);
  build(items, p2);
  items.push_back(routed(lead_b, Block::kLegacy));
  build(items, b);
  items.push_back(routed(lead_c, Block::kLegacy));
  build(items, c);
  for (const Block& block : {p1, p2, b, c}) items.push_back(probe_item(block.key(), Tri::kYes));

  // Another way of the same set, then the line itself among other ways
  Pointer ptr1 = code.ic_ptr(w1);
  items.push_back(evict_item({ptr1.set, (ptr1.way + 1) % 4}));
  items.push_back(probe_item(p1.key(), Tri::kYes));
  items.push_back(evict_item(ptr1, 1u << ((ptr1.way + 2) % 4)));
  items.push_back(probe_item(p1.key(), Tri::kNo));
  items.push_back(probe_item(p2.key(), Tri::kYes));

  // The straddler's previous line
  items.push_back(evict_item(code.ic_ptr(wb - 1)));
  items.push_back(probe_item(b.key(), Tri::kNo));
  items.push_back(probe_item(c.key(), Tri::kYes));

  // A block without carry-in keeps its entry when the line before goes
  items.push_back(evict_item(code.ic_ptr(wc - 1)));
  items.push_back(probe_item(c.key(), Tri::kYes));
  items.push_back(probe_item(p2.key(), Tri::kYes));
  items.push_back(evict_item(code.ic_ptr(w2), 0xf));
  items.push_back(probe_item(p2.key(), Tri::kNo));

  // Rebuilt from the new line, the entry holds the new bytes
  build(items, p1);
  deliver(items, p1);
  deliver(items, c);
  run_list(context, "invalidate_pointer", code, items);
}

void test_sfence(Context& context) {
  Code code(context.seed + 12);
  uint64_t w = kBase + 320;
  for (unsigned i = 0; i < 6; ++i) code.force_uniform(w + i, 4);
  Block s1 = make_block(w, 0, 15, false, false, false, 1);
  Block s2 = make_block(w + 1, 0, 15, false, false, false, 2);
  Block m1 = make_block(w + 2, 0, 15, false, false, false, 1, false);  // untranslated, ASID 1
  Block g = make_block(w + 3, 0, 15, false, false, false, 1);
  Block h = make_block(w + 5, 0, 15, false, false, false, 2);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, s1);
  build(items, s2);
  build(items, m1);
  items.push_back(snapshot(counts));
  items.push_back(budget_item(3));
  items.push_back(routed(g, Block::kLegacy));
  items.push_back(marker(Item::kIdle, 12));
  items.push_back(sfence_item(false, 1));
  items.push_back(budget_item(-1));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 0, 1, 1, "build of ASID 1 during sfence.vma"));
  items.push_back(probe_item(s1.key(), Tri::kNo));
  items.push_back(probe_item(g.key(), Tri::kNo));
  items.push_back(probe_item(s2.key(), Tri::kYes));
  items.push_back(probe_item(m1.key(), Tri::kNo));
  // Builds stay stopped until the redirect
  items.push_back(snapshot(counts));
  build(items, h);
  items.push_back(expect_counts(counts, 0, 0, 1, "build of ASID 2 before the redirect"));
  items.push_back(flush_item(true));
  items.push_back(snapshot(counts));
  build(items, h);
  items.push_back(expect_counts(counts, 1, 0, 0, "build after the redirect"));
  deliver(items, s2);
  deliver(items, h);
  items.push_back(sfence_item(true, 0));
  items.push_back(flush_item(true));
  items.push_back(probe_item(s2.key(), Tri::kNo));
  items.push_back(probe_item(h.key(), Tri::kNo));
  items.push_back(probe_item(m1.key(), Tri::kNo));
  run_list(context, "sfence_asid_during_build", code, items);
}

void test_fencei(Context& context) {
  Code code(context.seed + 13);
  uint64_t w = kBase + 352;
  Block a = make_block(w, 0, 15, false);
  Block b = make_block(w + 1, 0, 15, false, false, false, 3);
  Block g = make_block(w + 2, 0, 15, false);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, a);
  build(items, b);
  items.push_back(snapshot(counts));
  items.push_back(budget_item(2));
  items.push_back(routed(g, Block::kLegacy));
  items.push_back(marker(Item::kIdle, 12));
  items.push_back(marker(Item::kFencei));
  items.push_back(flush_item(false));
  items.push_back(budget_item(-1));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 0, 1, 1, "build during fence.i"));
  for (const Block& block : {a, b, g}) items.push_back(probe_item(block.key(), Tri::kNo));
  build(items, a);
  deliver(items, a);
  run_list(context, "fence_i", code, items);
}

// The lookup in the cycle right after each kind of invalidation must miss,
// and other entries must still hit
void test_invalidate_next_cycle(Context& context) {
  Code code(context.seed + 20);
  uint64_t w = kBase + 544;
  for (unsigned i = 0; i < 3; ++i) code.force_uniform(w + i, 4);
  Block a = make_block(w, 0, 15, false, false, false, 1);
  Block b = make_block(w + 1, 0, 15, false, false, false, 2);
  Block c = make_block(w + 2, 0, 15, false, false, false, 1);
  std::vector<Item> items;
  build(items, a);
  build(items, b);
  build(items, c);
  items.push_back(probe_item(a.key(), Tri::kYes));
  items.push_back(sfence_item(false, 1));
  items.push_back(probe_item(a.key(), Tri::kNo));
  items.push_back(probe_item(b.key(), Tri::kYes));
  items.push_back(probe_item(c.key(), Tri::kNo));
  items.push_back(evict_item(code.ic_ptr(w + 1)));
  items.push_back(probe_item(b.key(), Tri::kNo));
  items.push_back(flush_item(true));
  build(items, a);
  build(items, c);
  items.push_back(probe_two(a.key(), c.key(), Tri::kYes, Tri::kYes));
  items.push_back(marker(Item::kFencei));
  items.push_back(probe_two(a.key(), c.key(), Tri::kNo, Tri::kNo));
  items.push_back(flush_item(false));
  build(items, a);
  deliver(items, a);
  run_list(context, "invalidate_next_cycle", code, items);
}

// A notice for a build's line at every delay from 0 to 63 cycles after its
// block is sent, across the build's capture, data write and commit. Each
// block has a line of its own, and its stream must stay right however its
// build ended.
void test_notice_sweep(Context& context) {
  Code code(context.seed + 31);
  uint64_t w = kBase + 576;
  std::vector<Item> items;
  for (unsigned delay = 0; delay < 64; ++delay) {
    uint64_t window = w + 2 * delay;
    code.force_uniform(window, 2);
    Block block = make_block(window, 0, 15, false, false, false, 1);
    items.push_back(routed(block, Block::kLegacy));
    if (delay) items.push_back(marker(Item::kIdle, delay));
    items.push_back(evict_item(code.ic_ptr(window)));
    items.push_back(marker(Item::kDrain));
    items.push_back(probe_item(block.key(), Tri::kMaybe));
    items.push_back(routed(block, Block::kAuto));
    items.push_back(marker(Item::kDrain));
  }
  run_list(context, "notice_sweep", code, items);
}

// LINE LIMITS
void test_lines(Context& context) {
  Code code(context.seed + 14);
  uint64_t w = kBase + 384;
  code.force_uniform(w, 1);
  code.force_uniform(w + 1, 1);
  code.force_uniform(w + 2, 1);
  code.force_uniform(w + 3, 1);
  Block twelve = make_block(w, 4, 15, false);       // 12 micro-ops
  Block thirteen = make_block(w + 1, 3, 15, false);  // 13
  Block sixteen = make_block(w + 2, 0, 15, false);   // 16
  code.force(w + 4, 15, {2});
  code.force_uniform(w + 5, 1);
  Block lead = make_block(w + 4, 15, 15, false);
  lead.legacy_only = true;
  Block carried = make_block(w + 5, 0, 15, false, true, true);  // straddler and 15
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  for (const Block& block : {twelve, thirteen, sixteen, carried}) {
    unsigned lines = uc::Model::lines_for(code.uops(block, 0, 0, 0).size());
    items.push_back(snapshot(counts));
    if (block.carry) items.push_back(routed(lead, Block::kLegacy));
    build(items, block);
    bool fits = lines <= kLimit;
    items.push_back(expect_counts(counts, fits ? 1 : 0, fits ? 0 : 1, fits ? 0 : 1,
                                  std::to_string(lines) + "-line entry"));
    items.push_back(probe_item(block.key(), fits ? Tri::kYes : Tri::kNo));
    if (fits && !block.carry) deliver(items, block);
  }

  // Entries of one window share at most min(3, WAYS) ways
  uint64_t wl = kBase + 400;
  code.force_uniform(wl, 1);
  Block first = make_block(wl, 4, 15, false);   // two lines
  Block second = make_block(wl, 6, 15, false);  // two lines
  auto hits = std::make_shared<std::array<bool, 2>>();
  build(items, first);
  build(items, second);
  items.push_back(probe_item(first.key(), Tri::kMaybe));
  items.push_back(call_item([hits](Bench& bench) {
    (*hits)[0] = bench.last_hit(0);
    return true;
  }));
  items.push_back(probe_item(second.key(), Tri::kYes));
  items.push_back(call_item([hits](Bench& bench) {
    if ((*hits)[0] && bench.last_hit(0))
      bench.report("two entries of one window hold four lines, above min(3, WAYS)");
    return true;
  }));
  run_list(context, "line_limits", code, items);
}

// REUSE FILTER
void test_filter(Context& context) {
  Code code(context.seed + 15);
  uint64_t w = kBase + 416;
  Block a = make_block(w, 0, 15, false);
  Block b = make_block(w + 1, 2, 15, false);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  items.push_back(snapshot(counts));
  build(items, a);
  items.push_back(expect_counts(counts, 0, 0, 0, "one-shot block"));
  items.push_back(probe_item(a.key(), Tri::kNo));
  items.push_back(snapshot(counts));
  build(items, a);
  items.push_back(expect_counts(counts, 1, 0, 0, "block seen twice"));
  deliver(items, a);

  // Eight other legacy blocks clear the table between two fetches of B
  items.push_back(snapshot(counts));
  build(items, b);
  for (unsigned i = 0; i < 8; ++i) build(items, make_block(w + 8 + i, 0, 15, false));
  build(items, b);
  items.push_back(expect_counts(counts, 0, 0, 0, "block fetched again after a clear"));
  build(items, b);
  items.push_back(expect_counts(counts, 1, 0, 0, "block fetched twice after the clear"));
  deliver(items, b);
  run_list(context, "reuse_filter", code, items, [](Bench& bench) {
    bench.filter_en = true;
    bench.filter_interval = 8;
  });
}

// TAKEN FLAG AND PARTIAL MARKER
void test_taken_key(Context& context) {
  Code code(context.seed + 17);
  uint64_t w = kBase + 500, w2 = w + 1;
  code.force(w, 4, {2, 2, 2, 2, 2, 1, 2});
  code.force(w2, 8, {2, 2, 2, 2});
  Block dangling = make_block(w, 4, 15, false);  // five micro-ops and a dangling halfword
  Block partial = make_block(w, 4, 15, true);    // the same with a partial marker
  Block fallthrough = make_block(w2, 8, 15, false);
  Block taken = make_block(w2, 8, 15, true);     // same micro-ops, served by one entry
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, dangling);
  items.push_back(snapshot(counts));
  build(items, partial);
  // A taken block that ends inside an instruction is never built, captured or not
  items.push_back(expect_counts(counts, 0, 0, 1, "block ending in a partial marker"));
  items.push_back(probe_item(partial.key(), Tri::kNo));
  items.push_back(probe_item(dangling.key(), Tri::kYes));
  items.push_back(snapshot(counts));
  build(items, fallthrough);
  build(items, taken);
  // The taken block is served by the entry of the block not taken, so it is
  // kept out of the build buffer
  items.push_back(expect_counts(counts, 1, 0, 0, "blocks that differ only in the taken flag"));
  items.push_back(probe_item(fallthrough.key(), Tri::kYes));
  items.push_back(probe_item(taken.key(), Tri::kYes));
  deliver(items, fallthrough);
  deliver(items, taken);
  deliver(items, dangling);
  run_list(context, "taken_flag_key", code, items);
}

void test_abort_partial(Context& context) {
  Code code(context.seed + 18);
  uint64_t w = kBase + 192;
  code.force_uniform(w, 2);
  code.force_uniform(w + 4, 2);
  Block bad = make_block(w, 0, 14, true);  // seven micro-ops and the partial at halfword 14
  Block clean = make_block(w + 4, 0, 13, true);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  items.push_back(snapshot(counts));
  build(items, bad);
  items.push_back(expect_counts(counts, 0, 0, 1, "abort_partial_marker"));
  items.push_back(probe_item(bad.key(), Tri::kNo));
  items.push_back(snapshot(counts));
  build(items, clean);
  items.push_back(expect_counts(counts, 1, 0, 0, "clean build after abort_partial_marker"));
  deliver(items, clean);
  run_list(context, "abort_partial_marker", code, items);
}

// HANDOFF BEHIND A CACHED BLOCK
void test_after_uoc(Context& context) {
  Code code(context.seed + 19);
  uint64_t w0 = kBase + 513, w1 = w0 + 1;  // w1 starts another icache line
  uint64_t w2 = kBase + 517, w3 = w2 + 1;
  code.force(w0, 0, {4, 4, 4, 2, 1, 2});
  code.force_uniform(w1, 1);
  code.force(w2, 8, {2, 2, 2, 2});
  code.force_uniform(w3, 1);
  Block x = make_block(w0, 0, 15, false);             // five micro-ops, carry-out
  Block y = make_block(w1, 0, 5, true, true, true);   // straddler and five more
  Block v = make_block(w2, 8, 15, false);             // ends exactly at halfword 15
  Block z = make_block(w3, 0, 5, true, false, true);  // sequential, no halfword
  Pointer x_line = code.ic_ptr(w0);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, x);
  build(items, v);  // the cache's last window is now V's, not X's line

  // Straddler whose first halfword comes from X's entry
  items.push_back(snapshot(counts));
  items.push_back(routed(x, Block::kUoc));
  items.push_back(routed(y, Block::kLegacy));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 1, 0, 0, "straddler handed over from a cached block"));
  items.push_back(probe_two(x.key(), y.key(), Tri::kYes, Tri::kYes));
  items.push_back(probe_item(with(y.key(), [](Key& k) { k.carry = false; }), Tri::kNo));

  // Sequential block behind a cached block that leaves no halfword
  items.push_back(snapshot(counts));
  items.push_back(routed(v, Block::kUoc));
  items.push_back(routed(z, Block::kLegacy));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 1, 0, 0, "block behind a cached block without a halfword"));
  items.push_back(probe_two(v.key(), z.key(), Tri::kYes, Tri::kYes));
  items.push_back(probe_item(with(z.key(), [](Key& k) { k.carry = true; }), Tri::kNo));
  for (int round = 0; round < 2; ++round) {
    items.push_back(routed(x, Block::kUoc));
    items.push_back(routed(y, Block::kUoc));
    items.push_back(marker(Item::kDrain));
    items.push_back(routed(v, Block::kUoc));
    items.push_back(routed(z, Block::kUoc));
    items.push_back(marker(Item::kDrain));
  }

  // X's line goes, and with it the entry whose straddler began there
  items.push_back(evict_item(x_line));
  items.push_back(probe_item(x.key(), Tri::kNo));
  items.push_back(probe_item(y.key(), Tri::kNo));
  items.push_back(probe_item(v.key(), Tri::kYes));
  items.push_back(probe_item(z.key(), Tri::kYes));

  // A notice on the handed-over line while the straddler's block is in flight
  build(items, x);
  items.push_back(snapshot(counts));
  items.push_back(flag_item(Item::kHoldWindows, true));
  items.push_back(routed(x, Block::kUoc));
  items.push_back(routed(y, Block::kLegacy));
  items.push_back(marker(Item::kIdle, 3));
  items.push_back(evict_item(x_line));
  items.push_back(flag_item(Item::kHoldWindows, false));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 0, 0, 1, "notice on the handed-over line in flight"));
  items.push_back(probe_item(y.key(), Tri::kNo));
  deliver(items, v);
  run_list(context, "straddler_after_uoc", code, items);
}

// RESET
void test_reset(Context& context) {
  Code code(context.seed + 16);
  uint64_t w = kBase + 448;
  Block a = make_block(w, 0, 15, false);
  Block b = make_block(w + 1, 0, 15, false);
  std::vector<Item> items;
  build(items, a);
  build(items, b);
  for (unsigned i = 0; i < 6; ++i) {
    items.push_back(routed(a, Block::kUoc));
    items.push_back(routed(b, Block::kUoc));
  }
  items.push_back(budget_item(2));
  items.push_back(routed(make_block(w + 2, 0, 15, false), Block::kLegacy));
  Item reset = marker(Item::kReset);
  reset.immediate = true;
  items.push_back(marker(Item::kIdle, 9));
  items.push_back(reset);
  items.push_back(budget_item(-1));
  items.push_back(probe_item(a.key(), Tri::kNo));
  items.push_back(probe_item(b.key(), Tri::kNo));
  build(items, a);
  deliver(items, a);
  run_list(context, "reset_in_traffic", code, items);
}

// LINE EVENTS
struct Lines {
  uint64_t read = 0, bank = 0, no_cut = 0;
};
Item line_snapshot(std::shared_ptr<Lines> lines) {
  return call_item([lines](Bench& bench) {
    lines->read = bench.lines_read();
    lines->bank = bench.bank_reads();
    lines->no_cut = bench.no_cut();
    return true;
  });
}
// A negative count is not checked
Item expect_lines(std::shared_ptr<Lines> at, int read, int bank, int no_cut, const std::string& what) {
  return call_item([=](Bench& bench) {
    uint64_t r = bench.lines_read() - at->read, b = bench.bank_reads() - at->bank,
             n = bench.no_cut() - at->no_cut;
    if ((read >= 0 && r != uint64_t(read)) || (bank >= 0 && b != uint64_t(bank)) ||
        (no_cut >= 0 && n != uint64_t(no_cut)))
      bench.report(what + ": lines_read_o " + std::to_string(r) + ", bank_reads_o " +
                   std::to_string(b) + ", no_cut_o " + std::to_string(n) + " (expected " +
                   (read >= 0 ? std::to_string(read) : "any") + ", " +
                   (bank >= 0 ? std::to_string(bank) : "any") + ", " +
                   (no_cut >= 0 ? std::to_string(no_cut) : "any") + ")");
    return true;
  });
}
Item move_line(uint64_t window, unsigned way) {
  return call_item([=](Bench& bench) {
    bench.code().force_way(window, way);
    return true;
  });
}

// Start of the longest entry of one-halfword instructions that fits the line limit
unsigned long_start() { return kLimit >= 3 ? 0 : 16 - 6 * kLimit; }

// PREFIXES
void test_prefix_hits(Context& context) {
  Code code(context.seed + 21);
  uint64_t w = kBase + 608;
  code.force_uniform(w, 1);
  unsigned start = long_start();
  Block whole = make_block(w, start, 15, false);
  auto lines = std::make_shared<Lines>();
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, whole);
  for (unsigned length : {1u, 5u, 6u, 7u, 12u, 13u, 15u}) {
    unsigned end = start + length - 1;
    if (end >= 15) continue;
    Block part = make_block(w, start, end, true);
    items.push_back(probe_item(part.key(), Tri::kYes));
    items.push_back(line_snapshot(lines));
    deliver(items, part);
    items.push_back(expect_lines(lines, int(uc::Model::lines_for(length)), -1, 0,
                                 "prefix of " + std::to_string(length) + " micro-ops"));
    items.push_back(snapshot(counts));
    build(items, part);
    items.push_back(expect_counts(counts, 0, 0, 0, "served prefix fetched on the legacy path"));
  }
  items.push_back(probe_item(with(whole.key(), [](Key& k) { k.carry = true; }), Tri::kNo));
  items.push_back(probe_item(with(whole.key(), [](Key& k) { k.start += 1; }), Tri::kNo));
  // Taken at the entry's end with no dangling halfword is served too
  items.push_back(probe_item(with(whole.key(), [](Key& k) { k.taken = true; }), Tri::kYes));
  items.push_back(line_snapshot(lines));
  deliver(items, whole);
  items.push_back(expect_lines(lines, int(uc::Model::lines_for(16 - start)), -1, 0, "whole entry"));
  run_list(context, "prefix_hits", code, items);
}

// A loop body [0..11] is cached, and its exit block [0..15] ends on a
// dangling halfword. The exit block replaces the body's entry with one that
// carries out, and the body must still hit it.
void test_prefix_carry_out(Context& context) {
  Code code(context.seed + 22);
  uint64_t w0 = kBase + 641, w1 = w0 + 1;
  code.force(w0, 0, {4, 4, 4, 2, 1, 2});
  code.force_uniform(w1, 1);
  Block body = make_block(w0, 0, 11, true);
  Block exit = make_block(w0, 0, 15, false);
  Block next = make_block(w1, 0, 5, true, true, true);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, body);
  deliver(items, body);
  items.push_back(snapshot(counts));
  build(items, exit);
  items.push_back(expect_counts(counts, 1, 0, 0, "exit block replacing the body's entry"));
  items.push_back(probe_item(body.key(), Tri::kYes));
  items.push_back(probe_item(with(body.key(), [](Key& k) { k.end = 13; }), Tri::kYes));
  items.push_back(probe_item(with(body.key(), [](Key& k) { k.end = 14; }), Tri::kYes));
  items.push_back(probe_item(with(body.key(), [](Key& k) { k.end = 15; }), Tri::kNo));
  items.push_back(probe_item(exit.key(), Tri::kYes));
  for (int round = 0; round < 3; ++round) deliver(items, body);
  build(items, next);
  for (int round = 0; round < 4; ++round) {
    items.push_back(routed(exit, Block::kUoc));
    items.push_back(routed(next, Block::kUoc));
    items.push_back(marker(Item::kDrain));
    deliver(items, body);
  }
  run_list(context, "prefix_carry_out", code, items);
}

// Blocks that end on the first instruction of a fused pair of a longer entry
// are not served and not built, and each is counted in no_cut_o
void test_no_cut(Context& context) {
  Code code(context.seed + 23);
  uint64_t w = kBase + 672;
  code.force(w, 0, {3, 3, 3, 3, 2, 2});
  Block whole = make_block(w, 0, 15, false);
  Block at_first = make_block(w, 0, 3, true);   // the 16-bit first instruction of the second pair
  Block inside = make_block(w, 0, 4, true);     // the first halfword of that pair's 32-bit second
  Block at_cut = make_block(w, 0, 5, true);
  auto counts = std::make_shared<Counts>();
  auto lines = std::make_shared<Lines>();
  std::vector<Item> items;
  build(items, whole);
  items.push_back(probe_item(at_first.key(), Tri::kNo));
  items.push_back(probe_item(inside.key(), Tri::kNo));
  items.push_back(probe_item(at_cut.key(), Tri::kYes));
  for (int round = 0; round < 3; ++round) {
    items.push_back(snapshot(counts));
    items.push_back(line_snapshot(lines));
    build(items, at_first);
    items.push_back(expect_counts(counts, 0, 0, 0, "block ending at a pair's first instruction"));
    items.push_back(expect_lines(lines, 0, 0, 1, "block ending at a pair's first instruction"));
  }
  items.push_back(snapshot(counts));
  build(items, inside);
  build(items, inside);
  items.push_back(expect_counts(counts, 0, 0, 2, "taken block ending inside an instruction"));
  items.push_back(probe_item(whole.key(), Tri::kYes));
  items.push_back(probe_item(at_first.key(), Tri::kNo));
  deliver(items, at_cut);
  deliver(items, whole);
  run_list(context, "no_cut_pair_first", code, items);
}

// REPLACEMENT
void test_replace_longer(Context& context) {
  Code code(context.seed + 24);
  uint64_t w = kBase + 704;
  code.force_uniform(w, 1);
  unsigned start = long_start();
  Block shorter = make_block(w, start, start + 5, true);
  Block longer = make_block(w, start, 15, false);
  auto counts = std::make_shared<Counts>();
  auto lines = std::make_shared<Lines>();
  std::vector<Item> items;
  build(items, shorter);
  deliver(items, shorter);
  items.push_back(snapshot(counts));
  build(items, longer);
  items.push_back(expect_counts(counts, 1, 0, 0, "longer block replacing a shorter entry"));
  items.push_back(probe_item(shorter.key(), Tri::kYes));
  items.push_back(probe_item(longer.key(), Tri::kYes));
  items.push_back(line_snapshot(lines));
  deliver(items, longer);
  deliver(items, shorter);
  items.push_back(expect_lines(lines, int(uc::Model::lines_for(16 - start)) + 1, -1, 0,
                               "replacing entry and its prefix"));
  // The replaced entry is gone: builds of the shorter block are served
  items.push_back(snapshot(counts));
  build(items, shorter);
  items.push_back(expect_counts(counts, 0, 0, 0, "shorter block after the replacement"));
  run_list(context, "replace_longer", code, items);
}

// A replacing build meets a read of the old entry that the packer holds. The
// old entry's line comes from way 1 and the new one's from way 2, whose
// bytes changed before, so a write over the pinned row shows in the read.
void test_replace_read_in_flight(Context& context) {
  Code code(context.seed + 25);
  uint64_t w = kBase + 736;
  code.force_uniform(w, 1);
  code.force_way(w, 1);
  Pointer line = code.ic_ptr(w);
  unsigned start = long_start();
  Block shorter = make_block(w, start, start + 2, true);
  Block longer = make_block(w, start, 15, false);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  items.push_back(evict_item({line.set, 2}));
  build(items, shorter);
  deliver(items, shorter);
  deliver(items, shorter);
  items.push_back(move_line(w, 2));
  items.push_back(snapshot(counts));
  items.push_back(flag_item(Item::kHoldGrant, true));
  items.push_back(routed(longer, Block::kLegacy));
  items.push_back(wait_slot_req());
  items.push_back(flag_item(Item::kHoldPacker, true));
  items.push_back(routed(shorter, Block::kUoc));
  items.push_back(marker(Item::kIdle, 3));
  items.push_back(grant_item());
  items.push_back(marker(Item::kIdle, 30));
  items.push_back(flag_item(Item::kHoldPacker, false));
  items.push_back(flag_item(Item::kHoldGrant, false));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 1, 0, 0, "replacing build behind a held read"));
  items.push_back(probe_item(longer.key(), Tri::kYes));
  deliver(items, longer);
  deliver(items, shorter);
  run_list(context, "replace_read_in_flight", code, items);
}

// The old entry's line is invalidated while the replacing build waits for its
// slot. The build read the line from another way, so it is still built.
void test_replace_invalidated(Context& context) {
  Code code(context.seed + 26);
  uint64_t w = kBase + 768;
  code.force_uniform(w, 1);
  code.force_way(w, 1);
  Pointer line = code.ic_ptr(w);
  unsigned start = long_start();
  Block shorter = make_block(w, start, start + 3, true);
  Block longer = make_block(w, start, 15, false);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  items.push_back(evict_item({line.set, 2}));
  build(items, shorter);
  deliver(items, shorter);
  items.push_back(move_line(w, 2));
  items.push_back(snapshot(counts));
  items.push_back(flag_item(Item::kHoldGrant, true));
  items.push_back(routed(longer, Block::kLegacy));
  items.push_back(wait_slot_req());
  items.push_back(evict_item({line.set, 1}));
  items.push_back(probe_item(shorter.key(), Tri::kNo));
  items.push_back(grant_item());
  items.push_back(flag_item(Item::kHoldGrant, false));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 1, 0, 0, "replacing build after its old entry left"));
  items.push_back(probe_item(shorter.key(), Tri::kYes));
  deliver(items, shorter);
  deliver(items, longer);

  // Both entries read from way 1: a notice there drops the replacing build,
  // and a read of the old entry held in the packer still delivers it
  items.push_back(evict_item({line.set, 2}));
  items.push_back(move_line(w, 1));
  build(items, shorter);
  items.push_back(snapshot(counts));
  items.push_back(flag_item(Item::kHoldGrant, true));
  items.push_back(routed(longer, Block::kLegacy));
  items.push_back(wait_slot_req());
  items.push_back(flag_item(Item::kHoldPacker, true));
  items.push_back(routed(shorter, Block::kUoc));
  items.push_back(marker(Item::kIdle, 2));
  items.push_back(evict_item({line.set, 1}));
  items.push_back(marker(Item::kIdle, 2));
  items.push_back(grant_item());
  items.push_back(marker(Item::kIdle, 30));
  items.push_back(flag_item(Item::kHoldPacker, false));
  items.push_back(flag_item(Item::kHoldGrant, false));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 0, 1, 1, "replacing build whose own line was invalidated"));
  items.push_back(probe_item(longer.key(), Tri::kNo));
  run_list(context, "replace_invalidated", code, items);
}

void test_replace_sfence(Context& context) {
  Code code(context.seed + 27);
  uint64_t w = kBase + 800;
  code.force_uniform(w, 1);
  unsigned start = long_start();
  Block shorter = make_block(w, start, start + 5, true, false, false, 3);
  Block longer = make_block(w, start, 15, false, false, false, 3);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, shorter);
  items.push_back(snapshot(counts));
  items.push_back(flag_item(Item::kHoldGrant, true));
  items.push_back(routed(longer, Block::kLegacy));
  items.push_back(wait_slot_req());
  items.push_back(sfence_item(false, 3));
  items.push_back(flag_item(Item::kHoldGrant, false));
  items.push_back(marker(Item::kIdle, 12));
  items.push_back(marker(Item::kDrain));
  items.push_back(expect_counts(counts, 0, 1, 1, "replacing build during sfence.vma of its ASID"));
  items.push_back(probe_item(shorter.key(), Tri::kNo));
  items.push_back(probe_item(longer.key(), Tri::kNo));
  items.push_back(flush_item(true));
  items.push_back(snapshot(counts));
  build(items, longer);
  items.push_back(expect_counts(counts, 1, 0, 0, "build after the redirect"));
  items.push_back(probe_item(shorter.key(), Tri::kYes));
  deliver(items, shorter);
  run_list(context, "replace_sfence", code, items);
}

// After fence.i a taken prediction at the dangling halfword 15 ends inside an
// instruction and is never built; the block not taken is built with carry-out
// and the taken block still misses
void test_taken_inside_fence_i(Context& context) {
  Code code(context.seed + 28);
  uint64_t w = kBase + 832, w1 = w + 1;
  code.force(w, 0, {2, 2, 2, 2, 2, 2, 2, 1, 2});
  code.force_uniform(w1, 1);
  Block fall = make_block(w, 0, 15, false);
  Block stale = make_block(w, 0, 15, true);
  Block next = make_block(w1, 0, 3, true, true, true);
  auto counts = std::make_shared<Counts>();
  std::vector<Item> items;
  build(items, fall);
  items.push_back(marker(Item::kFencei));
  items.push_back(flush_item(true));
  items.push_back(snapshot(counts));
  build(items, stale);
  build(items, stale);
  items.push_back(expect_counts(counts, 0, 0, 2, "taken block ending on a dangling halfword"));
  items.push_back(probe_item(stale.key(), Tri::kNo));
  items.push_back(probe_item(fall.key(), Tri::kNo));
  items.push_back(snapshot(counts));
  build(items, fall);
  items.push_back(expect_counts(counts, 1, 0, 0, "block not taken after fence.i"));
  items.push_back(probe_item(fall.key(), Tri::kYes));
  items.push_back(probe_item(stale.key(), Tri::kNo));
  build(items, next);
  items.push_back(probe_two(fall.key(), next.key(), Tri::kYes, Tri::kYes));
  for (int round = 0; round < 3; ++round) {
    items.push_back(routed(fall, Block::kUoc));
    items.push_back(routed(next, Block::kUoc));
    items.push_back(marker(Item::kDrain));
  }
  run_list(context, "taken_inside_after_fence_i", code, items);
}

// LINE BUFFER
void test_buffer_repeat(Context& context) {
  Code code(context.seed + 29);
  uint64_t w = kBase + 864;
  code.force_uniform(w, 2);
  Block a = make_block(w, 4, 15, false);  // six micro-ops, one line
  auto lines = std::make_shared<Lines>();
  std::vector<Item> items;
  build(items, a);
  items.push_back(line_snapshot(lines));
  for (int round = 0; round < 8; ++round) deliver(items, a);
  items.push_back(expect_lines(lines, 8, 1, 0, "one line read eight times"));

  // Five lines: the first goes out of the buffer, the last stays
  std::vector<Block> five;
  for (unsigned i = 0; i < 5; ++i) {
    code.force_uniform(w + 9 + i, 2);
    five.push_back(make_block(w + 9 + i, 4, 15, false));
    build(items, five.back());
  }
  items.push_back(line_snapshot(lines));
  for (const Block& block : five) deliver(items, block);
  deliver(items, five[0]);
  deliver(items, five[4]);
  items.push_back(expect_lines(lines, 7, 6, 0, "five lines, then the first and the last again"));
  run_list(context, "buffer_repeat", code, items);
}

// A build write to a buffered row removes the copy. The new entry's line is
// read from way 2, whose bytes changed, so a stale copy shows in the data.
void test_buffer_write(Context& context) {
  Code code(context.seed + 30);
  uint64_t w = kBase + 896;
  code.force_uniform(w, 1);
  code.force_way(w, 1);
  Pointer line = code.ic_ptr(w);
  Block shorter = make_block(w, 0, 2, true);
  Block longer = make_block(w, 0, 5, true);  // one line, as the shorter entry
  auto counts = std::make_shared<Counts>();
  auto lines = std::make_shared<Lines>();
  std::vector<Item> items;
  items.push_back(evict_item({line.set, 2}));
  build(items, shorter);
  deliver(items, shorter);
  deliver(items, shorter);
  items.push_back(move_line(w, 2));
  items.push_back(snapshot(counts));
  build(items, longer);
  items.push_back(expect_counts(counts, 1, 0, 0, "one-line replacement"));
  items.push_back(line_snapshot(lines));
  deliver(items, longer);
  items.push_back(expect_lines(lines, 1, 1, 0, "first read after the build write"));
  deliver(items, longer);
  deliver(items, shorter);
  items.push_back(expect_lines(lines, 3, 1, 0, "reads of the new row"));

  // fence.i empties the buffer; the rebuilt line comes from the bank
  items.push_back(marker(Item::kFencei));
  items.push_back(flush_item(true));
  build(items, longer);
  items.push_back(line_snapshot(lines));
  deliver(items, longer);
  items.push_back(expect_lines(lines, 1, 1, 0, "first read after fence.i"));
  run_list(context, "buffer_write_and_fence_i", code, items);
}

// Entries of three micro-ops, so that the packer takes two blocks per cycle
// and the banks decide the rate
Block bank_zero_block(Code& code, unsigned index) {
  uint64_t w = kBase + 928 + 2 * index;
  code.force(w, 4, {4, 4, 4});
  return make_block(w, 4, 15, true);
}

// Six one-line entries whose lines all sit in bank 0 are read two per cycle
// in turn. The buffer holds four, so no read finds its line there and the
// two reads of each cycle are serialized.
void test_bank_same_unbuffered(Context& context) {
  const std::string name = "bank_same_unbuffered";
  if (!context.only.empty() && name.find(context.only) == std::string::npos) return;
  if (kSets < 12) {
    std::printf("%-34s skipped: %u sets give fewer than six sets of one parity\n", name.c_str(), kSets);
    return;
  }
  Code code(context.seed + 31);
  std::vector<Block> blocks;
  std::vector<Item> items;
  for (unsigned i = 0; i < 6; ++i) {
    uint64_t w = kBase + 928 + 2 * i;
    blocks.push_back(bank_zero_block(code, i));
    build(items, blocks.back());
    items.push_back(probe_item(blocks.back().key(), Tri::kYes));
    items.push_back(expect_bank(0, unsigned(w & 1), "entry " + std::to_string(i)));
  }
  const unsigned kIterations = 100;
  for (unsigned i = 0; i < kIterations; ++i)
    for (const Block& block : blocks) items.push_back(routed(block, Block::kUoc));
  items.push_back(marker(Item::kDrain));
  run_list(context, name, code, items, nullptr, [=](Bench& bench) {
    double blocks_per_cycle = rate(bench.stats, 6.0 * kIterations);
    char text[96];
    std::snprintf(text, sizeof text, "%.3f blocks per cycle, expected 0.90 to 1.10", blocks_per_cycle);
    if (blocks_per_cycle < 0.90 || blocks_per_cycle > 1.10)
      bench.report(std::string("six one-line entries in one bank: ") + text);
    return std::string(text);
  });
}

// One entry read every other block stays buffered, while the blocks between
// cycle through six other lines of bank 0 that the buffer cannot keep. Each
// cycle's pair then holds one buffered line and one bank read, which need
// not wait for each other. If a buffer hit does not refresh a line, the
// buffered entry is read from its bank again with every fourth bank read
// and meets a bank read then, which gives 0.80 pairs per cycle, so the
// target leaves a little below that.
void test_bank_same_one_buffered(Context& context) {
  const std::string name = "bank_same_one_buffered";
  if (!context.only.empty() && name.find(context.only) == std::string::npos) return;
  if (kSets < 14) {
    std::printf("%-34s skipped: %u sets give fewer than seven sets of one parity\n", name.c_str(), kSets);
    return;
  }
  Code code(context.seed + 32);
  std::vector<Block> blocks;
  std::vector<Item> items;
  for (unsigned i = 0; i < 7; ++i) {
    blocks.push_back(bank_zero_block(code, i));
    build(items, blocks.back());
    items.push_back(probe_item(blocks.back().key(), Tri::kYes));
    items.push_back(expect_bank(0, unsigned(blocks.back().window & 1), "entry " + std::to_string(i)));
  }
  const unsigned kPairs = 600;
  for (unsigned i = 0; i < kPairs; ++i) {
    items.push_back(routed(blocks[0], Block::kUoc));
    items.push_back(routed(blocks[1 + i % 6], Block::kUoc));
  }
  items.push_back(marker(Item::kDrain));
  run_list(context, name, code, items, nullptr, [=](Bench& bench) {
    double pairs = rate(bench.stats, kPairs);
    char text[96];
    std::snprintf(text, sizeof text, "%.3f pairs per cycle, target 0.78", pairs);
    if (pairs < 0.78) bench.report(std::string("a buffered line and a bank read in one bank: ") + text);
    return std::string(text);
  });
}

// RANDOM MIX
struct RandomConfig {
  const char* name;
  unsigned loops;
  unsigned windows;         // per loop
  unsigned spread;          // loop bases are this many windows apart
  unsigned notice;          // per thousand items
  unsigned sfence;
  unsigned fencei;
  unsigned bkpt;
  unsigned flush;
  unsigned special;         // legacy-only or faulted blocks, per thousand
  unsigned items;
  Settings settings;
  unsigned filter_interval = 0;  // the reuse filter is on when this is not 0
  unsigned toggle = 0;           // UOC_EN flips, per thousand items
  unsigned prefix = 60;          // blocks cut short at a cut or inside an instruction, per thousand
};

// Replacements need a shorter block built before the longer one, which a
// single run may not draw, so they are required of the random runs together
void random_test(Context& context, const RandomConfig& config, unsigned index, uint64_t& replacements) {
  if (!context.only.empty() && std::string(config.name).find(context.only) == std::string::npos) return;
  uint64_t seed = context.seed * 7919 + index;
  std::mt19937_64 random(seed);
  Code code(seed);

  struct Loop {
    std::vector<Block> blocks;
  };
  std::vector<Loop> loops;
  for (unsigned l = 0; l < config.loops; ++l) {
    uint64_t base = kBase + 0x1000 + l * config.spread + random() % 4;
    unsigned asid = 1 + unsigned(random() % 3);
    bool xlate = random() % 5 != 0;
    Loop loop;
    unsigned count = 1 + unsigned(random() % config.windows);
    bool carry = false;
    for (unsigned i = 0; i < count; ++i) {
      uint64_t w = base + i;
      unsigned start = 0;
      if (i == 0) {
        std::vector<unsigned> ends = code.ends(w, 0, false);
        start = random() % 2 || ends.size() < 2 ? 0 : ends[random() % (ends.size() - 1)] + 1;
      }
      Block block = make_block(w, start, 15, false, carry, i > 0, asid, xlate);
      if (i + 1 == count) {
        std::vector<unsigned> ends = code.ends(w, start, carry);
        if (!ends.empty()) {
          block.taken = true;
          block.end = ends[random() % ends.size()];
        }
      }
      carry = !block.taken && code.dangles(w, block.start, block.carry);
      loop.blocks.push_back(block);
    }
    if (carry) {
      // The loop falls through; end it taken where it ends anyway
      loop.blocks.back().taken = true;
      std::vector<unsigned> ends = code.ends(loop.blocks.back().window, loop.blocks.back().start,
                                             loop.blocks.back().carry);
      loop.blocks.back().end = ends.empty() ? 15 : ends.back();
    }
    loops.push_back(loop);
  }

  auto state = std::make_shared<std::tuple<unsigned, unsigned, unsigned, unsigned, int>>(0, 0, 0, config.items, -1);
  // loop, block, repeats left, items left, cycles until the redirect after sfence.vma
  bool stalled = false;  // the FTQ issues nothing after a fault until the redirect
  uint64_t cut_short = 0;
  auto source = [&, state](Item& item) {
    auto& [loop, position, repeats, left, redirect_in] = *state;
    // The redirect that follows a fence.i, breakpoint write, sfence.vma or
    // fault is still sent when the list runs out. Without it the blocks in
    // flight would be built, which the front end never lets happen.
    if (left == 0 && redirect_in > 0) {
      redirect_in = -1;
      item = flush_item(true);
      item.immediate = true;
      return true;
    }
    if (left == 0) return false;
    --left;
    unsigned roll = unsigned(random() % 1000);
    item = Item{};
    item.immediate = true;
    if (redirect_in > 0 && --redirect_in == 0) {
      // None pending again, so that later sfence.vma and faults are drawn
      redirect_in = -1;
      item = flush_item(true);
      item.immediate = true;
      position = 0;
      return true;
    }
    if (roll < config.notice) {
      const Loop& target = loops[random() % loops.size()];
      const Block& block = target.blocks[random() % target.blocks.size()];
      Pointer ptr = code.ic_ptr(random() % 4 ? block.window : block.window - 1);
      item = evict_item(ptr, random() % 4 == 0 ? unsigned(random() % 16) : 0);
      item.immediate = true;
      return true;
    }
    roll -= std::min(roll, config.notice);
    if (roll < config.sfence && redirect_in < 0) {
      item = sfence_item(random() % 4 == 0, 1 + unsigned(random() % 3));
      item.immediate = true;
      redirect_in = 2 + int(random() % 30);
      return true;
    }
    roll -= std::min(roll, config.sfence);
    if (roll < config.fencei) {
      item = marker(Item::kFencei);
      item.immediate = true;
      redirect_in = 1;
      return true;
    }
    roll -= std::min(roll, config.fencei);
    if (roll < config.bkpt) {
      item = marker(Item::kBkpt);
      item.immediate = true;
      redirect_in = 1;
      return true;
    }
    roll -= std::min(roll, config.bkpt);
    if (roll < config.flush) {
      item = flush_item(random() % 2);
      item.immediate = true;
      position = 0;
      return true;
    }
    roll -= std::min(roll, config.flush);
    if (roll < config.toggle) {
      item = call_item([](Bench& bench) {
        bench.uoc_en = !bench.uoc_en;
        return true;
      });
      item.immediate = true;
      return true;
    }
    roll -= std::min(roll, config.toggle);
    if (random() % 300 == 0) {
      item = marker(Item::kIdle, 1 + unsigned(random() % 20));
      item.immediate = true;
      return true;
    }

    if (redirect_in > 0 && stalled) {
      item = marker(Item::kIdle, 1);
      item.immediate = true;
      return true;
    }
    stalled = false;

    // Next block of the program
    const Loop& current = loops[loop];
    Block block = current.blocks[position];
    if (position == 0) block.sequential = false;
    if (roll < config.special && redirect_in < 0) {
      if (random() % 2) {
        block.legacy_only = true;
        block.bkpt_mask = random() % 2 ? 1u << (1 + block.start) : 0;
      } else {
        block.fault = 1 + unsigned(random() % 2);
        redirect_in = 4 + int(random() % 10);
        stalled = true;
      }
    }
    // A block cut short is taken, and the loop starts again behind it. One in
    // four ends on no cut of the whole block.
    if (random() % 1000 < config.prefix && !block.legacy_only && block.fault == 0) {
      std::vector<unsigned> ends = random() % 4 == 0
                                       ? code.inner_ends(block.window, block.start, block.carry)
                                       : code.ends(block.window, block.start, block.carry);
      if (!ends.empty()) {
        unsigned end = ends[random() % ends.size()];
        if (end < block.end || !block.taken) {
          block.end = end;
          block.taken = true;
          ++cut_short;
          position = unsigned(current.blocks.size() - 1);
        }
      }
    }
    item = block_item(block);
    if (++position == current.blocks.size()) {
      position = 0;
      if (repeats == 0) {
        loop = unsigned(random() % loops.size());
        repeats = 1 + unsigned(random() % 12);
      } else {
        --repeats;
      }
    }
    return true;
  };

  Bench bench(config.name, seed, code);
  bench.settings = config.settings;
  bench.filter_en = config.filter_interval != 0;
  if (bench.filter_en) bench.filter_interval = config.filter_interval;
  bench.model().strict_filter = false;
  bool good = bench.run(source);
  const Stats& s = bench.stats;
  const uc::ModelStats& m = bench.model().stats;
  // Evidence that the run drew what it is for
  replacements += m.replacements;
  if (config.prefix && (s.prefix_hits == 0 || s.lines_read == s.bank_reads)) {
    bench.report("drew " + std::to_string(cut_short) + " blocks cut short but saw " +
                 std::to_string(s.prefix_hits) + " prefix hits and " +
                 std::to_string(s.lines_read - s.bank_reads) + " lines read from the buffer");
    good = false;
  }
  std::printf("%-34s %s (seed %llu, %llu cycles, %llu lookups, %llu hits, %llu reads, %llu legacy, "
              "%llu built, %llu aborted, %llu duplicates, %llu notices, %llu groups, %llu micro-ops, "
              "%llu multi-block groups, %llu late grants, %llu prefix hits, %llu replacements, "
              "%llu no-cut blocks, %llu lines read, %llu from the buffer)\n",
              config.name, good ? "pass" : "FAIL", (unsigned long long)seed,
              (unsigned long long)bench.cycle(), (unsigned long long)s.lookups,
              (unsigned long long)s.hits, (unsigned long long)s.reads, (unsigned long long)s.legacy,
              (unsigned long long)s.built, (unsigned long long)s.aborted,
              (unsigned long long)m.duplicates, (unsigned long long)s.notices,
              (unsigned long long)s.groups, (unsigned long long)s.uops,
              (unsigned long long)s.multi_block_groups, (unsigned long long)s.late_grants,
              (unsigned long long)s.prefix_hits, (unsigned long long)m.replacements,
              (unsigned long long)s.no_cut, (unsigned long long)s.lines_read,
              (unsigned long long)(s.lines_read - s.bank_reads));
  context.result.add(config.name, good);
}

void random_tests(Context& context) {
  Settings smooth;
  Settings stalls;
  stalls.pack_ready_percent = 60;
  stalls.decoder_percent = 70;
  stalls.window_delay_max = 6;
  stalls.miss_percent = 5;
  stalls.grant_late_percent = 20;
  stalls.u1_percent = 80;
  Settings slow = stalls;
  slow.pack_ready_percent = 25;
  slow.group_two_blocks = false;

  const std::vector<RandomConfig> configs = {
      {"random_mix", 6, 3, 40, 8, 2, 1, 1, 6, 10, 12000, stalls},
      {"random_smooth", 4, 4, 24, 2, 0, 0, 0, 2, 0, 12000, smooth},
      {"random_invalidate", 6, 3, 40, 40, 8, 4, 4, 10, 20, 10000, stalls},
      {"random_thrash", 16, 3, kSets, 6, 1, 0, 1, 6, 10, 12000, stalls},
      {"random_backpressure", 6, 3, 40, 8, 2, 1, 1, 6, 10, 8000, slow},
      {"random_filter", 8, 3, 40, 8, 2, 1, 1, 6, 10, 12000, stalls, 48, 0},
      {"random_uoc_toggle", 6, 3, 40, 8, 2, 1, 1, 6, 10, 12000, stalls, 0, 6},
  };
  unsigned index = 0;
  uint64_t replacements = 0;
  for (const RandomConfig& config : configs) random_test(context, config, index++, replacements);
  if (context.only.empty() || std::string("random_replacements").find(context.only) != std::string::npos) {
    bool good = replacements > 0;
    std::printf("%-34s %s (%llu replacements in the random runs)\n", "random_replacements", good ? "pass" : "FAIL",
                (unsigned long long)replacements);
    context.result.add("random_replacements", good);
  }
}

int run_main(int argc, char** argv) {
  uint64_t seed = 11;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) seed = std::stoull(argv[++i]);
    else if (arg == "--only" && i + 1 < argc) only = argv[++i];
    else if (arg.rfind("+verilator", 0) == 0) continue;
    else {
      std::fprintf(stderr, "usage: %s [--seed N] [--only NAME]\n", argv[0]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);

  Result result;
  Context context{result, seed, only};
  test_lookup_key_fields(context);
  test_two_block_carry(context);
  test_bank_opposite(context);
  test_bank_same(context);
  test_packer_rate(context);
  test_empty_entry(context);
  test_build_then_hit(context);
  test_duplicate(context);
  test_aborts(context);
  test_invalidate_pointer(context);
  test_sfence(context);
  test_fencei(context);
  test_invalidate_next_cycle(context);
  test_notice_sweep(context);
  test_lines(context);
  test_filter(context);
  test_taken_key(context);
  test_abort_partial(context);
  test_after_uoc(context);
  test_reset(context);
  test_prefix_hits(context);
  test_prefix_carry_out(context);
  test_no_cut(context);
  test_replace_longer(context);
  test_replace_read_in_flight(context);
  test_replace_invalidated(context);
  test_replace_sfence(context);
  test_taken_inside_fence_i(context);
  test_buffer_repeat(context);
  test_buffer_write(context);
  test_bank_same_unbuffered(context);
  test_bank_same_one_buffered(context);
  random_tests(context);

  std::printf("test-uop-cache SETS=%u WAYS=%u seed %llu: %d of %d tests pass\n", kSets, kWays,
              (unsigned long long)seed, result.tests - result.failed, result.tests);
  for (const std::string& name : result.failing) std::printf("  failing: %s\n", name.c_str());
  return result.failed || result.tests == 0 ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) { return run_main(argc, argv); }
