#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "directed.h"

namespace harness {

namespace {

using Symbols = std::map<std::string, uint64_t>;
using Rule = std::function<bool(uint64_t visit)>;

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

// Each branch named in rules is decided from the number of times the walk
// has reached it. Every other conditional branch is taken.
BranchChoice steered(Bench& bench, const Symbols& symbols, const std::vector<std::pair<const char*, Rule>>& rules) {
  auto visits = std::make_shared<std::map<uint64_t, uint64_t>>();
  std::map<uint64_t, Rule> by_pc;
  for (const auto& [name, rule] : rules) by_pc[at(bench, symbols, name)] = rule;
  return [visits, by_pc](uint64_t pc, uint64_t) {
    auto found = by_pc.find(pc);
    if (found == by_pc.end()) return true;
    return found->second((*visits)[pc]++);
  };
}

Trace loop_of(Bench& bench, const Symbols& symbols, const char* start, size_t length, const BranchChoice& choose) {
  Trace trace;
  walk(trace, bench.program, at(bench, symbols, start), length, choose);
  return trace;
}

Rule coin(uint64_t seed, double taken) {
  auto random = std::make_shared<Random>(seed * 7883 + 3);
  return [random, taken](uint64_t) { return random->chance(taken); };
}

// Rename always ready, every neighbour at full rate, nothing mispredicted.
void full_rate(Bench& bench) {
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;
  bench.options.uoc_rate = true;
  bench.offer_rate = 1;
  bench.itlb_ready = 1;
  bench.l2_ready = 1;
}

// Plants a taken prediction ending at end_hw in every period-th correct block
// that starts at start and is taken at its own end, once warm cycles have
// passed.
void plant_every(Bench& bench, uint64_t start, unsigned own_end, unsigned end_hw, unsigned period, uint64_t warm,
                 std::shared_ptr<uint64_t> planted) {
  auto seen = std::make_shared<uint64_t>(0);
  bench.plant_end = [&bench, start, own_end, end_hw, period, warm, planted, seen](const Block& block) {
    if (block.start_pc != start || block.end_hw != own_end || bench.now() < warm) return -1;
    if (++*seen % period != 0) return -1;
    ++*planted;
    return int(end_hw);
  };
}

// LOOP BODY AND EXIT BLOCK
// The body [0..9] is cached first. Every eighth pass the exit block
// [0..15] leaves a dangling halfword, and its entry, which carries out,
// replaces the body's. The body must go on hitting that entry.
void prefix_loop_exit(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t body = at(bench, symbols, "exit_body");
  bench.use_trace(loop_of(bench, symbols, "exit_body", 40000,
                          steered(bench, symbols, {{"exit_branch", [](uint64_t visit) { return visit % 8 != 7; }}})));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;
  uint64_t exits_cached = 0, bodies = 0, bodies_cached = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block& block, bool correct) {
    if (!correct || uop.pc != body || block.start_pc != body) return;
    if (!block.taken && block.end_hw == 15 && bench.last_path()) exits_cached++;
    if (block.taken && block.end_hw == 9 && exits_cached > 0) {
      bodies++;
      if (bench.last_path()) bodies_cached++;
    }
  };
  bench.execute("prefix_loop_exit");
  std::printf("prefix_loop_exit: exit block from the cache %" PRIu64 " times, body from the cache in %" PRIu64
              " of %" PRIu64 " passes after the first\n",
              exits_cached, bodies_cached, bodies);
  if (exits_cached < 20) bench.fail("the exit block came from the micro-op cache only " + std::to_string(exits_cached) +
                                    " times, so its carry-out entry was not built");
  if (bodies < 1000 || bodies_cached * 10 < bodies * 8)
    bench.fail("the body came from the micro-op cache in only " + std::to_string(bodies_cached) + " of " +
               std::to_string(bodies) + " passes once the exit block's entry was built");
}

// DANGLING HALFWORD AFTER FENCE.I
// After each fence.i the first prediction of the loop's window is taken at
// its dangling halfword 15, which ends inside the straddler. That block must
// never be built, and the block not taken must later deliver the straddler
// whole from the cache.
void prefix_fence_stale(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 8;
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "stale_loop");
  uint64_t straddler = at(bench, symbols, "stale_straddler");
  bench.use_trace(loop_of(bench, symbols, "stale_loop", 80000, steered(bench, symbols, {})));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  struct State {
    unsigned rounds = 0, planted = 0, cached_after = 0;
    bool busy = false, armed = false, counted = true;
    uint64_t since = 0, straddlers = 0;
  };
  auto state = std::make_shared<State>();
  bench.on_cycle = [&bench, state, kRounds] {
    State& s = *state;
    if (s.busy || s.armed || s.rounds >= kRounds || bench.now() < s.since + 1500 || bench.trapped() ||
        bench.finished())
      return;
    s.busy = true;
    bench.note("fence.i before a stale prediction at halfword 15");
    bench.request_fence_i([&bench, state, kRounds] {
      bench.redirect_now();
      state->busy = false;
      state->armed = true;
      state->rounds++;
      state->since = bench.now();
      if (state->rounds == kRounds) bench.end_trace(10000);
    });
  };
  bench.plant_end = [state, loop](const Block& block) {
    if (!state->armed || block.start_pc != loop || block.taken || block.end_hw != 15) return -1;
    state->armed = false;
    state->planted++;
    state->counted = false;
    return 15;
  };
  bench.on_uop = [&bench, state, loop, straddler](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    if (!correct || !bench.last_path()) return;
    if (!s.counted && block.start_pc == loop && !block.taken && uop.pc == loop) {
      s.counted = true;
      s.cached_after++;
    }
    if (uop.pc == straddler && s.planted > 0) s.straddlers++;
  };
  bench.execute("prefix_fence_stale");
  std::printf("prefix_fence_stale: %u fence.i, %u stale predictions at halfword 15, the block not taken from the "
              "cache after %u of them, %" PRIu64 " straddlers from the cache\n",
              state->rounds, state->planted, state->cached_after, state->straddlers);
  if (state->planted < kRounds) bench.fail("only " + std::to_string(state->planted) + " stale predictions planted");
  if (state->cached_after + 1 < kRounds)
    bench.fail("the block not taken came from the micro-op cache after only " + std::to_string(state->cached_after) +
               " stale predictions");
  if (state->straddlers < 100)
    bench.fail("the straddler came from the micro-op cache only " + std::to_string(state->straddlers) + " times");
}

// FUSED PAIR INSIDE AN ENTRY
// Every fifth pass is predicted taken at the end of the pair's first
// instruction. That block ends at no cut of the cached entry, so it misses
// and the legacy path delivers the lui alone.
void prefix_pair_first(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "pair_loop");
  uint64_t first = at(bench, symbols, "pair_first");
  bench.use_trace(loop_of(bench, symbols, "pair_loop", 40000, steered(bench, symbols, {})));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  auto planted = std::make_shared<uint64_t>(0);
  plant_every(bench, loop, 15, unsigned((first + 2 - (loop & ~uint64_t(31))) >> 1), 5, 2000, planted);
  uint64_t fused_cached = 0, alone = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block& block, bool correct) {
    if (!correct || uop.pc != first) return;
    if (uop.fuse == kFuseLuiAddi && bench.last_path()) fused_cached++;
    if (uop.fuse == kFuseNone && uop.op == kOpLui) {
      if (bench.last_path())
        bench.fail("the pair's first instruction came alone from the micro-op cache in block [" +
                   std::to_string((block.start_pc >> 1) & 15) + ".." + std::to_string(block.end_hw) + "]");
      alone++;
    }
  };
  bench.execute("prefix_pair_first");
  uint64_t no_cut = bench.final_register(reg::kUocNoCut);
  std::printf("prefix_pair_first: %" PRIu64 " blocks planted at the first instruction, lui alone %" PRIu64
              " times, the pair fused from the cache %" PRIu64 " times, CNT_UOC_NO_CUT %" PRIu64 "\n",
              *planted, alone, fused_cached, no_cut);
  if (alone < 20) bench.fail("the pair's first instruction was delivered alone only " + std::to_string(alone) + " times");
  if (fused_cached < 100) bench.fail("the pair came fused from the micro-op cache only " + std::to_string(fused_cached) + " times");
  if (no_cut == 0) bench.fail("CNT_UOC_NO_CUT is 0 after blocks ending at the first instruction of a cached pair");
}

// ELIMINATED NOP INSIDE AN ENTRY
// Every fifth pass is predicted taken at the end of the nop, which the entry
// eliminates. The block misses and the nop is delivered as a NOP micro-op.
void prefix_nop_end(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "nop_loop");
  uint64_t nop = at(bench, symbols, "nop_inside");
  uint64_t after = at(bench, symbols, "nop_after");
  bench.use_trace(loop_of(bench, symbols, "nop_loop", 40000, steered(bench, symbols, {})));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  auto planted = std::make_shared<uint64_t>(0);
  plant_every(bench, loop, 15, unsigned((nop + 2 - loop) >> 1), 5, 2000, planted);
  uint64_t nops = 0, carried = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block&, bool correct) {
    if (!correct) return;
    if (uop.pc == nop && uop.op == kOpNop) {
      if (bench.last_path()) bench.fail("the nop at the end of a block came from the micro-op cache: " + uop.str());
      nops++;
    }
    if (uop.pc == after && uop.count == 2 && bench.last_path()) carried++;
  };
  bench.execute("prefix_nop_end");
  std::printf("prefix_nop_end: %" PRIu64 " blocks planted at the nop, NOP micro-op %" PRIu64
              " times, the nop eliminated in the cache %" PRIu64 " times, CNT_UOC_NO_CUT %" PRIu64 "\n",
              *planted, nops, carried, bench.final_register(reg::kUocNoCut));
  if (nops < 20) bench.fail("the nop ended a block only " + std::to_string(nops) + " times");
  if (carried < 100) bench.fail("the nop was eliminated in a cached block only " + std::to_string(carried) + " times");
  if (bench.final_register(reg::kUocNoCut) == 0) bench.fail("CNT_UOC_NO_CUT is 0 after blocks ending at an eliminated nop");
}

// ONE-LINE PREFIX OF A THREE-LINE ENTRY
// With nothing mispredicted every block that hits is delivered, so
// CNT_UOC_LINES must equal the lines that hold the micro-ops delivered.
void prefix_one_line(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "line_loop");
  bench.use_trace(loop_of(bench, symbols, "line_loop", 40000,
                          steered(bench, symbols, {{"line_branch", coin(bench.options.seed, 0.5)}})));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  uint64_t prefixes = 0, wholes = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block& block, bool correct) {
    if (!correct || uop.pc != loop || !bench.last_path()) return;
    if (block.end_hw == 5) prefixes++;
    if (block.end_hw == 15) wholes++;
  };
  bench.execute("prefix_one_line");
  uint64_t lines = bench.final_register(reg::kUocLines);
  std::printf("prefix_one_line: %" PRIu64 " one-line prefixes and %" PRIu64
              " whole blocks from the cache, CNT_UOC_LINES %" PRIu64 ", lines needed %" PRIu64
              ", CNT_UOC_BANK_READS %" PRIu64 "\n",
              prefixes, wholes, lines, bench.uoc_lines_needed(), bench.final_register(reg::kUocBankReads));
  if (prefixes < 200 || wholes < 200)
    bench.fail("too few blocks from the micro-op cache: " + std::to_string(prefixes) + " prefixes, " +
               std::to_string(wholes) + " whole blocks");
  if (lines != bench.uoc_lines_needed())
    bench.fail("CNT_UOC_LINES is " + std::to_string(lines) + ", the blocks from the cache need " +
               std::to_string(bench.uoc_lines_needed()) + " lines");
}

// SHORT BLOCK REPLACED BY A LONGER ONE
// In 400-pass phases the loop takes only the short block [0..9], then takes
// the longer block [0..15] every third pass, whose build replaces the short
// entry while the short block streams from it.
Rule replace_phases() {
  return [](uint64_t visit) { return (visit / 400) % 2 == 0 || visit % 3 != 0; };
}

struct ReplaceWatch {
  uint64_t short_cached = 0, long_cached = 0, short_near_build = 0, long_legacy_cycle = 0;
};

void watch_replacement(Bench& bench, uint64_t loop, std::shared_ptr<ReplaceWatch> watch) {
  bench.on_uop = [&bench, loop, watch](const ModelUop& uop, const Block& block, bool correct) {
    if (!correct || uop.pc != loop || block.start_pc != loop) return;
    bool longer = block.end_hw == 15;
    if (longer && !bench.last_path()) watch->long_legacy_cycle = bench.now();
    if (!bench.last_path()) return;
    if (longer) {
      watch->long_cached++;
    } else {
      watch->short_cached++;
      if (watch->long_legacy_cycle && bench.now() < watch->long_legacy_cycle + 30) watch->short_near_build++;
    }
  };
}

// Half the phases also snoop the loop's line with new bytes a few cycles
// after the longer block is taken, while its replacing build is in flight.
void replace_in_flight(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "replace_loop");
  bench.use_trace(loop_of(bench, symbols, "replace_loop", 60000,
                          steered(bench, symbols, {{"replace_branch", replace_phases()}})));
  bench.options.mispredict = 0.01;
  bench.options.rename_stall = 0.1;
  auto watch = std::make_shared<ReplaceWatch>();
  watch_replacement(bench, loop, watch);
  struct State {
    uint64_t due = 0, last_long = 0, snoops = 0;
    bool armed = true;
  };
  auto state = std::make_shared<State>();
  uint64_t line = bench.line_of(bench.trace.initial, loop);
  bench.on_taken = [&bench, state, loop](const Block& block) {
    if (block.start_pc != loop || block.end_hw != 15 || !block.taken) return;
    // A gap of 100 cycles without the longer block starts a new phase
    if (bench.now() > state->last_long + 100) state->armed = true;
    state->last_long = bench.now();
    if (!state->armed) return;
    state->armed = false;
    if (bench.random.chance(0.5)) state->due = bench.now() + bench.random.range(1, 12);
  };
  bench.on_cycle = [&bench, state, line] {
    if (!state->due || bench.now() < state->due || bench.snoop_busy()) return;
    state->due = 0;
    state->snoops++;
    bench.rename_hold = true;
    bench.note("snoop of the loop's line during a replacing build");
    bench.send_snoop(line, [&bench, line] { mutate_line(bench, line); }, [&bench] { bench.rename_hold = false; });
  };
  bench.execute("replace_in_flight");
  std::printf("replace_in_flight: short block from the cache %" PRIu64 " times (%" PRIu64
              " within 30 cycles of a longer block on the legacy path), longer block %" PRIu64
              " times, %" PRIu64 " snoops during a replacing build\n",
              watch->short_cached, watch->short_near_build, watch->long_cached, state->snoops);
  if (watch->long_cached < 50) bench.fail("the longer block came from the cache only " + std::to_string(watch->long_cached) + " times");
  if (watch->short_near_build < 10)
    bench.fail("the short block streamed from the cache near a replacing build only " +
               std::to_string(watch->short_near_build) + " times");
  if (state->snoops < 3) bench.fail("only " + std::to_string(state->snoops) + " snoops during a replacing build");
}

// sfence.vma of the entry's ASID (0, untranslated) a few cycles after the
// longer block is taken, while its replacing build is in flight. Rename
// redirects after each one, since builds stay off until a redirect.
void replace_sfence(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "replace_loop");
  bench.use_trace(loop_of(bench, symbols, "replace_loop", 60000,
                          steered(bench, symbols, {{"replace_branch", replace_phases()}})));
  bench.options.mispredict = 0.01;
  bench.options.rename_stall = 0.1;
  auto watch = std::make_shared<ReplaceWatch>();
  watch_replacement(bench, loop, watch);
  struct State {
    uint64_t due = 0, last_long = 0, sfences = 0, long_after = 0;
    bool armed = true, done = false;
  };
  auto state = std::make_shared<State>();
  bench.on_taken = [&bench, state, loop](const Block& block) {
    if (block.start_pc != loop || block.end_hw != 15 || !block.taken) return;
    if (bench.now() > state->last_long + 100) state->armed = true;
    state->last_long = bench.now();
    if (!state->armed) return;
    state->armed = false;
    state->due = bench.now() + bench.random.range(2, 16);
  };
  bench.on_cycle = [&bench, state] {
    if (!state->due || bench.now() < state->due || bench.sfence_open() || !bench.fence_idle()) return;
    state->due = 0;
    state->sfences++;
    state->done = false;
    bench.note("sfence.vma of ASID 0 during a replacing build");
    bench.request_sfence(false, 0, [&bench, state] {
      state->done = true;
      bench.redirect_now();
    });
  };
  bench.execute("replace_sfence");
  std::printf("replace_sfence: %" PRIu64 " sfence.vma during a replacing build, short block from the cache %" PRIu64
              " times, longer block %" PRIu64 " times\n",
              state->sfences, watch->short_cached, watch->long_cached);
  if (state->sfences < 6) bench.fail("only " + std::to_string(state->sfences) + " sfence.vma during a replacing build");
  if (watch->long_cached < 50) bench.fail("the longer block came from the cache only " + std::to_string(watch->long_cached) + " times");
}

// BREAKPOINT ON THE SECOND INSTRUCTION OF A PAIR
// BKPT0 is armed on the pair's second instruction at the head of every
// sixth pass and stays armed through the short passes [0..2] until a pass
// reaches it, where the breakpoint trap disarms it. The short passes may hit
// the entry of [0..15] while armed, and the whole block may not.
void prefix_bkpt_pair(Bench& bench) {
  need_cache(bench);
  const unsigned kWarm = 60;
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "bkpt_loop");
  uint64_t first = at(bench, symbols, "bkpt_first");
  uint64_t second = at(bench, symbols, "bkpt_second");
  Trace base = loop_of(bench, symbols, "bkpt_loop", 30000,
                       steered(bench, symbols, {{"bkpt_short", coin(bench.options.seed, 0.6)}}));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;

  auto armed = std::make_shared<bool>(false);
  auto arms = std::make_shared<unsigned>(0);
  Trace trace;
  trace.initial = base.initial;
  unsigned pass = 0;
  bool armed_in_trace = false;
  for (size_t i = 0; i < base.size(); i++) {
    if (base.pc[i] == loop && i > 0) {
      pass++;
      if (!armed_in_trace && pass >= kWarm && pass % 6 == 0) {
        armed_in_trace = true;
        Special arm;
        arm.name = "arm BKPT0";
        arm.action = [armed, arms, second](Bench& b) {
          b.write_register(reg::kBkpt0, second | reg::kBkptEnable, [armed, arms](uint64_t, bool) {
            *armed = true;
            (*arms)++;
          });
        };
        trace.special[trace.size() - 1] = arm;
      }
    }
    if (armed_in_trace && base.pc[i] == second && i > 0 && base.pc[i - 1] == first) {
      armed_in_trace = false;
      trace.add(second, base.length[i]);
      Special trap;
      trap.exc = kExcBreakpoint;
      trap.exc_high = 0;
      trap.name = "breakpoint";
      trap.action = [armed](Bench& b) {
        b.write_register(reg::kBkpt0, 0, [armed](uint64_t, bool) { *armed = false; });
      };
      trace.special[trace.size() - 1] = trap;
    }
    trace.add(base.pc[i], base.length[i]);
  }
  bench.use_trace(trace);

  uint64_t short_armed_cached = 0, alone = 0, fused_cached = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block& block, bool correct) {
    if (!correct) return;
    if (uop.pc == first && uop.fuse == kFuseLuiAddi && bench.last_path()) fused_cached++;
    if (!*armed) return;
    if (uop.pc == loop && block.start_pc == loop && block.end_hw == 2 && bench.last_path()) short_armed_cached++;
    if (uop.pc == first && uop.fuse == kFuseNone && uop.op == kOpLui) alone++;
  };
  bench.execute("prefix_bkpt_pair");
  std::printf("prefix_bkpt_pair: %u arms, short block from the cache while armed %" PRIu64
              " times, first instruction alone %" PRIu64 " times, pair fused from the cache %" PRIu64 " times\n",
              *arms, short_armed_cached, alone, fused_cached);
  if (*arms < 20) bench.fail("only " + std::to_string(*arms) + " arms");
  if (bench.exceptions_seen[kExcBreakpoint] < 10)
    bench.fail("only " + std::to_string(bench.exceptions_seen[kExcBreakpoint]) + " breakpoint traps taken");
  if (alone < 10) bench.fail("the first instruction was seen alone only " + std::to_string(alone) + " times");
  if (short_armed_cached < 10)
    bench.fail("the short block came from the cache while armed only " + std::to_string(short_armed_cached) + " times");
  if (fused_cached < 20) bench.fail("the pair came fused from the cache only " + std::to_string(fused_cached) + " times");
}

// STRADDLER AT THE END OF AN ENTRY THAT SERVES A PREFIX
// The loop takes [0..6] or runs to halfword 15, whose straddler starts the
// next window's block. A prefix hands over no halfword, so the block after
// it is looked up without carry-in, and the whole block hands its halfword
// to the straddler's block.
void prefix_straddle_end(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "end_loop");
  uint64_t straddler = at(bench, symbols, "end_straddler");
  bench.use_trace(loop_of(bench, symbols, "end_loop", 40000,
                          steered(bench, symbols, {{"end_short", coin(bench.options.seed, 0.5)}})));
  bench.options.mispredict = 0.01;
  bench.options.rename_stall = 0.1;
  enum Kind { kOther, kPrefix, kWhole, kNext };
  struct Seen {
    unsigned seq;
    Kind kind;
    bool cached;
  };
  std::deque<Seen> recent;
  uint64_t runs = 0, straddlers_cached = 0, prefix_whole = 0, whole_next = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block& block, bool correct) {
    if (!correct) return;
    if (uop.pc == straddler && bench.last_path()) straddlers_cached++;
    if (!recent.empty() && recent.back().seq == block.seq) return;
    Kind kind = kOther;
    if (block.start_pc == loop) kind = block.end_hw == 6 ? kPrefix : kWhole;
    if (block.carry && uop.pc == straddler) kind = kNext;
    recent.push_back({block.seq, kind, bench.last_path() != 0});
    if (recent.size() > 3) recent.pop_front();
    auto follows = [&recent](size_t older, Kind first, Kind second) {
      const Seen& a = recent[older];
      const Seen& b = recent[older + 1];
      return a.kind == first && b.kind == second && a.cached && b.cached && (b.seq + 64 - a.seq) % 64 == 1;
    };
    size_t last = recent.size() - 1;
    if (last >= 1 && follows(last - 1, kPrefix, kWhole)) prefix_whole++;
    if (last >= 1 && follows(last - 1, kWhole, kNext)) whole_next++;
    if (last == 2 && follows(0, kPrefix, kWhole) && follows(1, kWhole, kNext)) runs++;
  };
  bench.execute("prefix_straddle_end");
  std::printf("prefix_straddle_end: prefix, whole block and straddler all from the cache in a row %" PRIu64
              " times (prefix then whole block %" PRIu64 ", whole block then straddler %" PRIu64
              "), straddler from the cache %" PRIu64 " times\n",
              runs, prefix_whole, whole_next, straddlers_cached);
  if (runs < 50) bench.fail("a prefix hit, the whole block and the straddler's block came from the cache in a row only " +
                            std::to_string(runs) + " times");
}

// LINES IN ONE BANK
// Three one-line entries whose first lines all prefer one bank. The line
// buffer holds all three, so after warm-up no line is read from a bank.
void buffer_one_bank(Bench& bench) {
  need_cache(bench);
  Symbols symbols = symbols_of(bench);
  bench.use_trace(loop_of(bench, symbols, "bank_a", 40000, steered(bench, symbols, {})));
  full_rate(bench);
  uint64_t first_cycle = 0, last_cycle = 0, taken = 0;
  bench.on_uop = [&](const ModelUop&, const Block&, bool correct) {
    if (!correct || !bench.last_path()) return;
    if (!first_cycle) first_cycle = bench.now();
    last_cycle = bench.now();
    taken++;
  };
  bench.execute("buffer_one_bank");
  double rate = last_cycle > first_cycle ? double(taken) / double(last_cycle - first_cycle + 1) : 0;
  std::printf("buffer_one_bank: %.2f micro-ops per cycle from the cache between its first and last micro-op\n", rate);
  uint64_t lines = bench.final_register(reg::kUocLines);
  uint64_t banks = bench.final_register(reg::kUocBankReads);
  uint64_t cached = bench.uops_from_cache(), all = cached + bench.uops_from_legacy();
  std::printf("buffer_one_bank: %" PRIu64 " of %" PRIu64 " micro-ops from the cache, CNT_UOC_LINES %" PRIu64
              ", CNT_UOC_BANK_READS %" PRIu64 "\n",
              cached, all, lines, banks);
  if (cached * 10 < all * 9) bench.fail("fewer than 90% of the micro-ops came from the micro-op cache");
  if (banks * 10 > lines)
    bench.fail("CNT_UOC_BANK_READS " + std::to_string(banks) + " is more than a tenth of CNT_UOC_LINES " +
               std::to_string(lines) + " for three lines that the line buffer holds");
}

// BUFFERED LINES REWRITTEN
// The loop's two lines are cached and buffered. Rounds alternate a snoop
// with new bytes, with rename held so that reads queue behind it, and a
// fence.i with new bytes. The entries are built again from the new bytes
// into rows whose old copies were buffered, and the model checks that no
// old micro-op comes back.
void buffer_rewrite(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 8;
  Symbols symbols = symbols_of(bench);
  uint64_t loop = at(bench, symbols, "rewrite_loop");
  bench.use_trace(loop_of(bench, symbols, "rewrite_loop", 80000, steered(bench, symbols, {})));
  bench.options.mispredict = 0.01;
  bench.options.rename_stall = 0.2;
  uint64_t line = bench.line_of(bench.trace.initial, loop);
  struct State {
    unsigned rounds = 0, cached_after = 0;
    bool busy = false, counted = true;
    uint64_t since = 0;
  };
  auto state = std::make_shared<State>();
  auto finish = [&bench, state, kRounds] {
    bench.rename_hold = false;
    state->busy = false;
    state->counted = false;
    state->rounds++;
    state->since = bench.now();
    if (state->rounds == kRounds) bench.end_trace(8000);
  };
  bench.on_cycle = [&bench, state, line, kRounds, finish] {
    State& s = *state;
    if (s.busy || s.rounds >= kRounds || bench.now() < s.since + 1200 || bench.trapped() || bench.finished() ||
        bench.snoop_busy() || !bench.fence_idle())
      return;
    s.busy = true;
    bench.rename_hold = true;
    if (s.rounds % 2 == 0) {
      bench.note("snoop with new bytes of buffered lines");
      bench.send_snoop(line, [&bench, line] { mutate_line(bench, line); }, finish);
    } else {
      bench.note("fence.i with new bytes of buffered lines");
      mutate_line(bench, line);
      bench.request_fence_i([&bench, finish] {
        bench.redirect_now();
        finish();
      });
    }
  };
  bench.on_uop = [&bench, state, loop](const ModelUop& uop, const Block&, bool correct) {
    if (!correct || uop.pc != loop || !bench.last_path() || state->counted || state->busy) return;
    state->counted = true;
    state->cached_after++;
  };
  bench.execute("buffer_rewrite");
  std::printf("buffer_rewrite: %u rounds, the loop from the cache again after %u, CNT_UOC_LINES %" PRIu64
              ", CNT_UOC_BANK_READS %" PRIu64 "\n",
              state->rounds, state->cached_after, bench.final_register(reg::kUocLines),
              bench.final_register(reg::kUocBankReads));
  if (state->rounds < kRounds) bench.fail("only " + std::to_string(state->rounds) + " rounds");
  if (state->cached_after + 1 < kRounds)
    bench.fail("the rewritten loop came from the cache again after only " + std::to_string(state->cached_after) +
               " rounds");
}

const std::vector<ProgramTest> kPrefixTests = {
    {"prefix_loop_exit", prefix_loop_exit},   {"prefix_fence_stale", prefix_fence_stale},
    {"prefix_pair_first", prefix_pair_first}, {"prefix_nop_end", prefix_nop_end},
    {"prefix_one_line", prefix_one_line},     {"replace_in_flight", replace_in_flight},
    {"replace_sfence", replace_sfence},       {"prefix_bkpt_pair", prefix_bkpt_pair},
    {"prefix_straddle_end", prefix_straddle_end}, {"buffer_rewrite", buffer_rewrite},
    {"buffer_one_bank", buffer_one_bank},
};

}  // namespace

std::vector<std::string> prefix_tests() { return program_test_names(kPrefixTests); }

bool run_prefix_test(const Options& options, int argc, char** argv, int& status) {
  return run_program_test(kPrefixTests, options, argc, argv, status);
}

}  // namespace harness
