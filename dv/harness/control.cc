#include <cinttypes>
#include <cstdio>
#include <memory>

#include "bench.h"

namespace harness {

namespace {

using Symbols = std::map<std::string, uint64_t>;

// CTRL fields
constexpr uint64_t kUocEnable = 1;
constexpr uint64_t kGateEnable = 2;
constexpr uint64_t kFilterEnable = 4;
constexpr uint64_t kForceLegacy = 8;
constexpr uint64_t kCtrlDefault = kUocEnable | kGateEnable | kFilterEnable;

// Settling time after a CTRL write, for blocks looked up before it
constexpr uint64_t kSettle = 400;

Symbols program_symbols(Bench& bench) {
  Symbols symbols;
  std::string error;
  if (!elf_symbols(bench.options.elf, symbols, error)) bench.fail(error);
  return symbols;
}

uint64_t address(Bench& bench, const Symbols& symbols, const char* name) {
  auto found = symbols.find(name);
  if (found == symbols.end()) bench.fail("program " + bench.options.elf + " has no symbol " + name);
  return found->second;
}

void cache_on(Bench& bench) {
  if (!bench.options.uoc) bench.fail("this test needs the micro-op cache on (--uoc on)");
}

BranchChoice fair_coin(uint64_t seed) {
  auto random = std::make_shared<Random>(seed * 6007 + 3);
  return [random](uint64_t, uint64_t) { return random->chance(0.5); };
}

// TOGGLED CONTROLS
// Rounds of a phase with the cache usable and a phase with CTRL set to
// blocked. A block that the FTQ takes after the write's response must not
// come from the cache while blocked. The hit counter, and with UOC_EN clear
// also the build counter, must not move between a read taken once the blocks
// looked up before the write have drained and the end of the phase.
void toggle_rounds(Bench& bench, const char* name, uint64_t blocked, bool builds_stop) {
  cache_on(bench);
  const unsigned kRounds = 4;
  const uint64_t kBlockedCycles = 3000;
  const uint64_t kCachedUops = 300;
  Symbols symbols = program_symbols(bench);
  Trace trace;
  walk(trace, bench.program, address(bench, symbols, "ring_x"), 80000, fair_coin(bench.options.seed));
  bench.use_trace(trace);
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;

  enum class Phase { kWriteBlocked, kBlocked, kWriteOpen, kOpen, kWait, kDone };
  struct State {
    Phase phase = Phase::kWriteBlocked;
    unsigned round = 0;
    uint64_t since = 0;  // cycle of the last write response
    bool first_read = false, last_read = false;
    uint64_t hits_first = 0, builds_first = 0;
    uint64_t blocked_legacy = 0;  // legacy micro-ops of blocks taken after the response
    uint64_t open_cached = 0;
    uint64_t cached_total = 0;
  };
  auto state = std::make_shared<State>();

  bench.write_register(reg::kCtrl, blocked, [&bench, state](uint64_t, bool error) {
    if (error) bench.fail("write of CTRL gave an error");
    state->phase = Phase::kBlocked;
    state->since = bench.now();
  });

  bench.on_uop = [&bench, state, name](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    if (bench.last_path() && correct) s.cached_total++;
    bool after = block.taken_cycle > s.since;
    if (s.phase == Phase::kBlocked && after) {
      if (bench.last_path())
        bench.fail(std::string(name) + ": " + uop.str() + " came from the micro-op cache in a block taken " +
                   std::to_string(block.taken_cycle - s.since) + " cycles after CTRL was written");
      s.blocked_legacy++;
    }
    if (s.phase == Phase::kOpen && bench.last_path() && correct) s.open_cached++;
  };

  bench.on_cycle = [&bench, state, name, blocked, builds_stop, kRounds, kBlockedCycles, kCachedUops] {
    State& s = *state;
    if (bench.finished() || bench.register_open()) return;
    switch (s.phase) {
      case Phase::kBlocked:
        if (!s.first_read && bench.now() >= s.since + kSettle) {
          s.first_read = true;
          bench.read_register(reg::kUocHits, [state](uint64_t value, bool) { state->hits_first = value; });
          bench.read_register(reg::kUocBuilds, [state](uint64_t value, bool) { state->builds_first = value; });
        }
        if (s.first_read && !s.last_read && bench.now() >= s.since + kBlockedCycles) {
          s.last_read = true;
          if (s.blocked_legacy < 500)
            bench.fail(std::string(name) + ": only " + std::to_string(s.blocked_legacy) +
                       " micro-ops delivered while CTRL was " + hex(blocked));
          bench.read_register(reg::kUocHits, [&bench, state, name](uint64_t value, bool) {
            if (value != state->hits_first)
              bench.fail(std::string(name) + ": CNT_UOC_HITS moved from " + std::to_string(state->hits_first) +
                         " to " + std::to_string(value) + " while no block could hit");
          });
          bench.read_register(reg::kUocBuilds, [&bench, state, name, builds_stop](uint64_t value, bool) {
            if (builds_stop && value != state->builds_first)
              bench.fail(std::string(name) + ": CNT_UOC_BUILDS moved from " +
                         std::to_string(state->builds_first) + " to " + std::to_string(value) +
                         " with UOC_EN clear");
          });
          s.phase = Phase::kWriteOpen;
        }
        break;
      case Phase::kWriteOpen:
        s.phase = Phase::kWait;
        bench.note("CTRL back to its default");
        bench.write_register(reg::kCtrl, kCtrlDefault, [&bench, state](uint64_t, bool error) {
          if (error) bench.fail("write of CTRL gave an error");
          state->phase = Phase::kOpen;
          state->since = bench.now();
          state->open_cached = 0;
        });
        break;
      case Phase::kOpen:
        if (s.open_cached < kCachedUops) return;
        s.round++;
        if (s.round >= kRounds) {
          s.phase = Phase::kDone;
          bench.end_trace(2000);
          return;
        }
        s.phase = Phase::kWait;
        bench.note("CTRL to " + hex(blocked));
        bench.write_register(reg::kCtrl, blocked, [&bench, state](uint64_t, bool error) {
          if (error) bench.fail("write of CTRL gave an error");
          state->phase = Phase::kBlocked;
          state->since = bench.now();
          state->first_read = state->last_read = false;
          state->blocked_legacy = 0;
        });
        break;
      default:
        break;
    }
  };

  bench.execute(name);
  std::printf("%s: %u rounds, %" PRIu64 " micro-ops from the cache while allowed\n", name, state->round,
              state->cached_total);
  if (state->round < kRounds)
    bench.fail("only " + std::to_string(state->round) + " rounds reached the cache again after CTRL was restored");
}

// REUSE FILTER
// The program runs a one-shot region once, then passes over a region of four
// windows, each pass after a legacy-only spacer loop that keeps the build
// buffer free and gives every build time to finish.
struct Passes {
  uint64_t region = 0;
  std::vector<int> paths;       // path of the region's first micro-op, per pass
  uint64_t builds_first_pass = ~uint64_t(0);
};

std::shared_ptr<Passes> filter_program(Bench& bench, unsigned passes, unsigned spacer_loops,
                                       const std::vector<std::pair<uint16_t, uint64_t>>& writes) {
  Symbols symbols = program_symbols(bench);
  auto result = std::make_shared<Passes>();
  result->region = address(bench, symbols, "pass_region");
  uint64_t spacer_branch = address(bench, symbols, "spacer") + 24;
  uint64_t armed = address(bench, symbols, "spacer_armed") + 2;

  auto count = std::make_shared<unsigned>(0);
  BranchChoice choose = [count, spacer_branch, spacer_loops](uint64_t pc, uint64_t) {
    if (pc != spacer_branch) return false;
    if (++*count < spacer_loops) return true;
    *count = 0;
    return false;
  };
  Trace trace;
  size_t length = 26 + size_t(passes) * (7 * spacer_loops + 33) + 7 * spacer_loops;
  walk(trace, bench.program, bench.program.entry, length, choose);
  bench.use_trace(trace);
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;

  // Nothing is fetched before the settings are in place, so that every
  // one-shot window is fetched exactly once.
  bench.predictor_hold = true;
  for (const auto& [where, value] : writes) bench.write_register(where, value);
  bench.write_register(reg::kBkpt0, armed | reg::kBkptEnable, [&bench](uint64_t, bool error) {
    if (error) bench.fail("write of BKPT0 gave an error");
    bench.predictor_hold = false;
  });

  bench.on_uop = [&bench, result](const ModelUop& uop, const Block&, bool correct) {
    if (!correct || uop.pc != result->region) return;
    result->paths.push_back(int(bench.last_path()));
    if (result->paths.size() == 1)
      bench.read_register(reg::kUocBuilds, [result](uint64_t value, bool) { result->builds_first_pass = value; });
  };
  return result;
}

std::string pass_list(const Passes& passes) {
  std::string text;
  for (int path : passes.paths) text += path ? 'U' : 'L';
  return text;
}

void require_passes(Bench& bench, const Passes& passes, unsigned count) {
  if (passes.paths.size() < count)
    bench.fail("the region was fetched in only " + std::to_string(passes.paths.size()) + " passes");
}

}  // namespace

void uoc_force_legacy(Bench& bench) { toggle_rounds(bench, "uoc_force_legacy", kCtrlDefault | kForceLegacy, false); }

void uoc_enable_toggle(Bench& bench) { toggle_rounds(bench, "uoc_enable_toggle", kGateEnable | kFilterEnable, true); }

void uoc_filter_on(Bench& bench) {
  cache_on(bench);
  const unsigned kPasses = 6;
  auto passes = filter_program(bench, kPasses, 100, {});
  bench.execute("uoc_filter_on");
  std::printf("uoc_filter_on: region paths by pass %s, %" PRIu64 " builds before the first pass\n",
              pass_list(*passes).c_str(), passes->builds_first_pass);
  require_passes(bench, *passes, kPasses);
  if (passes->builds_first_pass != 0)
    bench.fail("CNT_UOC_BUILDS reads " + std::to_string(passes->builds_first_pass) +
               " after one-shot windows alone, with FILTER_EN set");
  if (passes->paths[1])
    bench.fail("the region's first block came from the cache on its second fetch, so it was built on its first");
  for (unsigned pass = 2; pass < kPasses; pass++)
    if (!passes->paths[pass])
      bench.fail("the region's first block was not delivered from the cache on pass " + std::to_string(pass + 1) +
                 ", after two legacy fetches");
}

void uoc_filter_off(Bench& bench) {
  cache_on(bench);
  const unsigned kPasses = 6;
  auto passes = filter_program(bench, kPasses, 100, {{reg::kCtrl, kUocEnable | kGateEnable}});
  bench.execute("uoc_filter_off");
  std::printf("uoc_filter_off: region paths by pass %s, %" PRIu64 " builds before the first pass\n",
              pass_list(*passes).c_str(), passes->builds_first_pass);
  require_passes(bench, *passes, kPasses);
  if (passes->builds_first_pass == 0 || passes->builds_first_pass == ~uint64_t(0))
    bench.fail("nothing was built from the one-shot windows with FILTER_EN clear");
  for (unsigned pass = 1; pass < kPasses; pass++)
    if (!passes->paths[pass])
      bench.fail("the region's first block was not delivered from the cache on pass " + std::to_string(pass + 1) +
                 " with FILTER_EN clear");
}

// INTERVAL 16 clears the filter several times between two passes, so the
// region is never built. Back at 4096 it must be built again.
void uoc_filter_interval(Bench& bench) {
  cache_on(bench);
  const unsigned kPasses = 10;
  const unsigned kShortPasses = 5;
  const uint64_t kShort = 16;
  const uint64_t kLong = 4096;
  auto passes = filter_program(bench, kPasses, 100, {{reg::kFilter, 0xabcd000000000000 | kShort}});
  bench.read_register(reg::kFilter, [&bench, kShort](uint64_t value, bool error) {
    if (error || value != kShort)
      bench.fail("FILTER reads " + hex(value) + (error ? " with an error" : "") + " after a write of " +
                 hex(kShort) + " with reserved bits set");
  });
  auto written = std::make_shared<bool>(false);
  bench.on_cycle = [&bench, passes, written, kShortPasses, kLong] {
    if (*written || passes->paths.size() < kShortPasses) return;
    *written = true;
    bench.write_register(reg::kFilter, kLong);
    bench.read_register(reg::kFilter, [&bench, kLong](uint64_t value, bool error) {
      if (error || value != kLong) bench.fail("FILTER reads " + hex(value) + " after a write of " + hex(kLong));
    });
  };
  bench.execute("uoc_filter_interval");
  std::printf("uoc_filter_interval: region paths by pass %s, INTERVAL %" PRIu64 " for passes 1 to %u\n",
              pass_list(*passes).c_str(), kShort, kShortPasses);
  require_passes(bench, *passes, kPasses);
  for (unsigned pass = 0; pass < kShortPasses; pass++)
    if (passes->paths[pass])
      bench.fail("the region came from the cache on pass " + std::to_string(pass + 1) + " with INTERVAL " +
                 std::to_string(kShort) + ", which clears the filter between passes");
  if (!passes->paths[kPasses - 1])
    bench.fail("the region never came from the cache after INTERVAL was set to " + std::to_string(kLong));
}

// FLUSH WHILE A BUILD WAITS
// With FILTER_EN clear a block is built on its first legacy fetch. Rounds
// snoop ring_x's line, so that its entry is dropped and ring_x is fetched on
// the legacy path. Once rename has taken its last micro-op the build is
// complete, and 1 to 7 cycles later a redirect (even rounds) or a resync from
// a snoop of ring_y's line (odd rounds) flushes the front end. A complete
// build survives both, so ring_x must hit on its next fetch.
// The build buffer holds one block, so ring_x is built only if no other
// block's build is under way when it passes. The predictor is held and the
// front end drained before each snoop of ring_x's line, so that its resync
// restarts on a block boundary and ring_x is the only legacy block after it.
// The head and the last micro-op must also come from one legacy block.
void uoc_flush_build(Bench& bench) {
  cache_on(bench);
  const unsigned kRounds = 16;
  const uint64_t kHold = 100;
  const uint64_t kDrain = 20;
  Symbols symbols = program_symbols(bench);
  uint64_t head = address(bench, symbols, "ring_x");
  uint64_t last = head + 28;
  uint64_t head_line = head >> 6;
  uint64_t other_line = address(bench, symbols, "ring_y") >> 6;
  Trace trace;
  walk(trace, bench.program, head, 80000, fair_coin(bench.options.seed));
  bench.use_trace(trace);
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.1;
  bench.write_register(reg::kCtrl, kUocEnable | kGateEnable);

  enum class Step { kCached, kSnoop, kDrain, kLegacy, kFlush, kHold, kCheck, kWait, kDone };
  struct State {
    Step step = Step::kCached;
    unsigned round = 0;
    uint64_t at = 0;
    uint64_t resyncs_before = 0;
    uint64_t legacy_uid = 0;  // block that delivered ring_x's head from the legacy path
    uint64_t last_uop = 0;
    unsigned resync_rounds = 0;
    unsigned hits = 0;
  };
  auto state = std::make_shared<State>();

  bench.on_uop = [&bench, state, head, last, kRounds](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    s.last_uop = bench.now();
    if (!correct) return;
    bool cached = bench.last_path();
    if (uop.pc == head) {
      if (s.step == Step::kCached && cached) s.step = Step::kSnoop;
      if (s.step == Step::kLegacy && cached)
        bench.fail("ring_x came from the micro-op cache after the ack of a snoop of its line, before any refetch");
      if (s.step == Step::kLegacy) s.legacy_uid = block.uid;
      if (s.step == Step::kCheck) {
        if (!cached)
          bench.fail("ring_x missed after a " + std::string(s.round % 2 ? "resync" : "redirect") +
                     " that followed its complete build");
        s.hits++;
        s.round++;
        s.step = s.round >= kRounds ? Step::kDone : Step::kSnoop;
        if (s.step == Step::kDone) bench.end_trace(2000);
      }
    }
    if (uop.pc == last && s.step == Step::kLegacy && !cached && block.uid == s.legacy_uid) {
      s.step = Step::kFlush;
      s.at = bench.now() + 1 + bench.random.range(0, 6);
    }
  };

  bench.on_cycle = [&bench, state, head_line, other_line, kHold, kDrain] {
    State& s = *state;
    if (bench.finished()) return;
    switch (s.step) {
      case Step::kSnoop:
        bench.predictor_hold = true;
        s.at = bench.now() + kDrain;
        s.step = Step::kDrain;
        break;
      case Step::kDrain:
        if (bench.now() < s.at || bench.now() < s.last_uop + kDrain || bench.snoop_busy()) return;
        s.step = Step::kWait;
        bench.send_snoop(head_line, {}, [&bench, state] {
          state->step = Step::kLegacy;
          state->legacy_uid = 0;
          bench.predictor_hold = false;
        });
        break;
      case Step::kFlush:
        if (bench.now() < s.at) return;
        s.resyncs_before = bench.resyncs();
        if (s.round % 2 == 0) {
          bench.note("redirect behind a complete build");
          bench.redirect_now();
          bench.predictor_hold = true;
          s.at = bench.now() + kHold;
          s.step = Step::kHold;
        } else {
          if (bench.snoop_busy()) return;
          bench.note("snoop of a retained block's line behind a complete build");
          bench.predictor_hold = true;
          s.step = Step::kWait;
          bench.send_snoop(other_line, {}, [&bench, state, kHold] {
            if (bench.resyncs() > state->resyncs_before) state->resync_rounds++;
            state->at = bench.now() + kHold;
            state->step = Step::kHold;
          });
        }
        break;
      case Step::kHold:
        if (bench.now() < s.at) return;
        bench.predictor_hold = false;
        s.step = Step::kCheck;
        break;
      default:
        break;
    }
  };

  bench.execute("uoc_flush_build");
  std::printf("uoc_flush_build: %u rounds, %u of %u snoop rounds resynced, ring_x hit after the flush %u times\n",
              state->round, state->resync_rounds, kRounds / 2, state->hits);
  if (state->round < kRounds) bench.fail("only " + std::to_string(state->round) + " complete rounds");
  if (state->resync_rounds < kRounds / 4)
    bench.fail("only " + std::to_string(state->resync_rounds) + " snoop rounds gave a resync");
}

}  // namespace harness
