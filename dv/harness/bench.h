#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtk_frontend.h"
#include "tk_model.h"
#include "tk_program.h"
#include "trace.h"
#include "verilated.h"

namespace harness {

// How a planted misprediction is made. The stress model sends a block to a
// random halfword or ends it at one. The branch model mispredicts a
// conditional branch, an indirect jump or a return, and the wrong path then
// follows the code.
enum class MispredictModel { kStress, kBranch };

struct Options {
  std::string elf;
  std::string commits;
  std::string test;
  bool uoc = true;
  double mispredict = 0;
  MispredictModel mispredict_model = MispredictModel::kStress;
  unsigned l2_latency = 20;
  double rename_stall = 0;
  uint64_t seed = 1;
  double snoop_rate = 0;
  double fill_error_rate = 0;  // share of blocks that will miss whose fill gets an error beat
  bool fence_i = false;
  double parity_inject = 0;
  uint64_t max_cycles = 0;
  bool legacy_ipc = false;
  bool uoc_rate = false;  // full-rate neighbours, prints micro-ops per cycle from the cache
  bool monitors = true;   // the simulation-only mon_*_o outputs are driven
  bool verbose = false;
};

struct Translation {
  uint64_t ppn = 0;
  unsigned fault = kFaultNone;
};

// REGISTER MAP
namespace reg {
constexpr uint16_t kCtrl = 0x000;
constexpr uint64_t kCtrlReset = 0x7;
constexpr uint64_t kCtrlUocEnable = 1;
constexpr uint64_t kCtrlForceLegacy = 8;
constexpr uint16_t kPower = 0x008;
constexpr uint16_t kFilter = 0x010;
constexpr uint16_t kWdog = 0x018;
constexpr uint16_t kBkpt0 = 0x020;
constexpr uint16_t kStatus = 0x040;
constexpr uint16_t kErrinfo = 0x048;
constexpr uint16_t kUopsUoc = 0x080;
constexpr uint16_t kUopsLegacy = 0x088;
constexpr uint16_t kInsts = 0x090;
constexpr uint16_t kIcDataReads = 0x098;
constexpr uint16_t kUocLookups = 0x0a0;
constexpr uint16_t kUocHits = 0x0a8;
constexpr uint16_t kUocBuilds = 0x0b0;
constexpr uint16_t kUocAborts = 0x0b8;
constexpr uint16_t kParityErrors = 0x0c0;
constexpr uint16_t kSnoopHits = 0x0c8;
constexpr uint16_t kResyncs = 0x0d0;
constexpr uint16_t kWdogTrips = 0x0d8;
constexpr uint16_t kGatedCycles = 0x0e0;
constexpr uint16_t kCycles = 0x0e8;
constexpr uint16_t kUocLines = 0x0f0;
constexpr uint16_t kUocBankReads = 0x0f8;
constexpr uint16_t kUocNoCut = 0x100;
constexpr uint16_t kLastCounter = kUocNoCut;
constexpr uint64_t kBkptEnable = uint64_t(1) << 63;
constexpr uint64_t kBkptAddressMask = ((uint64_t(1) << 39) - 1) & ~uint64_t(1);
}  // namespace reg

// A fetch block as the predictor offers it, and what the testbench knows
// about it once the FTQ takes it.
struct Block {
  uint64_t start_pc = 0;
  unsigned end_hw = 15;
  bool taken = false;
  uint64_t next_pc = 0;
  Context context;
  bool correct = false;  // its first instructions are on the correct path
  bool leaves = false;   // the correct path stops at cend inside it
  size_t cbegin = 0;
  size_t cend = 0;
  const char* kind = "";

  unsigned seq = 0;
  uint64_t uid = 0;
  uint64_t taken_cycle = 0;
  unsigned fault = kFaultNone;
  bool fill_error = false;
  uint64_t line = 0;  // PA line of its window
  size_t uops = 0;    // expected micro-ops
  bool carry = false;       // sequential with a straddler from the block before
  bool bkpt_armed = false;  // an armed address lies in [start - 2, end]
  int path = -1;            // path of its first micro-op taken
};

// An instruction of a correct-path block, by commit index and halfwords in
// its window (first is -1 for a straddler carried in).
struct Span {
  size_t index;
  int first;
  int last;
};

// Micro-op cache key of a block: window, context, start, end and carry-in.
struct BlockKey {
  uint64_t window = 0;
  uint16_t asid = 0;
  bool xlate = false;
  unsigned start = 0, end = 0;
  bool carry = false;

  bool operator<(const BlockKey& other) const;
};
BlockKey key_of(const Block& block);
// The key of the entry that serves a block, which leaves the end out
BlockKey entry_key_of(const Block& block);

enum class LineState { kAbsent, kPresent, kMaybe };

class Bench {
 public:
  Bench(const Options& options, int argc, char** argv);
  ~Bench();

  // SETUP
  bool load(std::string& error);  // ELF and commit trace from the options
  void load_elf_only(const std::string& elf);
  void use_trace(const Trace& trace);
  void add_shadow(uint64_t seed);  // second design in lockstep, outputs compared

  // RUNNING
  int run(const std::string& name);      // execute, then print the summary
  void execute(const std::string& name);  // reset, run the trace to its end, check counters
  void begin(const std::string& name);    // reset and start the predictor
  bool done() const { return done_; }
  void resume();                          // the predictor restarts at the oldest entry not retired
  void summary();
  std::vector<Block> plan(size_t count);  // correct-path blocks from the start, no mispredictions
  // Inserts a trace entry at index at, which rename has not reached, and
  // moves every index the predictor and the FTQ mirror hold.
  void insert_entry(size_t at, uint64_t pc, unsigned length, const Special& special);
  // Ends the trace tail entries past rename, but never below minimum entries
  // and never inside what the predictor has walked. A test runs on a long
  // trace and calls this once it has what it needs.
  void end_trace(size_t minimum, size_t tail = 1000);
  void reset(unsigned cycles, const std::function<void()>& before_release = {});
  void cycle();
  void cycles(unsigned count) {
    for (unsigned i = 0; i < count; i++) cycle();
  }
  void run_until(const std::function<bool()>& condition, uint64_t limit, const char* what);
  [[noreturn]] void fail(const std::string& message);
  void note(const std::string& message);

  // NEIGHBOURS FOR DIRECTED TESTS
  void read_register(uint16_t address, std::function<void(uint64_t, bool)> done);
  void write_register(uint16_t address, uint64_t data, std::function<void(uint64_t, bool)> done = {});
  uint64_t read_register_now(uint16_t address, bool* error = nullptr);
  bool write_register_now(uint16_t address, uint64_t data);  // returns the error bit
  void request_fence_i(std::function<void()> done = {});
  void request_sfence(bool all, uint16_t asid, std::function<void()> done = {});
  void send_snoop(uint64_t line, std::function<void()> accepted = {},
                  std::function<void()> acked = {});
  bool snoop_busy() const { return snoop_pending_ || snoop_open_; }
  bool snoop_open() const { return snoop_open_; }
  bool fence_open() const { return fence_phase_ == Phase::kWait; }
  bool sfence_open() const { return sfence_phase_ == Phase::kWait; }
  bool fence_idle() const { return fence_phase_ == Phase::kIdle; }
  bool register_open() const { return reg_accepted_; }
  // UOC_EN set and FORCE_LEGACY clear, from the last CTRL write taken
  bool uoc_allowed() const { return (ctrl_ & reg::kCtrlUocEnable) && !(ctrl_ & reg::kCtrlForceLegacy); }
  void arm_fill_error(uint64_t line, unsigned beat);  // next request of the line
  void redirect_now();  // rename redirects to the oldest instruction not retired
  void push_step(std::function<bool()> step) { steps_.push_back(std::move(step)); }

  // STATE DIRECTED TESTS READ AND SET
  Options options;
  Random random;
  tk::Program program;  // VA view of the ELF
  tk::Program memory;   // L2 contents by PA
  Trace trace;
  Model model;
  std::function<Translation(const Context&, uint64_t vpn)> translate;
  std::function<void()> on_cycle;
  std::function<void()> on_sample;  // after the inputs are driven, before the clock edge
  std::function<void(Block&)> on_block;
  std::function<void(const Block&)> on_taken;  // after the model has read the block
  std::function<void(const ModelUop&, const Block&, bool correct)> on_uop;
  std::function<void(const ModelUop&, const Block&, unsigned path)> on_delivery;  // before any check
  std::function<int(const char* name, int row, int width)> upset_hook;
  std::function<uint64_t()> wrong_path_target;  // replaces the random target of a misprediction
  // Plants a taken prediction ending at the returned halfword of a correct
  // block, or nothing when it returns -1
  std::function<int(const Block&)> plant_end;

  uint64_t now() const { return cycle_; }
  size_t commit() const { return commit_; }
  bool finished() const { return finished_; }
  bool diverged() const { return diverged_; }
  bool trapped() const { return trapped_; }
  bool rename_hold = false;      // uop_ready_i low
  bool predictor_hold = false;   // no blocks offered
  bool l2_hold = false;          // no fill beats
  bool check_counters = true;
  bool stop_after_special = false;  // no wrong-path blocks after a trap or redirect point
  bool trap_ready = false;          // rename stays ready while a trap waits for its redirect
  bool retry_faults = false;        // a translation fault the trace does not list is retried
  double ack_ready = 0.7;
  unsigned mispredict_partial = 0;  // percent of planted mispredictions that are partial
  unsigned itlb_latency = 4;
  double itlb_ready = 0.85;
  double l2_ready = 0.8;
  double offer_rate = 0.9;
  unsigned redirect_delay = 8;
  uint64_t watchdog = 20000;

  Vtk_frontend& dut() { return *top_; }
  const std::deque<Block>& live() const { return live_; }
  const Block* live_block(unsigned seq) const;
  uint64_t resyncs() const { return resyncs_; }
  uint64_t redirects() const { return redirects_; }
  uint64_t flips() const { return flips_; }
  uint64_t l2_requests(uint64_t line) const;
  uint64_t l2_request_total() const { return l2_request_total_; }
  struct FillView {
    uint64_t line;
    unsigned beats;
    bool poisoned;
  };
  std::vector<FillView> l2_outstanding() const;
  uint64_t blocks_taken() const { return blocks_taken_; }
  uint64_t taken_uops() const { return uops_taken_[0] + uops_taken_[1]; }
  uint64_t last_resync_cycle() const { return last_resync_cycle_; }
  unsigned last_path() const { return last_path_; }  // path of the micro-op passed to on_uop
  uint64_t uops_from_cache() const { return uops_taken_[1]; }
  uint64_t uops_from_legacy() const { return uops_taken_[0]; }
  uint64_t uoc_lines_needed() const { return uoc_lines_needed_; }
  // Final register values, read through the register port at the end of a
  // run with counter checks.
  uint64_t final_register(uint16_t address) const;
  uint64_t last_ack_cycle() const { return last_ack_cycle_; }
  std::map<unsigned, uint64_t> exceptions_seen;  // by exc code
  std::map<unsigned, uint64_t> fused_seen;       // by fuse kind
  uint64_t partial_seen = 0;

  uint64_t pa_of(const Context& context, uint64_t va) const;
  uint64_t line_of(const Context& context, uint64_t va) const { return pa_of(context, va) >> 6; }
  int upset(const char* name, int row, int width);
  static Bench* instance;
  static bool is_icache_data(const std::string& name);

 private:
  struct Fill {
    uint64_t line = 0;
    uint64_t due[2] = {0, 0};
    unsigned beats = 0;
    bool poisoned = false;
    bool snooped = false;  // requested while a snoop of its line was open, so it may be poisoned
    bool fenced = false;  // outstanding at a fence.i, so never installed
    bool error_any = false;
    int error_beat = -1;
    uint64_t accept = 0;
    uint64_t generation = 0;  // snoops of its line that L2 had taken when it took the request
  };
  struct ItlbAnswer {
    uint64_t due = 0;
    uint32_t ppn = 0;
    unsigned fault = 0;
  };
  struct RegAccess {
    bool write = false;
    uint16_t address = 0;
    uint64_t data = 0;
    std::function<void(uint64_t, bool)> done;
  };
  struct Outputs {
    bool pred_ready, resync_valid;
    uint64_t resync_pc;
    bool itlb_req_valid, itlb_xlate;
    uint32_t itlb_vpn;
    uint16_t itlb_asid;
    bool l2_req_valid;
    uint64_t l2_req_line;
    bool snoop_ready, snoop_ack_valid;
    unsigned uop_valid;
    uint32_t uop_words[(6 * kUopBits + 31) / 32];  // uop_o as it was before the edge
    bool fencei_ready, fencei_done, sfence_ready, sfence_done;
    bool reg_ready, reg_resp_valid, reg_resp_error;
    uint64_t reg_rdata;
  };
  struct Inputs {
    unsigned pred_valid = 0;
    bool uop_ready = false, redirect = false;
    uint64_t redirect_pc = 0;
    Context redirect_context;
    bool itlb_ready = false, itlb_resp = false;
    bool l2_ready = false, fill = false, snoop = false, ack_ready = false;
    bool fencei = false, sfence = false, reg_valid = false;
  };

  void drive();
  void sample();
  void check_outputs();
  void update();
  void flush();
  void compare_shadow();

  // predictor
  void restart_correct(size_t commit);
  void restart_wrong(uint64_t pc);
  void fill_predictor();
  Block next_block();
  Block correct_block(size_t& commit, uint64_t& start, bool plant, std::vector<Span>* spans_out = nullptr);
  void prepare_branch_model();
  struct BranchPoint {
    size_t span = 0;
    Flow flow;
    std::vector<uint64_t> targets;  // other targets of an indirect jump
  };
  std::vector<BranchPoint> branch_points(const Block& block, const std::vector<Span>& spans) const;
  void plant_branch(Block& block, const std::vector<Span>& spans);
  Block predicted_wrong_block();
  uint32_t code_at(const Context& context, uint64_t va) const;
  uint64_t wrong_target(uint64_t near, uint64_t avoid_a, uint64_t avoid_b);
  void take_block(Block block);

  // rename
  void take_uop(const ModelUop& uop, unsigned path, unsigned slot);
  void commit_check(const ModelUop& uop, const Block& block);
  void wrong_path(const Block& block, const ModelUop& uop);
  void diverge(const char* why);
  void enter_special(size_t index);
  void redirect_after_trap(const Context& next);
  bool retried_fault(const ModelUop& uop, const Block& block) const;
  void schedule_redirect(uint64_t pc, const Context& context, uint64_t delay);
  void start_finish();
  void check_final_registers();
  void close_hit_run();
  void print_measurements();

  // neighbours
  void itlb_update();
  void l2_update();
  void regs_update();
  void maintenance_update();
  void random_snoop();
  void draw_fill_error(Block& block);
  void fill_complete(const Fill& fill);

  // stale delivery
  struct LineTag {
    uint64_t line = 0;
    uint64_t generation = 0;
  };
  struct Fetched {
    uint64_t uid = 0;
    BlockKey key;
    std::vector<LineTag> tags;  // the block's own line first
  };
  void watch_generations();
  void check_generation(const ModelUop& uop, const Block& block, unsigned path);
  uint64_t bytes_generation(uint64_t line) const;
  LineState line_state(uint64_t line) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtk_frontend> top_;
  std::unique_ptr<VerilatedContext> shadow_context_;
  std::unique_ptr<Vtk_frontend> shadow_;
  std::string name_;

  uint64_t cycle_ = 0;
  uint64_t reset_release_ = 0;
  bool in_reset_ = false;
  bool first_after_reset_ = false;
  Outputs out_{};
  Inputs in_{};
  std::deque<std::string> history_;

  // predictor
  enum class Mode { kIdle, kCorrect, kWrong };
  Mode mode_ = Mode::kIdle;
  size_t predict_commit_ = 0;
  uint64_t predict_start_ = 0;
  uint64_t wrong_pc_ = 0;
  Mode restart_mode_ = Mode::kIdle;  // where the predictor last restarted
  uint64_t restart_pc_ = 0;
  Context predict_context_;
  std::deque<Block> offered_;
  uint64_t exec_low_ = 0, exec_high_ = 0;

  // branch model of planted mispredictions
  bool branch_ready_ = false;
  IndirectTargets indirect_;
  double branch_draw_ = 0;         // probability among blocks that can be mispredicted
  double branch_eligible_ = 0;     // share of such blocks in the whole trace
  uint64_t branch_blocks_ = 0, branch_planted_ = 0;
  bool branch_resume_ = false;     // the planted block set where its wrong path goes on
  uint64_t branch_start_ = 0, branch_first_ = 0;
  uint64_t wrong_first_ = 0;       // first instruction of the next wrong-path block
  size_t wrong_commit_ = 0;        // indirect jumps go where they last went before this commit

  // FTQ mirror
  std::deque<Block> live_;
  std::deque<ModelUop> expected_;
  unsigned next_seq_ = 0;
  uint64_t next_uid_ = 1;
  bool leave_live_ = false;
  size_t leave_commit_ = 0;
  uint64_t blocks_taken_ = 0;
  uint64_t blocks_since_reset_ = 0;

  // rename
  size_t commit_ = 0;
  bool diverged_ = false;
  bool trapped_ = false;
  bool fault_stop_ = false;
  std::string fault_taken_;  // the fault micro-op that stopped delivery
  bool finished_ = false;
  bool done_ = false;
  uint64_t redirect_due_ = 0;
  bool redirect_pending_ = false;
  uint64_t redirect_target_ = 0;
  Context redirect_context_;
  Context context_now_, context_before_;
  uint64_t last_redirect_cycle_ = 0;
  std::deque<std::function<bool()>> steps_;
  uint64_t last_take_cycle_ = 0;
  uint64_t last_progress_cycle_ = 0;
  uint64_t uops_taken_[2] = {0, 0};
  unsigned last_path_ = 0;
  uint64_t insts_taken_ = 0;
  uint64_t uops_discarded_ = 0;
  uint64_t redirects_ = 0;
  uint64_t divergences_ = 0;
  uint64_t resyncs_ = 0;
  uint64_t resyncs_with_redirect_ = 0;
  uint64_t last_resync_cycle_ = 0;
  uint64_t first_offer_cycle_ = 0;
  uint64_t last_commit_cycle_ = 0;
  std::map<uint16_t, uint64_t> final_registers_;

  // ITLB
  std::deque<ItlbAnswer> itlb_answers_;
  uint64_t itlb_last_due_ = 0;
  uint64_t itlb_lookups_ = 0;

  // L2
  std::deque<Fill> fills_;
  std::map<uint64_t, unsigned> fill_errors_;  // line to beat
  std::set<uint64_t> drawn_errors_;           // lines of fill_errors_ drawn at random
  uint64_t fill_errors_drawn_ = 0;
  std::unordered_map<uint64_t, uint64_t> l2_requests_;
  uint64_t l2_request_total_ = 0;
  std::unordered_map<uint64_t, LineState> lines_;
  std::map<unsigned, std::set<uint64_t>> set_lines_;
  bool snoop_pending_ = false, snoop_open_ = false;
  uint64_t snoop_line_ = 0;
  uint64_t snoop_accept_ = 0;
  bool snoop_fill_seen_ = false;
  std::set<uint64_t> snoop_candidates_;
  std::function<void()> snoop_accepted_, snoop_acked_;
  std::set<uint64_t> stale_uids_;
  std::set<std::pair<uint64_t, uint64_t>> stale_lines_;  // block uid and snooped line
  uint64_t last_ack_cycle_ = 0;
  uint64_t snoops_ = 0, snoop_hits_min_ = 0, snoop_hits_max_ = 0;
  bool fence_window_ = false;

  // registers and maintenance
  std::deque<RegAccess> reg_queue_;
  bool reg_accepted_ = false;
  uint64_t reg_accept_cycle_ = 0;
  uint64_t reg_request_cycle_ = 0;
  bool reg_saw_resync_ = false;
  struct BkptUpdate {
    int index;
    bool enable;
    uint64_t address;
  };
  std::vector<BkptUpdate> bkpt_pending_;
  enum class Phase { kIdle, kRequest, kWait };
  Phase fence_phase_ = Phase::kIdle, sfence_phase_ = Phase::kIdle;
  uint64_t fence_since_ = 0, sfence_since_ = 0;
  bool fence_saw_resync_ = false;
  bool sfence_all_ = false;
  uint16_t sfence_asid_ = 0;
  std::function<void()> fence_done_, sfence_done_;

  // Generations of each PA line: L2 advances a line's generation when it
  // takes a snoop of it, and a fill carries the generation of its request.
  std::unordered_map<uint64_t, uint64_t> generation_, acked_generation_, bytes_generation_;
  uint64_t snoop_generation_ = 0;
  Fetched fetched_[64];                          // by seq, from the block's window
  std::map<BlockKey, std::vector<LineTag>> entry_tags_;  // by key, from the build of its valid entry
  uint64_t builds_seen_ = 0, builds_seen_at_read_ = 0, last_build_cycle_ = 0;
  uint64_t generation_checks_ = 0;  // micro-ops checked against a snoop already acked

  // parity
  uint64_t flips_ = 0;

  // watchdog and gating settings, and the most trips the ports allow
  uint64_t wdog_limit_ = 1024;
  uint64_t wdog_stall_ = 0;
  uint64_t wdog_bound_ = 0;
  uint64_t sleep_after_ = 16;
  uint64_t ctrl_ = reg::kCtrlReset;

  // micro-op cache measurement
  uint64_t uoc_blocks_ = 0;            // blocks whose micro-ops came from the cache
  std::set<BlockKey> uoc_keys_;        // their entries' keys, without the end
  uint64_t uoc_lines_needed_ = 0;      // lines that hold their micro-ops
  uint64_t ic_read_cycles_ = 0;        // cycles with an instruction cache data macro read
  uint64_t ic_read_macros_ = 0;        // data macro reads
  uint64_t ic_read_last_cycle_ = ~uint64_t(0);
  uint64_t ic_read_cycles_at_read_ = 0, ic_read_macros_at_read_ = 0;
  bool run_open_ = false;              // hit run: cycles taking only cache micro-ops
  uint64_t run_start_ = 0, run_last_ = 0, run_uops_ = 0;
  uint64_t steady_cycles_ = 0, steady_uops_ = 0, steady_runs_ = 0;
};

std::string hex(uint64_t value);
std::string uop_text(const ModelUop& uop, unsigned path);

}  // namespace harness
