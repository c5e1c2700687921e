#include "directed.h"
#include "power.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <memory>
#include <set>

namespace harness {

// CTRL and FILTER settings (control.cc)
void uoc_force_legacy(Bench& bench);
void uoc_enable_toggle(Bench& bench);
void uoc_filter_on(Bench& bench);
void uoc_filter_off(Bench& bench);
void uoc_filter_interval(Bench& bench);
void uoc_flush_build(Bench& bench);

// SETUP HELPERS
Symbols load_symbols(Bench& bench) {
  Symbols symbols;
  std::string error;
  if (!elf_symbols(bench.options.elf, symbols, error)) bench.fail(error);
  return symbols;
}

uint64_t symbol(Bench& bench, const Symbols& symbols, const std::string& name) {
  auto found = symbols.find(name);
  if (found == symbols.end()) bench.fail("program " + bench.options.elf + " has no symbol " + name);
  return found->second;
}

void need_cache(Bench& bench) {
  if (!bench.options.uoc) bench.fail("this test needs the micro-op cache on (--uoc on)");
}

namespace {

using PageTable = std::map<uint64_t, Translation>;

BranchChoice coin(uint64_t seed) {
  auto random = std::make_shared<Random>(seed * 7919 + 17);
  return [random](uint64_t, uint64_t) { return random->chance(0.5); };
}

Trace loop_trace(Bench& bench, size_t count) {
  Trace trace;
  walk(trace, bench.program, bench.program.entry, count, coin(bench.options.seed));
  return trace;
}

// Turns the entry at index into the exception it raises, followed by the
// same instruction again for the retry.
void insert_trap(Trace& trace, size_t index, const Special& special) {
  trace.pc.insert(trace.pc.begin() + long(index), trace.pc[index]);
  trace.length.insert(trace.length.begin() + long(index), trace.length[index]);
  std::map<size_t, Special> moved;
  for (auto& [at, entry] : trace.special) moved[at >= index ? at + 1 : at] = entry;
  moved[index] = special;
  trace.special = std::move(moved);
}

Special trap(unsigned exc, int exc_high, const std::string& name,
             std::function<void(Bench&)> action = {}) {
  Special special;
  special.exc = exc;
  special.exc_high = exc_high;
  special.name = name;
  special.action = std::move(action);
  return special;
}

}  // namespace

// Flips bit 10 of the immediate of every 32-bit addi (rd not x0) of the trace
// that lies in a PA line, so that the code keeps its shape and flow but
// decodes differently.
unsigned mutate_line(Bench& bench, uint64_t line, const Context& context) {
  std::set<uint64_t> starts(bench.trace.pc.begin(), bench.trace.pc.end());
  unsigned changed = 0;
  for (uint64_t pc : starts) {
    uint64_t pa = bench.pa_of(context, pc);
    if ((pa >> 6) != line || ((pa + 3) >> 6) != line) continue;
    uint32_t raw = 0;
    for (unsigned i = 0; i < 4; i++) raw |= uint32_t(bench.memory.byte(pa + i)) << (8 * i);
    if ((raw & 3) != 3 || (raw & 0x707f) != 0x13 || ((raw >> 7) & 31) == 0) continue;
    raw ^= uint32_t(1) << 30;
    bench.memory.write(pa, {uint8_t(raw), uint8_t(raw >> 8), uint8_t(raw >> 16), uint8_t(raw >> 24)});
    changed++;
  }
  return changed;
}

std::set<uint64_t> trace_lines(Bench& bench) {
  std::set<uint64_t> lines;
  for (uint64_t pc : bench.trace.pc) lines.insert(bench.pa_of(bench.trace.initial, pc) >> 6);
  return lines;
}

std::vector<std::string> program_test_names(const std::vector<ProgramTest>& tests) {
  std::vector<std::string> names;
  for (const ProgramTest& test : tests) names.push_back(test.name);
  return names;
}

bool run_program_test(const std::vector<ProgramTest>& tests, const Options& options, int argc, char** argv,
                      int& status) {
  const ProgramTest* test = nullptr;
  for (const ProgramTest& each : tests)
    if (options.test == each.name) test = &each;
  if (!test) return false;
  if (options.elf.empty()) {
    std::printf("FAIL %s: the test needs its program (--elf)\n", options.test.c_str());
    status = 1;
    return true;
  }
  Bench bench(options, argc, argv);
  bench.load_elf_only(options.elf);
  test->body(bench);
  if (!bench.done()) bench.fail("test ended before its trace");
  bench.summary();
  status = 0;
  return true;
}

namespace {

// A head loop whose back branch is taken head_iterations - 1 times in a row,
// and a conflict loop whose back branch is taken conflict_passes - 1 times
BranchChoice head_and_conflict_loops(uint64_t head_branch, int head_iterations, uint64_t conflict_branch,
                                     int conflict_passes) {
  auto counts = std::make_shared<std::pair<int, int>>(0, 0);
  return [=](uint64_t pc, uint64_t) {
    if (pc == head_branch) {
      if (++counts->first < head_iterations) return true;
      counts->first = 0;
      return false;
    }
    if (pc == conflict_branch) {
      if (++counts->second < conflict_passes) return true;
      counts->second = 0;
      return false;
    }
    return false;
  };
}

// Micro-ops the program's labels promise: expect_fuse_KIND_*, expect_nofuse_*,
// expect_count_N_* and expect_nop_N_*.
struct Expectation {
  std::string label;
  int fuse = -1;
  int op = -1;
  int count = -1;
  uint64_t seen = 0;
  uint64_t cached = 0;  // of those, from the micro-op cache
};

class Expectations {
 public:
  void add(Bench& bench, const Symbols& symbols, const std::function<bool(const std::string&)>& keep) {
    static const struct {
      const char* prefix;
      int fuse;
      int op;
    } kinds[] = {{"expect_fuse_li", kFuseLuiAddi, kOpLi},    {"expect_fuse_la", kFuseAuipcAddi, kOpLa},
                 {"expect_fuse_call", kFuseAuipcJalr, kOpCallFar}, {"expect_fuse_jump", kFuseAuipcJalr, kOpJumpFar},
                 {"expect_fuse_zext", kFuseZext, kOpZextW}, {"expect_nofuse", kFuseNone, -1}};
    for (const auto& [name, address] : symbols) {
      if (name.rfind("expect_", 0) != 0 || !keep(name)) continue;
      Expectation expectation;
      expectation.label = name;
      for (const auto& kind : kinds)
        if (name.rfind(kind.prefix, 0) == 0) {
          expectation.fuse = kind.fuse;
          expectation.op = kind.op;
        }
      unsigned count = 0;
      if (std::sscanf(name.c_str(), "expect_count_%u", &count) == 1) expectation.count = int(count);
      if (std::sscanf(name.c_str(), "expect_nop_%u", &count) == 1) {
        expectation.count = int(count);
        expectation.op = kOpNop;
      }
      if (expectation.fuse < 0 && expectation.count < 0) bench.fail("unknown expectation label " + name);
      by_pc_[address] = expectation;
    }
    if (by_pc_.empty()) bench.fail("program has no expectation labels");
  }

  void check(Bench& bench, const ModelUop& uop, const Block& block, bool correct) {
    if (!correct || block.leaves || uop.exc) return;
    auto found = by_pc_.find(uop.pc);
    if (found == by_pc_.end()) return;
    Expectation& expectation = found->second;
    bool good = (expectation.fuse < 0 || int(uop.fuse) == expectation.fuse) &&
                (expectation.op < 0 || int(uop.op) == expectation.op) &&
                (expectation.count < 0 || int(uop.count) == expectation.count);
    if (!good)
      bench.fail("at " + expectation.label + " expected" +
                 (expectation.fuse >= 0 ? " fuse " + std::to_string(expectation.fuse) : std::string()) +
                 (expectation.op >= 0 ? std::string(" op ") + model_op_name(unsigned(expectation.op)) : "") +
                 (expectation.count >= 0 ? " count " + std::to_string(expectation.count) : std::string()) +
                 ", seen " + uop.str());
    expectation.seen++;
    if (bench.last_path()) expectation.cached++;
  }

  void require_seen(Bench& bench) {
    for (const auto& [pc, expectation] : by_pc_)
      if (!expectation.seen)
        bench.fail(expectation.label + " at " + hex(pc) + " never delivered on the correct path");
  }

  void require_cached(Bench& bench) {
    for (const auto& [pc, expectation] : by_pc_)
      if (!expectation.cached)
        bench.fail(expectation.label + " at " + hex(pc) + " never delivered from the micro-op cache (" +
                   std::to_string(expectation.seen) + " times from the legacy path)");
  }

 private:
  std::map<uint64_t, Expectation> by_pc_;
};

void count_at(Bench& bench, std::map<uint64_t, uint64_t>& counts) {
  bench.on_uop = [&counts](const ModelUop& uop, const Block&, bool correct) {
    auto found = counts.find(uop.pc);
    if (correct && found != counts.end()) found->second++;
  };
}

void require_counts(Bench& bench, const std::map<uint64_t, uint64_t>& counts, const char* what) {
  for (const auto& [pc, count] : counts)
    if (!count) bench.fail(std::string(what) + " at " + hex(pc) + " never delivered on the correct path");
}

// TRANSLATED PAGES
// The page program runs in ASID 1 with translation on. Each virtual page maps
// to its own physical page, so the two halves of a straddler come from
// different translations.
std::shared_ptr<PageTable> translated_pages(Bench& bench) {
  auto table = std::make_shared<PageTable>();
  static const std::pair<uint64_t, uint64_t> kMap[] = {{0x10, 0x10}, {0x11, 0x31}, {0x12, 0x22},
                                                       {0x13, 0x33}, {0x14, 0x24}, {0x15, 0x35},
                                                       {0x16, 0x36}, {0x17, 0x37}};
  for (const auto& [vpn, ppn] : kMap) {
    Translation translation;
    translation.ppn = ppn;
    (*table)[vpn] = translation;
    std::vector<uint8_t> page(tk::kPageBytes);
    for (uint64_t i = 0; i < tk::kPageBytes; i++) page[i] = bench.program.byte((vpn << 12) + i);
    bench.memory.write(ppn << 12, page);
  }
  bench.translate = [table](const Context& context, uint64_t vpn) {
    Translation result;
    if (!context.xlate) {
      result.ppn = vpn;
      return result;
    }
    auto found = table->find(vpn);
    if (context.asid != 1 || found == table->end()) {
      result.fault = kFaultPage;
      return result;
    }
    return found->second;
  };
  return table;
}

Special enter_translated() {
  Special special;
  special.set_context = true;
  special.context.asid = 1;
  special.context.xlate = true;
  special.name = "enter ASID 1";
  return special;
}

// First entry switches to the translated context, then the walk follows.
Trace page_trace_start(Bench& bench) {
  Trace trace;
  trace.add(bench.program.entry, 2);
  trace.special[0] = enter_translated();
  return trace;
}

// TESTS
void straddle_window(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  bench.use_trace(loop_trace(bench, 8000));
  bench.options.mispredict = 0.08;
  bench.options.rename_stall = 0.3;
  bench.options.l2_latency = 16;
  std::map<uint64_t, uint64_t> counts;
  for (const char* name : {"loop_head", "straddler_addi", "straddler_jump", "straddler_overlap",
                           "overlap_target", "pair_across_window"})
    counts[symbol(bench, symbols, name)] = 0;
  count_at(bench, counts);
  bench.execute("straddle_window");
  require_counts(bench, counts, "instruction");
}

void pages_loop(Bench& bench, Trace& trace, size_t count) {
  walk(trace, bench.program, bench.program.entry + 2, count, coin(bench.options.seed));
}

void straddle_page(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  translated_pages(bench);
  Trace trace = page_trace_start(bench);
  pages_loop(bench, trace, 6000);
  bench.use_trace(trace);
  bench.options.mispredict = 0.06;
  bench.options.rename_stall = 0.3;
  std::map<uint64_t, uint64_t> counts;
  for (const char* name : {"page_straddler", "straddler_first_page", "pair_across_page",
                           "compressed_pair_across_page"})
    counts[symbol(bench, symbols, name)] = 0;
  count_at(bench, counts);
  bench.execute("straddle_page");
  require_counts(bench, counts, "instruction");
}

void fuse_pages(Bench& bench, const char* name, bool cached) {
  Symbols symbols = load_symbols(bench);
  translated_pages(bench);
  Trace trace = page_trace_start(bench);
  pages_loop(bench, trace, 6000);
  bench.use_trace(trace);
  bench.options.mispredict = 0.04;
  bench.options.rename_stall = 0.3;
  Symbols labels = {{"expect_nofuse_page_a", symbol(bench, symbols, "pair_across_page")},
                    {"expect_nofuse_page_b", symbol(bench, symbols, "compressed_pair_across_page")},
                    {"expect_fuse_li_page_one", symbol(bench, symbols, "pair_on_page_one")}};
  auto expectations = std::make_shared<Expectations>();
  expectations->add(bench, labels, [](const std::string&) { return true; });
  bench.on_uop = [&bench, expectations](const ModelUop& uop, const Block& block, bool correct) {
    expectations->check(bench, uop, block, correct);
  };
  bench.execute(name);
  expectations->require_seen(bench);
  if (cached) expectations->require_cached(bench);
}

void fuse_page_boundary(Bench& bench) { fuse_pages(bench, "fuse_page_boundary", false); }

void fuse_labels(Bench& bench, const char* name, const std::function<bool(const std::string&)>& keep,
                 bool cached = false) {
  Symbols symbols = load_symbols(bench);
  bench.use_trace(loop_trace(bench, 8000));
  bench.options.mispredict = 0.04;
  bench.options.rename_stall = 0.3;
  auto expectations = std::make_shared<Expectations>();
  expectations->add(bench, symbols, keep);
  bench.on_uop = [&bench, expectations](const ModelUop& uop, const Block& block, bool correct) {
    expectations->check(bench, uop, block, correct);
  };
  bench.execute(name);
  expectations->require_seen(bench);
  if (cached) expectations->require_cached(bench);
}

void fuse_pairs(Bench& bench) {
  fuse_labels(bench, "fuse_pairs", [](const std::string& label) {
    return label.find("window") == std::string::npos;
  });
}

void fuse_window_boundary(Bench& bench) {
  fuse_labels(bench, "fuse_window_boundary", [](const std::string& label) {
    return label.find("window") != std::string::npos || label == "expect_fuse_li_a";
  });
}

void nop_runs(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  bench.use_trace(loop_trace(bench, 6000));
  // Block boundaries must follow the program for the counts to hold, so
  // nothing is mispredicted here.
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.3;
  auto expectations = std::make_shared<Expectations>();
  expectations->add(bench, symbols, [](const std::string& label) {
    return label.rfind("expect_count_", 0) == 0 || label.rfind("expect_nop_", 0) == 0;
  });
  bench.on_uop = [&bench, expectations](const ModelUop& uop, const Block& block, bool correct) {
    expectations->check(bench, uop, block, correct);
  };
  bench.execute("nop_runs");
  expectations->require_seen(bench);
}

void bkpt_pair(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  uint64_t first = symbol(bench, symbols, "expect_fuse_li_a");
  uint64_t second = first + 4;
  Trace base = loop_trace(bench, 6000);
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.3;

  // Every other iteration arms BKPT0 on the second instruction of the pair
  // at the jump back to the loop, and the breakpoint trap disarms it.
  auto armed = std::make_shared<bool>(false);
  Trace trace;
  trace.initial = base.initial;
  unsigned iteration = 0;
  for (size_t i = 0; i < base.size(); i++) {
    bool next_is_first = i + 1 < base.size() && base.pc[i + 1] == first;
    if (base.pc[i] == second && i > 0 && base.pc[i - 1] == first && (iteration % 2) == 1) {
      trace.add(second, base.length[i]);
      trace.special[trace.size() - 1] = trap(kExcBreakpoint, 0, "breakpoint", [armed](Bench& b) {
        b.write_register(reg::kBkpt0, 0, [armed](uint64_t, bool) { *armed = false; });
      });
    }
    trace.add(base.pc[i], base.length[i]);
    if (next_is_first) {
      iteration++;
      if (iteration % 2 == 1) {
        Special arm;
        arm.name = "arm BKPT0";
        arm.action = [armed, second](Bench& b) {
          b.write_register(reg::kBkpt0, second | reg::kBkptEnable,
                           [armed](uint64_t, bool) { *armed = true; });
        };
        trace.special[trace.size() - 1] = arm;
      }
    }
  }
  bench.use_trace(trace);

  uint64_t alone = 0;
  bench.on_uop = [&bench, armed, first, &alone](const ModelUop& uop, const Block&, bool correct) {
    if (!correct || uop.pc != first || !*armed) return;
    if (uop.fuse != kFuseNone || uop.op != kOpLui)
      bench.fail("breakpoint armed on the second instruction, yet the pair at " + hex(first) +
                 " was delivered as " + uop.str());
    alone++;
  };
  bench.execute("bkpt_pair");
  if (bench.exceptions_seen[kExcBreakpoint] < 10)
    bench.fail("only " + std::to_string(bench.exceptions_seen[kExcBreakpoint]) + " breakpoint traps taken");
  if (alone < 10) bench.fail("the first instruction was seen alone only " + std::to_string(alone) + " times");
}

void bkpt_write(Bench& bench) {
  bench.use_trace(loop_trace(bench, 8000));
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.2;
  enum class State { kRun, kHold, kWrite };
  auto state = std::make_shared<State>(State::kRun);
  auto since = std::make_shared<uint64_t>(0);
  auto writes = std::make_shared<unsigned>(0);
  bench.on_cycle = [&bench, state, since, writes] {
    uint64_t now = bench.now();
    switch (*state) {
      case State::kRun:
        if (now > *since + 300 && bench.commit() > 100 && !bench.diverged() && !bench.trapped() &&
            !bench.finished() && bench.commit() + 200 < bench.trace.size()) {
          bench.rename_hold = true;
          *since = now;
          *state = State::kHold;
        }
        break;
      case State::kHold:
        if (now > *since + 40 && !bench.trapped()) {
          // Arm a PC the queued blocks hold and the correct path reaches soon.
          size_t at = bench.commit() + bench.random.range(0, 40);
          while (bench.trace.special.count(at) || (at > 0 && bench.trace.special.count(at - 1))) at++;
          uint64_t pc = bench.trace.pc[at];
          for (size_t i = bench.commit(); i < at; i++)
            if (bench.trace.pc[i] == pc) {
              at = i;
              break;
            }
          unsigned slot = unsigned(bench.random.range(0, 3));
          uint16_t address = uint16_t(reg::kBkpt0 + 8 * slot);
          bench.insert_entry(at, pc, bench.trace.length[at],
                             trap(kExcBreakpoint, -1, "breakpoint", [address](Bench& b) {
                               b.write_register(address, 0);
                             }));
          bench.note("arming " + hex(pc) + " in BKPT" + std::to_string(slot));
          bench.write_register(address, pc | reg::kBkptEnable, [&bench, state, since, writes](uint64_t, bool) {
            bench.rename_hold = false;
            (*writes)++;
            *since = bench.now();
            *state = State::kRun;
          });
          *state = State::kWrite;
        }
        break;
      case State::kWrite:
        break;
    }
  };
  bench.execute("bkpt_write");
  if (*writes < 5) bench.fail("only " + std::to_string(*writes) + " breakpoint writes under a stalled rename");
  if (bench.exceptions_seen[kExcBreakpoint] < 5)
    bench.fail("only " + std::to_string(bench.exceptions_seen[kExcBreakpoint]) + " breakpoints taken");
}

void itlb_fault(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  auto table = translated_pages(bench);
  (*table)[0x16].fault = kFaultAccess;
  table->erase(0x17);
  uint64_t access_page = symbol(bench, symbols, "access_fault_page");
  uint64_t fault_page = symbol(bench, symbols, "page_fault_page");
  uint64_t recover_access = symbol(bench, symbols, "recover_access");
  uint64_t recover_page = symbol(bench, symbols, "recover_page");

  Trace trace = page_trace_start(bench);
  uint64_t pc = bench.program.entry + 2;
  BranchChoice choose = coin(bench.options.seed);
  while (trace.size() < 6000) {
    walk(trace, bench.program, pc, 100000, choose, access_page);
    trace.special[trace.size() - 1] = trap(kExcAccessFault, 0, "access fault");
    walk(trace, bench.program, recover_access, 100000, choose, fault_page);
    trace.special[trace.size() - 1] = trap(kExcPageFault, 0, "page fault");
    pc = recover_page;
  }
  walk(trace, bench.program, pc, 20, choose);
  bench.use_trace(trace);
  bench.options.mispredict = 0.05;
  bench.options.rename_stall = 0.3;
  bench.execute("itlb_fault");
  if (bench.exceptions_seen[kExcAccessFault] < 3 || bench.exceptions_seen[kExcPageFault] < 3)
    bench.fail("too few faults taken");
}

void straddle_fault(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  auto table = translated_pages(bench);
  auto mapped = std::make_shared<PageTable>(*table);
  table->erase(0x11);
  table->erase(0x14);
  uint64_t second_page_straddler = symbol(bench, symbols, "page_straddler");
  uint64_t first_page_straddler = symbol(bench, symbols, "straddler_first_page");

  // A handler maps the page and retries, and later the pages are unmapped
  // again for the next round.
  auto map_page = [table, mapped](uint64_t vpn) {
    return [table, mapped, vpn](Bench& b) {
      (*table)[vpn] = (*mapped)[vpn];
      b.request_sfence(false, 1);
    };
  };
  Trace trace = page_trace_start(bench);
  uint64_t pc = bench.program.entry + 2;
  BranchChoice choose = coin(bench.options.seed);
  size_t last_unmap = 0;
  while (trace.size() < 6000) {
    walk(trace, bench.program, pc, 100000, choose, second_page_straddler);
    trace.special[trace.size() - 1] = trap(kExcPageFault, 1, "fault on the second page", map_page(0x11));
    walk(trace, bench.program, second_page_straddler, 100000, choose, first_page_straddler);
    trace.special[trace.size() - 1] = trap(kExcPageFault, 0, "fault on the first page", map_page(0x14));
    pc = walk(trace, bench.program, first_page_straddler, 300, choose);
    Special unmap;
    unmap.name = "unmap";
    unmap.action = [table](Bench& b) {
      table->erase(0x11);
      table->erase(0x14);
      b.request_sfence(true, 0);
    };
    trace.special[trace.size() - 1] = unmap;
    last_unmap = trace.size() - 1;
  }
  // The pages stay mapped for the last few instructions, which pass the
  // straddlers again.
  trace.special.erase(last_unmap);
  walk(trace, bench.program, pc, 20, choose);
  bench.use_trace(trace);
  bench.options.mispredict = 0.04;
  bench.options.rename_stall = 0.3;
  bench.execute("straddle_fault");
  if (bench.exceptions_seen[kExcPageFault] < 6) bench.fail("too few straddler faults taken");
}

void fill_error(Bench& bench) {
  Trace trace = loop_trace(bench, 6000);
  bench.use_trace(trace);
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  bench.stop_after_special = true;

  // The first block of each line takes the error. Line 0x403 is first
  // reached through a straddler, so its fault carries exc_high.
  struct Target {
    uint64_t line;
    unsigned beat;
    size_t index = 0;
    bool carry = false;
    bool armed = false;
  };
  auto targets = std::make_shared<std::vector<Target>>(std::vector<Target>{{0x402, 1}, {0x403, 0}});
  std::vector<Block> blocks = bench.plan(400);
  for (Target& target : *targets) {
    bool found = false;
    for (const Block& block : blocks)
      if (block.line == target.line) {
        target.index = block.cbegin;
        target.carry = bench.trace.pc[block.cbegin] < block.start_pc;
        found = true;
        break;
      }
    if (!found) bench.fail("line " + hex(target.line) + " is not on the correct path");
  }
  std::sort(targets->begin(), targets->end(), [](const Target& a, const Target& b) { return a.index > b.index; });
  for (Target& target : *targets)
    insert_trap(bench.trace, target.index, trap(kExcAccessFault, target.carry, "fill error"));
  std::sort(targets->begin(), targets->end(), [](const Target& a, const Target& b) { return a.index < b.index; });
  for (size_t i = 0; i < targets->size(); i++) (*targets)[i].index += i;

  bench.on_block = [&bench, targets](Block& block) {
    for (Target& target : *targets)
      if (!target.armed && block.correct && block.cbegin == target.index) {
        block.fill_error = true;
        bench.arm_fill_error(target.line, target.beat);
        target.armed = true;
      }
  };
  bench.execute("fill_error");
  for (const Target& target : *targets) {
    if (!target.armed) bench.fail("fill error on line " + hex(target.line) + " never armed");
    if (bench.l2_requests(target.line) < 2)
      bench.fail("line " + hex(target.line) + " was not requested again after its fill error");
  }
  if (bench.exceptions_seen[kExcAccessFault] != 2)
    bench.fail(std::to_string(bench.exceptions_seen[kExcAccessFault]) + " access faults, expected 2");
}

// Only the instruction cache's arrays carry parity. The micro-op cache data
// banks share the u_data name, so the way generate is part of the match.
bool is_icache_array(const std::string& name) { return name.find("g_way[") != std::string::npos; }
bool is_tag_array(const std::string& name) {
  return is_icache_array(name) && name.find(".u_tag.") != std::string::npos;
}
bool is_data_array(const std::string& name) {
  return is_icache_array(name) && name.find(".u_data.") != std::string::npos;
}

int way_of(const std::string& name) {
  size_t at = name.find("g_way[");
  return at == std::string::npos ? -1 : std::atoi(name.c_str() + at + 6);
}

int bank_of(const std::string& name) {
  size_t at = name.find("g_bank[");
  return at == std::string::npos ? -1 : std::atoi(name.c_str() + at + 7);
}

// A tag bank holds the sets of one parity at row set / 2. A data bank holds
// one half of every line at row set.
int set_of(const std::string& name, int row) { return is_tag_array(name) ? row * 2 + bank_of(name) : row; }

// Bits 0 to 29 of a tag row hold the tag, so an upset there is always seen
// by the parity check.
constexpr int kTagBits = 30;

void parity(Bench& bench, bool data) {
  const size_t kLength = 8000;
  bench.use_trace(loop_trace(bench, 6 * kLength));
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.2;
  struct Upset {
    std::string name;
    int row;
    int way;
    int set;
  };
  auto upsets = std::make_shared<std::vector<Upset>>();
  auto cycle = std::make_shared<uint64_t>(0);
  auto armed_after = std::make_shared<uint64_t>(3000);
  struct Macro {
    std::string name;
    int row;
    int bits;
  };
  auto row_macros = std::make_shared<std::vector<Macro>>();
  auto target = std::make_shared<Macro>();  // bits holds the bit to flip
  bench.upset_hook = [&bench, data, upsets, cycle, armed_after, row_macros, target](const char* name, int row,
                                                                                     int width) {
    std::string text = name;
    if (bench.now() < *armed_after || !(data ? is_data_array(text) : is_tag_array(text))) return -1;
    if (*cycle == 0) *cycle = bench.now();
    int way = way_of(text);

    // Every way of the first set read in one cycle gets one flip in its tag.
    // A pair reads two sets in tag banks of opposite parity, and only the
    // first is upset, so that the block that reads it sees every way fail.
    if (!data) {
      if (bench.now() != *cycle) return -1;
      if (!upsets->empty() && set_of(text, row) != upsets->front().set) return -1;
      for (const Upset& upset : *upsets)
        if (upset.way == way) return -1;
      upsets->push_back({text, row, way, set_of(text, row)});
      return int(bench.random.range(0, kTagBits - 1));
    }

    // A data row spans several macros, and two flips in one row can cancel in
    // the parity of one byte. The macros of one row are therefore found in
    // the first cycle, and the next read of that row gets a single flip,
    // placed anywhere in the row.
    if (!upsets->empty()) return -1;
    if (!target->name.empty()) {
      if (text != target->name || row != target->row) return -1;
      upsets->push_back({text, row, way, set_of(text, row)});
      return target->bits;
    }
    if (bench.now() == *cycle) {
      if (row_macros->empty() || (way == way_of(row_macros->front().name) &&
                                  bank_of(text) == bank_of(row_macros->front().name) && row == row_macros->front().row))
        row_macros->push_back({text, row, width});
      return -1;
    }
    int total = 0;
    for (const Macro& macro : *row_macros) total += macro.bits;
    int bit = int(bench.random.range(0, uint64_t(total - 1)));
    for (const Macro& macro : *row_macros) {
      if (bit < macro.bits) {
        *target = {macro.name, macro.row, bit};
        break;
      }
      bit -= macro.bits;
    }
    return -1;
  };

  // The run goes on past the upset for the refetch of the failing line.
  auto ended = std::make_shared<bool>(false);
  bench.on_cycle = [&bench, upsets, ended, kLength] {
    if (*ended || upsets->empty()) return;
    bench.end_trace(kLength);
    *ended = true;
  };
  const char* name = data ? "parity_data" : "parity_tag";
  bench.execute(name);
  if (upsets->empty()) bench.fail(std::string("no read of a ") + (data ? "data" : "tag") + " array to upset");
  bool error = false;
  uint64_t count = bench.read_register_now(reg::kParityErrors, &error);
  uint64_t info = bench.read_register_now(reg::kErrinfo, &error);
  if (count == 0) bench.fail("CNT_PARITY_ERRORS reads 0 after an upset in " + upsets->front().name);
  if (!(info & 1)) bench.fail("ERRINFO not valid after a parity error");
  if (bool((info >> 1) & 1) != data)
    bench.fail(std::string("ERRINFO names the ") + ((info >> 1) & 1 ? "data" : "tag") + " array, the upset was in the " +
               (data ? "data" : "tag") + " array");
  uint64_t line = (info >> 6) & ((uint64_t(1) << 38) - 1);
  unsigned way = unsigned((info >> 2) & 3);
  bool matches = false;
  for (const Upset& upset : *upsets)
    if (upset.way == int(way) && (data || uint64_t(upset.set) == (line & 255))) matches = true;
  if (!matches)
    bench.fail("ERRINFO way " + std::to_string(way) + " line " + hex(line) + " matches no upset (first in " +
               upsets->front().name + " row " + std::to_string(upsets->front().row) + ")");
  if (bench.l2_requests(line) < 2) bench.fail("line " + hex(line) + " was not fetched again after its parity error");
  std::printf("parity: %zu upsets in %s row %d, ERRINFO line %s way %u, %" PRIu64 " errors counted\n",
              upsets->size(), upsets->front().name.c_str(), upsets->front().row, hex(line).c_str(),
              unsigned((info >> 2) & 3), count);
}

void parity_tag(Bench& bench) { parity(bench, false); }
void parity_data(Bench& bench) { parity(bench, true); }

void snoop_miss(Bench& bench) {
  bench.use_trace(loop_trace(bench, 6000));
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.2;
  bench.options.l2_latency = 30;
  std::set<uint64_t> loop = trace_lines(bench);
  auto snooped = std::make_shared<std::set<uint64_t>>();
  auto outstanding = std::make_shared<std::set<uint64_t>>();
  bench.on_cycle = [&bench, loop, snooped, outstanding] {
    if (bench.snoop_busy() || snooped->size() >= 6) return;
    for (const Bench::FillView& fill : bench.l2_outstanding()) {
      if (fill.beats || snooped->count(fill.line) || !loop.count(fill.line)) continue;
      uint64_t line = fill.line;
      snooped->insert(line);
      bench.send_snoop(line, [&bench, line, outstanding] {
        mutate_line(bench, line);
        for (const Bench::FillView& open : bench.l2_outstanding())
          if (open.line == line) outstanding->insert(line);
      });
      break;
    }
  };
  bench.execute("snoop_miss");
  if (outstanding->size() < 3)
    bench.fail("only " + std::to_string(outstanding->size()) + " snoops met their outstanding miss");
  for (uint64_t line : *outstanding)
    if (bench.l2_requests(line) < 2)
      bench.fail("line " + hex(line) + " was snooped during its miss and never requested again");
}

// Stalls rename until the queues are full, then snoops the line of a queued
// block and checks for the resync before the ack.
void queued_snoops(Bench& bench, const char* name, bool tag_upset) {
  const unsigned kRounds = 8;
  const size_t kLength = 8000;
  bench.use_trace(loop_trace(bench, 6 * kLength));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.1;
  enum class State { kRun, kHold, kSnoop };
  auto state = std::make_shared<State>(State::kRun);
  auto since = std::make_shared<uint64_t>(0);
  auto accepted = std::make_shared<uint64_t>(0);
  auto rounds = std::make_shared<unsigned>(0);
  auto resynced = std::make_shared<unsigned>(0);
  auto snoop_set = std::make_shared<int>(-1);
  auto restore = std::make_shared<std::map<std::string, int>>();
  auto snooped = std::make_shared<std::map<uint64_t, unsigned>>();
  auto parity_count = std::make_shared<uint64_t>(0);

  if (tag_upset) {
    // The snoop's tag read sees one flipped bit in every way of the set, and
    // the next read of the row flips it back, so only the snoop sees it.
    auto flip_cycle = std::make_shared<uint64_t>(0);
    bench.upset_hook = [&bench, snoop_set, restore, accepted, flip_cycle](const char* name_in, int row, int) {
      std::string text = name_in;
      if (!is_tag_array(text)) return -1;
      std::string key = text + "#" + std::to_string(row);
      auto pending = restore->find(key);
      if (pending != restore->end() && bench.now() != *flip_cycle) {
        int bit = pending->second;
        restore->erase(pending);
        return bit;
      }
      if (*snoop_set != set_of(text, row) || bench.now() < *accepted) return -1;
      if (*flip_cycle == 0 || *flip_cycle < *accepted) *flip_cycle = bench.now();
      if (bench.now() != *flip_cycle) return -1;
      (*restore)[key] = 0;
      return 0;
    };
  }

  bench.on_cycle = [&bench, state, since, accepted, rounds, resynced, snoop_set, snooped, parity_count, tag_upset, kRounds,
                    kLength] {
    uint64_t now = bench.now();
    if (*state == State::kRun) {
      if (*rounds < kRounds && now > *since + 600 && bench.commit() > 200 && !bench.diverged() &&
          !bench.trapped() && !bench.finished() && !bench.snoop_busy()) {
        bench.rename_hold = true;
        *since = now;
        *state = State::kHold;
      }
    } else if (*state == State::kHold && now > *since + 60) {
      const auto& live = bench.live();
      if (live.empty()) {
        bench.rename_hold = false;
        *state = State::kRun;
        return;
      }
      const Block& block = live[live.size() - 1 - bench.random.range(0, std::min<size_t>(live.size() - 1, 4))];
      uint64_t line = block.line;
      *state = State::kSnoop;
      (*snooped)[line]++;
      bench.send_snoop(
          line,
          [&bench, line, accepted, snoop_set, tag_upset] {
            *accepted = bench.now();
            if (tag_upset) *snoop_set = int(line & 255);
            mutate_line(bench, line);
          },
          [&bench, line, accepted, rounds, resynced, state, since, snoop_set, parity_count, tag_upset, kRounds, kLength] {
            *snoop_set = -1;

            // Only the snoop's tag read sees the upset, so a new parity error
            // must be this snoop's and ERRINFO must name its line.
            if (tag_upset) {
              bench.read_register(reg::kParityErrors, [&bench, line, parity_count](uint64_t count, bool) {
                bool found = count > *parity_count;
                *parity_count = count;
                if (!found) return;
                bench.read_register(reg::kErrinfo, [&bench, line](uint64_t info, bool) {
                  uint64_t named = (info >> 6) & ((uint64_t(1) << 38) - 1);
                  if (!(info & 1)) bench.fail("ERRINFO not valid after the snoop of " + hex(line) + " found a tag parity error");
                  if ((info >> 1) & 1) bench.fail("ERRINFO names the data array after a snoop's tag parity error");
                  if (named != line)
                    bench.fail("ERRINFO line " + hex(named) + " after a tag parity error in the snoop of " + hex(line));
                });
              });
            }

            if (bench.last_resync_cycle() >= *accepted && bench.last_resync_cycle() <= bench.now()) (*resynced)++;
            else bench.fail("snoop of a line the FTQ holds was acked without a resync");
            (*rounds)++;
            bench.rename_hold = false;
            *since = bench.now();
            *state = State::kRun;
            if (*rounds == kRounds) bench.end_trace(kLength);
          });
    }
  };
  bench.execute(name);
  if (*rounds < kRounds) bench.fail("only " + std::to_string(*rounds) + " snoops of queued blocks");

  // A line of the loop stays in the cache unless a snoop drops it, so every
  // other request of it is a fetch that missed.
  if (!tag_upset) {
    for (uint64_t line : trace_lines(bench)) {
      auto found = snooped->find(line);
      uint64_t allowed = 1 + (found == snooped->end() ? 0 : found->second);
      if (bench.l2_requests(line) > allowed)
        bench.fail("line " + hex(line) + " was requested from L2 " + std::to_string(bench.l2_requests(line)) +
                   " times with " + std::to_string(allowed - 1) + " snoops of it");
    }
  }
}

void snoop_queued(Bench& bench) { queued_snoops(bench, "snoop_queued", false); }
void snoop_tag_parity(Bench& bench) { queued_snoops(bench, "snoop_tag_parity", true); }

void fence_i(Bench& bench) {
  const unsigned kRounds = 6;
  const size_t kLength = 16000;
  bench.use_trace(loop_trace(bench, 6 * kLength));
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.2;
  bench.options.l2_latency = 24;
  std::set<uint64_t> loop = trace_lines(bench);
  auto rounds = std::make_shared<unsigned>(0);
  auto busy = std::make_shared<bool>(false);
  auto since = std::make_shared<uint64_t>(0);
  bench.on_cycle = [&bench, loop, rounds, busy, since, kRounds, kLength] {
    if (*busy || *rounds >= kRounds || bench.now() < *since + 700 || bench.trapped() || bench.finished() ||
        bench.commit() < 100)
      return;

    // Even rounds wait for a miss in flight, which the fence.i poisons. The
    // loop fits in the cache, so when no miss comes on its own the line that
    // rename needs next is snooped out and its refetch misses. The snoops are
    // spaced, because each one resyncs and restarts that refetch.
    if (*rounds % 2 == 0 && bench.l2_outstanding().empty()) {
      if (bench.now() > *since + 1000 && bench.now() > bench.last_ack_cycle() + 200 && !bench.snoop_busy()) {
        size_t at = bench.commit();
        bench.send_snoop(bench.line_of(bench.trace.context_at(at), bench.trace.pc[at]));
      }
      return;
    }

    *busy = true;
    bench.rename_hold = true;
    for (uint64_t line : loop) mutate_line(bench, line);
    if (*rounds % 3 == 1 && !bench.snoop_busy()) bench.send_snoop(*loop.begin());
    if (*rounds % 3 == 2) bench.redirect_now();
    bench.note("fence.i round " + std::to_string(*rounds));
    bench.request_fence_i([&bench, rounds, busy, since, kRounds, kLength] {
      bench.redirect_now();
      bench.rename_hold = false;
      (*rounds)++;
      *busy = false;
      *since = bench.now();
      if (*rounds == kRounds) bench.end_trace(kLength);
    });
  };
  bench.execute("fence_i");
  if (*rounds < kRounds) bench.fail("only " + std::to_string(*rounds) + " fence.i rounds");
}

void redirect_stages(Bench& bench) {
  bench.use_trace(loop_trace(bench, 12000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.25;
  bench.options.l2_latency = 20;
  auto offset = std::make_shared<unsigned>(0);
  auto armed_at = std::make_shared<uint64_t>(0);
  auto blocks = std::make_shared<uint64_t>(0);
  auto quiet_until = std::make_shared<uint64_t>(0);
  auto done = std::make_shared<unsigned>(0);
  auto lines = std::make_shared<std::set<uint64_t>>();
  bench.on_cycle = [&bench, offset, armed_at, blocks, quiet_until, done, lines] {
    uint64_t now = bench.now();
    if (*armed_at == 0) {
      if (now >= *quiet_until && bench.blocks_taken() != *blocks && !bench.diverged() && !bench.trapped())
        *armed_at = now;  // a block entered in the cycle before
      *blocks = bench.blocks_taken();
      return;
    }
    if (now < *armed_at + *offset) return;
    for (const Bench::FillView& fill : bench.l2_outstanding()) lines->insert(fill.line);
    bench.redirect_now();
    bench.note("redirect at offset " + std::to_string(*offset));
    *offset = (*offset + 1) % 48;
    *armed_at = 0;
    *quiet_until = now + bench.random.range(0, 30);
    *blocks = bench.blocks_taken();
    (*done)++;
  };
  bench.execute("redirect_stages");
  if (*done < 96) bench.fail("only " + std::to_string(*done) + " redirects placed");
  // With nothing invalidated, a fill that was outstanding at a redirect
  // still installs, so its line is never requested again.
  for (uint64_t line : *lines)
    if (bench.l2_requests(line) > 1)
      bench.fail("line " + hex(line) + " requested " + std::to_string(bench.l2_requests(line)) +
                 " times, its fill was outstanding at a redirect and should have installed");
}

void reset_traffic(Bench& bench) {
  const unsigned kResets = 3;
  const size_t kLength = 24000;
  bench.use_trace(loop_trace(bench, 3 * kLength));
  bench.options.mispredict = 0.05;
  bench.options.rename_stall = 0.2;
  bench.options.l2_latency = 30;
  std::set<uint64_t> loop = trace_lines(bench);
  bench.begin("reset_traffic");
  unsigned resets = 0;
  uint64_t next = 800;
  while (!bench.done()) {
    bench.cycle();
    if (bench.finished()) bench.ack_ready = 0.7;
    if (resets >= kResets || bench.now() < next || bench.trapped() || bench.finished()) continue;

    // A fill must be outstanding and a snoop taken but not acked. The loop
    // fits in the cache, so the snoop goes to the line rename needs next and
    // its refetch misses while the ack is held.
    if (!bench.snoop_busy()) {
      size_t at = bench.commit();
      bench.ack_ready = 0;
      bench.send_snoop(bench.line_of(bench.trace.context_at(at), bench.trace.pc[at]));
      continue;
    }
    if (!bench.snoop_open() || bench.l2_outstanding().empty()) continue;
    bench.note("reset with a fill outstanding and a snoop open");
    bench.ack_ready = 0.7;
    bench.reset(4, [&bench, &loop] {
      // Every port sees an access in the first cycle after reset.
      bench.resume();
      bench.send_snoop(*loop.begin());
      bench.request_fence_i([&bench] { bench.redirect_now(); });
      bench.request_sfence(true, 0);
      bench.read_register(reg::kCtrl, [&bench](uint64_t value, bool error) {
        if (error || value != 0x7) bench.fail("CTRL reads " + hex(value) + " after reset, expected 7");
      });
    });
    uint64_t blocks = bench.blocks_taken();
    double offer_rate = bench.offer_rate;
    bench.offer_rate = 1.0;  // the predictor offers two blocks in that cycle
    bench.cycle();
    bench.offer_rate = offer_rate;
    if (!bench.snoop_open()) bench.fail("snoop not taken in the first cycle after reset");
    if (!bench.fence_open()) bench.fail("fence.i not taken in the first cycle after reset");
    if (!bench.sfence_open()) bench.fail("sfence.vma not taken in the first cycle after reset");
    if (!bench.register_open()) bench.fail("register access not taken in the first cycle after reset");
    if (bench.blocks_taken() != blocks + 2) bench.fail("predictor blocks not taken in the first cycle after reset");
    resets++;
    next = bench.now() + 1500;
    if (resets == kResets) bench.end_trace(kLength);
  }
  if (resets < kResets) bench.fail("only " + std::to_string(resets) + " resets under traffic");
}

void empty_block(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  bench.use_trace(loop_trace(bench, 8000));
  bench.options.mispredict = 0.05;
  bench.options.rename_stall = 0.2;
  auto empty = std::make_shared<uint64_t>(0);
  bench.on_block = [empty](Block& block) {
    if ((block.start_pc & 31) == 30 && block.end_hw == 15 && !block.taken) (*empty)++;
  };
  // Rename also redirects onto straddlers at random.
  bench.on_cycle = [&bench] {
    size_t at = bench.commit();
    if (at < bench.trace.size() && (bench.trace.pc[at] & 31) == 30 && bench.trace.length[at] == 4 &&
        bench.random.chance(0.05))
      bench.redirect_now();
  };
  std::map<uint64_t, uint64_t> counts = {{symbol(bench, symbols, "loop_head"), 0},
                                         {symbol(bench, symbols, "overlap_target"), 0},
                                         {symbol(bench, symbols, "straddler_overlap"), 0}};
  count_at(bench, counts);
  bench.execute("empty_block");
  require_counts(bench, counts, "instruction");
  if (*empty < 50) bench.fail("only " + std::to_string(*empty) + " blocks [15..15]");
}

void partial_taken(Bench& bench) {
  bench.use_trace(loop_trace(bench, 8000));
  bench.options.mispredict = 0.25;
  bench.options.rename_stall = 0.2;
  bench.mispredict_partial = 100;
  bench.on_uop = [&bench](const ModelUop& uop, const Block&, bool) {
    if (uop.exc == kExcPartial && (uop.length != 4 || uop.op != kOpNone || uop.fuse))
      bench.fail("partial micro-op " + uop.str() + " is not a marker of length 4");
  };
  bench.execute("partial_taken");
  if (bench.partial_seen < 20) bench.fail("only " + std::to_string(bench.partial_seen) + " partial markers delivered");
}

void context_switch(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  const uint64_t kVpn = 0x20;
  uint64_t code[3] = {symbol(bench, symbols, "code_a") >> 12, symbol(bench, symbols, "code_b") >> 12,
                      symbol(bench, symbols, "code_c") >> 12};
  struct Mapping {
    uint64_t asid5 = 0, asid7 = 0;
  };
  auto mapping = std::make_shared<Mapping>();
  mapping->asid5 = code[0];
  mapping->asid7 = code[1];
  bench.translate = [mapping, kVpn](const Context& context, uint64_t vpn) {
    Translation result;
    if (!context.xlate) {
      result.ppn = vpn;
      return result;
    }
    if (vpn == kVpn && context.asid == 5) result.ppn = mapping->asid5;
    else if (vpn == kVpn && context.asid == 7) result.ppn = mapping->asid7;
    else result.fault = kFaultPage;
    return result;
  };

  auto view = [&bench, kVpn](uint64_t ppn) {
    tk::Program program;
    std::vector<uint8_t> page(tk::kPageBytes);
    for (uint64_t i = 0; i < tk::kPageBytes; i++) page[i] = bench.memory.byte((ppn << 12) + i);
    program.write(kVpn << 12, page);
    return program;
  };
  auto switch_to = [](uint16_t asid, bool xlate, const char* name) {
    Special special;
    special.set_context = true;
    special.context.asid = asid;
    special.context.xlate = xlate;
    special.name = name;
    return special;
  };

  Trace trace;
  BranchChoice choose = coin(bench.options.seed);
  for (unsigned round = 0; round < 3; round++) {
    walk(trace, bench.program, bench.program.entry, 40, choose);
    trace.special[trace.size() - 1] = switch_to(5, true, "to ASID 5");
    walk(trace, view(code[0]), kVpn << 12, 300, choose);
    trace.special[trace.size() - 1] = switch_to(7, true, "to ASID 7");
    walk(trace, view(code[1]), kVpn << 12, 300, choose);
    trace.special[trace.size() - 1] = switch_to(5, true, "back to ASID 5");
    walk(trace, view(code[0]), kVpn << 12, 300, choose);
    // Same context, new page table: only the sfence.vma drops the reused
    // translation.
    Special remap = switch_to(5, true, "remap in ASID 5");
    uint64_t next = round % 2 == 0 ? code[2] : code[0];
    remap.action = [mapping, next](Bench& b) {
      mapping->asid5 = next;
      b.request_sfence(false, 5);
    };
    trace.special[trace.size() - 1] = remap;
    walk(trace, view(next), kVpn << 12, 300, choose);
    Special back = switch_to(0, false, "to bare mode");
    uint64_t restore = code[0];
    back.action = [mapping, restore](Bench& b) {
      mapping->asid5 = restore;
      b.request_sfence(true, 0);
    };
    trace.special[trace.size() - 1] = back;
  }
  walk(trace, bench.program, bench.program.entry, 40, choose);
  bench.use_trace(trace);
  bench.options.mispredict = 0.05;
  bench.options.rename_stall = 0.2;
  bench.execute("context_switch");
}

void reg_access(Bench& bench) {
  bench.use_trace(loop_trace(bench, 4000));
  bench.options.mispredict = 0.05;
  bench.options.rename_stall = 0.2;
  bench.predictor_hold = true;
  bench.begin("reg_access");

  struct Register {
    uint16_t address;
    const char* name;
    uint64_t reset;
    uint64_t mask;  // writable bits, 0 for read-only
  };
  const uint64_t bkpt_mask = reg::kBkptEnable | reg::kBkptAddressMask;
  const Register registers[] = {
      {reg::kCtrl, "CTRL", 0x7, 0xf},
      {reg::kPower, "POWER", 0x110, 0x3ff},
      {reg::kFilter, "FILTER", 0x1000, 0xffff},
      {reg::kWdog, "WDOG", 0x00400400, 0xffffffff},
      {reg::kBkpt0, "BKPT0", 0, bkpt_mask},
      {reg::kBkpt0 + 8, "BKPT1", 0, bkpt_mask},
      {reg::kBkpt0 + 16, "BKPT2", 0, bkpt_mask},
      {reg::kBkpt0 + 24, "BKPT3", 0, bkpt_mask},
      {reg::kStatus, "STATUS", ~uint64_t(0), 0},
      {reg::kErrinfo, "ERRINFO", 0, 0},
  };
  auto read = [&bench](uint16_t address, const char* name, bool expect_error) {
    bool error = false;
    uint64_t value = bench.read_register_now(address, &error);
    if (error != expect_error)
      bench.fail(std::string("read of ") + name + " at " + hex(address) + (error ? " gave an error" : " gave no error"));
    return value;
  };
  auto write = [&bench](uint16_t address, uint64_t data, const char* name, bool expect_error) {
    bool error = bench.write_register_now(address, data);
    if (error != expect_error)
      bench.fail(std::string("write of ") + name + " at " + hex(address) + (error ? " gave an error" : " gave no error"));
  };

  // reset values and read-only registers
  for (const Register& r : registers) {
    uint64_t value = read(r.address, r.name, false);
    if (r.reset != ~uint64_t(0) && value != r.reset)
      bench.fail(std::string(r.name) + " reads " + hex(value) + " after reset, expected " + hex(r.reset));
    if (r.address == reg::kStatus && (value & ~uint64_t(7)))
      bench.fail("STATUS reserved bits read " + hex(value));
  }
  for (uint16_t address = reg::kUopsUoc; address <= reg::kLastCounter; address += 8) {
    uint64_t value = read(address, "counter", false);
    if (address != reg::kCycles && value != 0)
      bench.fail("counter at " + hex(address) + " reads " + hex(value) + " before any traffic");
  }
  uint64_t first = read(reg::kCycles, "CNT_CYCLES", false);
  uint64_t second = read(reg::kCycles, "CNT_CYCLES", false);
  if (second <= first) bench.fail("CNT_CYCLES does not count: " + hex(first) + " then " + hex(second));

  // writable fields, reserved bits and restore
  for (const Register& r : registers) {
    if (!r.mask) {
      uint64_t before = read(r.address, r.name, false);
      write(r.address, ~uint64_t(0), r.name, true);
      uint64_t after = read(r.address, r.name, false);
      if (before != after) bench.fail(std::string("write to read-only ") + r.name + " changed it");
      continue;
    }
    write(r.address, ~uint64_t(0), r.name, false);
    uint64_t value = read(r.address, r.name, false);
    if (value != r.mask)
      bench.fail(std::string(r.name) + " reads " + hex(value) + " after writing all ones, expected " + hex(r.mask));
    uint64_t pattern = 0x5a5a5a5a5a5a5a5aull & r.mask;
    write(r.address, pattern, r.name, false);
    value = read(r.address, r.name, false);
    if (value != pattern) bench.fail(std::string(r.name) + " reads " + hex(value) + ", wrote " + hex(pattern));
    write(r.address, r.reset, r.name, false);
  }
  for (uint16_t address = reg::kUopsUoc; address <= reg::kLastCounter; address += 8) {
    uint64_t before = read(address, "counter", false);
    write(address, 0x1234, "counter", true);
    uint64_t after = read(address, "counter", false);
    if (address != reg::kCycles && after != before)
      bench.fail("write to read-only counter at " + hex(address) + " changed it from " + hex(before) +
                 " to " + hex(after));
  }

  // misaligned and unmapped addresses
  for (uint16_t address : {0x001, 0x004, 0x00c, 0x023, 0x041, 0x0ec}) {
    read(uint16_t(address), "misaligned", true);
    write(uint16_t(address), ~uint64_t(0), "misaligned", true);
  }
  for (uint16_t address : {0x050, 0x058, 0x060, 0x078, 0x108, 0x110, 0x1f8, 0x800, 0xff8}) {
    read(uint16_t(address), "unmapped", true);
    write(uint16_t(address), ~uint64_t(0), "unmapped", true);
  }
  for (const Register& r : registers)
    if (r.mask && read(r.address, r.name, false) != r.reset)
      bench.fail(std::string(r.name) + " changed by a failed access");

  // traffic, then the counters are compared with the testbench's counts
  bench.predictor_hold = false;
  while (!bench.done()) bench.cycle();
}

void random_init(Bench& bench) {
  bench.add_shadow(bench.options.seed * 2654435761u + 1);
  bench.use_trace(loop_trace(bench, 3000));
  bench.options.mispredict = 0.05;
  bench.options.rename_stall = 0.2;
  bench.execute("random_init");
}

// DECODE SWEEP
// The program holds a region that is never executed. Wrong-path blocks are
// aimed into it, so that every encoding there reaches rename as wrong-path
// micro-ops, which are compared with the model like any other.
constexpr uint32_t kMajorOpcodes[] = {0x03, 0x07, 0x0f, 0x13, 0x17, 0x1b, 0x23, 0x27, 0x2f, 0x33, 0x37,
                                      0x3b, 0x43, 0x47, 0x4b, 0x4f, 0x53, 0x63, 0x67, 0x6f, 0x73};
constexpr uint64_t kSweepSeed = 0x5eed;
constexpr uint64_t kMinimumWrongPath = 20000;
constexpr uint64_t kMinimumIllegal = 2000;
constexpr uint64_t kSweepCycles = 400000;

// A third of the words are fully random, a third keep a major opcode of
// RV64GC, and a third are legal instructions with one bit flipped.
uint32_t random_word(Random& random) {
  auto major = [&random] {
    return (uint32_t(random.bits()) & ~uint32_t(0x7f)) |
           kMajorOpcodes[random.range(0, std::size(kMajorOpcodes) - 1)];
  };
  switch (random.range(0, 2)) {
    case 0:
      return uint32_t(random.bits()) | 3;
    case 1:
      return major();
    default: {
      uint32_t legal = major();
      while (Model::decode_one(legal, 0).exc != kExcNone) legal = major();
      return legal ^ (uint32_t(1) << random.range(2, 31));
    }
  }
}

// Halfwords never have both low bits set, so they stay 16-bit instructions.
uint16_t random_halfword(Random& random) {
  while (true) {
    uint16_t raw = uint16_t(random.bits());
    if ((raw & 3) == 3) continue;
    if (random.chance(0.5)) return raw;
    uint32_t expanded = 0;
    if (model_expand(raw, expanded)) return uint16_t(raw ^ (1u << random.range(2, 15)));
  }
}

struct Sweep {
  uint64_t begin = 0;
  uint64_t end = 0;
  std::vector<bool> pending;  // by halfword, an encoding not yet delivered
  size_t remaining = 0;
  size_t frontier = 0;
  uint64_t wrong_path = 0;
  uint64_t illegal = 0;
  uint64_t region = 0;
  std::set<unsigned> block_kinds;  // start halfword times 2 plus taken

  bool inside(uint64_t pc) const { return pc >= begin && pc < end; }
  void cover(uint64_t pc) {
    if (!inside(pc) || !pending[(pc - begin) / 2]) return;
    pending[(pc - begin) / 2] = false;
    remaining--;
  }
  bool complete() const {
    return remaining == 0 && wrong_path >= kMinimumWrongPath && illegal >= kMinimumIllegal &&
           block_kinds.size() == 32;
  }
};

void decode_sweep(Bench& bench) {
  Symbols symbols = load_symbols(bench);
  auto sweep = std::make_shared<Sweep>();
  sweep->begin = symbol(bench, symbols, "sweep_begin");
  sweep->end = symbol(bench, symbols, "sweep_end");
  uint64_t words = symbol(bench, symbols, "sweep_random_words");
  uint64_t halfwords = symbol(bench, symbols, "sweep_random_halfwords");
  if (!(sweep->begin < words && words < halfwords && halfwords < sweep->end))
    bench.fail("sweep symbols out of order");

  // RANDOM ENCODINGS
  // A fixed seed keeps the encodings the same in every run.
  Random encodings(kSweepSeed);
  for (uint64_t address = words; address < halfwords; address += 4) {
    uint32_t raw = random_word(encodings);
    bench.memory.write(address, {uint8_t(raw), uint8_t(raw >> 8), uint8_t(raw >> 16), uint8_t(raw >> 24)});
  }
  for (uint64_t address = halfwords; address < sweep->end; address += 2) {
    uint16_t raw = random_halfword(encodings);
    bench.memory.write(address, {uint8_t(raw), uint8_t(raw >> 8)});
  }

  // ENCODINGS TO DELIVER
  // Canonical nops are eliminated and never show their own PC.
  sweep->pending.assign((sweep->end - sweep->begin) / 2, false);
  for (uint64_t pc = sweep->begin; pc < sweep->end;) {
    uint16_t low = bench.memory.halfword(pc);
    unsigned length = model_length(low);
    uint32_t raw = length == 2 ? low : low | uint32_t(bench.memory.halfword(pc + 2)) << 16;
    if (!model_canonical_nop(raw, length)) {
      sweep->pending[(pc - sweep->begin) / 2] = true;
      sweep->remaining++;
    }
    pc += length;
  }
  size_t encodings_total = sweep->remaining;

  // TRAFFIC
  // Half of the targets are the lowest encoding not yet delivered, so that
  // the sweep finishes, and half are random halfwords, so that blocks start
  // at every halfword and decode from inside 32-bit encodings as well.
  bench.use_trace(loop_trace(bench, 200000));
  bench.options.mispredict = 0.5;
  bench.options.rename_stall = 0.1;
  bench.redirect_delay = 24;
  bench.wrong_path_target = [&bench, sweep] {
    if (bench.random.chance(0.5)) {
      while (sweep->frontier < sweep->pending.size() && !sweep->pending[sweep->frontier]) sweep->frontier++;
      if (sweep->frontier < sweep->pending.size()) return sweep->begin + 2 * sweep->frontier;
    }
    return sweep->begin + 2 * bench.random.range(0, sweep->pending.size() - 1);
  };
  bench.on_block = [sweep](Block& block) {
    if (!block.correct && sweep->inside(block.start_pc))
      sweep->block_kinds.insert(unsigned((block.start_pc >> 1) & 15) * 2 + block.taken);
  };
  bench.on_uop = [&bench, sweep](const ModelUop& uop, const Block&, bool correct) {
    if (correct) return;
    sweep->wrong_path++;
    if (uop.exc == kExcIllegal) sweep->illegal++;
    if (uop.exc != kExcNone && uop.exc != kExcIllegal) return;
    if (sweep->inside(uop.pc)) sweep->region++;
    sweep->cover(uop.pc);
    if (uop.fuse) sweep->cover(uop.pc + model_length(bench.memory.halfword(uop.pc)));
  };
  auto ended = std::make_shared<bool>(false);
  bench.on_cycle = [&bench, sweep, ended] {
    if (*ended || (!sweep->complete() && bench.now() < kSweepCycles)) return;
    bench.end_trace(0, 200);
    *ended = true;
  };
  bench.execute("decode_sweep");

  std::printf("decode_sweep: %" PRIu64 " wrong-path micro-ops compared, %" PRIu64 " from the region, %" PRIu64
              " illegal, %zu of %zu encodings delivered, %zu of 32 block kinds\n",
              sweep->wrong_path, sweep->region, sweep->illegal, encodings_total - sweep->remaining,
              encodings_total, sweep->block_kinds.size());
  if (sweep->remaining) {
    size_t first = 0;
    while (!sweep->pending[first]) first++;
    bench.fail(std::to_string(sweep->remaining) + " encodings never delivered, the first at " +
               hex(sweep->begin + 2 * first));
  }
  if (sweep->wrong_path < kMinimumWrongPath)
    bench.fail("only " + std::to_string(sweep->wrong_path) + " wrong-path micro-ops compared");
  if (sweep->illegal < kMinimumIllegal)
    bench.fail("only " + std::to_string(sweep->illegal) + " illegal-instruction micro-ops");
  if (sweep->block_kinds.size() < 32)
    bench.fail("blocks into the region started at only " + std::to_string(sweep->block_kinds.size()) +
               " of the 32 pairs of start halfword and taken");
}

// MICRO-OP CACHE
// These tests run with the micro-op cache on, and each also checks that the
// code it aims at was delivered from the cache, since a case the cache never
// reached proves nothing.

// Takes the branch with the given probability, from a seed of its own.
BranchChoice biased(uint64_t seed, double taken) {
  auto random = std::make_shared<Random>(seed * 104729 + 7);
  return [random, taken](uint64_t, uint64_t) { return random->chance(taken); };
}

Trace loop_from(Bench& bench, const Symbols& symbols, const char* start, size_t count, const BranchChoice& choose) {
  Trace trace;
  walk(trace, bench.program, symbol(bench, symbols, start), count, choose);
  return trace;
}

// Rename is held from before the snoop to its ack, so that no micro-op read
// before the invalidation is taken once the bytes have changed. The bytes
// change when the snoop is taken.
void snoop_changing(Bench& bench, uint64_t line, std::function<void()> change, std::function<void()> acked = {}) {
  bench.rename_hold = true;
  bench.note("snoop of " + hex(line) + " with new bytes");
  bench.send_snoop(line, std::move(change), [&bench, acked] {
    bench.rename_hold = false;
    if (acked) acked();
  });
}

// Flips the low bit of the destination of the 32-bit instruction at pc,
// which lies in its first halfword.
void flip_destination(Bench& bench, uint64_t pc) {
  uint16_t low = bench.memory.halfword(pc);
  low ^= uint16_t(1) << 7;
  bench.memory.write(pc, {uint8_t(low), uint8_t(low >> 8)});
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

void uoc_fuse_window(Bench& bench) {
  need_cache(bench);
  fuse_labels(
      bench, "uoc_fuse_window",
      [](const std::string& label) { return label.find("window") != std::string::npos || label == "expect_fuse_li_a"; },
      true);
}

void uoc_fuse_page(Bench& bench) {
  need_cache(bench);
  fuse_pages(bench, "uoc_fuse_page", true);
}

// The pair is first cached fused. Then every other iteration arms BKPT0 on
// its second instruction, and the breakpoint trap disarms it.
void uoc_bkpt_pair(Bench& bench) {
  need_cache(bench);
  const unsigned kWarm = 40;
  Symbols symbols = load_symbols(bench);
  uint64_t first = symbol(bench, symbols, "expect_fuse_li_a");
  uint64_t second = first + 4;
  Trace base = loop_trace(bench, 12000);
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.3;

  auto armed = std::make_shared<bool>(false);
  auto arms = std::make_shared<unsigned>(0);
  Trace trace;
  trace.initial = base.initial;
  unsigned iteration = 0;
  auto arming = [&iteration, kWarm] { return iteration >= kWarm && (iteration - kWarm) % 2 == 1; };
  for (size_t i = 0; i < base.size(); i++) {
    bool next_is_first = i + 1 < base.size() && base.pc[i + 1] == first;
    if (base.pc[i] == second && i > 0 && base.pc[i - 1] == first && arming()) {
      trace.add(second, base.length[i]);
      trace.special[trace.size() - 1] = trap(kExcBreakpoint, 0, "breakpoint", [armed](Bench& b) {
        b.write_register(reg::kBkpt0, 0, [armed](uint64_t, bool) { *armed = false; });
      });
    }
    trace.add(base.pc[i], base.length[i]);
    if (next_is_first) {
      iteration++;
      if (arming()) {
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
  }
  bench.use_trace(trace);

  uint64_t cached_fused = 0, alone = 0;
  bench.on_uop = [&bench, armed, arms, first, second, &cached_fused, &alone](const ModelUop& uop, const Block&,
                                                                            bool correct) {
    if (!correct) return;
    if (uop.pc == first && uop.fuse == kFuseLuiAddi && bench.last_path() && *arms == 0) cached_fused++;
    if (!*armed || (uop.pc != first && uop.pc != second)) return;
    if (bench.last_path())
      bench.fail("breakpoint armed on " + hex(second) + ", yet " + uop.str() + " came from the micro-op cache");
    if (uop.pc == first) {
      if (uop.fuse != kFuseNone || uop.op != kOpLui)
        bench.fail("breakpoint armed on the second instruction, yet the pair at " + hex(first) +
                   " was delivered as " + uop.str());
      alone++;
    }
  };
  bench.execute("uoc_bkpt_pair");
  if (!cached_fused) bench.fail("the pair at " + hex(first) + " never came fused from the micro-op cache before arming");
  if (bench.exceptions_seen[kExcBreakpoint] < 10)
    bench.fail("only " + std::to_string(bench.exceptions_seen[kExcBreakpoint]) + " breakpoint traps taken");
  if (alone < 10) bench.fail("the first instruction was seen alone only " + std::to_string(alone) + " times");
  std::printf("uoc_bkpt_pair: pair cached fused %" PRIu64 " times before arming, %u arms, first alone %" PRIu64
              " times\n",
              cached_fused, *arms, alone);
}

// Copies a physical page to another with every 32-bit addi changed, so that
// the copy keeps the flow of the code and decodes differently.
void copy_changed(Bench& bench, uint64_t from, uint64_t to) {
  std::vector<uint8_t> page(tk::kPageBytes);
  for (uint64_t i = 0; i < tk::kPageBytes; i++) page[i] = bench.memory.byte((from << 12) + i);
  for (uint64_t offset = 0; offset + 4 <= tk::kPageBytes; offset += 4) {
    uint32_t raw = uint32_t(page[offset]) | uint32_t(page[offset + 1]) << 8 | uint32_t(page[offset + 2]) << 16 |
                   uint32_t(page[offset + 3]) << 24;
    if ((raw & 0x707f) != 0x13 || ((raw >> 7) & 31) == 0) continue;
    raw ^= uint32_t(1) << 30;
    for (unsigned b = 0; b < 4; b++) page[offset + b] = uint8_t(raw >> (8 * b));
  }
  bench.memory.write(to << 12, page);
}

// The same VA and ASID 0 run translated to a changed copy of the page and
// untranslated on the page itself. Only the translation enable in the key
// keeps one from hitting the other's entries.
void uoc_xlate_key(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 6;
  const uint64_t kCopy = 0x50;
  Symbols symbols = load_symbols(bench);
  uint64_t code = symbol(bench, symbols, "asid_code_five");
  uint64_t page = code >> 12;
  copy_changed(bench, page, kCopy);
  bench.translate = [page, kCopy](const Context& context, uint64_t vpn) {
    Translation result;
    result.ppn = vpn;
    if (!context.xlate) return result;
    if (context.asid == 0 && vpn == page) result.ppn = kCopy;
    else result.fault = kFaultPage;
    return result;
  };
  tk::Program copy;
  std::vector<uint8_t> bytes(tk::kPageBytes);
  for (uint64_t i = 0; i < tk::kPageBytes; i++) bytes[i] = bench.memory.byte((kCopy << 12) + i);
  copy.write(page << 12, bytes);
  auto switch_to = [](bool xlate) {
    Special special;
    special.set_context = true;
    special.context.xlate = xlate;
    special.name = xlate ? "to translated" : "to untranslated";
    return special;
  };
  Trace trace;
  BranchChoice choose = coin(bench.options.seed);
  walk(trace, bench.program, bench.program.entry, 2, choose);
  trace.special[trace.size() - 1] = switch_to(true);
  for (unsigned round = 0; round < kRounds; round++) {
    walk(trace, copy, code, 300, choose);
    trace.special[trace.size() - 1] = switch_to(false);
    walk(trace, bench.program, code, 300, choose);
    trace.special[trace.size() - 1] = switch_to(true);
  }
  walk(trace, copy, code, 50, choose);
  bench.use_trace(trace);
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;
  uint64_t cached[2] = {0, 0};
  bench.on_uop = [&bench, &cached](const ModelUop&, const Block& block, bool correct) {
    if (correct && bench.last_path()) cached[block.context.xlate]++;
  };
  bench.execute("uoc_xlate_key");
  std::printf("uoc_xlate_key: %" PRIu64 " micro-ops from the cache translated, %" PRIu64 " untranslated\n",
              cached[1], cached[0]);
  if (!cached[0] || !cached[1]) bench.fail("one of the two contexts never delivered from the micro-op cache");
}

// ASID 7 runs its loop, then ASID 5 starts its own, and in the middle of
// its first iterations (while its blocks are being built) ASID 5 gets a new
// page and an sfence.vma for ASID 5 alone. The new page has other
// immediates, so a hit on an entry from the old page is a mismatch. ASID 7
// must still hit on its first block after the sfence.vma.
// A mispredicted ASID 7 iteration leaves blocks of other keys in ASID 7's
// window, and the window's three ways may then evict the checked entry, as
// replacement may. Planted mispredictions are therefore kept to ASID 5, so
// that a miss of ASID 7 can only come from the sfence.vma.
void uoc_sfence_build(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 8;
  const uint64_t kVpn = 0x20;
  const uint64_t kNewPage = 0x50;
  Symbols symbols = load_symbols(bench);
  uint64_t five = symbol(bench, symbols, "asid_code_five");
  uint64_t seven = symbol(bench, symbols, "asid_code_seven");
  uint64_t five_page = five >> 12, seven_page = seven >> 12;

  copy_changed(bench, five_page, kNewPage);

  auto mapping = std::make_shared<uint64_t>(five_page);
  bench.translate = [mapping, kVpn, seven_page](const Context& context, uint64_t vpn) {
    Translation result;
    if (!context.xlate) {
      result.ppn = vpn;
      return result;
    }
    if (vpn == kVpn && context.asid == 5) result.ppn = *mapping;
    else if (vpn == kVpn && context.asid == 7) result.ppn = seven_page;
    else result.fault = kFaultPage;
    return result;
  };
  auto view = [&bench, kVpn](uint64_t ppn) {
    tk::Program program;
    std::vector<uint8_t> bytes(tk::kPageBytes);
    for (uint64_t i = 0; i < tk::kPageBytes; i++) bytes[i] = bench.memory.byte((ppn << 12) + i);
    program.write(kVpn << 12, bytes);
    return program;
  };
  const double kMispredict = 0.03;
  auto switch_to = [kMispredict](uint16_t asid, const char* name) {
    Special special;
    special.set_context = true;
    special.context.asid = asid;
    special.context.xlate = true;
    special.name = name;
    special.action = [asid, kMispredict](Bench& b) { b.options.mispredict = asid == 7 ? 0 : kMispredict; };
    return special;
  };

  auto check_seven = std::make_shared<bool>(false);
  auto sfences = std::make_shared<unsigned>(0);
  Trace trace;
  BranchChoice choose = coin(bench.options.seed);
  Random placement(bench.options.seed + 99);
  uint64_t current = five_page;
  walk(trace, bench.program, bench.program.entry, 2, choose);
  trace.special[trace.size() - 1] = switch_to(7, "to ASID 7");
  for (unsigned round = 0; round < kRounds; round++) {
    walk(trace, view(seven_page), (kVpn << 12) | (seven & 0xfff), 400, choose);
    trace.special[trace.size() - 1] = switch_to(5, "to ASID 5");
    walk(trace, view(current), (kVpn << 12) | (five & 0xfff), placement.range(8, 120), choose);
    uint64_t next = current == five_page ? kNewPage : five_page;
    Special remap = switch_to(5, "new page and sfence.vma for ASID 5");
    remap.action = [mapping, next, check_seven, sfences, kMispredict](Bench& b) {
      b.options.mispredict = kMispredict;
      *mapping = next;
      b.request_sfence(false, 5, [check_seven, sfences] {
        *check_seven = true;
        (*sfences)++;
      });
    };
    trace.special[trace.size() - 1] = remap;
    current = next;
    walk(trace, view(current), (kVpn << 12) | (five & 0xfff), 400, choose);
    trace.special[trace.size() - 1] = switch_to(7, "back to ASID 7");
  }
  walk(trace, view(seven_page), (kVpn << 12) | (seven & 0xfff), 100, choose);
  bench.use_trace(trace);
  bench.options.mispredict = kMispredict;
  bench.options.rename_stall = 0.2;

  unsigned seven_hits = 0, seven_checks = 0, five_cached = 0;
  bench.on_uop = [&bench, check_seven, &seven_hits, &seven_checks, &five_cached](const ModelUop&, const Block& block,
                                                                              bool correct) {
    if (!correct) return;
    if (block.context.asid == 5 && bench.last_path()) five_cached++;
    if (block.context.asid != 7 || !*check_seven) return;
    *check_seven = false;
    seven_checks++;
    if (bench.last_path()) seven_hits++;
  };
  bench.execute("uoc_sfence_build");
  std::printf("uoc_sfence_build: %u sfence.vma, ASID 7 hit on its first block after %u of %u, %u ASID 5 micro-ops "
              "from the cache\n",
              *sfences, seven_hits, seven_checks, five_cached);
  if (*sfences < kRounds) bench.fail("only " + std::to_string(*sfences) + " sfence.vma completed");
  if (!five_cached) bench.fail("ASID 5 never delivered from the micro-op cache");
  if (seven_hits < seven_checks)
    bench.fail("ASID 7 missed on its first block after an sfence.vma for ASID 5 in " +
               std::to_string(seven_checks - seven_hits) + " of " + std::to_string(seven_checks) + " rounds");
}

// A loop whose only taken target is a block [15..15] holding the first
// halfword of a straddler.
void uoc_empty_block(Bench& bench) {
  need_cache(bench);
  Symbols symbols = load_symbols(bench);
  uint64_t head = symbol(bench, symbols, "empty_loop");
  bench.use_trace(loop_from(bench, symbols, "empty_loop", 20000, coin(bench.options.seed)));
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.2;
  auto empty = std::make_shared<uint64_t>(0);
  bench.on_block = [empty](Block& block) {
    if ((block.start_pc & 31) == 30 && block.end_hw == 15 && !block.taken) (*empty)++;
  };
  uint64_t cached = 0;
  bench.on_uop = [&bench, head, &cached](const ModelUop& uop, const Block&, bool correct) {
    if (correct && uop.pc == head && bench.last_path()) cached++;
  };
  bench.execute("uoc_empty_block");
  if (*empty < 50) bench.fail("only " + std::to_string(*empty) + " blocks [15..15]");
  if (cached < 100)
    bench.fail("the straddler at the loop head came from the micro-op cache only " + std::to_string(cached) +
               " times");
}

// Rounds snoop the line that holds the first halfword of one of two
// straddlers, and change that halfword. Each straddler's entry lies in the
// next line, so only its straddler pointer ties it to the snooped line.
void uoc_straddle_snoop(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 10;
  Symbols symbols = load_symbols(bench);
  uint64_t straddlers[2] = {symbol(bench, symbols, "strad_first"), symbol(bench, symbols, "strad_empty")};
  bench.use_trace(loop_from(bench, symbols, "strad_loop", 40000, coin(bench.options.seed)));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;
  auto last_cached = std::make_shared<std::map<uint64_t, uint64_t>>();
  bench.on_uop = [&bench, last_cached](const ModelUop& uop, const Block&, bool correct) {
    if (correct && bench.last_path()) (*last_cached)[uop.pc] = bench.now();
  };
  auto rounds = std::make_shared<unsigned>(0);
  auto busy = std::make_shared<bool>(false);
  auto since = std::make_shared<uint64_t>(0);
  bench.on_cycle = [&bench, straddlers, last_cached, rounds, busy, since, kRounds] {
    if (*busy || *rounds >= kRounds || bench.now() < *since + 400 || bench.snoop_busy() || bench.trapped() ||
        bench.finished())
      return;
    uint64_t pc = straddlers[*rounds % 2];
    auto cached = last_cached->find(pc);
    if (cached == last_cached->end() || bench.now() > cached->second + 100) return;
    *busy = true;
    snoop_changing(
        bench, pc >> 6, [&bench, pc] { flip_destination(bench, pc); },
        [&bench, rounds, busy, since, kRounds] {
          (*rounds)++;
          *busy = false;
          *since = bench.now();
          if (*rounds == kRounds) bench.end_trace(4000);
        });
  };
  bench.execute("uoc_straddle_snoop");
  if (*rounds < kRounds)
    bench.fail("only " + std::to_string(*rounds) + " snoops of a straddler's first line after it came from the cache");
}

// Loop H, M, T in lines of their own. H skips M in most iterations, and
// snoops of M's line make M miss again, so that T follows a missing M on
// the legacy path while T's entry is valid. No key may be built twice
// except after a snoop of its line.
void uoc_tail_miss(Bench& bench) {
  need_cache(bench);
  const uint64_t kSnoopEvery = 500;
  Symbols symbols = load_symbols(bench);
  uint64_t head = symbol(bench, symbols, "hmt_head");
  uint64_t tail = symbol(bench, symbols, "hmt_tail");
  uint64_t middle_line = symbol(bench, symbols, "hmt_mid") >> 6;
  bench.use_trace(loop_from(bench, symbols, "hmt_head", 30000, biased(bench.options.seed, 0.7)));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  std::set<BlockKey> keys, middle_keys;
  uint64_t head_cached = 0, tail_cached = 0;
  // Every block taken can be built, whether or not rename takes its
  // micro-ops before a resync.
  bench.on_taken = [&](const Block& block) {
    keys.insert(key_of(block));
    if (block.line == middle_line) middle_keys.insert(key_of(block));
  };
  bench.on_uop = [&](const ModelUop& uop, const Block&, bool correct) {
    if (!correct || !bench.last_path()) return;
    if (uop.pc == head) head_cached++;
    if (uop.pc == tail) tail_cached++;
  };
  auto snoops = std::make_shared<uint64_t>(0);
  auto since = std::make_shared<uint64_t>(0);
  bench.on_cycle = [&bench, middle_line, snoops, since, kSnoopEvery] {
    if (bench.snoop_busy() || bench.finished() || bench.commit() < 2000 || bench.now() < *since + kSnoopEvery) return;
    *since = bench.now();
    bench.send_snoop(middle_line, {}, [snoops] { (*snoops)++; });
  };
  bench.execute("uoc_tail_miss");
  uint64_t builds = bench.final_register(reg::kUocBuilds);
  uint64_t bound = keys.size() + *snoops * middle_keys.size();
  std::printf("uoc_tail_miss: %" PRIu64 " builds for %zu keys and %" PRIu64 " snoops of a line of %zu keys (at most %" PRIu64
              "), head cached %" PRIu64 ", tail cached %" PRIu64 "\n",
              builds, keys.size(), *snoops, middle_keys.size(), bound, head_cached, tail_cached);
  if (builds > bound)
    bench.fail("CNT_UOC_BUILDS " + std::to_string(builds) + " exceeds " + std::to_string(bound) +
               ", so a key was built again while its entry was valid");
  if (head_cached < 100 || tail_cached < 100)
    bench.fail("the loop head came from the micro-op cache " + std::to_string(head_cached) + " times and its tail " +
               std::to_string(tail_cached) + " times");
}

// Block A hits and block B, which holds an armed address that matches no
// instruction, is legacy-only. They alternate.
void uoc_alternate(Bench& bench) {
  need_cache(bench);
  Symbols symbols = load_symbols(bench);
  uint64_t a = symbol(bench, symbols, "alt_a");
  uint64_t b = symbol(bench, symbols, "alt_b");
  uint64_t armed = symbol(bench, symbols, "alt_b_armed") + 2;
  bench.use_trace(loop_from(bench, symbols, "alt_a", 30000, coin(bench.options.seed)));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;
  bench.write_register(reg::kBkpt0, armed | reg::kBkptEnable);
  uint64_t a_cached = 0, a_total = 0, b_total = 0;
  bench.on_uop = [&](const ModelUop& uop, const Block&, bool correct) {
    if (!correct) return;
    if (uop.pc == a) {
      a_total++;
      if (bench.last_path()) a_cached++;
    }
    if (uop.pc == b) b_total++;
  };
  bench.execute("uoc_alternate");
  std::printf("uoc_alternate: A from the cache %" PRIu64 " of %" PRIu64 " times, B %" PRIu64 " times from legacy\n",
              a_cached, a_total, b_total);
  if (a_cached * 2 < a_total) bench.fail("block A came from the micro-op cache in fewer than half its iterations");
}

// One window of ten micro-ops per iteration, at full rate.
void uoc_ten_uops(Bench& bench) {
  need_cache(bench);
  Symbols symbols = load_symbols(bench);
  bench.use_trace(loop_from(bench, symbols, "ten_loop", 40000, coin(bench.options.seed)));
  full_rate(bench);
  bench.execute("uoc_ten_uops");
  if (bench.uops_from_cache() * 2 < bench.uops_from_legacy() + bench.uops_from_cache())
    bench.fail("fewer than half the micro-ops came from the micro-op cache");
}

// A straight loop of 100 windows of six micro-ops, which fits the cache.
void uoc_hundred_windows(Bench& bench) {
  need_cache(bench);
  const size_t kWindows = 100;
  Symbols symbols = load_symbols(bench);
  bench.use_trace(loop_from(bench, symbols, "hundred_loop", 40000, coin(bench.options.seed)));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;
  std::set<uint64_t> windows;
  bench.on_uop = [&](const ModelUop& uop, const Block&, bool correct) {
    if (correct && bench.last_path()) windows.insert(uop.pc >> 5);
  };
  bench.execute("uoc_hundred_windows");
  std::printf("uoc_hundred_windows: %zu of %zu windows delivered from the micro-op cache\n", windows.size(), kWindows);
  if (windows.size() < kWindows - 5)
    bench.fail("only " + std::to_string(windows.size()) + " of the " + std::to_string(kWindows) +
               " windows came from the micro-op cache");
}

// Snoops with new bytes of lines whose micro-ops came from the cache just
// before. Every other snoop finds a flipped bit in the tag of every way of
// its set, so the line is found only as a parity failure.
void uoc_snoop_cached(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 12;
  Symbols symbols = load_symbols(bench);
  std::vector<uint64_t> targets = {symbol(bench, symbols, "hmt_head"), symbol(bench, symbols, "hmt_mid"),
                                   symbol(bench, symbols, "hmt_tail")};
  bench.use_trace(loop_from(bench, symbols, "hmt_head", 60000, biased(bench.options.seed, 0.5)));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;
  auto last_cached = std::make_shared<std::map<uint64_t, uint64_t>>();  // line to cycle
  bench.on_uop = [&bench, last_cached](const ModelUop& uop, const Block& block, bool correct) {
    if (correct && bench.last_path()) (*last_cached)[block.line] = bench.now();
  };

  // Tag upset seen by the snoop's read alone, as in snoop_tag_parity
  auto accepted = std::make_shared<uint64_t>(0);
  auto snoop_set = std::make_shared<int>(-1);
  auto flip_cycle = std::make_shared<uint64_t>(0);
  auto restore = std::make_shared<std::map<std::string, int>>();
  auto flips = std::make_shared<unsigned>(0);
  bench.upset_hook = [&bench, snoop_set, restore, accepted, flip_cycle, flips](const char* name_in, int row, int) {
    std::string text = name_in;
    if (!is_tag_array(text)) return -1;
    std::string key = text + "#" + std::to_string(row);
    auto pending = restore->find(key);
    if (pending != restore->end() && bench.now() != *flip_cycle) {
      restore->erase(pending);
      return 0;
    }
    if (*snoop_set != set_of(text, row) || bench.now() < *accepted) return -1;
    if (*flip_cycle < *accepted) *flip_cycle = bench.now();
    if (bench.now() != *flip_cycle) return -1;
    (*restore)[key] = 0;
    (*flips)++;
    return 0;
  };

  auto rounds = std::make_shared<unsigned>(0);
  auto busy = std::make_shared<bool>(false);
  auto since = std::make_shared<uint64_t>(0);
  bench.on_cycle = [&bench, targets, last_cached, rounds, busy, since, accepted, snoop_set, kRounds] {
    if (*busy || *rounds >= kRounds || bench.now() < *since + 500 || bench.snoop_busy() || bench.trapped() ||
        bench.finished())
      return;
    uint64_t line = targets[*rounds % targets.size()] >> 6;
    auto cached = last_cached->find(line);
    if (cached == last_cached->end() || bench.now() > cached->second + 100) return;
    *busy = true;
    bool tag_upset = *rounds % 2 == 1;
    snoop_changing(
        bench, line,
        [&bench, line, accepted, snoop_set, tag_upset] {
          *accepted = bench.now();
          if (tag_upset) *snoop_set = int(line & 255);
          mutate_line(bench, line);
        },
        [&bench, rounds, busy, since, snoop_set, kRounds] {
          *snoop_set = -1;
          (*rounds)++;
          *busy = false;
          *since = bench.now();
          if (*rounds == kRounds) bench.end_trace(4000);
        });
  };
  bench.execute("uoc_snoop_cached");
  if (*rounds < kRounds)
    bench.fail("only " + std::to_string(*rounds) + " snoops of lines whose micro-ops came from the cache");
  if (*flips == 0) bench.fail("no snoop tag read saw an upset");
}

// Rounds of: the head loop, cached; a loop over four lines of the same
// instruction cache set, which evicts the head's line; a snoop with new
// bytes of the head's line while it is absent; the head's refill, whose
// first tag read after the fill fails parity; and a second snoop with new
// bytes of the same line right after that read.
void uoc_evict_parity(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 6;
  const int kHeadIterations = 150;
  const int kConflictPasses = 5;
  Symbols symbols = load_symbols(bench);
  uint64_t head = symbol(bench, symbols, "evict_head");
  uint64_t head_branch = head + 28;
  uint64_t conflict_four = symbol(bench, symbols, "conflict_four");
  uint64_t conflict_branch = conflict_four + 28;
  uint64_t line = head >> 6;
  BranchChoice choose = head_and_conflict_loops(head_branch, kHeadIterations, conflict_branch, kConflictPasses);
  size_t length = size_t(kRounds * 3) * (kHeadIterations * 8 + 200);
  bench.use_trace(loop_from(bench, symbols, "evict_head", length, choose));
  bench.options.mispredict = 0.01;
  bench.options.rename_stall = 0.2;
  bench.options.l2_latency = 24;

  enum class Step { kCached, kConflicts, kAbsentSnoop, kRefill, kUpset, kSecondSnoop, kDone };
  struct State {
    Step step = Step::kCached;
    unsigned round = 0;
    unsigned passes = 0;
    uint64_t requests = 0;
    uint64_t upset_cycle = 0;
    uint64_t delay = 0;
    bool busy = false;
    uint64_t head_cached = 0;
    unsigned upsets = 0;
  };
  auto state = std::make_shared<State>();
  bench.on_uop = [&bench, state, head, conflict_four](const ModelUop& uop, const Block&, bool correct) {
    if (!correct) return;
    if (uop.pc == head && bench.last_path()) state->head_cached++;
    if (uop.pc == head && bench.last_path() && state->step == Step::kCached) state->step = Step::kConflicts;
    if (uop.pc == conflict_four && state->step == Step::kConflicts && ++state->passes >= 3) {
      state->passes = 0;
      state->step = Step::kAbsentSnoop;
    }
  };
  bench.upset_hook = [&bench, state, line](const char* name_in, int row, int) {
    if (state->step != Step::kUpset || !is_tag_array(name_in) || set_of(name_in, row) != int(line & 255)) return -1;
    if (state->upset_cycle == 0) state->upset_cycle = bench.now();
    if (bench.now() != state->upset_cycle) return -1;
    state->upsets++;
    return 0;
  };
  bench.on_cycle = [&bench, state, line, kRounds] {
    State& s = *state;
    if (s.busy || bench.finished() || bench.trapped()) return;
    switch (s.step) {
      case Step::kAbsentSnoop:
        if (bench.snoop_busy()) return;
        s.busy = true;
        s.requests = bench.l2_requests(line);
        snoop_changing(
            bench, line, [&bench, line] { mutate_line(bench, line); },
            [state] {
              state->busy = false;
              state->step = Step::kRefill;
            });
        break;
      case Step::kRefill: {
        // The refill has been asked for and both its beats have arrived.
        if (bench.l2_requests(line) == s.requests) return;
        for (const Bench::FillView& fill : bench.l2_outstanding())
          if (fill.line == line) return;
        s.upset_cycle = 0;
        s.step = Step::kUpset;
        break;
      }
      case Step::kUpset:
        if (s.upset_cycle == 0) return;
        s.delay = bench.now() + bench.random.range(0, 6);
        s.step = Step::kSecondSnoop;
        break;
      case Step::kSecondSnoop:
        if (bench.now() < s.delay || bench.snoop_busy()) return;
        s.busy = true;
        snoop_changing(
            bench, line, [&bench, line] { mutate_line(bench, line); },
            [&bench, state, kRounds] {
              state->busy = false;
              state->round++;
              state->step = state->round >= kRounds ? Step::kDone : Step::kCached;
              if (state->step == Step::kDone) bench.end_trace(2000);
            });
        break;
      default:
        break;
    }
  };
  bench.execute("uoc_evict_parity");
  std::printf("uoc_evict_parity: %u rounds, %u tag upsets, head from the cache %" PRIu64 " times\n", state->round,
              state->upsets, state->head_cached);
  if (state->round < kRounds) bench.fail("only " + std::to_string(state->round) + " complete rounds");
  bool error = false;
  uint64_t parity = bench.read_register_now(reg::kParityErrors, &error);
  if (parity == 0) bench.fail("CNT_PARITY_ERRORS reads 0 after " + std::to_string(state->upsets) + " tag upsets");
}

// Snoops that rewrite every li form whose operation lies in their line into
// the next of addi, xori and ori with x0, which all give rd the immediate,
// so the commit order holds and the micro-ops change. Rename is held from
// the snoop to its ack, and every micro-op taken at a li form must show the
// form that L2 holds. The check runs before the model's, so that a stale
// micro-op is named as such.
void uoc_snoop_rewrite(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 40;
  const uint64_t kLoopBytes = 0x100;
  static const unsigned kFunct3[] = {0, 4, 6};
  static const unsigned kOps[] = {kOpAddi, kOpXori, kOpOri};
  static const char* const kNames[] = {"addi", "xori", "ori"};
  Symbols symbols = load_symbols(bench);
  uint64_t loop = symbol(bench, symbols, "rw_loop");
  bench.use_trace(loop_from(bench, symbols, "rw_loop", 150000, coin(bench.options.seed)));
  bench.options.mispredict = 0.02;
  bench.options.rename_stall = 0.2;

  // LI FORMS
  struct Form {
    unsigned version = 0;
    unsigned rewrites = 0;
    bool straddler = false;
  };
  auto forms = std::make_shared<std::map<uint64_t, Form>>();
  for (uint64_t pc : std::set<uint64_t>(bench.trace.pc.begin(), bench.trace.pc.end())) {
    if (pc < loop || pc >= loop + kLoopBytes) continue;
    uint32_t raw = bench.program.instruction(pc);
    if ((raw & 0x707f) != 0x13 || ((raw >> 15) & 31) != 0 || ((raw >> 7) & 31) == 0) continue;
    Form form;
    form.straddler = (pc & 63) == 62;
    (*forms)[pc] = form;
  }
  if (forms->size() != 11) bench.fail("rw_loop holds " + std::to_string(forms->size()) + " li forms, not 11");
  std::vector<uint64_t> lines;
  for (uint64_t line = loop >> 6; line < (loop + kLoopBytes) >> 6; line++) lines.push_back(line);

  auto rewrite = [&bench, forms](uint64_t line) {
    for (auto& [pc, form] : *forms) {
      if ((pc >> 6) != line) continue;
      form.version = (form.version + 1) % 3;
      form.rewrites++;
      uint64_t pa = bench.pa_of(bench.trace.initial, pc);
      uint16_t low = uint16_t((bench.memory.halfword(pa) & ~0x7000u) | (kFunct3[form.version] << 12));
      bench.memory.write(pa, {uint8_t(low), uint8_t(low >> 8)});
    }
  };

  // CHECK AND COVERAGE
  struct Seen {
    std::map<uint64_t, uint64_t> cached;  // line to the last cycle a li form of it came from the cache
    uint64_t rewritten_cached = 0;        // li forms from the cache after a rewrite of their line
    uint64_t straddlers_cached = 0;       // of those, straddlers
  };
  auto seen = std::make_shared<Seen>();
  bench.on_delivery = [&bench, forms, seen](const ModelUop& uop, const Block&, unsigned path) {
    auto form = forms->find(uop.pc);
    if (form == forms->end() || uop.exc != kExcNone) return;
    if (uop.op != kOps[form->second.version])
      bench.fail("micro-op " + uop.str() + (path ? " from the micro-op cache" : " from the legacy path") +
                 " shows the li form of old bytes, L2 holds " + kNames[form->second.version] + " since its snoop");
    if (!path) return;
    seen->cached[uop.pc >> 6] = bench.now();
    if (form->second.rewrites) {
      seen->rewritten_cached++;
      if (form->second.straddler) seen->straddlers_cached++;
    }
  };

  // SNOOPS
  // Each round snoops the next line of the loop once one of its li forms
  // has come from the cache within 100 cycles.
  auto rounds = std::make_shared<unsigned>(0);
  auto busy = std::make_shared<bool>(false);
  auto since = std::make_shared<uint64_t>(0);
  bench.on_cycle = [&bench, lines, rewrite, seen, rounds, busy, since, kRounds] {
    if (*busy || *rounds >= kRounds || bench.now() < *since + 300 || bench.snoop_busy() || bench.trapped() ||
        bench.finished())
      return;
    uint64_t line = lines[*rounds % lines.size()];
    auto cached = seen->cached.find(line);
    if (cached == seen->cached.end() || bench.now() > cached->second + 100) return;
    *busy = true;
    snoop_changing(
        bench, line, [rewrite, line] { rewrite(line); },
        [&bench, rounds, busy, since, kRounds] {
          (*rounds)++;
          *busy = false;
          *since = bench.now();
          if (*rounds == kRounds) bench.end_trace(4000);
        });
  };
  bench.execute("uoc_snoop_rewrite");
  std::printf("uoc_snoop_rewrite: %u snoops, %" PRIu64 " rewritten li forms from the cache, %" PRIu64
              " of them straddlers\n",
              *rounds, seen->rewritten_cached, seen->straddlers_cached);
  if (*rounds < kRounds) bench.fail("only " + std::to_string(*rounds) + " snoops of lines that came from the cache");
  if (seen->straddlers_cached == 0) bench.fail("no rewritten straddler came from the micro-op cache");
}

// Rounds of: the head loop with its fused pair cached; a loop over four lines
// of the head's instruction cache set, which evicts the head's line, with
// a snoop sent 0 to 8 cycles after the L2 request of the last of them, whose
// fill evicts the head's line (a snoop of the head's line in even rounds and
// of the requested line in odd rounds, both with new bytes); then the head's refill, whose first tag read (even rounds) or data
// read (odd rounds) after the fill fails parity.
void uoc_evict_fused(Bench& bench) {
  need_cache(bench);
  const unsigned kRounds = 8;
  const int kHeadIterations = 150;
  const int kConflictPasses = 4;
  Symbols symbols = load_symbols(bench);
  uint64_t head = symbol(bench, symbols, "fused_head");
  uint64_t head_branch = head + 28;
  uint64_t conflict_four = symbol(bench, symbols, "fused_conflict_four");
  uint64_t conflict_branch = conflict_four + 28;
  uint64_t line = head >> 6;
  int set = int(line & 255);
  BranchChoice choose = head_and_conflict_loops(head_branch, kHeadIterations, conflict_branch, kConflictPasses);
  size_t length = size_t(kRounds * 5) * (kHeadIterations * 7 + 200);
  bench.use_trace(loop_from(bench, symbols, "fused_head", length, choose));
  bench.options.mispredict = 0.01;
  bench.options.rename_stall = 0.2;
  bench.options.l2_latency = 10;

  enum class Step { kCached, kEvict, kUpset, kDone };
  struct State {
    Step step = Step::kCached;
    unsigned round = 0;
    uint64_t head_requests = 0;
    uint64_t last_requests = 0;
    bool snooped = false;
    uint64_t snoop_due = 0;
    uint64_t snoop_line = 0;
    bool busy = false;
    uint64_t upset_cycle = 0;
    unsigned upsets = 0;
    uint64_t pair_cached = 0;
    uint64_t notices_in_snoop = 0;  // eviction notices of the set while a snoop is open
    unsigned snoops = 0;
    uint64_t conflict_line = 0;
  };
  auto state = std::make_shared<State>();
  state->conflict_line = conflict_four >> 6;
  bench.on_uop = [&bench, state, head](const ModelUop& uop, const Block&, bool correct) {
    if (!correct || uop.pc != head || !bench.last_path()) return;
    if (uop.fuse != kFuseLuiAddi) bench.fail("the head's pair came from the micro-op cache unfused: " + uop.str());
    state->pair_cached++;
    if (state->step == Step::kCached) {
      state->step = Step::kEvict;
      state->snooped = false;
      state->last_requests = bench.l2_requests(state->conflict_line);
      state->head_requests = bench.l2_requests(bench.line_of(bench.trace.initial, uop.pc));
    }
  };
  // A data upset flips a bit of the bytes alone, because a byte and its
  // parity bit flipped together pass the check.
  const int kParityMacroBits = 32;
  bench.upset_hook = [&bench, state, set, kParityMacroBits](const char* name_in, int row, int width) {
    std::string text = name_in;
    bool data = state->round % 2 == 1;
    if (state->step != Step::kUpset || (data ? !is_data_array(text) : !is_tag_array(text))) return -1;
    if (set_of(text, row) != set || (data && (bank_of(text) != 0 || width <= kParityMacroBits))) return -1;
    if (state->upset_cycle == 0) state->upset_cycle = bench.now();
    if (bench.now() != state->upset_cycle) return -1;
    state->upsets++;
    return 0;
  };
  bench.on_sample = [&bench, state, set] {
    const Vtk_frontend& d = bench.dut();
    if (d.mon_evict_o && int(d.mon_evict_set_o) == set && bench.snoop_open()) state->notices_in_snoop++;
  };
  bench.on_cycle = [&bench, state, line, kRounds] {
    State& s = *state;
    if (s.busy || bench.finished() || bench.trapped()) return;
    switch (s.step) {
      case Step::kEvict: {
        // The fill of the last conflict line evicts the head's line. One
        // snoop a round, so that a snooped miss is not snooped again.
        uint64_t requests = bench.l2_requests(s.conflict_line);
        if (requests != s.last_requests && !s.snooped) {
          s.snooped = true;
          s.snoop_due = bench.now() + bench.random.range(0, 8);
          s.snoop_line = s.round % 2 == 0 ? line : s.conflict_line;
        }
        s.last_requests = requests;
        if (s.snoop_due && bench.now() >= s.snoop_due && !bench.snoop_busy()) {
          s.busy = true;
          s.snoops++;
          uint64_t snooped = s.snoop_line;
          snoop_changing(
              bench, snooped, [&bench, snooped] { mutate_line(bench, snooped); },
              [state] {
                state->busy = false;
                state->snoop_due = 0;
              });
          return;
        }
        // The head's line came back, so it was evicted or snooped out.
        if (bench.l2_requests(line) == s.head_requests) return;
        for (const Bench::FillView& fill : bench.l2_outstanding())
          if (fill.line == line) return;
        if (s.snoop_due) return;
        s.upset_cycle = 0;
        s.step = Step::kUpset;
        break;
      }
      case Step::kUpset:
        if (s.upset_cycle == 0 || bench.now() < s.upset_cycle + 50) return;
        s.round++;
        s.step = s.round >= kRounds ? Step::kDone : Step::kCached;
        if (s.step == Step::kDone) bench.end_trace(2000);
        break;
      default:
        break;
    }
  };
  bench.execute("uoc_evict_fused");
  std::printf("uoc_evict_fused: %u rounds, %u snoops, %u upsets, pair from the cache %" PRIu64
              " times, %" PRIu64 " eviction notices of the set during a snoop\n",
              state->round, state->snoops, state->upsets, state->pair_cached, state->notices_in_snoop);
  if (state->round < kRounds) bench.fail("only " + std::to_string(state->round) + " complete rounds");
  if (state->notices_in_snoop == 0) bench.fail("no eviction notice of the head's set came while a snoop was open");
  bool error = false;
  uint64_t parity = bench.read_register_now(reg::kParityErrors, &error);
  if (parity == 0) bench.fail("CNT_PARITY_ERRORS reads 0 after " + std::to_string(state->upsets) + " upsets");
}

struct Test {
  const char* name;
  void (*body)(Bench&);
};

const Test kTests[] = {
    {"straddle_window", straddle_window},
    {"straddle_page", straddle_page},
    {"fuse_window_boundary", fuse_window_boundary},
    {"fuse_page_boundary", fuse_page_boundary},
    {"fuse_pairs", fuse_pairs},
    {"nop_runs", nop_runs},
    {"bkpt_pair", bkpt_pair},
    {"bkpt_write", bkpt_write},
    {"itlb_fault", itlb_fault},
    {"straddle_fault", straddle_fault},
    {"fill_error", fill_error},
    {"parity_tag", parity_tag},
    {"parity_data", parity_data},
    {"snoop_miss", snoop_miss},
    {"snoop_queued", snoop_queued},
    {"snoop_tag_parity", snoop_tag_parity},
    {"fence_i", fence_i},
    {"redirect_stages", redirect_stages},
    {"reset_traffic", reset_traffic},
    {"empty_block", empty_block},
    {"partial_taken", partial_taken},
    {"context_switch", context_switch},
    {"reg_access", reg_access},
    {"random_init", random_init},
    {"decode_sweep", decode_sweep},
    {"uoc_fuse_window", uoc_fuse_window},
    {"uoc_fuse_page", uoc_fuse_page},
    {"uoc_bkpt_pair", uoc_bkpt_pair},
    {"uoc_sfence_build", uoc_sfence_build},
    {"uoc_xlate_key", uoc_xlate_key},
    {"uoc_empty_block", uoc_empty_block},
    {"uoc_straddle_snoop", uoc_straddle_snoop},
    {"uoc_tail_miss", uoc_tail_miss},
    {"uoc_alternate", uoc_alternate},
    {"uoc_ten_uops", uoc_ten_uops},
    {"uoc_hundred_windows", uoc_hundred_windows},
    {"uoc_snoop_cached", uoc_snoop_cached},
    {"uoc_evict_parity", uoc_evict_parity},
    {"uoc_snoop_rewrite", uoc_snoop_rewrite},
    {"uoc_evict_fused", uoc_evict_fused},
    {"power_miss_bound", power_miss_bound},
    {"power_long_streak", power_long_streak},
    {"counter_wrap", counter_wrap},
    {"power_fill_sleep", power_fill_sleep},
    {"power_watchdog", power_watchdog},
    {"power_wdog_redirect", power_wdog_redirect},
    {"power_gating_stream", power_gating_stream},
    {"power_registers", power_registers},
    {"power_uoc_bank_legacy", power_uoc_bank_legacy},
    {"power_uoc_bank_wake", power_uoc_bank_wake},
    {"power_uoc_bank_duty", power_uoc_bank_duty},
    {"power_uoc_bank_off", power_uoc_bank_off},
    {"power_uoc_bank_off_reads", power_uoc_bank_off_reads},
    {"power_uoc_bank_off_on", power_uoc_bank_off_on},
    {"power_uoc_bank_off_carry", power_uoc_bank_off_carry},
    {"uoc_force_legacy", uoc_force_legacy},
    {"uoc_enable_toggle", uoc_enable_toggle},
    {"uoc_filter_on", uoc_filter_on},
    {"uoc_filter_off", uoc_filter_off},
    {"uoc_filter_interval", uoc_filter_interval},
    {"uoc_flush_build", uoc_flush_build},
};

}  // namespace

std::vector<std::string> directed_tests() {
  std::vector<std::string> names;
  for (const Test& test : kTests) names.push_back(test.name);
  return names;
}

int run_directed(const Options& options, int argc, char** argv) {
  const Test* test = nullptr;
  for (const Test& each : kTests)
    if (options.test == each.name) test = &each;
  if (!test) {
    std::printf("FAIL %s: no such test\n", options.test.c_str());
    return 1;
  }
  if (options.elf.empty()) {
    std::printf("FAIL %s: the test needs its program (--elf)\n", options.test.c_str());
    return 1;
  }
  Bench bench(options, argc, argv);
  bench.load_elf_only(options.elf);
  test->body(bench);
  if (!bench.done()) bench.fail("test ended before its trace");
  bench.summary();
  return 0;
}

}  // namespace harness
