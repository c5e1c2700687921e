#include "power.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <vector>

namespace harness {

namespace {

using Symbols = std::map<std::string, uint64_t>;

// REGISTER FIELDS
constexpr uint64_t kCtrlDefault = 0x7;
constexpr uint64_t kCtrlGateOff = 0x5;
constexpr unsigned kStreakMax = 255;
constexpr uint64_t kWakeBound = 4;

uint64_t power_value(unsigned sleep_after, unsigned wake_cycles) {
  return uint64_t(sleep_after & 0xff) | (uint64_t(wake_cycles & 3) << 8);
}

uint64_t wdog_value(unsigned limit, unsigned force) {
  return uint64_t(limit & 0xffff) | (uint64_t(force & 0xffff) << 16);
}

Symbols symbols_of(Bench& bench) {
  Symbols symbols;
  std::string error;
  if (!elf_symbols(bench.options.elf, symbols, error)) bench.fail(error);
  return symbols;
}

uint64_t symbol_of(Bench& bench, const Symbols& symbols, const char* name) {
  auto found = symbols.find(name);
  if (found == symbols.end()) bench.fail("program " + bench.options.elf + " has no symbol " + name);
  return found->second;
}

void need_uoc(Bench& bench) {
  if (!bench.options.uoc) bench.fail("this test needs the micro-op cache on (--uoc on)");
}

// The hot block branches back to itself runs[i] times, then falls through
// to the exit once, for every i in turn.
BranchChoice hot_runs(const std::vector<unsigned>& runs) {
  auto state = std::make_shared<std::pair<size_t, unsigned>>(0, 0);
  return [state, runs](uint64_t, uint64_t) {
    unsigned want = runs[state->first % runs.size()];
    if (state->second < want) {
      state->second++;
      return true;
    }
    state->first++;
    state->second = 0;
    return false;
  };
}

Trace hot_trace(Bench& bench, const Symbols& symbols, const std::vector<unsigned>& runs, size_t count) {
  Trace trace;
  walk(trace, bench.program, symbol_of(bench, symbols, "pw_hot"), count, hot_runs(runs));
  return trace;
}

size_t runs_length(const std::vector<unsigned>& runs, size_t rounds) {
  size_t total = 0;
  for (unsigned run : runs) total += 8 * (size_t(run) + 1) + 4;
  return total * rounds;
}

// The exit block holds an armed address that matches no instruction, so it
// is legacy-only and each exit from the hot loop misses at U1.
void arm_exit(Bench& bench, const Symbols& symbols) {
  uint64_t armed = symbol_of(bench, symbols, "pw_exit_armed") + 2;
  bench.write_register(reg::kBkpt0, armed | reg::kBkptEnable);
}

// PATH CONTROLLER MONITOR
// Reads the simulation-only monitor ports of the top level before each
// clock edge. It keeps the idle timer as the specification defines it, and
// times every block from the cycle U1 sends it to the legacy path to the
// cycle the instruction cache takes it into I1.
struct Send {
  uint64_t cycle = 0;
  bool from_stream = false;
  bool gated = false;
  unsigned streak = 0;
  int wake = -1;
  int sleep_after = -1;
};

struct Measure {
  uint64_t count = 0;
  uint64_t worst = 0;
  void add(uint64_t latency) {
    count++;
    worst = std::max(worst, latency);
  }
};

class Monitor {
 public:
  explicit Monitor(Bench& bench) : bench_(bench) {}

  int wake = 1;           // WAKE_CYCLES in force, -1 while a write is under way
  int sleep_after = 16;   // SLEEP_AFTER in force, -1 while a write is under way
  unsigned streak = 0;
  bool gated = false;
  bool forced = false;
  bool trip = false;
  bool send = false;
  bool send_from_stream = false;
  bool hit = false;
  bool flush = false;
  uint64_t trips = 0;
  uint64_t gated_cycles = 0;
  uint64_t bound_misses = 0;  // sends from the stream above the 4-cycle bound
  uint64_t wake_misses = 0;   // gated sends above 1 + WAKE_CYCLES
  std::string first_miss;
  Measure all;
  std::map<std::pair<int, int>, Measure> by_wake;  // WAKE_CYCLES and streak class
  std::function<void(const Send&, uint64_t)> on_fetch;

  void sample() {
    Vtk_frontend& d = bench_.dut();
    if (!d.rst_ni) return;
    uint64_t now = bench_.now();
    flush = d.redirect_valid_i || d.resync_valid_o;
    gated = d.mon_gated_o;
    forced = d.mon_forced_o;
    trip = d.mon_wdog_trip_o;
    send = d.mon_legacy_send_o;
    send_from_stream = d.mon_legacy_switch_o;
    hit = d.mon_stream_hit_o;
    if (gated) gated_cycles++;
    if (trip) trips++;

    if (d.mon_fetch_o) {
      auto found = pending_.find(unsigned(d.mon_fetch_seq_o));
      if (found != pending_.end()) {
        const Send& sent = found->second;
        uint64_t latency = now - sent.cycle;
        if (sent.from_stream) record(sent, latency, unsigned(d.mon_fetch_seq_o));
        if (on_fetch) on_fetch(sent, latency);
        pending_.erase(found);
      }
    }

    if (send) {
      Send sent;
      sent.cycle = now;
      sent.from_stream = send_from_stream;
      sent.gated = gated;
      sent.streak = streak;
      sent.wake = wake;
      sent.sleep_after = sleep_after;
      pending_[unsigned(d.mon_legacy_seq_o)] = sent;
    }

    // Idle timer as specified: stream hits count, a legacy send or a flush
    // restarts it, and it saturates.
    if (send || flush)
      streak = 0;
    else if (hit && streak < kStreakMax)
      streak++;
    if (flush) pending_.clear();
  }

  // Streak classes: 0 no gating, 1 gated below saturation, 2 saturated.
  static int streak_class(const Send& sent) {
    if (!sent.gated) return 0;
    return sent.streak >= kStreakMax ? 2 : 1;
  }

  void print(const char* name) const {
    static const char* kClass[] = {"not gated", "gated", "saturated"};
    for (int wake_cycles = 0; wake_cycles < 4; wake_cycles++) {
      uint64_t worst = 0, count = 0;
      std::string parts;
      for (int kind = 0; kind < 3; kind++) {
        auto found = by_wake.find({wake_cycles, kind});
        if (found == by_wake.end()) continue;
        worst = std::max(worst, found->second.worst);
        count += found->second.count;
        parts += std::string(parts.empty() ? "" : ", ") + kClass[kind] + " " +
                 std::to_string(found->second.worst) + " (" + std::to_string(found->second.count) + ")";
      }
      if (count)
        std::printf("WAKE %s WAKE_CYCLES %d: worst U1 to I1 %" PRIu64 " cycles over %" PRIu64 " misses (%s), bound 4\n",
                    name, wake_cycles, worst, count, parts.c_str());
    }
  }

 private:
  void record(const Send& sent, uint64_t latency, unsigned seq) {
    all.add(latency);
    if (sent.wake >= 0) by_wake[{sent.wake, streak_class(sent)}].add(latency);
    bool over = latency > kWakeBound;
    bool over_wake = sent.gated && sent.wake >= 0 && latency > uint64_t(1 + sent.wake);
    if (over) bound_misses++;
    if (over_wake) wake_misses++;
    if ((over || over_wake) && first_miss.empty())
      first_miss = "block " + std::to_string(seq) + " sent at cycle " + std::to_string(sent.cycle) + " reached I1 after " +
                   std::to_string(latency) + " cycles (" + (sent.gated ? "gated" : "not gated") + ", streak " +
                   std::to_string(sent.streak) + ", WAKE_CYCLES " + std::to_string(sent.wake) + ")";
  }

  Bench& bench_;
  std::map<unsigned, Send> pending_;
};

// Writes POWER and tells the monitor once the new value is in force.
void set_power(Bench& bench, Monitor& monitor, unsigned sleep_after, unsigned wake_cycles) {
  monitor.wake = -1;
  monitor.sleep_after = -1;
  bench.write_register(reg::kPower, power_value(sleep_after, wake_cycles),
                       [&monitor, sleep_after, wake_cycles](uint64_t, bool) {
                         monitor.wake = int(wake_cycles);
                         monitor.sleep_after = int(sleep_after);
                       });
}

void check_bound(Bench& bench, const Monitor& monitor, const char* name) {
  monitor.print(name);
  if (monitor.all.count == 0) bench.fail("no block was sent to the legacy path from stream mode");
  if (monitor.bound_misses)
    bench.fail(std::to_string(monitor.bound_misses) + " micro-op cache misses reached I1 more than 4 cycles after U1, worst " +
               std::to_string(monitor.all.worst) + "; first: " + monitor.first_miss);
  if (monitor.wake_misses)
    bench.fail(std::to_string(monitor.wake_misses) + " gated misses reached I1 later than 1 + WAKE_CYCLES; first: " +
               monitor.first_miss);
}

// Sends an unrelated snoop now and then, so that some wakes meet a snoop
// waiting for its tag read.
void unrelated_snoops(Bench& bench, unsigned every) {
  uint64_t line = (uint64_t(0x7f0000) >> 6) + bench.random.range(0, 255);
  if (bench.snoop_busy() || bench.finished() || bench.random.range(0, every - 1) != 0) return;
  bench.send_snoop(line);
}

// MICRO-OP CACHE DATA BANK MONITOR
// Reads the banks' clock enable and U1's sends before each clock edge, and
// keeps the path controller's mode from the sends. A block sent to the
// micro-op cache has its first line read in the next cycle, so the banks
// must be clocked then, and stream mode always clocks them. A cold hit is a
// block sent to the micro-op cache while the banks are gated, which is
// always a switch from legacy mode.
//
// Stream mode also ends once UOC_EN is cleared or legacy mode is forced. The
// monitor ends it when the CTRL write is taken or the forcing is seen, which
// is no later than the design does.
//
// A cycle that sends a hit and a legacy block is told apart by
// mon_legacy_switch_o. In stream mode that leaves a legacy block followed by
// a hit taken target unresolved, and the monitor takes it as legacy mode, so
// its stream mode never claims more than the design's.
class BankMonitor {
 public:
  explicit BankMonitor(Bench& bench) : bench_(bench) {}

  bool enabled = false;
  bool stream = false;  // mode in this cycle
  bool hit = false;
  bool flush = false;
  uint64_t cycles[2] = {0, 0};  // by mode, legacy then stream
  uint64_t enabled_cycles[2] = {0, 0};
  uint64_t hits = 0;
  uint64_t cold_hits = 0;
  uint64_t violations = 0;
  std::string first_violation;
  std::function<void()> on_cold_hit;

  void sample() {
    Vtk_frontend& d = bench_.dut();
    if (!d.rst_ni) {
      stream = false;
      hit_last_ = false;
      return;
    }
    uint64_t now = bench_.now();
    enabled = d.mon_uoc_data_en_o;
    hit = d.mon_stream_hit_o;
    flush = d.redirect_valid_i || d.resync_valid_o;
    bool send = d.mon_legacy_send_o;
    cycles[stream]++;
    if (enabled) enabled_cycles[stream]++;
    if (hit_last_ && !enabled)
      violate("a block sent to the micro-op cache at cycle " + std::to_string(now - 1) +
              " met gated data banks at cycle " + std::to_string(now));
    if (stream && !enabled) violate("the data banks are gated in stream mode at cycle " + std::to_string(now));
    if (hit) hits++;
    if (hit && !enabled) {
      cold_hits++;
      if (on_cold_hit) on_cold_hit();
    }
    if (hit && send)
      stream = !d.mon_legacy_switch_o;
    else if (hit)
      stream = true;
    else if (send)
      stream = false;
    if (!bench_.uoc_allowed() || d.mon_forced_o) stream = false;
    hit_last_ = hit;
  }

  static double share(uint64_t part, uint64_t whole) { return whole ? 100.0 * double(part) / double(whole) : 0.0; }

  void print(const char* name) const {
    std::printf("BANKDUTY %s: data banks clocked in %.1f%% of %" PRIu64 " legacy-mode cycles and %.1f%% of %" PRIu64
                " stream-mode cycles, %.1f%% overall; %" PRIu64 " cold hits of %" PRIu64 " blocks sent to the cache\n",
                name, share(enabled_cycles[0], cycles[0]), cycles[0], share(enabled_cycles[1], cycles[1]), cycles[1],
                share(enabled_cycles[0] + enabled_cycles[1], cycles[0] + cycles[1]), cold_hits, hits);
  }

  void check() const {
    if (violations)
      bench_.fail(std::to_string(violations) + " cycles broke the data bank clock rules; first: " + first_violation);
  }

 private:
  void violate(const std::string& what) {
    if (!violations) first_violation = what;
    violations++;
  }

  Bench& bench_;
  bool hit_last_ = false;
};

// Counts the blocks that a switch back to the micro-op cache delivers: a
// cache block whose micro-ops follow legacy ones on the correct path. One
// that follows a cold hit, with no flush between, read banks that the hit
// itself woke.
struct SwitchCount {
  int last_path = -1;
  unsigned last_seq = ~0u;
  uint64_t cold_pending = 0;
  uint64_t switches = 0;
  uint64_t cold_switches = 0;
  uint64_t cold_uops = 0;
  bool in_cold_block = false;

  void flush() {
    cold_pending = 0;
    last_path = -1;
    in_cold_block = false;
  }

  void uop(unsigned path, const Block& block) {
    bool new_block = block.seq != last_seq;
    if (path == 1 && new_block) {
      in_cold_block = false;
      if (last_path == 0) {
        switches++;
        if (cold_pending) {
          cold_pending--;
          cold_switches++;
          in_cold_block = true;
        }
      }
    }
    if (path == 1 && in_cold_block) cold_uops++;
    if (path == 0) in_cold_block = false;
    last_path = int(path);
    last_seq = block.seq;
  }
};

// UOC_EN CLEARED
// The specification gives no delay for the banks to gate once UOC_EN is
// cleared, so the tests hold them to the test plan's bound.
constexpr uint64_t kCtrlGateOnly = 0x2;
constexpr uint64_t kGateBound = 4;

Trace always_taken(Bench& bench, uint64_t start, size_t count) {
  Trace trace;
  walk(trace, bench.program, start, count, [](uint64_t, uint64_t) { return true; });
  return trace;
}

// Correct-path blocks in a row whose micro-ops came from the micro-op cache
struct CacheRun {
  unsigned last_seq = ~0u;
  uint64_t streak = 0;

  void uop(unsigned path, const Block& block) {
    if (block.seq == last_seq) return;
    last_seq = block.seq;
    streak = path ? streak + 1 : 0;
  }
};

// Keeps the bank enable and the STATUS reads of one stretch with UOC_EN
// clear. The reads of the last hits are done by the cycle in which rename
// takes their last micro-op, so a stretch is judged from kGateBound cycles
// after the later of that cycle and the write's response. A later take
// moves that start, so the samples are kept until the stretch closes.
class OffWindow {
 public:
  bool open = false;
  uint64_t response = 0;
  uint64_t last_take = 0;
  uint64_t windows = 0;
  uint64_t judged_windows = 0;
  uint64_t judged = 0;   // cycles judged
  uint64_t clocked = 0;  // of those, with the banks clocked
  uint64_t reads = 0;    // STATUS reads judged
  uint64_t stream_reads = 0;
  std::string first;

  void start(uint64_t cycle) {
    open = true;
    response = cycle;
    last_take = 0;
    enables_.clear();
    statuses_.clear();
  }

  void sample(uint64_t cycle, bool enabled) {
    if (open) enables_.push_back({cycle, enabled});
  }

  void take(uint64_t cycle) {
    if (open) last_take = cycle;
  }

  void status(uint64_t cycle, uint64_t value) {
    if (open) statuses_.push_back({cycle, value});
  }

  void close() {
    if (!open) return;
    open = false;
    windows++;
    uint64_t from = std::max(response, last_take) + kGateBound;
    uint64_t seen = 0, high = 0, first_high = 0, last = 0;
    for (const auto& [cycle, enabled] : enables_) {
      if (cycle < from) continue;
      seen++;
      last = cycle;
      if (enabled && !high++) first_high = cycle;
    }
    uint64_t read = 0, stream = 0, value_seen = 0;
    for (const auto& [cycle, value] : statuses_) {
      if (cycle < from) continue;
      read++;
      if (value & 1) {
        stream++;
        value_seen = value;
      }
    }
    if (seen) judged_windows++;
    judged += seen;
    clocked += high;
    reads += read;
    stream_reads += stream;
    if ((high || stream) && first.empty())
      first = "UOC_EN cleared by the response at cycle " + std::to_string(response) +
              (last_take ? ", last micro-op from the cache taken at cycle " + std::to_string(last_take)
                         : std::string(", no micro-op from the cache taken after it")) +
              ": the data banks were clocked in " + std::to_string(high) + " of the " + std::to_string(seen) +
              " cycles from " + std::to_string(from) + " to " + std::to_string(last) +
              (high ? " (first at cycle " + std::to_string(first_high) + ")" : std::string()) +
              ", and STATUS [0] was set in " + std::to_string(stream) + " of " + std::to_string(read) +
              " reads taken in that time" +
              (stream ? " (" + hex(value_seen) + ")" : std::string());
  }

  void print(const char* name) const {
    std::printf("BANKOFF %s: %" PRIu64 " stretches with UOC_EN clear, %" PRIu64 " judged from %" PRIu64
                " cycles after the last hits' reads: banks clocked in %" PRIu64 " of %" PRIu64
                " cycles, STATUS [0] set in %" PRIu64 " of %" PRIu64 " reads\n",
                name, windows, judged_windows, kGateBound, clocked, judged, stream_reads, reads);
  }

  void check(Bench& bench) const {
    if (clocked || stream_reads)
      bench.fail(std::to_string(clocked) + " cycles with the data banks clocked and " + std::to_string(stream_reads) +
                 " STATUS reads in stream mode after UOC_EN was cleared; first: " + first);
  }

 private:
  std::vector<std::pair<uint64_t, bool>> enables_;
  std::vector<std::pair<uint64_t, uint64_t>> statuses_;  // cycle the read was taken, value
};

// State and steps of the tests that clear UOC_EN. Each test keeps its own
// phases and counts in a struct built on this one. The hooks and register
// callbacks hold a pointer to it, so it must live until the run ends.
struct BankOff {
  BankOff(Bench& bench, const char* name) : bench(bench), name(name), banks(bench) {}

  Bench& bench;
  const char* name;
  BankMonitor banks;
  OffWindow window;
  CacheRun run;
  unsigned round = 0;
  uint64_t expected = 0;  // micro-ops of the blocks taken
  uint64_t response = 0;  // to the write that cleared UOC_EN
  uint64_t next_read = 0;
  bool reading = false;
  std::string error;

  void fail_once(const std::string& message) {
    if (error.empty()) error = message;
  }

  // Hooks
  void watch() {
    bench.on_sample = [this] {
      banks.sample();
      window.sample(bench.now(), banks.enabled);
      if (window.open) banks.stream = false;
    };
  }

  void count_taken() {
    bench.on_taken = [this](const Block& block) { expected += block.uops; };
  }

  unsigned uop(const ModelUop& micro_op, const Block& block, bool correct) {
    unsigned path = bench.last_path();
    if (correct) run.uop(path, block);
    if (path) window.take(bench.now());
    if (path && window.open && block.taken_cycle > response && error.empty())
      error = micro_op.str() + " came from the micro-op cache in a block taken after UOC_EN was cleared";
    return path;
  }

  // Phase steps
  bool warmed(uint64_t streak) const { return run.streak >= streak; }

  bool drained() const { return bench.taken_uops() == expected; }

  void clear_uoc(std::function<void()> answered) {
    bench.write_register(reg::kCtrl, kCtrlGateOnly, [this, answered](uint64_t, bool failed) {
      if (failed) bench.fail("write of CTRL gave an error");
      response = bench.now();
      answered();
      window.start(bench.now());
    });
  }

  void set_uoc(std::function<void()> answered) {
    bench.write_register(reg::kCtrl, kCtrlDefault, [this, answered](uint64_t, bool failed) {
      if (failed) bench.fail("write of CTRL gave an error");
      window.close();
      answered();
    });
  }

  void read_status(uint64_t every) {
    if (reading || bench.now() < next_read) return;
    reading = true;
    bench.read_register(reg::kStatus, [this, every](uint64_t value, bool failed) {
      if (failed) bench.fail("read of STATUS gave an error");
      window.status(bench.now() - 1, value);
      reading = false;
      next_read = bench.now() + every;
    });
  }

  // Returns false after the last round, once the trace has been cut short
  bool next_round(unsigned rounds) {
    run.streak = 0;
    round++;
    if (round < rounds) return true;
    bench.end_trace(0, 400);
    return false;
  }

  // Results
  void execute() { bench.execute(name); }

  void print() const {
    banks.print(name);
    window.print(name);
  }

  void check() const {
    window.check(bench);
    banks.check();
  }
};

}  // namespace

// MISS BOUND
// For every WAKE_CYCLES, hit runs from one block to beyond the idle timer's
// range, each ended by a legacy-only block. Every block U1 sends to the
// legacy path from stream mode must reach I1 within 4 cycles, and within
// 1 + WAKE_CYCLES when it wakes a gated path.
void power_miss_bound(Bench& bench) {
  need_uoc(bench);
  const std::vector<unsigned> runs = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19,
                                      20, 22, 24, 28, 32, 36, 40, 48, 56, 64, 96, 128, 600};
  const size_t phase = runs_length(runs, 1);
  Symbols symbols = symbols_of(bench);
  bench.use_trace(hot_trace(bench, symbols, runs, 4 * phase + 2000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;
  bench.offer_rate = 1;
  bench.itlb_ready = 1;
  bench.l2_ready = 1;
  arm_exit(bench, symbols);

  Monitor monitor(bench);
  auto next_phase = std::make_shared<int>(0);
  bench.on_sample = [&monitor] { monitor.sample(); };
  bench.on_cycle = [&bench, &monitor, next_phase, phase] {
    unrelated_snoops(bench, 40);
    if (*next_phase < 4 && bench.commit() >= size_t(*next_phase) * phase && bench.commit() > 0) {
      set_power(bench, monitor, 16, unsigned(*next_phase));
      (*next_phase)++;
    }
  };
  bench.execute("power_miss_bound");
  check_bound(bench, monitor, "power_miss_bound");
  for (int wake_cycles = 0; wake_cycles < 4; wake_cycles++)
    for (int kind = 0; kind < 3; kind++)
      if (!monitor.by_wake.count({wake_cycles, kind}))
        bench.fail("no miss measured with WAKE_CYCLES " + std::to_string(wake_cycles) + " in streak class " +
                   std::to_string(kind));
}

// A wake after runs of back-to-back hits far longer than the idle timer's
// range, once with SLEEP_AFTER at the saturation value and once below it.
void power_long_streak(Bench& bench) {
  need_uoc(bench);
  const std::vector<unsigned> runs = {1500, 3000, 2200, 4000};
  Symbols symbols = symbols_of(bench);
  bench.use_trace(hot_trace(bench, symbols, runs, runs_length(runs, 2) + 2000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.1;
  arm_exit(bench, symbols);

  Monitor monitor(bench);
  const size_t half = runs_length(runs, 1);
  auto switched = std::make_shared<bool>(false);
  uint64_t saturated_wakes = 0;
  monitor.on_fetch = [&saturated_wakes](const Send& sent, uint64_t) {
    if (sent.from_stream && sent.gated && sent.streak == kStreakMax) saturated_wakes++;
  };
  set_power(bench, monitor, kStreakMax, 3);
  bench.on_sample = [&monitor] { monitor.sample(); };
  bench.on_cycle = [&bench, &monitor, switched, half] {
    if (!*switched && bench.commit() >= half) {
      *switched = true;
      set_power(bench, monitor, 16, 3);
    }
  };
  bench.execute("power_long_streak");
  check_bound(bench, monitor, "power_long_streak");
  std::printf("power_long_streak: %" PRIu64 " wakes with the idle timer saturated, %" PRIu64 " gated cycles\n",
              saturated_wakes, monitor.gated_cycles);
  if (saturated_wakes < 4) bench.fail("only " + std::to_string(saturated_wakes) + " wakes with the idle timer saturated");
}

// COUNTER WRAP
// The 64-bit counters are read-only and restart at zero only on reset, so
// none can be preset near its wrap, and CNT_CYCLES wraps only after 2^64
// cycles. The test reads CNT_CYCLES past two carries out of its low 16 bits
// and checks that it keeps the cycle count.
//
// The idle timer is held at saturation by hit runs of thousands of cycles
// with SLEEP_AFTER 255. Gating stays on by itself once entered, so the test
// clears GATE_EN and sets it again deep inside a run. With the timer
// saturated the path must gate again at once, while a timer that wrapped at
// 256 would hold it awake until the count came back round.
void counter_wrap(Bench& bench) {
  need_uoc(bench);
  const uint64_t kLastRead = uint64_t(1) << 17;
  const uint64_t kReadEvery = 4096;
  const uint64_t kToggleAfter = 3 * (kStreakMax + 1);  // quiet cycles before GATE_EN is cleared
  const uint64_t kRegate = 32;                         // cycles from the response to gating again
  const std::vector<unsigned> runs = {4000, 2500, 6000};
  Symbols symbols = symbols_of(bench);
  bench.use_trace(hot_trace(bench, symbols, runs, runs_length(runs, 30)));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.3;
  arm_exit(bench, symbols);

  enum class Toggle { kIdle, kClearing, kSetting, kWaiting };
  struct State {
    bool reading = false;
    uint64_t reads = 0;
    uint64_t last = 0;
    uint64_t offset = 0;  // cycle of a response minus the count it returned
    uint64_t quiet = 0;   // cycles since the last legacy send or flush
    Toggle toggle = Toggle::kIdle;
    uint64_t set_at = 0;  // cycle of the response to the write that set GATE_EN
    uint64_t regated = 0;
    uint64_t worst = 0;
    bool ended = false;
    std::string error;
  };
  auto state = std::make_shared<State>();
  Monitor monitor(bench);
  set_power(bench, monitor, kStreakMax, 1);

  // A send or flush during a toggle restarts the timer, so that toggle is
  // not judged.
  bench.on_sample = [&bench, &monitor, state, kRegate] {
    State& s = *state;
    monitor.sample();
    if (monitor.send || monitor.flush) {
      s.quiet = 0;
      if (s.toggle == Toggle::kWaiting) s.toggle = Toggle::kIdle;
      return;
    }
    s.quiet++;
    if (s.toggle != Toggle::kWaiting) return;
    uint64_t waited = bench.now() - s.set_at;
    if (monitor.gated) {
      s.regated++;
      s.worst = std::max(s.worst, waited);
      s.toggle = Toggle::kIdle;
    } else if (waited > kRegate && s.error.empty()) {
      s.error = "the path was not gated " + std::to_string(kRegate) + " cycles after GATE_EN was set again, " +
                std::to_string(s.quiet) + " cycles into a hit run with SLEEP_AFTER 255";
      s.toggle = Toggle::kIdle;
    }
  };
  bench.on_cycle = [&bench, &monitor, state, kLastRead, kReadEvery, kToggleAfter] {
    State& s = *state;
    if (s.ended || bench.finished()) return;
    if (s.toggle == Toggle::kIdle && monitor.gated && monitor.streak == kStreakMax && s.quiet > kToggleAfter &&
        s.regated < 8) {
      s.toggle = Toggle::kClearing;
      bench.write_register(reg::kCtrl, kCtrlGateOff, [&bench, state](uint64_t, bool) {
        state->toggle = Toggle::kSetting;
        bench.write_register(reg::kCtrl, kCtrlDefault, [&bench, state](uint64_t, bool) {
          state->toggle = Toggle::kWaiting;
          state->set_at = bench.now();
          state->quiet = std::max<uint64_t>(state->quiet, 1);
        });
      });
    }
    if (s.reading || bench.now() < (s.reads + 1) * kReadEvery) return;
    s.reading = true;
    bench.read_register(reg::kCycles, [&bench, state, kLastRead](uint64_t value, bool error) {
      State& s = *state;
      s.reading = false;
      uint64_t offset = bench.now() - value;
      if (error && s.error.empty()) s.error = "a read of CNT_CYCLES gave an error";
      if (s.reads && (value <= s.last || offset != s.offset) && s.error.empty())
        s.error = "CNT_CYCLES read " + std::to_string(value) + " at cycle " + std::to_string(bench.now()) +
                  " after " + std::to_string(s.last) + ", " + std::to_string(s.offset) + " cycles behind before";
      s.offset = offset;
      s.last = value;
      s.reads++;
      if (value > kLastRead && !s.ended) {
        s.ended = true;
        bench.end_trace(0);
      }
    });
  };
  bench.execute("counter_wrap");
  std::printf("counter_wrap: %" PRIu64 " reads of CNT_CYCLES up to %" PRIu64 ", %" PRIu64
              " gated again after GATE_EN was set inside a run, at worst after %" PRIu64 " cycles\n",
              state->reads, state->last, state->regated, state->worst);
  if (!state->error.empty()) bench.fail(state->error);
  if (state->last <= kLastRead) bench.fail("CNT_CYCLES was not read past " + std::to_string(kLastRead));
  if (state->regated < 4) bench.fail("only " + std::to_string(state->regated) + " toggles of GATE_EN were judged");
}

// R7: a fill that is still open when the idle timer reaches SLEEP_AFTER.
// The exit's line is snooped out, and a planted misprediction sends a
// wrong-path block into it. Rename redirects before the fill returns, so the
// legacy path is empty and the hot loop hits while the fill is open. The
// path must not gate then, the line must be installed whole, and the next
// exit on the correct path must read it without asking L2 again.
void power_fill_sleep(Bench& bench) {
  need_uoc(bench);
  const unsigned kRounds = 12;
  const std::vector<unsigned> runs = {400, 300, 500};
  Symbols symbols = symbols_of(bench);
  uint64_t exit_pc = symbol_of(bench, symbols, "pw_exit");
  uint64_t exit_line = bench.line_of(bench.trace.initial, exit_pc);
  bench.use_trace(hot_trace(bench, symbols, runs, runs_length(runs, 12)));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;
  bench.options.l2_latency = 140;
  arm_exit(bench, symbols);
  bench.wrong_path_target = [exit_pc] { return exit_pc; };

  Monitor monitor(bench);
  set_power(bench, monitor, 4, 1);
  enum class Step { kWarm, kSnoop, kWaitAck, kPlant, kWaitRequest, kWaitFill, kWaitExit };
  struct State {
    Step step = Step::kWarm;
    unsigned round = 0;
    uint64_t requests = 0;
    uint64_t fill_done = 0;
    uint64_t exit_after_fill = 0;
    uint64_t open_at_sleep = 0;  // cycles with a fill open and the idle timer at SLEEP_AFTER
    uint64_t rereads = 0;
  };
  auto state = std::make_shared<State>();
  uint64_t last_exit = 0;
  bench.on_uop = [&bench, &last_exit, exit_pc](const ModelUop& uop, const Block&, bool correct) {
    if (correct && uop.pc == exit_pc) last_exit = bench.now();
  };
  bench.on_sample = [&bench, &monitor, state] {
    monitor.sample();
    bool open = false;
    for (const Bench::FillView& fill : bench.l2_outstanding())
      if (fill.beats < 2) open = true;
    if (open && monitor.sleep_after >= 0 && monitor.streak >= unsigned(monitor.sleep_after)) state->open_at_sleep++;
    if (open && monitor.gated) bench.fail("the legacy path is gated while a fill is open");
  };
  // The first block planted after the snoop leaves the correct path.
  bench.on_block = [&bench, state](Block& block) {
    if (state->step == Step::kPlant && block.correct && block.leaves) {
      bench.options.mispredict = 0;
      state->step = Step::kWaitRequest;
    }
  };
  bench.on_cycle = [&bench, state, exit_line, &last_exit, kRounds] {
    State& s = *state;
    switch (s.step) {
      case Step::kWarm:
        if (bench.uops_from_cache() > 2000 && bench.now() > last_exit + 50) s.step = Step::kSnoop;
        break;
      case Step::kSnoop:
        if (bench.snoop_busy() || bench.now() < last_exit + 50) break;
        s.step = Step::kWaitAck;
        bench.send_snoop(exit_line, {}, [state] { state->step = Step::kPlant; });
        break;
      case Step::kPlant:
        s.requests = bench.l2_requests(exit_line);
        bench.options.mispredict = 1;
        break;
      case Step::kWaitRequest:
        if (bench.l2_requests(exit_line) > s.requests) s.step = Step::kWaitFill;
        break;
      case Step::kWaitFill:
        if (bench.l2_outstanding().empty()) {
          s.fill_done = bench.now();
          s.requests = bench.l2_requests(exit_line);
          s.step = Step::kWaitExit;
        }
        break;
      case Step::kWaitExit:
        if (last_exit > s.fill_done) {
          if (bench.l2_requests(exit_line) != s.requests) s.rereads++;
          s.round++;
          s.step = s.round >= kRounds ? Step::kWarm : Step::kSnoop;
          if (s.round >= kRounds) {
            s.step = Step::kWaitAck;
            bench.end_trace(2000);
          }
        }
        break;
      default:
        break;
    }
  };
  bench.execute("power_fill_sleep");
  std::printf("power_fill_sleep: %u rounds, %" PRIu64 " cycles with a fill open and the idle timer at SLEEP_AFTER, %" PRIu64
              " gated cycles, %" PRIu64 " exits that asked L2 again\n",
              state->round, state->open_at_sleep, monitor.gated_cycles, state->rereads);
  if (state->round < kRounds) bench.fail("only " + std::to_string(state->round) + " rounds");
  if (state->open_at_sleep < kRounds) bench.fail("the idle timer reached SLEEP_AFTER with a fill open in too few cycles");
  if (monitor.gated_cycles == 0) bench.fail("the path never gated");
  if (state->rereads) bench.fail("the exit's line was asked for again after its fill, so the fill was not installed");
}

// Watchdog trips against a long L2 latency: the exit's line is snooped out
// before each exit, so the exit misses and the hit blocks behind it wait for
// its fill. A small LIMIT trips in the middle of the fill and of the switch.
// Hot loop and slow L2 of the watchdog tests. Returns the exit's PC and
// sets its line.
uint64_t watchdog_loop(Bench& bench, unsigned rounds, uint64_t& exit_line) {
  need_uoc(bench);
  const std::vector<unsigned> runs = {200, 150, 260};
  Symbols symbols = symbols_of(bench);
  uint64_t exit_pc = symbol_of(bench, symbols, "pw_exit");
  exit_line = bench.line_of(bench.trace.initial, exit_pc);
  bench.use_trace(hot_trace(bench, symbols, runs, runs_length(runs, 2 * rounds)));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;
  bench.options.l2_latency = 200;
  arm_exit(bench, symbols);
  return exit_pc;
}

// Each trip must show in CNT_WDOG_TRIPS, force the next FORCE blocks after
// its resync to the legacy path, and then give stream mode back.
void power_watchdog(Bench& bench) {
  const unsigned kLimit = 24, kForce = 6, kRounds = 10;
  uint64_t exit_line = 0;
  uint64_t exit_pc = watchdog_loop(bench, kRounds, exit_line);

  Monitor monitor(bench);
  struct State {
    bool armed = false;       // WDOG written
    bool snooped = false;     // the exit's line is out for the next exit
    uint64_t last_exit = 0;
    uint64_t exits = 0;
    uint64_t trips_in_fill = 0;
    uint64_t trips_in_switch = 0;
    bool switch_open = false;  // a send from the stream, then a hit, since the last flush
    bool switch_sent = false;
    bool counting = false;     // after a trip's resync, counting forced sends
    bool waiting_resync = false;
    unsigned forced_sends = 0;
    uint64_t force_windows = 0;
    uint64_t returns = 0;
    bool expect_return = false;
    uint64_t force_end = 0;
    std::string error;
  };
  auto state = std::make_shared<State>();
  bench.write_register(reg::kWdog, wdog_value(kLimit, kForce), [state](uint64_t, bool) { state->armed = true; });
  bench.on_uop = [&bench, state, exit_pc](const ModelUop& uop, const Block&, bool correct) {
    if (correct && uop.pc == exit_pc) {
      state->last_exit = bench.now();
      state->exits++;
      state->snooped = false;
    }
  };
  bench.on_sample = [&bench, &monitor, state, kForce] {
    State& s = *state;
    monitor.sample();
    bool open = false;
    for (const Bench::FillView& fill : bench.l2_outstanding())
      if (fill.beats < 2) open = true;
    if (monitor.trip) {
      if (open) s.trips_in_fill++;
      if (s.switch_open) s.trips_in_switch++;
      s.waiting_resync = true;
      s.counting = false;
      s.expect_return = false;
    }
    if (monitor.flush) {
      s.switch_sent = s.switch_open = false;
      if (s.waiting_resync && bench.dut().resync_valid_o) {
        s.waiting_resync = false;
        s.counting = true;
        s.forced_sends = 0;
      }
    }
    if (monitor.send && monitor.send_from_stream) s.switch_sent = true;
    if (monitor.hit && s.switch_sent) s.switch_open = true;
    if (monitor.hit && monitor.forced && s.error.empty())
      s.error = "a block went to the micro-op cache at cycle " + std::to_string(bench.now()) + " in forced legacy mode";
    if (s.counting && monitor.forced && monitor.send) s.forced_sends++;
    if (s.counting && !monitor.forced && !s.waiting_resync && s.forced_sends > 0) {
      s.counting = false;
      s.force_windows++;
      if (s.forced_sends != kForce && s.error.empty())
        s.error = "forced legacy mode ended after " + std::to_string(s.forced_sends) + " blocks, not " +
                  std::to_string(kForce);
      s.expect_return = true;
      s.force_end = bench.now();
    }
    if (s.expect_return && monitor.hit) {
      s.expect_return = false;
      s.returns++;
    }
  };
  bench.on_cycle = [&bench, state, exit_line, kRounds] {
    State& s = *state;
    if (!s.armed || s.snooped || bench.snoop_busy() || bench.now() < s.last_exit + 40) return;
    if (s.exits >= 2 * kRounds) return;
    s.snooped = true;
    bench.send_snoop(exit_line);
  };
  bench.execute("power_watchdog");
  uint64_t counted = bench.final_register(reg::kWdogTrips);
  std::printf("power_watchdog: %" PRIu64 " trips (CNT_WDOG_TRIPS %" PRIu64 "), %" PRIu64 " during a fill, %" PRIu64
              " during a switch, %" PRIu64 " forced windows of %u blocks, stream mode back after %" PRIu64 "\n",
              monitor.trips, counted, state->trips_in_fill, state->trips_in_switch, state->force_windows, kForce,
              state->returns);
  if (!state->error.empty()) bench.fail(state->error);
  if (monitor.trips == 0) bench.fail("the watchdog never tripped");
  if (counted != monitor.trips)
    bench.fail("CNT_WDOG_TRIPS reads " + std::to_string(counted) + ", the monitor saw " + std::to_string(monitor.trips) +
               " trips");
  if (state->trips_in_fill == 0) bench.fail("no trip during a fill");
  if (state->trips_in_switch == 0) bench.fail("no trip during a switch");
  if (state->force_windows == 0 || state->returns == 0) bench.fail("stream mode never came back after a forced window");
}

// The power_watchdog setting, with rename redirecting in the cycle of a trip
// or in the cycle after it for two trips of every three. A redirect cancels
// the trip's resync request, so no resync may follow the redirect before the
// next trip can come, while the trip is still counted and its FORCE blocks
// follow the redirect. The third trip resyncs as usual. Snoops wait while a
// trip is checked, so that every resync seen then comes from the watchdog.
void power_wdog_redirect(Bench& bench) {
  const unsigned kLimit = 24, kForce = 6, kRounds = 10;
  uint64_t exit_line = 0;
  uint64_t exit_pc = watchdog_loop(bench, kRounds, exit_line);

  enum Kind { kAtTrip = 0, kAfterTrip = 1, kPlain = 2, kUnchecked = 3 };
  static const char* kKindName[] = {"redirect in the trip cycle", "redirect in the cycle after", "no redirect",
                                    "snoop open"};
  Monitor monitor(bench);
  struct State {
    bool armed = false;
    bool snooped = false;
    uint64_t last_exit = 0;
    uint64_t exits = 0;
    unsigned rotation = 0;
    Kind planned = kPlain;  // chosen before the trip cycle is driven
    bool open = false;      // a trip is being checked
    Kind kind = kPlain;
    uint64_t trip_cycle = 0;
    uint64_t redirect_cycle = 0;
    bool resynced = false;
    uint64_t checked[4] = {0, 0, 0, 0};
    bool counting = false;  // forced sends after a cancelled request
    unsigned forced_sends = 0;
    uint64_t force_windows = 0;
    std::string error;
  };
  auto state = std::make_shared<State>();
  auto fail_once = [state](const std::string& message) {
    if (state->error.empty()) state->error = message;
  };
  bench.write_register(reg::kWdog, wdog_value(kLimit, kForce), [state](uint64_t, bool) { state->armed = true; });
  bench.on_uop = [&bench, state, exit_pc](const ModelUop& uop, const Block&, bool correct) {
    if (correct && uop.pc == exit_pc) {
      state->last_exit = bench.now();
      state->exits++;
      state->snooped = false;
    }
  };

  // The trip comes from flops, so it is known before the cycle's inputs
  // are driven.
  bench.on_cycle = [&bench, state, exit_line, kRounds] {
    State& s = *state;
    Vtk_frontend& d = bench.dut();
    bool trip = d.rst_ni && d.mon_wdog_trip_o;
    if (trip) {
      if (!s.armed || bench.snoop_busy()) {
        s.planned = kUnchecked;
      } else {
        s.planned = Kind(s.rotation++ % 3);
        if (s.planned == kAtTrip) bench.redirect_now();
      }
    }
    if (s.open && s.kind == kAfterTrip && bench.now() == s.trip_cycle + 1) bench.redirect_now();
    if (trip || s.open || !s.armed || s.snooped || bench.snoop_busy() || bench.now() < s.last_exit + 40) return;
    if (s.exits >= 2 * kRounds) return;
    s.snooped = true;
    bench.send_snoop(exit_line);
  };

  auto close = [state, fail_once, kLimit](uint64_t now) {
    State& s = *state;
    s.open = false;
    s.checked[s.kind]++;
    if (s.kind == kPlain && !s.resynced)
      fail_once("the trip at cycle " + std::to_string(s.trip_cycle) + " had no resync within " +
                std::to_string(kLimit) + " cycles (cycle " + std::to_string(now) + ")");
  };
  bench.on_sample = [&bench, &monitor, state, fail_once, close, kLimit, kForce] {
    State& s = *state;
    monitor.sample();
    uint64_t now = bench.now();
    bool redirect = bench.dut().redirect_valid_i;
    bool resync = bench.dut().resync_valid_o;
    if (s.open && now > s.trip_cycle + kLimit) close(now);

    if (monitor.trip) {
      if (s.open) close(now);
      s.open = true;
      s.kind = s.planned;
      s.trip_cycle = now;
      s.resynced = false;
      s.counting = false;
      s.planned = kPlain;
    }
    if (s.open && redirect) {
      bool meant = (s.kind == kAtTrip && now == s.trip_cycle) || (s.kind == kAfterTrip && now == s.trip_cycle + 1);
      if (!meant && s.kind != kUnchecked)
        fail_once("an unplanned redirect at cycle " + std::to_string(now) + " after the trip at cycle " +
                  std::to_string(s.trip_cycle));
      s.redirect_cycle = now;
      if (meant) {
        s.counting = kForce > 0;
        s.forced_sends = 0;
      }
    }
    // A redirect that the bench could not drive leaves a trip that must resync.
    if (s.open && !redirect && ((s.kind == kAtTrip && now == s.trip_cycle) ||
                                (s.kind == kAfterTrip && now == s.trip_cycle + 1)))
      s.kind = kPlain;
    if (s.open && resync && now > s.trip_cycle) {
      if ((s.kind == kAtTrip || s.kind == kAfterTrip) && now > s.redirect_cycle)
        fail_once("resync at cycle " + std::to_string(now) + " after the redirect at cycle " +
                  std::to_string(s.redirect_cycle) + " that cancelled the request of the trip at cycle " +
                  std::to_string(s.trip_cycle));
      s.resynced = true;
    }

    if (monitor.hit && monitor.forced)
      fail_once("a block went to the micro-op cache at cycle " + std::to_string(now) + " in forced legacy mode");
    if (s.counting && !redirect && monitor.forced && monitor.send) s.forced_sends++;
    if (s.counting && !redirect && !monitor.forced && s.forced_sends > 0) {
      s.counting = false;
      s.force_windows++;
      if (s.forced_sends != kForce)
        fail_once("forced legacy mode after a cancelled request ended after " + std::to_string(s.forced_sends) +
                  " blocks, not " + std::to_string(kForce));
    }
  };
  bench.execute("power_wdog_redirect");
  if (state->open) close(bench.now());
  uint64_t counted = bench.final_register(reg::kWdogTrips);
  std::printf("power_wdog_redirect: %" PRIu64 " trips (CNT_WDOG_TRIPS %" PRIu64 ")", monitor.trips, counted);
  for (int kind = 0; kind < 4; kind++)
    std::printf(", %" PRIu64 " with %s", state->checked[kind], kKindName[kind]);
  std::printf(", %" PRIu64 " forced windows of %u blocks after a redirect\n", state->force_windows, kForce);
  if (!state->error.empty()) bench.fail(state->error);
  if (counted != monitor.trips)
    bench.fail("CNT_WDOG_TRIPS reads " + std::to_string(counted) + ", the monitor saw " + std::to_string(monitor.trips) +
               " trips");
  for (int kind = 0; kind < 3; kind++)
    if (state->checked[kind] == 0) bench.fail(std::string("no trip was checked with ") + kKindName[kind]);
  if (state->force_windows == 0) bench.fail("no forced window ran to its end after a redirect");
}

// The same trace with gating on and off, in two runs from reset. The
// stream is a function of the blocks taken, so both runs must take the same
// blocks before their streams can be compared. Planted mispredictions are
// drawn from the random stream that also paces the neighbours, so a change
// of timing moves them, and a misprediction that ends a block inside a pair
// legitimately splits it. The runs therefore plant none, and rename stalls
// still vary the timing. The blocks and the correct-path streams must be
// equal, and only the first run may gate.
void power_gating_stream(Bench& bench) {
  need_uoc(bench);
  Symbols symbols = symbols_of(bench);
  uint64_t kernel = symbol_of(bench, symbols, "pw_kernel");
  auto run = [&](Bench& target, bool gate, std::vector<std::string>& stream, std::vector<std::string>& blocks,
                 uint64_t& gated) {
    Trace trace;
    auto random = std::make_shared<Random>(bench.options.seed * 3301 + 11);
    walk(trace, target.program, kernel, 60000, [random](uint64_t, uint64_t) { return random->chance(0.9); });
    target.use_trace(trace);
    target.options.mispredict = 0;
    target.options.rename_stall = 0.1;
    if (!gate) target.write_register(reg::kCtrl, kCtrlGateOff);
    target.on_taken = [&blocks](const Block& block) {
      blocks.push_back(hex(block.start_pc) + " [" + std::to_string((block.start_pc >> 1) & 15) + ".." +
                       std::to_string(block.end_hw) + "]" + (block.taken ? " taken to " + hex(block.next_pc) : ""));
    };
    target.on_uop = [&stream](const ModelUop& uop, const Block&, bool correct) {
      // The sequence number names the FTQ entry, which depends on timing.
      if (correct) {
        ModelUop bare = uop;
        bare.seq = 0;
        stream.push_back(bare.str());
      }
    };
    target.execute(gate ? "power_gating_stream" : "power_gating_stream_off");
    gated = target.final_register(reg::kGatedCycles);
    std::printf("power_gating_stream: GATE_EN %d, %" PRIu64 " micro-ops from the cache and %" PRIu64
                " from the legacy path, %" PRIu64 " hits in %" PRIu64 " lookups\n",
                int(gate), target.final_register(reg::kUopsUoc), target.final_register(reg::kUopsLegacy),
                target.final_register(reg::kUocHits), target.final_register(reg::kUocLookups));
  };

  std::vector<std::string> with_gating, without_gating;
  std::vector<std::string> blocks_on, blocks_off;
  uint64_t gated_on = 0, gated_off = 0;
  run(bench, true, with_gating, blocks_on, gated_on);
  {
    Options options = bench.options;
    Bench second(options, 0, nullptr);
    second.load_elf_only(options.elf);
    run(second, false, without_gating, blocks_off, gated_off);
  }
  Bench::instance = &bench;
  std::printf("power_gating_stream: %zu blocks and %zu micro-ops with gating (%" PRIu64
              " gated cycles), %zu blocks and %zu micro-ops without (%" PRIu64 " gated cycles)\n",
              blocks_on.size(), with_gating.size(), gated_on, blocks_off.size(), without_gating.size(), gated_off);
  if (gated_on == 0) bench.fail("CNT_GATED_CYCLES reads 0 with GATE_EN set");
  if (gated_off != 0) bench.fail("CNT_GATED_CYCLES reads " + std::to_string(gated_off) + " with GATE_EN clear");
  size_t common_blocks = std::min(blocks_on.size(), blocks_off.size());
  for (size_t i = 0; i < common_blocks; i++)
    if (blocks_on[i] != blocks_off[i])
      bench.fail("block " + std::to_string(i) + " differs: " + blocks_on[i] + " with gating, " + blocks_off[i] +
                 " without");
  if (blocks_on.size() != blocks_off.size())
    bench.fail("the two runs took " + std::to_string(blocks_on.size()) + " and " + std::to_string(blocks_off.size()) +
               " blocks");
  size_t common = std::min(with_gating.size(), without_gating.size());
  for (size_t i = 0; i < common; i++)
    if (with_gating[i] != without_gating[i])
      bench.fail("micro-op " + std::to_string(i) + " differs: " + with_gating[i] + " with gating, " + without_gating[i] +
                 " without");
  if (with_gating.size() != without_gating.size()) bench.fail("the two runs delivered different numbers of micro-ops");
}

// POWER, WDOG and STATUS through the register port. Reserved bits ignore
// writes, STATUS refuses them, and every STATUS read agrees with the state of
// the path controller in the cycle the read was taken.
void power_registers(Bench& bench) {
  need_uoc(bench);
  const std::vector<unsigned> runs = {300, 40, 900, 12};
  Symbols symbols = symbols_of(bench);
  uint64_t exit_pc = symbol_of(bench, symbols, "pw_exit");
  uint64_t exit_line = bench.line_of(bench.trace.initial, exit_pc);
  bench.use_trace(hot_trace(bench, symbols, runs, runs_length(runs, 8)));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;
  bench.options.l2_latency = 120;
  arm_exit(bench, symbols);

  struct Access {
    uint16_t address;
    uint64_t write;
    bool is_write;
    uint64_t expect;
    bool error;
  };
  const std::vector<Access> accesses = {
      {reg::kPower, 0, false, 0x110, false},
      {reg::kWdog, 0, false, 0x00400400, false},
      {reg::kPower, 0xfffffffffffffc05ull, true, 0, false},
      {reg::kPower, 0, false, 0x005, false},
      {reg::kPower, 0x3ff, true, 0, false},
      {reg::kPower, 0, false, 0x3ff, false},
      {reg::kWdog, ~uint64_t(0), true, 0, false},
      {reg::kWdog, 0, false, 0xffffffff, false},
      {reg::kWdog, 0, true, 0, false},
      {reg::kWdog, 0, false, 0, false},
      {reg::kStatus, 0x7, true, 0, true},
      {reg::kWdog, wdog_value(16, 40), true, 0, false},
      {reg::kPower, power_value(8, 2), true, 0, false},
      {reg::kPower, 0, false, power_value(8, 2), false},
  };

  Monitor monitor(bench);
  struct Seen {
    uint64_t reads = 0, stream = 0, gated = 0, forced = 0, mismatches = 0;
    std::string first;
  };
  auto seen = std::make_shared<Seen>();
  auto history = std::make_shared<std::map<uint64_t, unsigned>>();  // cycle to gated | forced << 1
  auto step = std::make_shared<size_t>(0);
  auto started = std::make_shared<bool>(false);
  auto snooped = std::make_shared<uint64_t>(0);
  std::string errors;

  bench.on_sample = [&bench, &monitor, history] {
    monitor.sample();
    (*history)[bench.now()] = unsigned(monitor.gated) | (unsigned(monitor.forced) << 1);
    if (history->size() > 64) history->erase(history->begin());
  };
  bench.on_cycle = [&bench, &accesses, &errors, seen, history, step, started, snooped, exit_line] {
    if (!*started) {
      *started = true;
      for (const Access& access : accesses) {
        auto check = [&errors, access](uint64_t value, bool error) {
          char text[160];
          if (error != access.error) {
            std::snprintf(text, sizeof text, "%s of %03x gave error %d", access.is_write ? "write" : "read",
                          access.address, int(error));
            errors += std::string(errors.empty() ? "" : "; ") + text;
          } else if (!access.is_write && value != access.expect) {
            std::snprintf(text, sizeof text, "read of %03x gave %" PRIx64 ", expected %" PRIx64, access.address, value,
                          access.expect);
            errors += std::string(errors.empty() ? "" : "; ") + text;
          }
        };
        if (access.is_write)
          bench.write_register(access.address, access.write, check);
        else
          bench.read_register(access.address, check);
      }
      return;
    }
    if (bench.register_open() || bench.finished()) return;
    (*step)++;
    if (*step % 17 == 0) {
      bench.read_register(reg::kStatus, [&bench, seen, history](uint64_t value, bool error) {
        seen->reads++;
        if (value & 1) seen->stream++;
        if (value & 2) seen->gated++;
        if (value & 4) seen->forced++;
        auto found = history->find(bench.now() - 1);
        unsigned expect = found == history->end() ? 0 : found->second;
        unsigned got = unsigned((value >> 1) & 3);
        if (error || (found != history->end() && got != expect) || (value & ~uint64_t(7))) {
          seen->mismatches++;
          if (seen->first.empty())
            seen->first = "STATUS read " + hex(value) + " at cycle " + std::to_string(bench.now()) +
                          ", the path controller had gated " + std::to_string(expect & 1) + " forced " +
                          std::to_string(expect >> 1);
        }
      });
    }
    // Snoop the exit's line out now and then, so that an exit waits on L2
    // long enough to trip the watchdog.
    if (!bench.snoop_busy() && bench.now() > *snooped + 3000 && bench.uops_from_cache() > 1000) {
      *snooped = bench.now();
      bench.send_snoop(exit_line);
    }
  };
  bench.execute("power_registers");
  std::printf("power_registers: %" PRIu64 " STATUS reads, stream mode in %" PRIu64 ", gated in %" PRIu64
              ", forced in %" PRIu64 "\n",
              seen->reads, seen->stream, seen->gated, seen->forced);
  if (!errors.empty()) bench.fail(errors);
  if (seen->mismatches) bench.fail(std::to_string(seen->mismatches) + " STATUS reads disagree: " + seen->first);
  if (!seen->stream || !seen->gated || !seen->forced)
    bench.fail("STATUS never showed every field set (stream mode, gated and forced)");
}

// MICRO-OP CACHE DATA BANKS IN LEGACY MODE
// The hot loop of power.S with the cache off, then in turns forced to the
// legacy path and free. With the cache off the data banks must never be
// clocked. While forced, the loop's one build writes its lines into gated
// banks, which may then be clocked only for those writes, at most three
// lines for each entry built. The loop's other builds are duplicates, which
// are dropped before they write. Once freed, the hot block is probed as a
// taken target, hits the entry built while forced and switches with the
// banks still gated, so the first cache block of every free phase is a cold
// hit whose micro-ops the stream check compares.
void power_uoc_bank_legacy(Bench& bench) {
  need_uoc(bench);
  const unsigned kRounds = 8;
  const uint64_t kCtrlOff = 0x6;     // GATE_EN and FILTER_EN
  const uint64_t kCtrlForced = 0xf;  // and UOC_EN and FORCE_LEGACY
  const size_t kPhase = 2000;        // instructions of each phase
  const std::vector<unsigned> runs = {40, 25, 60, 12};
  Symbols symbols = symbols_of(bench);
  uint64_t hot_pc = symbol_of(bench, symbols, "pw_hot");
  bench.use_trace(hot_trace(bench, symbols, runs, 2 * kPhase * (kRounds + 2) + 20000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;
  arm_exit(bench, symbols);

  enum class Phase { kStart, kOff, kForced, kFree, kDone };
  struct State {
    Phase phase = Phase::kStart;
    bool changing = false;  // counters being read and CTRL written
    bool freeing = false;   // the CTRL write that frees the path is on its way
    bool drained = false;   // the banks were seen gated in this forced phase
    size_t commit_at = 0;   // commit count when the phase's CTRL took effect
    unsigned round = 0;
    uint64_t builds = 0;    // CNT_UOC_BUILDS at the last phase change
    uint64_t off_cycles = 0, off_enabled = 0, off_hits = 0, off_builds = 0;
    uint64_t forced_enabled = 0, forced_hits = 0, forced_builds = 0;
    uint64_t first_enabled = 0, first_builds = 0;  // first forced phase
    uint64_t cold_since_free = 0;
    bool free_cache_seen = false;
    bool in_first = false;  // micro-ops of the free phase's first cache block still coming
    unsigned free_seq = 0;
    uint64_t cold_rounds = 0, cold_uops = 0;
    std::string error;
  };
  auto state = std::make_shared<State>();
  auto fail_once = [state](const std::string& message) {
    if (state->error.empty()) state->error = message;
  };
  BankMonitor banks(bench);

  // A phase change reads CNT_UOC_BUILDS, settles the phase that ends and
  // then writes CTRL. The new phase starts when the write is answered.
  auto change = [&bench, state, fail_once](Phase next, uint64_t ctrl) {
    State& s = *state;
    s.changing = true;
    s.freeing = next == Phase::kFree;
    bench.read_register(reg::kUocBuilds, [&bench, state, fail_once, next, ctrl](uint64_t value, bool) {
      State& s = *state;
      uint64_t built = value - s.builds;
      s.builds = value;
      if (s.phase == Phase::kOff) s.off_builds += built;
      if (s.phase == Phase::kForced) {
        s.forced_builds += built;
        if (s.round == 0) s.first_builds = built;
        if (s.round == 0) s.first_enabled = s.forced_enabled;
      }
      bench.write_register(reg::kCtrl, ctrl, [&bench, state, next](uint64_t, bool) {
        State& s = *state;
        s.phase = next;
        s.changing = false;
        s.drained = false;
        s.commit_at = bench.commit();
        s.free_cache_seen = false;
        bench.predictor_hold = false;
      });
    });
  };

  bench.on_sample = [&bench, &banks, state, fail_once] {
    State& s = *state;
    banks.sample();
    if (s.changing) return;
    if (s.phase == Phase::kOff) {
      s.off_cycles++;
      if (banks.enabled) s.off_enabled++;
      if (banks.hit) s.off_hits++;
      if (banks.enabled)
        fail_once("the data banks are clocked at cycle " + std::to_string(bench.now()) + " with UOC_EN clear");
    } else if (s.phase == Phase::kForced) {
      // The reads left from the free phase drain first.
      if (!banks.enabled) s.drained = true;
      if (banks.enabled && s.drained) s.forced_enabled++;
      if (banks.hit) s.forced_hits++;
    }
  };
  banks.on_cold_hit = [state] {
    if (state->freeing) state->cold_since_free++;
  };
  bench.on_uop = [&bench, state, fail_once, hot_pc](const ModelUop&, const Block& block, bool correct) {
    State& s = *state;
    if (!correct || !s.freeing) return;
    if (bench.last_path() != 1) {
      s.in_first = false;
      return;
    }
    if (!s.free_cache_seen) {
      s.free_cache_seen = true;
      s.in_first = true;
      s.free_seq = block.seq;
      if (s.cold_since_free == 0)
        fail_once("the first cache block of free phase " + std::to_string(s.round) + " came without a cold hit");
      else
        s.cold_rounds++;
      if (block.start_pc != hot_pc)
        fail_once("the first cache block of free phase " + std::to_string(s.round) + " starts at " +
                  hex(block.start_pc) + ", not at the hot block");
    }
    if (block.seq != s.free_seq) s.in_first = false;
    if (s.in_first) s.cold_uops++;
  };
  bench.on_cycle = [&bench, state, change, kPhase, kRounds, kCtrlOff, kCtrlForced] {
    State& s = *state;
    if (s.changing || s.phase == Phase::kDone) return;
    if (s.phase == Phase::kStart) {
      // Nothing is fetched before UOC_EN is clear, so nothing is built.
      bench.predictor_hold = true;
      s.changing = true;
      bench.write_register(reg::kCtrl, kCtrlOff, [&bench, state](uint64_t, bool) {
        state->phase = Phase::kOff;
        state->changing = false;
        state->commit_at = bench.commit();
        bench.predictor_hold = false;
      });
      return;
    }
    if (bench.commit() < s.commit_at + kPhase) return;
    if (s.phase == Phase::kOff) {
      change(Phase::kForced, kCtrlForced);
    } else if (s.phase == Phase::kForced) {
      s.cold_since_free = 0;
      change(Phase::kFree, kCtrlDefault);
    } else if (s.phase == Phase::kFree && s.free_cache_seen) {
      s.round++;
      if (s.round < kRounds) {
        change(Phase::kForced, kCtrlForced);
      } else {
        s.phase = Phase::kDone;
        s.freeing = false;
        bench.end_trace(bench.commit() + 500);
      }
    }
  };
  bench.execute("power_uoc_bank_legacy");
  banks.print("power_uoc_bank_legacy");
  const State& s = *state;
  std::printf("power_uoc_bank_legacy: UOC_EN clear %" PRIu64 " cycles, %" PRIu64 " clocked, %" PRIu64
              " builds; forced %" PRIu64 " clocked cycles for %" PRIu64 " builds (first round %" PRIu64
              " cycles, %" PRIu64 " builds); %" PRIu64 " free phases opened by a cold hit, %" PRIu64
              " micro-ops in their first cache blocks\n",
              s.off_cycles, s.off_enabled, s.off_builds, s.forced_enabled, s.forced_builds, s.first_enabled,
              s.first_builds, s.cold_rounds, s.cold_uops);
  banks.check();
  if (!s.error.empty()) bench.fail(s.error);
  if (s.round < kRounds) bench.fail("only " + std::to_string(s.round) + " rounds ran");
  if (s.off_cycles == 0) bench.fail("no cycle was checked with UOC_EN clear");
  if (s.off_hits) bench.fail("a block hit with UOC_EN clear");
  if (s.off_builds) bench.fail(std::to_string(s.off_builds) + " entries were built with UOC_EN clear");
  if (s.forced_hits) bench.fail("a block hit with FORCE_LEGACY set");
  if (s.first_builds == 0) bench.fail("nothing was built in the first forced phase");
  if (s.first_enabled == 0) bench.fail("the data banks were never clocked for the first forced phase's builds");
  if (s.forced_enabled > 3 * s.forced_builds)
    bench.fail("the data banks were clocked in " + std::to_string(s.forced_enabled) +
               " forced cycles, more than three lines for each of " + std::to_string(s.forced_builds) + " builds");
  if (s.cold_rounds != kRounds)
    bench.fail(std::to_string(s.cold_rounds) + " of " + std::to_string(kRounds) + " free phases began with a cold hit");
}

// The loop kernel of power.S with planted mispredictions and rename stalls,
// forced to the legacy path and freed at random intervals, so that switches
// back to the micro-op cache meet queued reads, packer back-pressure and
// gated banks in every mix. Every block sent to the cache must find the
// banks clocked in the next cycle, stream mode must keep them clocked, and
// enough cold hits must be delivered from the cache.
void power_uoc_bank_wake(Bench& bench) {
  need_uoc(bench);
  const uint64_t kMinimum = 40;
  const uint64_t kCtrlForced = kCtrlDefault | 0x8;
  Symbols symbols = symbols_of(bench);
  uint64_t kernel = symbol_of(bench, symbols, "pw_kernel");
  Trace trace;
  auto random = std::make_shared<Random>(bench.options.seed * 7919 + 3);
  walk(trace, bench.program, kernel, 60000, [random](uint64_t, uint64_t) { return random->chance(0.85); });
  bench.use_trace(trace);
  bench.options.mispredict = 0.03;
  bench.options.rename_stall = 0.3;

  BankMonitor banks(bench);
  SwitchCount switches;
  struct State {
    bool forced = false;
    bool writing = false;
    uint64_t next = 200;
    uint64_t toggles = 0;
  };
  auto state = std::make_shared<State>();
  banks.on_cold_hit = [&switches] { switches.cold_pending++; };
  bench.on_sample = [&banks, &switches] {
    banks.sample();
    if (banks.flush) switches.flush();
  };
  bench.on_uop = [&bench, &switches](const ModelUop&, const Block& block, bool correct) {
    if (correct) switches.uop(bench.last_path(), block);
  };
  bench.on_cycle = [&bench, state, kCtrlForced] {
    State& s = *state;
    if (s.writing || bench.now() < s.next) return;
    s.writing = true;
    s.forced = !s.forced;
    bench.write_register(reg::kCtrl, s.forced ? kCtrlForced : kCtrlDefault, [&bench, state](uint64_t, bool) {
      state->writing = false;
      state->toggles++;
      state->next = bench.now() + (state->forced ? bench.random.range(30, 200) : bench.random.range(60, 600));
    });
  };
  bench.execute("power_uoc_bank_wake");
  banks.print("power_uoc_bank_wake");
  std::printf("power_uoc_bank_wake: %" PRIu64 " CTRL toggles, %" PRIu64 " switches back to the cache delivered, %" PRIu64
              " of them after a cold hit with %" PRIu64 " micro-ops\n",
              state->toggles, switches.switches, switches.cold_switches, switches.cold_uops);
  banks.check();
  if (banks.cold_hits < kMinimum)
    bench.fail("only " + std::to_string(banks.cold_hits) + " cold hits, " + std::to_string(kMinimum) + " wanted");
  if (switches.cold_switches < kMinimum)
    bench.fail("only " + std::to_string(switches.cold_switches) + " cold hits were delivered from the cache, " +
               std::to_string(kMinimum) + " wanted");
}

// The data bank clock duty of a program. With --commits it runs that
// program's trace as a kernel run does, and otherwise the loop kernel of
// power.S. The monitor's rules hold throughout.
void power_uoc_bank_duty(Bench& bench) {
  std::string name = bench.options.elf;
  size_t slash = name.find_last_of('/');
  if (slash != std::string::npos) name = name.substr(slash + 1);
  if (name.size() > 4 && name.compare(name.size() - 4, 4, ".elf") == 0) name.resize(name.size() - 4);
  if (!bench.options.commits.empty()) {
    std::string error;
    if (!bench.load(error)) bench.fail(error);
  } else {
    Symbols symbols = symbols_of(bench);
    Trace trace;
    auto random = std::make_shared<Random>(bench.options.seed * 104729 + 5);
    walk(trace, bench.program, symbol_of(bench, symbols, "pw_kernel"), 40000,
         [random](uint64_t, uint64_t) { return random->chance(0.9); });
    bench.use_trace(trace);
  }
  BankMonitor banks(bench);
  bench.on_sample = [&banks] { banks.sample(); };
  bench.execute("power_uoc_bank_duty");
  banks.print(name.c_str());
  banks.check();
  if (bench.options.uoc && banks.hits == 0) bench.fail("no block was sent to the micro-op cache");
  if (!bench.options.uoc && banks.enabled_cycles[0] + banks.enabled_cycles[1] != 0)
    bench.fail("the data banks were clocked with the micro-op cache off");
}

// DATA BANKS AFTER UOC_EN IS CLEARED
// The one-window loop at 0x130000 streams from the micro-op cache for 200
// blocks in a row. Then the predictor stops, the front end drains and CTRL
// is written with GATE_EN alone. With no further block the banks must gate
// and STATUS [0] must clear, and both must stay so through a long idle
// stretch and the legacy blocks that follow it.
void power_uoc_bank_off(Bench& bench) {
  need_uoc(bench);
  const uint64_t kStreak = 200;
  const uint64_t kIdle = 2000;
  const uint64_t kReadEvery = 50;
  Symbols symbols = symbols_of(bench);
  bench.use_trace(always_taken(bench, symbol_of(bench, symbols, "bank_loop"), 8 * 4000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0;

  enum class Phase { kWarm, kDrain, kWrite, kIdle, kLegacy };
  struct State : BankOff {
    using BankOff::BankOff;
    Phase phase = Phase::kWarm;
    uint64_t status_before = 0;
    uint64_t legacy_after = 0;
  };
  auto state = std::make_shared<State>(bench, "power_uoc_bank_off");
  state->watch();
  state->count_taken();

  bench.on_uop = [state](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    unsigned path = s.uop(uop, block, correct);
    if (!path && s.phase == Phase::kLegacy) s.legacy_after++;
  };
  bench.on_cycle = [&bench, state, kStreak, kIdle, kReadEvery] {
    State& s = *state;
    switch (s.phase) {
      case Phase::kWarm:
        if (!s.warmed(kStreak)) break;
        bench.predictor_hold = true;
        s.phase = Phase::kDrain;
        break;
      case Phase::kDrain:
        if (!s.drained()) break;
        s.phase = Phase::kWrite;
        bench.read_register(reg::kStatus, [state](uint64_t value, bool) { state->status_before = value; });
        s.clear_uoc([&bench, state] {
          state->next_read = bench.now() + kGateBound;
          state->phase = Phase::kIdle;
        });
        break;
      case Phase::kIdle:
        if (bench.now() >= s.response + kIdle) {
          s.phase = Phase::kLegacy;
          bench.predictor_hold = false;
          bench.end_trace(0, 400);
          break;
        }
        s.read_status(kReadEvery);
        break;
      default:
        break;
    }
  };

  State& s = *state;
  s.execute();
  s.window.close();
  s.print();
  std::printf("power_uoc_bank_off: STATUS read %s before the write, %" PRIu64
              " legacy micro-ops after the idle stretch\n",
              hex(s.status_before).c_str(), s.legacy_after);
  if (s.phase != Phase::kLegacy)
    bench.fail("the loop never streamed " + std::to_string(kStreak) + " blocks from the cache");
  if (!(s.status_before & 1)) bench.fail("STATUS read " + hex(s.status_before) + " after the hits, not in stream mode");
  if (!s.error.empty()) bench.fail(s.error);
  s.check();
  if (s.window.reads == 0) bench.fail("no STATUS read was judged");
  if (s.legacy_after == 0) bench.fail("no legacy block came after the idle stretch");
}

// The same loop, with UOC_EN cleared while hits are still being read. Rename
// is held until the queue is full and reads wait behind it, the predictor
// stops and CTRL is written with GATE_EN alone, and rename is let go 0 to 20
// cycles after the response. Blocks the FTQ still holds then go to the
// legacy path. The banks must gate once rename has taken the last micro-op
// from the cache, and stay so through an idle stretch, before UOC_EN is set
// again and the loop streams for the next round.
void power_uoc_bank_off_reads(Bench& bench) {
  need_uoc(bench);
  const unsigned kRounds = 6;
  const uint64_t kStreak = 64;
  const uint64_t kIdle = 400;
  const uint64_t kReadEvery = 37;
  const uint64_t kQueue = 48;
  const uint64_t kStall[kRounds] = {12, 20, 28, 36, 44, 52};  // rename held before the write
  const uint64_t kLetGo[kRounds] = {0, 3, 6, 10, 15, 20};     // and after its response
  Symbols symbols = symbols_of(bench);
  bench.use_trace(always_taken(bench, symbol_of(bench, symbols, "bank_loop"), 8 * 20000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;

  enum class Phase { kWarm, kStall, kWrite, kHeld, kDrain, kIdle, kSet, kDone };
  struct State : BankOff {
    using BankOff::BankOff;
    Phase phase = Phase::kWarm;
    uint64_t until = 0;
    uint64_t after = 0;  // micro-ops from the cache taken after the response, this round
    uint64_t rounds_with_reads = 0, rounds_beyond_queue = 0, most_after = 0;
  };
  auto state = std::make_shared<State>(bench, "power_uoc_bank_off_reads");
  state->watch();
  state->count_taken();

  bench.on_uop = [state](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    unsigned path = s.uop(uop, block, correct);
    if (path && s.window.open) s.after++;
  };
  bench.on_cycle = [&bench, state, kRounds, kStreak, kIdle, kReadEvery, kQueue, &kStall, &kLetGo] {
    State& s = *state;
    switch (s.phase) {
      case Phase::kWarm:
        if (!s.warmed(kStreak)) break;
        bench.rename_hold = true;
        s.until = bench.now() + kStall[s.round];
        s.phase = Phase::kStall;
        break;
      case Phase::kStall:
        if (bench.now() < s.until) break;
        bench.predictor_hold = true;
        s.phase = Phase::kWrite;
        s.clear_uoc([&bench, state, &kLetGo] {
          State& s = *state;
          s.until = bench.now() + kLetGo[s.round];
          s.after = 0;
          s.phase = Phase::kHeld;
        });
        break;
      case Phase::kHeld:
        if (bench.now() < s.until) break;
        bench.rename_hold = false;
        s.phase = Phase::kDrain;
        break;
      case Phase::kDrain:
        if (!s.drained()) break;
        if (s.after) s.rounds_with_reads++;
        if (s.after > kQueue) s.rounds_beyond_queue++;
        s.most_after = std::max(s.most_after, s.after);
        s.until = bench.now() + kIdle;
        s.next_read = bench.now();
        s.phase = Phase::kIdle;
        break;
      case Phase::kIdle:
        if (bench.now() >= s.until && !s.reading) {
          s.phase = Phase::kSet;
          s.set_uoc([&bench, state, kRounds] {
            State& s = *state;
            bench.predictor_hold = false;
            s.phase = s.next_round(kRounds) ? Phase::kWarm : Phase::kDone;
          });
          break;
        }
        s.read_status(kReadEvery);
        break;
      default:
        break;
    }
  };

  State& s = *state;
  s.execute();
  s.print();
  std::printf("power_uoc_bank_off_reads: %u rounds, %" PRIu64 " with micro-ops from the cache taken after the write's "
              "response, %" PRIu64 " with more than the queue holds, at most %" PRIu64 "\n",
              s.round, s.rounds_with_reads, s.rounds_beyond_queue, s.most_after);
  if (s.round < kRounds) bench.fail("only " + std::to_string(s.round) + " rounds ran");
  if (!s.error.empty()) bench.fail(s.error);
  s.check();
  if (s.rounds_with_reads < kRounds)
    bench.fail("only " + std::to_string(s.rounds_with_reads) + " rounds cleared UOC_EN with hits still to deliver");
  if (s.window.judged_windows < kRounds || s.window.reads == 0)
    bench.fail("a stretch with UOC_EN clear was not judged");
}

// UOC_EN cleared and set again 1 to 12 cycles after the response, with the
// predictor stopped in between. Rounds alternate between a clear while
// blocks are still in flight and a clear once the front end has drained.
// Once the second write is answered the loop resumes, and its first block
// must hit. The banks are judged wherever the bound falls before the second
// response, which takes a drained round with a gap of 3 cycles or more.
void power_uoc_bank_off_on(Bench& bench) {
  need_uoc(bench);
  const unsigned kRounds = 24;
  const uint64_t kStreak = 64;
  Symbols symbols = symbols_of(bench);
  bench.use_trace(always_taken(bench, symbol_of(bench, symbols, "bank_loop"), 8 * 20000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;

  enum class Phase { kWarm, kDrain, kClear, kCleared, kSet, kResume, kDone };
  struct State : BankOff {
    using BankOff::BankOff;
    Phase phase = Phase::kWarm;
    uint64_t set_at = 0;
    uint64_t set_response = 0;
    uint64_t hits_again = 0;
  };
  auto state = std::make_shared<State>(bench, "power_uoc_bank_off_on");
  state->watch();
  state->count_taken();

  bench.on_uop = [state, kRounds](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    unsigned path = s.uop(uop, block, correct);
    if (s.phase != Phase::kResume || !correct || block.taken_cycle <= s.set_response) return;

    // First block taken after UOC_EN is set again
    if (path)
      s.hits_again++;
    else
      s.fail_once("the first block after UOC_EN was set again in round " + std::to_string(s.round) + " (" +
                  hex(block.start_pc) + ", seq " + std::to_string(block.seq) + ") came from the legacy path");
    s.phase = s.next_round(kRounds) ? Phase::kWarm : Phase::kDone;
  };
  bench.on_cycle = [&bench, state, kStreak] {
    State& s = *state;
    switch (s.phase) {
      case Phase::kWarm:
        if (!s.warmed(kStreak)) break;
        bench.predictor_hold = true;
        s.phase = s.round % 2 ? Phase::kDrain : Phase::kClear;
        break;
      case Phase::kDrain:
        if (s.drained()) s.phase = Phase::kClear;
        break;
      case Phase::kClear:
        s.phase = Phase::kCleared;
        s.set_at = ~uint64_t(0);
        s.clear_uoc([&bench, state] { state->set_at = bench.now() + 1 + state->round / 2; });
        break;
      case Phase::kCleared:
        if (bench.now() < s.set_at) break;
        s.phase = Phase::kSet;
        s.set_uoc([&bench, state] {
          state->set_response = bench.now();
          state->phase = Phase::kResume;
          bench.predictor_hold = false;
        });
        break;
      default:
        break;
    }
  };

  State& s = *state;
  s.execute();
  s.print();
  std::printf("power_uoc_bank_off_on: %u rounds, the loop hit again at once in %" PRIu64 "\n", s.round, s.hits_again);
  if (s.round < kRounds) bench.fail("only " + std::to_string(s.round) + " rounds ran");
  if (!s.error.empty()) bench.fail(s.error);
  s.check();
  if (s.window.judged_windows == 0) bench.fail("no stretch with UOC_EN clear lasted past the bound");
}

// A hit that leaves a dangling halfword, then UOC_EN cleared before the
// next sequential block. carry_head streams from the cache and hands its
// last halfword, the first half of carry_straddler, to the block after it,
// which the predictor sends only once the write is answered, so that block
// goes to the legacy path. The straddler must be delivered once, from the
// legacy path, and the banks must gate as in power_uoc_bank_off. The write
// follows the head's first micro-op from the cache by 0 to 3 cycles, and
// the predictor resumes 0 or 8 cycles after the response. UOC_EN is set
// again after a few legacy passes, and the next round waits for the loop
// to stream.
void power_uoc_bank_off_carry(Bench& bench) {
  need_uoc(bench);
  const unsigned kRounds = 8;
  const uint64_t kStreak = 16;
  const uint64_t kLegacyBlocks = 12;
  Symbols symbols = symbols_of(bench);
  uint64_t head = symbol_of(bench, symbols, "carry_head");
  uint64_t straddler = symbol_of(bench, symbols, "carry_straddler");
  uint64_t tail = (straddler + 2) & ~uint64_t(31);
  bench.use_trace(always_taken(bench, head, 10 * 20000));
  bench.options.mispredict = 0;
  bench.options.rename_stall = 0.2;

  enum class Phase { kWarm, kArm, kHeld, kWait, kWrite, kRelease, kTail, kLegacy, kSet, kDone };
  struct State : BankOff {
    using BankOff::BankOff;
    Phase phase = Phase::kWarm;
    unsigned head_seq = 0;
    uint64_t hold_cycle = 0;
    uint64_t until = 0;
    unsigned tail_seq = 0;
    bool tail_seen = false;
    unsigned straddlers = 0;  // micro-ops at the straddler's PC since the head's hit
    uint64_t legacy_blocks = 0;
    uint64_t retries = 0;
    uint64_t carried = 0;  // rounds whose straddler came once from the legacy path
  };
  auto state = std::make_shared<State>(bench, "power_uoc_bank_off_carry");
  state->watch();

  // The head is held alone in the FTQ. When the predictor sends the head and
  // the block after it in one cycle, the hold is dropped and the next pass
  // is tried.
  bench.on_taken = [&bench, state, head, tail](const Block& block) {
    State& s = *state;
    if (!block.correct) return;
    if (s.phase == Phase::kHeld && block.start_pc == tail && block.taken_cycle == s.hold_cycle) {
      bench.predictor_hold = false;
      s.phase = Phase::kArm;
      s.retries++;
      return;
    }
    if (s.phase == Phase::kArm && block.start_pc == head) {
      bench.predictor_hold = true;
      s.head_seq = block.seq;
      s.hold_cycle = block.taken_cycle;
      s.phase = Phase::kHeld;
    }
  };
  bench.on_uop = [&bench, state, head, straddler, tail](const ModelUop& uop, const Block& block, bool correct) {
    State& s = *state;
    unsigned path = s.uop(uop, block, correct);
    if (!correct) return;
    if (uop.pc == straddler) s.straddlers++;

    if (s.phase == Phase::kHeld && block.seq == s.head_seq) {
      if (!path) {
        // The head missed in this pass, so the case is tried again.
        bench.predictor_hold = false;
        s.retries++;
        s.phase = Phase::kArm;
        return;
      }
      s.straddlers = 0;
      s.until = bench.now() + s.round % 4;
      s.phase = Phase::kWait;
      return;
    }
    if (s.phase == Phase::kTail && block.start_pc == tail && !s.tail_seen) {
      s.tail_seen = true;
      s.tail_seq = block.seq;
      if (path)
        s.fail_once("the block after the head came from the micro-op cache with UOC_EN clear, round " +
                    std::to_string(s.round));
      if (uop.pc != straddler)
        s.fail_once("the block after the head began with " + uop.str() + ", not the straddler at " + hex(straddler));
    }
    if (s.phase == Phase::kTail && s.tail_seen && block.seq != s.tail_seq) {
      if (s.straddlers == 1 && block.start_pc == head)
        s.carried++;
      else
        s.fail_once("round " + std::to_string(s.round) + " delivered " + std::to_string(s.straddlers) +
                    " micro-ops at the straddler's PC between the head's hit and the next head");
      s.legacy_blocks = 0;
      s.phase = Phase::kLegacy;
    }
    if (s.phase == Phase::kLegacy && !path && uop.pc == head) s.legacy_blocks++;
  };
  bench.on_cycle = [&bench, state, kRounds, kStreak, kLegacyBlocks] {
    State& s = *state;
    switch (s.phase) {
      case Phase::kWarm:
        if (s.warmed(kStreak)) s.phase = Phase::kArm;
        break;
      case Phase::kWait:
        if (bench.now() < s.until) break;
        s.phase = Phase::kWrite;
        s.clear_uoc([&bench, state] {
          State& s = *state;
          s.until = bench.now() + (s.round < 4 ? 0 : 8);
          s.phase = Phase::kRelease;
        });
        break;
      case Phase::kRelease:
        if (bench.now() < s.until) break;
        bench.predictor_hold = false;
        s.tail_seen = false;
        s.phase = Phase::kTail;
        break;
      case Phase::kLegacy:
        if (s.legacy_blocks < kLegacyBlocks) break;
        s.phase = Phase::kSet;
        s.set_uoc([state, kRounds] { state->phase = state->next_round(kRounds) ? Phase::kWarm : Phase::kDone; });
        break;
      default:
        break;
    }
  };

  State& s = *state;
  s.execute();
  s.print();
  std::printf("power_uoc_bank_off_carry: %u rounds, %" PRIu64 " with the straddler delivered once from the legacy "
              "path, %" PRIu64 " passes tried again\n",
              s.round, s.carried, s.retries);
  if (!s.error.empty()) bench.fail(s.error);
  if (s.round < kRounds) bench.fail("only " + std::to_string(s.round) + " rounds ran");
  if (s.carried < kRounds) bench.fail("only " + std::to_string(s.carried) + " rounds carried the straddler over");
  s.check();
}

}  // namespace harness
