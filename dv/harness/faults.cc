#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "directed.h"

namespace harness {

namespace {

// ADDRESSES
// ASID 5 maps the loop page at VA 0x500000 and the miss page at 0x501000.
constexpr uint16_t kAsid = 5;
constexpr uint64_t kLoopVpn = 0x500;
constexpr uint64_t kMissVpn = 0x501;
constexpr uint64_t kBlockA = 0x500000;
constexpr uint64_t kBlockB = 0x500020;
constexpr uint64_t kBlockE = 0x500080;
constexpr uint64_t kBlockC = 0x501040;
constexpr uint64_t kBlockUpper = 0x501060;  // the other window of C's line
constexpr uint64_t kBlockD = 0x501100;
constexpr uint64_t kBlockF = 0x501200;
constexpr uint64_t kCtrlNoFilter = 0x3;  // UOC_EN and GATE_EN

constexpr unsigned kWarmPasses = 60;
constexpr unsigned kResumePasses = 40;

// Rename stays ready this long after the fault before the trap redirects.
// It is kept below the watchdog's default LIMIT of 1,024 cycles, so that
// no trip's resync cuts the stretch short.
constexpr uint64_t kSilence = 600;

enum class Fault { kFill, kPage, kAccess };

// Instructions followed straight on from pc
struct Run {
  uint64_t pc;
  size_t count;
};

struct Case {
  std::vector<Run> loop;          // one pass of the loop that is cached first
  std::vector<Run> path;          // after the redirect, the faulting block second
  std::vector<uint64_t> cached;   // blocks that must hit in the last pass of the loop
  Fault fault = Fault::kFill;
  unsigned beat = 0;              // of the fill error
  bool pair = false;              // the faulting block must enter I1 with the next block
};

struct Seen {
  bool second_phase = false;
  unsigned fault_seq = 64;
  uint64_t behind = 0;            // blocks the FTQ took behind the faulting block before its fault
  bool armed = false;
  bool legacy_sent = false;
  uint64_t hits_behind = 0;       // blocks U1 sent to the micro-op cache behind it until the trap
  bool paired = false;
  uint64_t fault_cycle = 0;
  uint64_t redirects_at_fault = 0;
  uint64_t resyncs_at_fault = 0;
  uint64_t resyncs_in_silence = 0;
  uint64_t stalled = 0;           // cycles of the stretch with rename not ready
  uint64_t retry_cycle = 0;
  uint64_t cached_after = 0;      // micro-ops from the cache after the retry
  int first_path = -1;            // path of the block before the faulting one
};

// ASID 5 with translation on, and CTRL written before the redirect that
// enters it.
Special enter_asid() {
  Special special;
  special.set_context = true;
  special.context.asid = kAsid;
  special.context.xlate = true;
  special.name = "enter ASID 5";
  special.action = [](Bench& bench) {
    auto written = std::make_shared<bool>(false);
    bench.write_register(reg::kCtrl, kCtrlNoFilter, [&bench, written](uint64_t, bool error) {
      if (error) bench.fail("write of CTRL gave an error");
      *written = true;
    });
    bench.push_step([written] { return *written; });
  };
  return special;
}

void run_case(Bench& bench, const char* name, const Case& test) {
  need_cache(bench);
  if (!bench.options.monitors) bench.fail("this test needs the monitor ports");
  Symbols symbols = load_symbols(bench);
  uint64_t loop_page = symbol(bench, symbols, "loop_page") >> 12;
  uint64_t miss_page = symbol(bench, symbols, "miss_page") >> 12;
  uint64_t faulting = test.path.at(1).pc;
  unsigned exc = test.fault == Fault::kPage ? kExcPageFault : kExcAccessFault;

  // PAGES
  auto table = std::make_shared<std::map<uint64_t, Translation>>();
  (*table)[kLoopVpn].ppn = loop_page;
  (*table)[kMissVpn].ppn = miss_page;
  if (test.fault != Fault::kFill) (*table)[kMissVpn].fault = test.fault == Fault::kPage ? kFaultPage : kFaultAccess;
  bench.translate = [table](const Context& context, uint64_t vpn) {
    Translation result;
    result.ppn = vpn;
    if (!context.xlate) return result;
    auto found = table->find(vpn);
    if (context.asid != kAsid || found == table->end()) {
      result.fault = kFaultPage;
      return result;
    }
    return found->second;
  };
  tk::Program view;
  const std::pair<uint64_t, uint64_t> mapped[] = {{kLoopVpn, loop_page}, {kMissVpn, miss_page}};
  for (auto [vpn, ppn] : mapped) {
    std::vector<uint8_t> page(tk::kPageBytes);
    for (uint64_t i = 0; i < tk::kPageBytes; i++) page[i] = bench.program.byte((ppn << 12) + i);
    view.write(vpn << 12, page);
  }

  // TRACE
  auto seen = std::make_shared<Seen>();
  Trace trace;
  trace.add(bench.program.entry, 2);
  trace.special[0] = enter_asid();
  BranchChoice straight = [](uint64_t, uint64_t) { return false; };
  auto follow = [&trace, &view, &straight](const std::vector<Run>& runs) {
    for (const Run& run : runs) walk(trace, view, run.pc, run.count, straight);
  };
  for (unsigned pass = 0; pass < kWarmPasses; pass++) follow(test.loop);
  Special redirect;
  redirect.name = "redirect to the loop";
  auto last_path = std::make_shared<std::map<uint64_t, int>>();
  redirect.action = [seen, last_path, cached = test.cached](Bench& b) {
    for (uint64_t start : cached)
      if ((*last_path)[start] != 1)
        b.fail("block " + hex(start) + " did not come from the micro-op cache in the last pass of the loop");
    seen->second_phase = true;
  };
  trace.special[trace.size() - 1] = redirect;
  follow(test.path);
  for (unsigned pass = 0; pass < kResumePasses; pass++) follow(test.loop);
  bench.use_trace(trace);

  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;
  bench.stop_after_special = true;
  bench.trap_ready = true;
  bench.retry_faults = test.fault != Fault::kFill;

  // FAULTING BLOCK
  bench.on_block = [&bench, seen, faulting, fault = test.fault, beat = test.beat](Block& block) {
    if (fault != Fault::kFill || !seen->second_phase || seen->armed || !block.correct || block.start_pc != faulting)
      return;
    seen->armed = true;
    block.fill_error = true;
    bench.arm_fill_error(block.line, beat);
  };
  bench.on_taken = [seen, faulting](const Block& block) {
    if (!seen->second_phase || seen->fault_cycle) return;
    if (seen->fault_seq < 64)
      seen->behind++;
    else if (block.correct && block.start_pc == faulting)
      seen->fault_seq = block.seq;
  };
  bench.on_uop = [&bench, seen, last_path, faulting, exc, table, fault = test.fault](
                     const ModelUop& uop, const Block& block, bool correct) {
    if (!correct) return;
    if (!seen->second_phase) {
      (*last_path)[block.start_pc] = int(bench.last_path());
      return;
    }
    if (block.start_pc == kBlockA && !seen->fault_cycle) seen->first_path = int(bench.last_path());
    if (uop.exc == exc && block.seq == seen->fault_seq && !seen->fault_cycle) {
      // The handler runs for the whole stretch, and then maps the page
      seen->fault_cycle = bench.now();
      seen->redirects_at_fault = bench.redirects();
      seen->resyncs_at_fault = bench.resyncs();
      uint64_t until = bench.now() + kSilence;
      bench.push_step([&bench, seen, table, fault, until] {
        if (bench.now() < until) return false;
        seen->resyncs_in_silence = bench.resyncs() - seen->resyncs_at_fault;
        if (fault != Fault::kFill) (*table)[kMissVpn].fault = kFaultNone;
        return true;
      });
      return;
    }
    if (!seen->fault_cycle || uop.exc != kExcNone) return;
    if (!seen->retry_cycle && uop.pc == faulting) seen->retry_cycle = bench.now();
    if (seen->retry_cycle && bench.last_path()) seen->cached_after++;
  };

  // MONITORS
  bench.on_sample = [&bench, seen] {
    const Vtk_frontend& d = bench.dut();
    if (seen->fault_seq >= 64) return;
    if (d.mon_fetch_o && d.mon_fetch_pair_o && d.mon_fetch_seq_o == seen->fault_seq) seen->paired = true;
    bool trap_over = seen->fault_cycle && bench.redirects() != seen->redirects_at_fault;
    if (seen->fault_cycle && !trap_over && !d.uop_ready_i) seen->stalled++;
    if (d.mon_legacy_send_o && d.mon_legacy_seq_o == seen->fault_seq) seen->legacy_sent = true;
    if (seen->legacy_sent && d.mon_stream_hit_o && !trap_over) seen->hits_behind++;
  };

  bench.execute(name);
  std::printf("%s: the block before it from the %s, %" PRIu64 " blocks taken behind the faulting block, %" PRIu64
              " sent to the micro-op cache behind it, %" PRIu64 " cycles from the fault to the retry with rename"
              " ready (%" PRIu64 " resyncs), %" PRIu64 " micro-ops from the cache after the retry%s\n",
              name, seen->first_path == 1 ? "cache" : seen->first_path == 0 ? "legacy path" : "nowhere",
              seen->behind, seen->hits_behind, seen->retry_cycle - seen->fault_cycle, seen->resyncs_in_silence,
              seen->cached_after, test.pair ? (seen->paired ? ", paired in I1" : ", never paired in I1") : "");
  if (bench.exceptions_seen[exc] != 1)
    bench.fail(std::to_string(bench.exceptions_seen[exc]) + " faults of kind " + std::to_string(exc) +
               " reached rename on the correct path, expected 1");
  if (test.fault == Fault::kFill && !seen->armed) bench.fail("the fill error was never armed");
  if (seen->behind == 0) bench.fail("no block was taken behind the faulting block before its fault");
  if (!seen->retry_cycle) bench.fail("the faulting block was not delivered after the trap");
  if (seen->retry_cycle - seen->fault_cycle < kSilence)
    bench.fail("the retry came " + std::to_string(seen->retry_cycle - seen->fault_cycle) + " cycles after the fault");
  if (seen->stalled) bench.fail("rename was not ready in " + std::to_string(seen->stalled) + " cycles after the fault");
  if (!seen->cached_after) bench.fail("nothing came from the micro-op cache after the retry");
  if (test.pair && !seen->paired) bench.fail("the faulting block never entered I1 with the next block");
}

// TESTS
// Each loop pass is A [0..15] not taken and B [0..15] taken back, and
// after the redirect A ends at halfword 7, taken to C [0..3] on a line not
// yet fetched, which is taken back to B.
Case switch_case(Fault fault) {
  Case test;
  test.loop = {{kBlockA, 16}};
  test.path = {{kBlockA, 4}, {kBlockC, 2}, {kBlockB, 8}};
  test.cached = {kBlockA, kBlockB};
  test.fault = fault;
  return test;
}

void fault_silence_fill(Bench& bench) { run_case(bench, "fault_silence_fill", switch_case(Fault::kFill)); }

void fault_silence_page(Bench& bench) { run_case(bench, "fault_silence_page", switch_case(Fault::kPage)); }

void fault_silence_access(Bench& bench) { run_case(bench, "fault_silence_access", switch_case(Fault::kAccess)); }

// Behind C come B (a hit), D on another line not yet fetched, and E (a
// hit), and the error is on the second beat.
void fault_silence_switches(Bench& bench) {
  Case test;
  test.loop = {{kBlockA, 16}, {kBlockE, 8}};
  test.path = {{kBlockA, 4}, {kBlockC, 2}, {kBlockB, 8}, {kBlockD, 2}, {kBlockE, 8}};
  test.cached = {kBlockA, kBlockB, kBlockE};
  test.beat = 1;
  run_case(bench, "fault_silence_switches", test);
}

// C is taken to the other window of its line, which enters I1 with it,
// and then to F on a third line, so the blocks behind the fault are legacy.
void fault_silence_pair(Bench& bench) {
  Case test;
  test.loop = {{kBlockA, 16}};
  test.path = {{kBlockA, 4}, {kBlockC, 2}, {kBlockUpper, 2}, {kBlockF, 8}};
  test.cached = {kBlockA, kBlockB};
  test.pair = true;
  run_case(bench, "fault_silence_pair", test);
}

const std::vector<ProgramTest> kFaultTests = {
    {"fault_silence_fill", fault_silence_fill},         {"fault_silence_page", fault_silence_page},
    {"fault_silence_access", fault_silence_access},     {"fault_silence_switches", fault_silence_switches},
    {"fault_silence_pair", fault_silence_pair},
};

}  // namespace

std::vector<std::string> fault_tests() { return program_test_names(kFaultTests); }

bool run_fault_test(const Options& options, int argc, char** argv, int& status) {
  return run_program_test(kFaultTests, options, argc, argv, status);
}

}  // namespace harness
