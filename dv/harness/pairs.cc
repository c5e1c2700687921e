#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <type_traits>
#include <utility>
#include <vector>

#include "bench.h"
#include "directed.h"

namespace harness {

namespace {

using Symbols = std::map<std::string, uint64_t>;
using StartPair = std::pair<uint64_t, uint64_t>;

constexpr unsigned kSeqCount = 64;
constexpr uint64_t kMinPairs = 3;
// A snoop or fence.i taken at most this many cycles after the cycle in which a
// pair entered I1 meets the pair in I1 or I2.
constexpr uint64_t kNearCycles = 2;
constexpr unsigned kNearRounds = 2;

// PAIR MONITOR PORT
// The pair output is added by the two-block instruction cache. Until a build
// has it, every test here still runs its stream and fails at the end.
template <typename Top, typename = void>
struct HasPairPort : std::false_type {};
template <typename Top>
struct HasPairPort<Top, std::void_t<decltype(std::declval<Top&>().mon_fetch_pair_o)>> : std::true_type {};

template <typename Top>
bool pair_port(const Top& top) {
  if constexpr (HasPairPort<Top>::value)
    return top.mon_fetch_pair_o;
  else
    return false;
}

constexpr bool kPairPort = HasPairPort<Vtk_frontend>::value;

// SETUP HELPERS
Symbols symbols_of(Bench& bench) {
  Symbols symbols;
  std::string error;
  if (!elf_symbols(bench.options.elf, symbols, error)) bench.fail(error);
  return symbols;
}

uint64_t at(Bench& bench, const Symbols& symbols, const std::string& name) {
  auto found = symbols.find(name);
  if (found == symbols.end()) bench.fail("program " + bench.options.elf + " has no symbol " + name);
  return found->second;
}

// Loop branches named in odds are taken with their own probability, every
// other conditional branch with the default.
BranchChoice focused(Bench& bench, const Symbols& symbols, const std::vector<std::pair<const char*, double>>& odds,
                     double others) {
  auto random = std::make_shared<Random>(bench.options.seed * 6151 + 29);
  std::map<uint64_t, double> by_pc;
  for (const auto& [name, taken] : odds) by_pc[at(bench, symbols, name)] = taken;
  return [random, by_pc, others](uint64_t pc, uint64_t) {
    auto found = by_pc.find(pc);
    return random->chance(found == by_pc.end() ? others : found->second);
  };
}

Trace tour_from(Bench& bench, const Symbols& symbols, const char* start, size_t length,
                const std::vector<std::pair<const char*, double>>& odds, double others = 0.3) {
  Trace trace;
  walk(trace, bench.program, at(bench, symbols, start), length, focused(bench, symbols, odds, others));
  return trace;
}

// Every block goes to the legacy path.
void legacy_only(Bench& bench) { bench.options.uoc = false; }

// An instruction cache data macro is named g_way[N].g_bank[B].u_data, and
// data bank B holds the halves of lines whose PA bit 5 is B at row set.
int bank_of(const std::string& name) {
  size_t found = name.find("g_bank[");
  return found == std::string::npos ? -1 : std::atoi(name.c_str() + found + 7);
}

int way_of(const std::string& name) {
  size_t found = name.find("g_way[");
  return found == std::string::npos ? -1 : std::atoi(name.c_str() + found + 6);
}

// TRANSLATED PAGES
// In ASID 1 the code pages 0x10 to 0x1f map to a permutation of PA pages
// 0x30 to 0x3f, so two neighbouring VA pages are never neighbours in PA.
constexpr uint64_t kFirstVpn = 0x10;
constexpr uint64_t kLastVpn = 0x1f;

uint64_t mapped_ppn(uint64_t vpn) { return 0x30 | ((vpn & 0xf) ^ 0x5); }

void translate_pages(Bench& bench) {
  for (uint64_t vpn = kFirstVpn; vpn <= kLastVpn; vpn++) {
    std::vector<uint8_t> page(tk::kPageBytes);
    for (uint64_t i = 0; i < tk::kPageBytes; i++) page[i] = bench.program.byte((vpn << 12) + i);
    bench.memory.write(mapped_ppn(vpn) << 12, page);
  }
  bench.translate = [](const Context& context, uint64_t vpn) {
    Translation result;
    if (!context.xlate) {
      result.ppn = vpn;
    } else if (context.asid != 1 || vpn < kFirstVpn || vpn > kLastVpn) {
      result.fault = kFaultPage;
    } else {
      result.ppn = mapped_ppn(vpn);
    }
    return result;
  };
}

Trace translated_start(Bench& bench) {
  Trace trace;
  trace.add(bench.program.entry, 2);
  Special special;
  special.set_context = true;
  special.context.asid = 1;
  special.context.xlate = true;
  special.name = "enter ASID 1";
  trace.special[0] = special;
  return trace;
}

// PAIR MONITOR
// Reads the monitor ports before each clock edge. Every pair that the
// instruction cache takes into I1 must be two consecutive blocks whose reads
// cannot collide and neither of which faults. A block taken into I1 must
// never be delivered from the micro-op cache, and no block may deliver more
// micro-ops than the model gives it.
class PairMonitor {
 public:
  explicit PairMonitor(Bench& bench) : bench_(bench) {}

  std::function<void(const Block& older, const Block& younger)> on_pair;
  std::function<void()> after_sample;
  std::function<void(const ModelUop&, const Block&, bool correct)> on_uop;

  uint64_t fetches = 0;  // cycles in which I1 takes a block
  uint64_t blocks = 0;   // blocks taken into I1
  uint64_t pairs = 0;
  uint64_t same_window = 0, same_line = 0, across_lines = 0, across_pages = 0;
  uint64_t carry_pairs = 0;  // the younger block has carry-in
  uint64_t empty_pairs = 0;  // either block holds no micro-op
  uint64_t again = 0;        // a block taken into I1 a second time
  uint64_t unknown = 0;      // a seq the FTQ mirror does not hold
  std::map<StartPair, uint64_t> by_start;

  void attach() {
    bench_.on_sample = [this] {
      sample();
      if (after_sample) after_sample();
    };
    bench_.on_uop = [this](const ModelUop& uop, const Block& block, bool correct) {
      uop_taken(uop, block);
      if (on_uop) on_uop(uop, block, correct);
    };
  }

  uint64_t count(uint64_t older, uint64_t younger) const {
    auto found = by_start.find({older, younger});
    return found == by_start.end() ? 0 : found->second;
  }

  void require(const Symbols& symbols, const char* older, const char* younger, uint64_t minimum = kMinPairs) {
    uint64_t seen = count(at(bench_, symbols, older), at(bench_, symbols, younger));
    if (seen < minimum)
      bench_.fail(std::string("blocks at ") + older + " and " + younger + " entered I1 together " +
                  std::to_string(seen) + " times, fewer than " + std::to_string(minimum));
  }

  void require_port() {
    if (!kPairPort)
      bench_.fail("the design has no mon_fetch_pair_o, so no pair into I1 can be seen");
    if (pairs == 0) bench_.fail("no two blocks ever entered I1 together");
  }

  void print(const std::string& name) const {
    std::printf("PAIRS %s: %" PRIu64 " blocks into I1 in %" PRIu64 " cycles, %" PRIu64 " pairs (%" PRIu64
                " in one window, %" PRIu64 " in one line, %" PRIu64 " across lines, %" PRIu64
                " across pages, %" PRIu64 " with carry-in, %" PRIu64 " with an empty block), %" PRIu64
                " blocks into I1 again%s\n",
                name.c_str(), blocks, fetches, pairs, same_window, same_line, across_lines, across_pages,
                carry_pairs, empty_pairs, again, kPairPort ? "" : ", no pair port");
  }

 private:
  void sample() {
    Vtk_frontend& d = bench_.dut();
    if (!d.rst_ni) return;
    bool first = d.mon_fetch_o;
    bool second = pair_port(d);
    if (second && !first) bench_.fail("mon_fetch_pair_o is high without mon_fetch_o");
    if (!first) return;
    fetches++;
    blocks += second ? 2 : 1;
    unsigned seq = unsigned(d.mon_fetch_seq_o);
    const Block* older = bench_.live_block(seq);
    if (older) fetched(*older);
    else unknown++;
    if (!second) return;

    unsigned next = (seq + 1) % kSeqCount;
    const Block* younger = bench_.live_block(next);
    if (!older || !younger)
      bench_.fail("pair into I1 of seq " + std::to_string(seq) + " and " + std::to_string(next) +
                  ", which the FTQ does not hold");
    fetched(*younger);
    check(*older, *younger);
    if (on_pair) on_pair(*older, *younger);
  }

  void fetched(const Block& block) {
    if (!fetched_.insert(block.uid).second) again++;
  }

  void check(const Block& older, const Block& younger) {
    uint64_t pa_old = bench_.pa_of(older.context, older.start_pc);
    uint64_t pa_young = bench_.pa_of(younger.context, younger.start_pc);
    std::string which = "pair of seq " + std::to_string(older.seq) + " at " + hex(older.start_pc) + " (PA " +
                        hex(pa_old) + ") and seq " + std::to_string(younger.seq) + " at " +
                        hex(younger.start_pc) + " (PA " + hex(pa_young) + ")";
    if (older.fault || younger.fault) bench_.fail(which + " holds a block whose translation faults");
    bool one_line = (pa_old >> 6) == (pa_young >> 6);
    bool apart = (((pa_old >> 6) ^ (pa_young >> 6)) & 1) && (((pa_old >> 5) ^ (pa_young >> 5)) & 1);
    if (!one_line && !apart)
      bench_.fail(which + ": the lines differ and share a set parity or a data bank, so the reads collide");

    pairs++;
    by_start[{older.start_pc, younger.start_pc}]++;
    if ((pa_old >> 5) == (pa_young >> 5))
      same_window++;
    else if (one_line)
      same_line++;
    else
      across_lines++;
    if ((older.start_pc >> 12) != (younger.start_pc >> 12)) across_pages++;
    if (younger.carry) carry_pairs++;
    if (older.uops == 0 || younger.uops == 0) empty_pairs++;
  }

  void uop_taken(const ModelUop& uop, const Block& block) {
    if (bench_.last_path() && fetched_.count(block.uid))
      bench_.fail("block seq " + std::to_string(block.seq) + " at " + hex(block.start_pc) +
                  " was taken into I1 and delivered from the micro-op cache: " + uop.str());
    uint64_t& taken = delivered_[block.uid];
    if (++taken > block.uops)
      bench_.fail("block seq " + std::to_string(block.seq) + " at " + hex(block.start_pc) + " delivered " +
                  std::to_string(taken) + " micro-ops, the model gives it " + std::to_string(block.uops) +
                  ": " + uop.str());
  }

  Bench& bench_;
  std::set<uint64_t> fetched_;
  std::unordered_map<uint64_t, uint64_t> delivered_;
};

// PLACEMENT
// A walk that stays in one case most of the time, with rename stalls and a
// few planted mispredictions, so that blocks back up behind I1 and pairs
// can form. Each wanted pair of block starts must enter I1 together.
struct Want {
  const char* older;
  const char* younger;
};

struct Placement {
  const char* start;
  std::vector<std::pair<const char*, double>> odds;
  std::vector<Want> wants;
  bool translated = false;
  size_t length = 16000;
};

using MonitorStep = std::function<void(PairMonitor&, const Symbols&)>;

void placement(Bench& bench, const char* name, const Placement& setup, const MonitorStep& after = {},
               const MonitorStep& before = {}) {
  legacy_only(bench);
  Symbols symbols = symbols_of(bench);
  Trace trace;
  if (setup.translated) {
    translate_pages(bench);
    trace = translated_start(bench);
  }
  walk(trace, bench.program, at(bench, symbols, setup.start), setup.length,
       focused(bench, symbols, setup.odds, 0.3));
  bench.use_trace(trace);
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.3;
  PairMonitor monitor(bench);
  monitor.attach();
  if (before) before(monitor, symbols);
  bench.execute(name);
  monitor.print(name);
  monitor.require_port();
  for (const Want& want : setup.wants) monitor.require(symbols, want.older, want.younger);
  if (after) after(monitor, symbols);
}

// TESTS
// The instruction cache reads a pair in one window as one bank read, so in
// the cycle such a pair enters I1 at most one data row may be read.
void pair_window(Bench& bench) {
  Placement setup;
  setup.start = "win_a";
  setup.odds = {{"win_loop", 0.95}};
  setup.wants = {{"win_a", "win_b"}, {"win_b", "win_c"}};
  struct Reads {
    uint64_t pair_cycle = ~uint64_t(0);
    std::set<std::string> rows;  // data rows read in the cycle of a pair in one window
    uint64_t checked = 0;
    uint64_t wide = 0;
    uint64_t single = 0;
  };
  auto reads = std::make_shared<Reads>();
  MonitorStep before = [&bench, reads](PairMonitor& monitor, const Symbols&) {
    monitor.on_pair = [&bench, reads](const Block& older, const Block& younger) {
      if ((bench.pa_of(older.context, older.start_pc) >> 5) != (bench.pa_of(younger.context, younger.start_pc) >> 5))
        return;
      reads->pair_cycle = bench.now();
      reads->rows.clear();
      reads->checked++;
    };
    monitor.after_sample = [&bench, reads] {
      if (reads->pair_cycle + 1 != bench.now()) return;
      if (reads->rows.size() > 1) reads->wide++;
      if (reads->rows.size() == 1) reads->single++;
    };
    bench.upset_hook = [&bench, reads](const char* name, int row, int) {
      std::string text = name;
      if (reads->pair_cycle != bench.now() || !Bench::is_icache_data(text)) return -1;
      reads->rows.insert(std::to_string(way_of(text)) + "." + std::to_string(bank_of(text)) + "." + std::to_string(row));
      return -1;
    };
  };
  MonitorStep after = [&bench, reads](PairMonitor& monitor, const Symbols&) {
    std::printf("pair_window: %" PRIu64 " pairs in one window, %" PRIu64 " of them with more than one data row read "
                "in their I1 cycle, CNT_IC_DATA_READS %" PRIu64 " for %" PRIu64 " blocks into I1\n",
                reads->checked, reads->wide, bench.final_register(reg::kIcDataReads), monitor.blocks);
    if (reads->wide)
      bench.fail(std::to_string(reads->wide) + " pairs in one window read more than one data row in their I1 cycle");
    if (!reads->single) bench.fail("no pair in one window was seen reading its data row in its I1 cycle");
  };
  placement(bench, "pair_window", setup, after, before);
}

void pair_line_halves(Bench& bench) {
  Placement setup;
  setup.start = "halves";
  setup.odds = {{"halves_loop", 0.95}};
  setup.wants = {{"halves", "halves_upper"}};
  placement(bench, "pair_line_halves", setup);
}

void pair_line_cross(Bench& bench) {
  Placement setup;
  setup.start = "cross";
  setup.odds = {{"cross_loop", 0.95}};
  setup.wants = {{"cross", "cross_next"}, {"cross_far", "cross"}};
  placement(bench, "pair_line_cross", setup);
}

void pair_page_cross(Bench& bench) {
  Placement setup;
  setup.start = "page_last";
  setup.odds = {{"page_loop", 0.95}};
  setup.wants = {{"page_last", "page_first"}};
  setup.translated = true;
  placement(bench, "pair_page_cross", setup, [&bench](PairMonitor& monitor, const Symbols&) {
    if (monitor.across_pages < kMinPairs)
      bench.fail("only " + std::to_string(monitor.across_pages) + " pairs across a page boundary");
  });
}

// REPLAY EVIDENCE
// A block read in a mispredicted way is read again in another way of its
// set, so its data row is read in two ways within a few cycles of the pair
// entering I1. Only the watched block's data row of its own bank counts.
struct ReplayWatch {
  uint64_t cycle = ~uint64_t(0);  // I1 cycle of the watched pair
  int bank = -1;
  int row = -1;
  std::set<int> ways;
  bool seen = false;
  uint64_t pairs = 0;
  uint64_t replays = 0;
};

constexpr uint64_t kReplayCycles = 8;

MonitorStep watch_replays(Bench& bench, std::shared_ptr<ReplayWatch> watch, const char* older, const char* younger,
                          bool watch_older) {
  return [&bench, watch, older, younger, watch_older](PairMonitor& monitor, const Symbols& symbols) {
    uint64_t older_pc = at(bench, symbols, older);
    uint64_t younger_pc = at(bench, symbols, younger);
    monitor.on_pair = [&bench, watch, older_pc, younger_pc, watch_older](const Block& first, const Block& second) {
      if (first.start_pc != older_pc || second.start_pc != younger_pc) return;
      if (watch->cycle != ~uint64_t(0) && bench.now() <= watch->cycle + kReplayCycles) return;
      const Block& block = watch_older ? first : second;
      uint64_t pa = bench.pa_of(block.context, block.start_pc);
      watch->cycle = bench.now();
      watch->bank = int((pa >> 5) & 1);
      watch->row = int((pa >> 6) & 255);
      watch->ways.clear();
      watch->seen = false;
      watch->pairs++;
    };
    bench.upset_hook = [&bench, watch](const char* name, int row, int) {
      if (watch->cycle == ~uint64_t(0) || bench.now() > watch->cycle + kReplayCycles) return -1;
      std::string text = name;
      if (!Bench::is_icache_data(text) || row != watch->row || bank_of(text) != watch->bank) return -1;
      watch->ways.insert(way_of(text));
      if (watch->ways.size() > 1 && !watch->seen) {
        watch->seen = true;
        watch->replays++;
      }
      return -1;
    };
  };
}

MonitorStep require_replays(Bench& bench, std::shared_ptr<ReplayWatch> watch, const char* which) {
  return [&bench, watch, which](PairMonitor&, const Symbols&) {
    std::printf("%s: %" PRIu64 " pairs watched, %" PRIu64 " with the %s block's data row read in two ways\n",
                bench.options.test.c_str(), watch->pairs, watch->replays, which);
    if (watch->replays < kMinPairs)
      bench.fail("the " + std::string(which) + " block of a pair was read again in another way only " +
                 std::to_string(watch->replays) + " times, so its way prediction was seldom wrong");
  };
}

// The way predictor of the older block's set always points at another line,
// so the older block replays while the younger one reads the right way.
void pair_replay_older(Bench& bench) {
  Placement setup;
  setup.start = "old_a";
  setup.odds = {{"old_loop", 0.97}};
  setup.wants = {{"old_a", "old_b"}};
  auto watch = std::make_shared<ReplayWatch>();
  placement(bench, "pair_replay_older", setup, require_replays(bench, watch, "older"),
            watch_replays(bench, watch, "old_a", "old_b", true));
}

void pair_replay_younger(Bench& bench) {
  Placement setup;
  setup.start = "young_a";
  setup.odds = {{"young_loop", 0.97}};
  setup.wants = {{"young_a", "young_b"}};
  auto watch = std::make_shared<ReplayWatch>();
  placement(bench, "pair_replay_younger", setup, require_replays(bench, watch, "younger"),
            watch_replays(bench, watch, "young_a", "young_b", false));
}

// The loop pairs strad_a with the block behind it, which carries strad_one
// in from the lower window. The block after that starts at the head of the
// legacy issue queue only by chance, so every second pass retires
// strad_point as a redirect point. Rename then restarts at strad_entry with
// the fetch buffer empty, and that block heads the queue with every credit
// free and the block behind it carrying strad_two in from the next line.
void pair_straddle(Bench& bench) {
  const unsigned kEvery = 2;  // passes over strad_point between redirect points
  Placement setup;
  setup.start = "strad_a";
  setup.odds = {{"strad_loop", 0.95}};
  setup.wants = {{"strad_a", "strad_window_b"}, {"strad_entry", "strad_window_c"}};
  struct State {
    unsigned points = 0;
    uint64_t loop_pairs = 0;  // strad_window_b and strad_window_c without a redirect
    std::map<uint64_t, uint64_t> straddlers;  // strad_two taken, by younger block of an entry pair
  };
  auto state = std::make_shared<State>();

  MonitorStep before = [&bench, state, kEvery](PairMonitor& monitor, const Symbols& symbols) {
    uint64_t point = at(bench, symbols, "strad_point");
    uint64_t entry = at(bench, symbols, "strad_entry");
    uint64_t window_b = at(bench, symbols, "strad_window_b");
    uint64_t window_c = at(bench, symbols, "strad_window_c");
    uint64_t straddler = at(bench, symbols, "strad_two");
    Special special;
    special.name = "straddle point";
    bench.stop_after_special = true;
    unsigned passes = 0;
    for (size_t i = 0; i + 1 < bench.trace.size(); i++) {
      if (bench.trace.pc[i] != point || bench.trace.pc[i + 1] != entry) continue;
      if (passes++ % kEvery) continue;
      bench.trace.special[i] = special;
      state->points++;
    }

    monitor.on_pair = [state, entry, window_b, window_c](const Block& older, const Block& younger) {
      if (older.start_pc == window_b && younger.start_pc == window_c) state->loop_pairs++;
      if (older.start_pc == entry && younger.start_pc == window_c && older.correct && younger.correct)
        state->straddlers[younger.uid] = 0;
    };
    monitor.on_uop = [&bench, state, straddler](const ModelUop& uop, const Block& block, bool correct) {
      if (!correct || uop.pc != straddler) return;
      auto found = state->straddlers.find(block.uid);
      if (found == state->straddlers.end()) return;
      if (++found->second > 1)
        bench.fail("straddler at " + hex(straddler) + " of the younger block seq " + std::to_string(block.seq) +
                   " was taken twice");
    };
  };

  MonitorStep after = [&bench, state](PairMonitor& monitor, const Symbols&) {
    uint64_t delivered = 0;
    for (const auto& [uid, taken] : state->straddlers) delivered += taken == 1;
    std::printf("pair_straddle: %u redirect points, %zu pairs entered at strad_entry, %" PRIu64
                " of them with the straddler taken once, %" PRIu64 " pairs of the loop across the line\n",
                state->points, state->straddlers.size(), delivered, state->loop_pairs);
    if (monitor.carry_pairs < kMinPairs)
      bench.fail("only " + std::to_string(monitor.carry_pairs) + " pairs whose younger block has carry-in");
    if (delivered < kMinPairs)
      bench.fail("the straddler across the line of a pair was taken from its younger block only " +
                 std::to_string(delivered) + " times");
  };
  placement(bench, "pair_straddle", setup, after, before);
}

void pair_empty_block(Bench& bench) {
  Placement setup;
  setup.start = "empty_a";
  setup.odds = {{"empty_loop", 0.95}};
  setup.wants = {{"empty_a", "empty_one"}, {"empty_one", "empty_window_b1"}, {"empty_two", "empty_window_b2"}};
  placement(bench, "pair_empty_block", setup);
}

// R15: the second block of a pair in one window is the same loop block
// again, and must not take the dangling halfword at halfword 15 as its carry.
void pair_tight_loop(Bench& bench) {
  Placement setup;
  setup.start = "tight";
  setup.odds = {{"tight_loop", 0.9}};
  setup.wants = {{"tight", "tight"}};
  auto straddlers = std::make_shared<uint64_t>(0);
  MonitorStep before = [&bench, straddlers](PairMonitor& monitor, const Symbols& symbols) {
    uint64_t straddler = at(bench, symbols, "tight_strad");
    monitor.on_uop = [straddlers, straddler](const ModelUop& uop, const Block&, bool correct) {
      if (correct && uop.pc == straddler) (*straddlers)++;
    };
  };
  MonitorStep after = [&bench, straddlers](PairMonitor&, const Symbols&) {
    if (*straddlers < kMinPairs)
      bench.fail("the straddler after the tight loop was delivered only " + std::to_string(*straddlers) + " times");
  };
  placement(bench, "pair_tight_loop", setup, after, before);
}

// Both lines of a pair are snooped out at a redirect point on the last
// filler instruction, whose block shares the older block's line and is
// delivered before the snoops. The predictor stops after that block, so
// rename's redirect after the acks brings the pair in first, with both lines
// absent and every credit free. The older block's miss must reach L2 first,
// and the pair must enter I1 with both lines absent in at least one round.
void pair_double_miss(Bench& bench) {
  const unsigned kRounds = 12;
  const unsigned kEvery = 2;  // passes over the filler's end between redirect points
  legacy_only(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t older = at(bench, symbols, "dm_a");
  uint64_t younger = at(bench, symbols, "dm_b");
  bench.use_trace(tour_from(bench, symbols, "dm_fill", 60000, {{"dm_loop", 0.95}}));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  bench.stop_after_special = true;
  uint64_t older_line = bench.line_of(bench.trace.initial, older);
  uint64_t younger_line = bench.line_of(bench.trace.initial, younger);

  enum class Step { kIdle, kStart, kSnoop, kArmed };
  struct State {
    Step step = Step::kIdle;
    unsigned rounds = 0;
    unsigned points = 0;
    uint64_t since = 0;
    uint64_t redirects = 0;
    bool pair = false;
    std::vector<uint64_t> requests;
    unsigned both_pairs = 0;
    unsigned ordered = 0;
  };
  auto state = std::make_shared<State>();
  PairMonitor monitor(bench);
  monitor.attach();

  // REDIRECT POINTS
  // A round starts only when the last one is over. The predictor is held
  // from the point until rename's redirect, because the snoop's resync
  // would otherwise send it down a wrong path through both lines.
  Special point;
  point.name = "double-miss point";
  point.action = [state, kRounds](Bench& b) {
    State& s = *state;
    if (s.step != Step::kIdle || s.rounds >= kRounds || b.snoop_busy()) return;
    s.step = Step::kStart;
    s.redirects = b.redirects();
    b.predictor_hold = true;
    b.push_step([state] { return state->step == Step::kArmed; });
  };
  unsigned passes = 0;
  for (size_t i = 0; i + 1 < bench.trace.size(); i++) {
    if (bench.trace.pc[i + 1] != older || bench.trace.pc[i] + bench.trace.length[i] != older) continue;
    if (passes++ % kEvery == 0) {
      bench.trace.special[i] = point;
      state->points++;
    }
  }

  // The first snoop goes out from the next cycle's inputs, because a snoop
  // sent from a micro-op callback would count as taken before the design
  // saw it.
  bench.on_cycle = [&bench, state, older_line, younger_line] {
    State& s = *state;
    if (bench.predictor_hold && s.step == Step::kArmed && bench.redirects() > s.redirects)
      bench.predictor_hold = false;
    if (s.step != Step::kStart || bench.snoop_busy()) return;
    s.step = Step::kSnoop;
    bench.note("snoop both lines of the pair");
    bench.send_snoop(older_line, {}, [&bench, state, younger_line] {
      bench.send_snoop(younger_line, {}, [&bench, state] {
        state->step = Step::kArmed;
        state->since = bench.now();
        state->pair = false;
        state->requests.clear();
      });
    });
  };

  monitor.on_pair = [&bench, state, older, younger](const Block& first, const Block& second) {
    State& s = *state;
    if (s.step == Step::kArmed) bench.note("pair into I1 at " + hex(first.start_pc) + " and " + hex(second.start_pc));
    if (s.step == Step::kArmed && s.requests.empty() && first.start_pc == older && second.start_pc == younger)
      s.pair = true;
  };

  monitor.after_sample = [&bench, state, older_line, younger_line, kRounds] {
    State& s = *state;
    if (s.step != Step::kArmed) return;
    Vtk_frontend& d = bench.dut();
    uint64_t line = d.l2_req_line_o;
    if (d.l2_req_valid_o && d.l2_req_ready_i && (line == older_line || line == younger_line))
      s.requests.push_back(line);
    bool complete = std::count(s.requests.begin(), s.requests.end(), older_line) &&
                    std::count(s.requests.begin(), s.requests.end(), younger_line);
    if (!complete && bench.now() < s.since + 3000) return;
    if (complete && s.requests[0] != older_line)
      bench.fail("after both lines of a pair were dropped, the younger block's line " + hex(younger_line) +
                 " went to L2 before the older block's line " + hex(older_line));
    if (complete) s.ordered++;
    if (complete && s.pair) s.both_pairs++;
    bench.predictor_hold = false;
    s.rounds++;
    s.step = Step::kIdle;
    if (s.rounds == kRounds) bench.end_trace(4000);
  };

  bench.execute("pair_double_miss");
  monitor.print("pair_double_miss");
  std::printf("pair_double_miss: %u redirect points, %u rounds, %u with both lines refetched, %u with the pair in "
              "I1 before either request\n",
              state->points, state->rounds, state->ordered, state->both_pairs);
  monitor.require_port();
  if (state->rounds < kRounds) bench.fail("only " + std::to_string(state->rounds) + " rounds");
  if (state->ordered < kRounds / 2)
    bench.fail("both lines were refetched in only " + std::to_string(state->ordered) + " rounds");
  if (state->both_pairs == 0) bench.fail("the two blocks never entered I1 together with both lines absent");
}

// An upset in the data row that the younger block of a pair reads, from the
// cycle the pair enters I1. The younger block misses and is fetched again
// from L2, and the stream stays whole.
void pair_parity_younger(Bench& bench) {
  const unsigned kInjections = 8;
  legacy_only(bench);
  Symbols symbols = symbols_of(bench);
  bench.use_trace(tour_from(bench, symbols, "cross", 40000, {{"cross_loop", 0.9}, {"win_loop", 0.8}}));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.3;

  struct State {
    uint64_t since = 0;
    uint64_t cycle = ~uint64_t(0);
    int row = -1;
    int bank = -1;
    std::set<int> ways;
    uint64_t line = 0;
    unsigned injected = 0;
    std::map<uint64_t, unsigned> lines;  // upsets by younger block's line
    uint64_t last_line = 0;
  };
  auto state = std::make_shared<State>();
  PairMonitor monitor(bench);
  monitor.attach();

  // Only cross and cross_next are younger blocks whose set holds no other
  // line, so the upset lands in the way that is read and checked.
  std::pair<uint64_t, uint64_t> targets = {at(bench, symbols, "cross"), at(bench, symbols, "cross_next")};
  monitor.on_pair = [&bench, state, targets, kInjections](const Block& older, const Block& younger) {
    State& s = *state;
    if (s.injected >= kInjections || s.row >= 0 || bench.now() < s.since + 400 || bench.finished()) return;
    s.ways.clear();
    if (!older.correct || !younger.correct || older.line == younger.line) return;
    if (younger.start_pc != targets.first && younger.start_pc != targets.second) return;
    unsigned set_older = unsigned(older.line & 255), set_younger = unsigned(younger.line & 255);
    if (set_older == set_younger) return;
    s.cycle = bench.now();
    s.row = int(set_younger);
    s.bank = int((bench.pa_of(younger.context, younger.start_pc) >> 5) & 1);
    s.line = younger.line;
  };

  // The first read may be of a mispredicted way, which holds no line of
  // this set and is never checked, so the row is upset once in every way
  // read within eight cycles, and the way that holds the line is among them.
  bench.upset_hook = [&bench, state, kInjections](const char* name, int row, int width) {
    State& s = *state;
    if (s.row < 0) return -1;
    if (bench.now() > s.cycle + 8) {
      s.row = -1;
      s.ways.clear();
      return -1;
    }
    std::string text = name;
    if (!Bench::is_icache_data(text) || row != s.row || bank_of(text) != s.bank) return -1;
    int way = way_of(text);
    if (s.ways.count(way)) return -1;
    s.ways.insert(way);
    if (s.ways.size() == 1) {
      s.injected++;
      s.lines[s.line]++;
      s.last_line = s.line;
      s.since = bench.now();
      if (s.injected == kInjections) bench.end_trace(6000);
    }
    bench.note("upset in way " + std::to_string(way) + " of the younger block's data row " + std::to_string(row) +
               " of line " + hex(s.line));
    return int(bench.random.range(0, uint64_t(width - 1)));
  };

  bench.execute("pair_parity_younger");
  monitor.print("pair_parity_younger");
  uint64_t errors = bench.final_register(reg::kParityErrors);
  uint64_t info = bench.final_register(reg::kErrinfo);
  std::printf("pair_parity_younger: %u upsets, CNT_PARITY_ERRORS %" PRIu64 ", ERRINFO %s\n", state->injected,
              errors, hex(info).c_str());
  monitor.require_port();
  if (state->injected < kInjections)
    bench.fail("only " + std::to_string(state->injected) + " upsets in a younger block's data row");
  if (errors < state->injected)
    bench.fail("CNT_PARITY_ERRORS reads " + std::to_string(errors) + " after " + std::to_string(state->injected) +
               " upsets");
  if (!(info & 1) || !((info >> 1) & 1))
    bench.fail("ERRINFO " + hex(info) + " does not name a data array error");
  uint64_t named = (info >> 6) & ((uint64_t(1) << 38) - 1);
  if (named != state->last_line)
    bench.fail("ERRINFO names line " + hex(named) + ", the last upset was in line " + hex(state->last_line));
  for (const auto& [line, count] : state->lines)
    if (bench.l2_requests(line) < count + 1)
      bench.fail("line " + hex(line) + " was requested from L2 " + std::to_string(bench.l2_requests(line)) +
                 " times after " + std::to_string(count) + " upsets");
}

// A snoop of the older or the younger line of a pair, sent in the cycle the
// pair enters I1 or up to two cycles later. Rename is held from the snoop to
// its ack and the line gets new bytes when the snoop is taken, so every
// micro-op taken after the ack must carry them. Both blocks are retained,
// so the snoop must resync before its ack.
void pair_snoop(Bench& bench) {
  const unsigned kRounds = 16;
  legacy_only(bench);
  Symbols symbols = symbols_of(bench);
  bench.use_trace(tour_from(bench, symbols, "cross", 60000, {{"cross_loop", 0.8}, {"strad_loop", 0.8}}));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.3;

  struct State {
    bool busy = false;
    uint64_t since = 0;
    uint64_t due = ~uint64_t(0);
    uint64_t line = 0;
    uint64_t accepted = 0;
    uint64_t pair_cycle = 0;
    unsigned rounds = 0;
    unsigned younger_rounds = 0;
    unsigned near[2] = {0, 0};  // snoops taken within two cycles of the pair's I1 cycle, older and younger line
    std::map<uint64_t, unsigned> delays;
  };
  auto state = std::make_shared<State>();
  PairMonitor monitor(bench);
  monitor.attach();

  monitor.on_pair = [&bench, state](const Block& older, const Block& younger) {
    State& s = *state;
    if (s.busy || bench.now() < s.since + 300 || bench.snoop_busy() || bench.trapped() || bench.finished()) return;
    if (older.line == younger.line || !older.correct || !younger.correct) return;
    s.busy = true;
    s.pair_cycle = bench.now();
    bool young = s.rounds % 2;
    s.line = young ? younger.line : older.line;
    s.due = bench.now() + bench.random.range(0, 2);
    bench.rename_hold = true;
  };

  bench.on_cycle = [&bench, state, kRounds] {
    State& s = *state;
    if (!s.busy || bench.now() < s.due) return;
    s.due = ~uint64_t(0);
    uint64_t line = s.line;
    bench.note("snoop of line " + hex(line) + " behind a pair");
    bench.send_snoop(
        line,
        [&bench, state, line] {
          State& t = *state;
          t.accepted = bench.now();
          uint64_t delay = t.accepted - t.pair_cycle;
          t.delays[delay]++;
          if (delay <= kNearCycles) t.near[t.rounds % 2]++;
          mutate_line(bench, line, bench.trace.initial);
        },
        [&bench, state, kRounds] {
          State& t = *state;
          if (bench.last_resync_cycle() < t.accepted)
            bench.fail("snoop of line " + hex(t.line) + " of a pair in flight was acked without a resync");
          if (t.rounds % 2) t.younger_rounds++;
          t.rounds++;
          t.busy = false;
          t.since = bench.now();
          bench.rename_hold = false;
          if (t.rounds == kRounds) bench.end_trace(4000);
        });
  };

  bench.execute("pair_snoop");
  monitor.print("pair_snoop");
  std::printf("pair_snoop: %u snoops, %u of the younger block's line, %u of the older and %u of the younger line "
              "taken within %u cycles of the pair's I1 cycle, delays",
              state->rounds, state->younger_rounds, state->near[0], state->near[1], unsigned(kNearCycles));
  for (const auto& [delay, count] : state->delays) std::printf(" %" PRIu64 ":%u", delay, count);
  std::printf("\n");
  monitor.require_port();
  if (state->rounds < kRounds) bench.fail("only " + std::to_string(state->rounds) + " snoops behind a pair");
  for (unsigned young = 0; young < 2; young++)
    if (state->near[young] < kNearRounds)
      bench.fail("only " + std::to_string(state->near[young]) + " snoops of the " + (young ? "younger" : "older") +
                 " line were taken while the pair was in I1 or I2");
}

// A fence.i requested in the cycle a pair enters I1 or up to two cycles
// later, over code with new bytes. Rename is held until the fence.i is done,
// and the core then redirects.
void pair_fence_i(Bench& bench) {
  const unsigned kRounds = 8;
  legacy_only(bench);
  Symbols symbols = symbols_of(bench);
  bench.use_trace(tour_from(bench, symbols, "cross", 60000, {{"cross_loop", 0.8}, {"win_loop", 0.8}}));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.3;
  std::set<uint64_t> lines = trace_lines(bench);

  struct State {
    bool busy = false;
    uint64_t since = 0;
    uint64_t due = ~uint64_t(0);
    uint64_t pair_cycle = 0;
    bool requested = false;
    unsigned rounds = 0;
    unsigned near = 0;  // fence.i taken within two cycles of the pair's I1 cycle
    std::map<uint64_t, unsigned> delays;
  };
  auto state = std::make_shared<State>();
  PairMonitor monitor(bench);
  monitor.attach();

  monitor.on_pair = [&bench, state](const Block&, const Block&) {
    State& s = *state;
    if (s.busy || bench.now() < s.since + 500 || bench.trapped() || bench.finished() || !bench.fence_idle()) return;
    s.busy = true;
    s.pair_cycle = bench.now();
    s.due = bench.now() + bench.random.range(0, 2);
  };

  // The fence.i shows as open from the cycle after the one it was taken in.
  bench.on_cycle = [&bench, state, lines, kRounds] {
    State& s = *state;
    if (s.requested && !bench.fence_idle() && bench.fence_open()) {
      s.requested = false;
      uint64_t delay = bench.now() - 1 - s.pair_cycle;
      s.delays[delay]++;
      if (delay <= kNearCycles) s.near++;
    }
    if (!s.busy || bench.now() < s.due) return;
    s.due = ~uint64_t(0);
    bench.rename_hold = true;
    for (uint64_t line : lines) mutate_line(bench, line, bench.trace.initial);
    bench.note("fence.i behind a pair");
    s.requested = true;
    bench.request_fence_i([&bench, state, kRounds] {
      bench.redirect_now();
      bench.rename_hold = false;
      State& t = *state;
      t.rounds++;
      t.busy = false;
      t.since = bench.now();
      if (t.rounds == kRounds) bench.end_trace(4000);
    });
  };

  bench.execute("pair_fence_i");
  monitor.print("pair_fence_i");
  std::printf("pair_fence_i: %u rounds, %u taken within %u cycles of the pair's I1 cycle, delays", state->rounds,
              state->near, unsigned(kNearCycles));
  for (const auto& [delay, count] : state->delays) std::printf(" %" PRIu64 ":%u", delay, count);
  std::printf("\n");
  monitor.require_port();
  if (state->rounds < kRounds) bench.fail("only " + std::to_string(state->rounds) + " fence.i rounds");
  if (state->near < kNearRounds)
    bench.fail("only " + std::to_string(state->near) + " fence.i requests were taken while the pair was in I1 or I2");
}

// A redirect 1 to 12 cycles after a pair enters I1, so that it meets the
// pair in I2, P, X, D1, D2, the queue and rename. Planted mispredictions
// add redirects at other points.
void pair_redirect(Bench& bench) {
  const unsigned kOffsets = 12;
  const unsigned kEach = 3;
  legacy_only(bench);
  Symbols symbols = symbols_of(bench);
  bench.use_trace(tour_from(bench, symbols, "win_a", 60000, {{"cross_loop", 0.8}, {"win_loop", 0.8}}));
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.25;

  struct State {
    uint64_t due = ~uint64_t(0);
    uint64_t since = 0;
    unsigned next = 0;
    std::vector<unsigned> done = std::vector<unsigned>(12, 0);
    unsigned placed = 0;
  };
  auto state = std::make_shared<State>();
  PairMonitor monitor(bench);
  monitor.attach();

  monitor.on_pair = [&bench, state](const Block& older, const Block&) {
    State& s = *state;
    if (s.due != ~uint64_t(0) || bench.now() < s.since + 60 || !older.correct || bench.diverged() ||
        bench.trapped() || bench.finished())
      return;
    s.due = bench.now() + s.next;
  };

  bench.on_cycle = [&bench, state, kOffsets, kEach] {
    State& s = *state;
    if (s.due == ~uint64_t(0) || bench.now() < s.due) return;
    s.due = ~uint64_t(0);
    s.since = bench.now();
    if (bench.diverged() || bench.trapped() || bench.finished()) return;
    bench.redirect_now();
    bench.note("redirect " + std::to_string(s.next) + " cycles after a pair");
    s.done[s.next]++;
    s.placed++;
    s.next = (s.next + 1) % kOffsets;
    if (s.placed == kOffsets * kEach) bench.end_trace(4000);
  };

  bench.execute("pair_redirect");
  monitor.print("pair_redirect");
  monitor.require_port();
  for (unsigned offset = 0; offset < kOffsets; offset++)
    if (state->done[offset] < kEach)
      bench.fail("only " + std::to_string(state->done[offset]) + " redirects " + std::to_string(offset) +
                 " cycles after a pair");
}

// R16: the rotated loop with the micro-op cache on, entered through its jump.
// The filter lets a block be built on its second legacy fetch, and in legacy
// mode the taken target (the body) is probed, so after a few iterations every
// block of the loop comes from the cache. The five keys of the loop and its
// way out need at most a few legacy fetches each against some two thousand
// iterations, so at least 90% of the correct-path micro-ops must come from
// the cache. A loop whose body is never probed gets none.
void pair_rotated_loop(Bench& bench) {
  const double kShare = 90.0;
  if (!bench.options.uoc) bench.fail("this test needs the micro-op cache on (--uoc on)");
  Symbols symbols = symbols_of(bench);
  uint64_t body = at(bench, symbols, "rot_body");
  uint64_t test = at(bench, symbols, "rot_test");
  bench.use_trace(tour_from(bench, symbols, "rot_outer", 30000, {{"rot_loop", 0.98}}));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;

  uint64_t cached = 0, legacy = 0, body_cached = 0;
  PairMonitor monitor(bench);
  monitor.attach();
  monitor.on_uop = [&](const ModelUop& uop, const Block&, bool correct) {
    if (!correct) return;
    if (bench.last_path())
      cached++;
    else
      legacy++;
    if (uop.pc == body && bench.last_path()) body_cached++;
  };

  bench.execute("pair_rotated_loop");
  monitor.print("pair_rotated_loop");
  double share = cached + legacy ? 100.0 * double(cached) / double(cached + legacy) : 0;
  std::printf("pair_rotated_loop: %.1f%% of %" PRIu64 " micro-ops from the micro-op cache (at least %.0f%%), body "
              "from the cache %" PRIu64 " times, %" PRIu64 " pairs of test and body into I1\n",
              share, cached + legacy, kShare, body_cached, monitor.count(test, body));
  monitor.require_port();
  if (share < kShare)
    bench.fail("only " + std::to_string(share) + "% of the rotated loop's micro-ops came from the micro-op cache");
  if (body_cached < 100)
    bench.fail("the loop body came from the micro-op cache only " + std::to_string(body_cached) + " times");
}

// C1: U1 hands a block sent to the legacy path right behind a micro-op
// cache hit the hit's dangling halfword and its instruction cache pointer.
// Here the predictor stops offering right after stale_a, so that the block
// after it is not even in the FTQ while stale_a hits and the older blocks
// drain. Then a snoop of stale_m's line meets a flipped tag in every way of
// the set, which drops stale_a's line too and with it the entries of
// stale_a and of the block after it. That block then goes to the legacy
// path with the pointer of a line that is gone, and must never be built
// from it (the inclusion and stale carry assertions watch every commit).
// Every other round then snoops stale_a's line with a new straddler, so that
// an entry built from the stale pointer would deliver the old bytes. A
// round in which the FTQ still retains a copy of stale_m, or took the next
// block with stale_a, resyncs and proves nothing, so only some rounds count.
void uoc_stale_carry(Bench& bench) {
  const unsigned kRounds = 24;
  const unsigned kValidRounds = 2;
  const uint64_t kHold = 40;
  const int kTagBits = 30;
  if (!bench.options.uoc) bench.fail("this test needs the micro-op cache on (--uoc on)");
  Symbols symbols = symbols_of(bench);
  uint64_t head = at(bench, symbols, "stale_a");
  uint64_t straddler = at(bench, symbols, "stale_strad");
  uint64_t armed = at(bench, symbols, "stale_m_armed") + 2;
  uint64_t snoop_line = at(bench, symbols, "stale_m") >> 6;
  uint64_t head_line = head >> 6;
  int set = int(head_line & 255);
  bench.use_trace(tour_from(bench, symbols, "stale_m", 40000, {}));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.1;
  bench.write_register(reg::kCtrl, 0x3);  // UOC_EN and GATE_EN, so every legacy block may be built
  bench.write_register(reg::kBkpt0, armed | reg::kBkptEnable);

  enum class Step { kIdle, kArm, kHold, kSnoop, kRelease, kCheck, kChange };
  struct State {
    Step step = Step::kIdle;
    uint64_t since = 0;
    uint64_t at = 0;
    uint64_t head_cached = 0;  // cycle the head's first micro-op last came from the cache
    uint64_t resyncs = 0;
    bool accepted = false;
    bool flip = false;  // the snoop that drops the line by its tag parity
    bool resynced = false;
    std::set<int> flipped;
    unsigned rounds = 0;
    unsigned valid = 0;
    unsigned changes = 0;
  };
  auto state = std::make_shared<State>();
  PairMonitor monitor(bench);
  monitor.attach();

  bench.on_block = [&bench, state, head](Block& block) {
    State& s = *state;
    if (s.step != Step::kArm || block.start_pc != head) return;
    bench.predictor_hold = true;
    s.step = Step::kHold;
    s.at = bench.now();
  };

  monitor.on_uop = [&bench, state, head, straddler, kRounds](const ModelUop& uop, const Block&, bool correct) {
    State& s = *state;
    if (!correct) return;
    if (uop.pc == head && bench.last_path()) s.head_cached = bench.now();
    if (uop.pc != straddler || s.step != Step::kCheck) return;
    bool fresh = s.head_cached + 200 > s.at && s.head_cached < s.at;
    if (fresh && !s.resynced && !bench.last_path()) s.valid++;
    s.rounds++;
    s.since = bench.now();
    s.step = s.rounds % 2 ? Step::kChange : Step::kIdle;
    if (s.step == Step::kIdle && s.rounds >= kRounds) bench.end_trace(4000);
  };

  bench.on_cycle = [&bench, state, snoop_line, head_line, straddler, kRounds, kHold] {
    State& s = *state;
    switch (s.step) {
      case Step::kIdle:
        if (s.rounds < kRounds && bench.now() > s.since + 200 && !bench.snoop_busy() && !bench.trapped())
          s.step = Step::kArm;
        break;
      case Step::kHold:
        if (bench.now() < s.at + kHold || bench.snoop_busy()) break;
        s.step = Step::kSnoop;
        s.accepted = false;
        s.flip = true;
        s.flipped.clear();
        bench.note("snoop of the legacy-only block's line while the predictor waits");
        bench.send_snoop(
            snoop_line,
            [&bench, state] {
              state->accepted = true;
              state->resyncs = bench.resyncs();
            },
            [&bench, state] {
              state->resynced = bench.resyncs() != state->resyncs;
              state->step = Step::kRelease;
              state->at = bench.now() + 2;
            });
        break;
      case Step::kRelease:
        if (bench.now() < s.at) break;
        bench.predictor_hold = false;
        s.step = Step::kCheck;
        break;
      case Step::kChange: {
        if (bench.snoop_busy()) break;
        s.step = Step::kSnoop;
        s.flip = false;
        s.changes++;
        bench.rename_hold = true;
        bench.send_snoop(
            head_line,
            [&bench, straddler] {
              uint16_t low = bench.memory.halfword(straddler);
              low ^= uint16_t(1) << 7;
              bench.memory.write(straddler, {uint8_t(low), uint8_t(low >> 8)});
            },
            [&bench, state, kRounds] {
              bench.rename_hold = false;
              state->step = Step::kIdle;
              state->since = bench.now();
              if (state->rounds >= kRounds) bench.end_trace(4000);
            });
        break;
      }
      default:
        break;
    }
  };

  bench.upset_hook = [&bench, state, set, kTagBits](const char* name, int row, int) {
    State& s = *state;
    std::string text = name;
    if (s.step != Step::kSnoop || !s.flip || !s.accepted) return -1;
    if (text.find(".u_tag.") == std::string::npos || bank_of(text) != (set & 1) || row != set / 2) return -1;
    if (!s.flipped.insert(way_of(text)).second) return -1;
    return int(bench.random.range(0, kTagBits - 1));
  };

  bench.execute("uoc_stale_carry");
  monitor.print("uoc_stale_carry");
  std::printf("uoc_stale_carry: %u rounds, %u with the head from the cache, no resync and the next block on the "
              "legacy path, %u snoops with a new straddler\n",
              state->rounds, state->valid, state->changes);
  if (state->rounds < kRounds) bench.fail("only " + std::to_string(state->rounds) + " rounds");
  if (state->valid < kValidRounds)
    bench.fail("only " + std::to_string(state->valid) + " rounds in which the block after a cache hit went to the "
               "legacy path behind a snoop that dropped the hit's line");
}

const std::vector<ProgramTest> kPairTests = {
    {"pair_window", pair_window},
    {"pair_line_halves", pair_line_halves},
    {"pair_line_cross", pair_line_cross},
    {"pair_page_cross", pair_page_cross},
    {"pair_replay_older", pair_replay_older},
    {"pair_replay_younger", pair_replay_younger},
    {"pair_double_miss", pair_double_miss},
    {"pair_parity_younger", pair_parity_younger},
    {"pair_snoop", pair_snoop},
    {"pair_fence_i", pair_fence_i},
    {"pair_redirect", pair_redirect},
    {"pair_straddle", pair_straddle},
    {"pair_empty_block", pair_empty_block},
    {"pair_tight_loop", pair_tight_loop},
    {"pair_rotated_loop", pair_rotated_loop},
    {"uoc_stale_carry", uoc_stale_carry},
};

}  // namespace

std::vector<std::string> pair_tests() { return program_test_names(kPairTests); }

bool run_pair_test(const Options& options, int argc, char** argv, int& status) {
  return run_program_test(kPairTests, options, argc, argv, status);
}

}  // namespace harness
