#include "bench.h"


#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <tuple>

#include "Vtk_frontend__Dpi.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace harness {

Bench* Bench::instance = nullptr;

namespace {

constexpr unsigned kPredBits = 83;
constexpr unsigned kUopBits = 134;
constexpr uint64_t kVaMask = (uint64_t(1) << 39) - 1;
constexpr size_t kHistory = 48;
constexpr uint64_t kTimeout = 5000;

void set_bits(uint32_t* words, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = low + i;
    uint32_t mask = uint32_t(1) << (bit % 32);
    if ((value >> i) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

bool get_bit(const uint32_t* words, unsigned bit) { return (words[bit / 32] >> (bit % 32)) & 1; }

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%" PRIx64, value);
  return text;
}

// SETUP
Bench::Bench(const Options& options_in, int argc, char** argv)
    : options(options_in), random(options_in.seed), name_(options_in.test) {
  context_ = std::make_unique<VerilatedContext>();
  if (options.test == "random_init") {
    context_->randReset(2);
    context_->randSeed(int(options.seed & 0x7fffffff));
  }
  context_->commandArgs(argc, argv);
#if VM_COVERAGE
  // A second bench of one run is given no arguments, so it writes its
  // counts beside the first bench's.
  static std::string coverage_file;
  if (argc)
    coverage_file = context_->coverageFilename();
  else
    context_->coverageFilename(coverage_file + ".second.dat");
#endif
  top_ = std::make_unique<Vtk_frontend>(context_.get(), "TOP");
  instance = this;

  // Start with reset high so that the first reset is an edge.
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  translate = [](const Context&, uint64_t vpn) {
    Translation result;
    result.ppn = vpn;
    return result;
  };
  if (options.legacy_ipc || options.uoc_rate) {
    options.rename_stall = 0;
    offer_rate = 1;
    itlb_ready = 1;
    l2_ready = 1;
  }
}

Bench::~Bench() {
  top_->final();
  if (shadow_) shadow_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
  instance = nullptr;
}

void Bench::add_shadow(uint64_t seed) {
  shadow_context_ = std::make_unique<VerilatedContext>();
  shadow_context_->randReset(2);
  shadow_context_->randSeed(int(seed & 0x7fffffff));
  shadow_ = std::make_unique<Vtk_frontend>(shadow_context_.get(), "TOP");
  shadow_->clk_i = 0;
  shadow_->rst_ni = 1;
  shadow_->eval();
}

bool Bench::load(std::string& error) {
  if (!tk::load_program(options.elf, options.commits, program, error)) return false;
  memory = program;
  use_trace(trace_from_program(program));
  if (options.fence_i) {
    for (const tk::Patch& patch : program.patches) {
      Special& special = trace.special[patch.commit];
      special.fence_i = true;
      special.name = "fence.i";
      size_t commit = patch.commit;
      special.action = [commit](Bench& bench) {
        for (const tk::Patch& each : bench.program.patches)
          if (each.commit == commit) bench.memory.write(each.address, each.bytes);
        bench.request_fence_i();
      };
    }
  }
  return trace.check(error);
}

void Bench::load_elf_only(const std::string& elf) {
  std::string error;
  if (!tk::load_elf(elf, program, error)) fail(error);
  memory = program;
  exec_low_ = ~uint64_t(0);
  exec_high_ = 0;
  for (const tk::Segment& segment : program.segments) {
    if (!(segment.flags & tk::kSegmentExecute)) continue;
    exec_low_ = std::min(exec_low_, segment.address);
    exec_high_ = std::max(exec_high_, segment.address + segment.size);
  }
}

void Bench::use_trace(const Trace& source) {
  trace = source;
  exec_low_ = ~uint64_t(0);
  exec_high_ = 0;
  for (const tk::Segment& segment : program.segments) {
    if (!(segment.flags & tk::kSegmentExecute)) continue;
    exec_low_ = std::min(exec_low_, segment.address);
    exec_high_ = std::max(exec_high_, segment.address + segment.size);
  }
  if (exec_high_ <= exec_low_) {
    exec_low_ = trace.pc.empty() ? 0x10000 : trace.pc.front();
    exec_high_ = exec_low_ + 0x1000;
  }
  context_now_ = trace.initial;
}

uint64_t Bench::pa_of(const Context& context, uint64_t va) const {
  Translation result = translate(context, (va & kVaMask) >> 12);
  return (result.ppn << 12) | (va & 0xfff);
}

bool BlockKey::operator<(const BlockKey& other) const {
  return std::tie(window, asid, xlate, start, end, carry) <
         std::tie(other.window, other.asid, other.xlate, other.start, other.end, other.carry);
}

BlockKey key_of(const Block& block) {
  BlockKey key;
  key.window = (block.start_pc & kVaMask) >> 5;
  key.asid = block.context.asid;
  key.xlate = block.context.xlate;
  key.start = unsigned((block.start_pc >> 1) & 15);
  key.end = block.taken ? block.end_hw : 15;
  key.carry = block.carry;
  return key;
}

BlockKey entry_key_of(const Block& block) {
  BlockKey key = key_of(block);
  key.end = 0;
  return key;
}

uint64_t Bench::final_register(uint16_t address) const {
  auto found = final_registers_.find(address);
  return found == final_registers_.end() ? 0 : found->second;
}

const Block* Bench::live_block(unsigned seq) const {
  for (const Block& block : live_)
    if (block.seq == seq) return &block;
  return nullptr;
}

uint64_t Bench::l2_requests(uint64_t line) const {
  auto found = l2_requests_.find(line);
  return found == l2_requests_.end() ? 0 : found->second;
}

// REPORTING
void Bench::note(const std::string& message) {
  if (options.verbose) std::printf("%8" PRIu64 " %s\n", cycle_, message.c_str());
  history_.push_back(std::to_string(cycle_) + " " + message);
  if (history_.size() > kHistory) history_.pop_front();
}

void Bench::fail(const std::string& message) {
  std::fflush(stdout);
  std::fprintf(stderr, "recent events:\n");
  for (const std::string& line : history_) std::fprintf(stderr, "  %s\n", line.c_str());
  std::fflush(stderr);
  std::printf("FAIL %s cycle %" PRIu64 " commit %zu: %s\n", name_.c_str(), cycle_, commit_, message.c_str());
  std::fflush(stdout);
  std::exit(1);
}

// CLOCK AND RESET
void Bench::reset(unsigned count, const std::function<void()>& before_release) {
  in_reset_ = true;
  top_->rst_ni = 0;
  if (shadow_) shadow_->rst_ni = 0;

  // The L2 and the ITLB abandon everything open with the front end.
  fills_.clear();
  snoop_open_ = false;
  itlb_answers_.clear();
  itlb_last_due_ = 0;
  if (reg_accepted_) {
    reg_queue_.pop_front();
    reg_accepted_ = false;
  }
  if (fence_phase_ == Phase::kWait) fence_phase_ = Phase::kIdle;
  if (sfence_phase_ == Phase::kWait) sfence_phase_ = Phase::kIdle;
  fence_window_ = false;
  bkpt_pending_.clear();
  flush();
  offered_.clear();
  mode_ = restart_mode_ = Mode::kIdle;
  next_seq_ = 0;
  blocks_since_reset_ = 0;
  model = Model();
  context_now_ = Context();
  context_before_ = Context();
  diverged_ = trapped_ = false;
  redirect_pending_ = false;
  steps_.clear();
  lines_.clear();
  set_lines_.clear();

  // The counters restart with the design.
  uops_taken_[0] = uops_taken_[1] = 0;
  insts_taken_ = 0;
  resyncs_ = resyncs_with_redirect_ = 0;
  snoop_hits_min_ = snoop_hits_max_ = 0;
  uoc_blocks_ = 0;
  uoc_keys_.clear();
  for (Fetched& fetched : fetched_) fetched = Fetched();
  entry_tags_.clear();
  builds_seen_ = 0;
  uoc_lines_needed_ = 0;
  ic_read_cycles_ = ic_read_macros_ = 0;
  ic_read_last_cycle_ = ~uint64_t(0);
  run_open_ = false;
  steady_cycles_ = steady_uops_ = steady_runs_ = 0;
  wdog_limit_ = 1024;
  wdog_stall_ = wdog_bound_ = 0;
  sleep_after_ = 16;
  ctrl_ = reg::kCtrlReset;
  note("reset");

  for (unsigned i = 0; i < count; i++) cycle();
  if (before_release) before_release();
  top_->rst_ni = 1;
  if (shadow_) shadow_->rst_ni = 1;
  in_reset_ = false;
  first_after_reset_ = true;
  reset_release_ = cycle_;
  last_progress_cycle_ = cycle_;
}

void Bench::cycle() {
  if (on_cycle) on_cycle();
  drive();
  top_->clk_i = 0;
  top_->eval();
  if (shadow_) compare_shadow();
  sample();
  check_outputs();
  watch_generations();
  if (on_sample) on_sample();
  top_->clk_i = 1;
  top_->eval();
  if (shadow_) {
    shadow_->clk_i = 1;
    shadow_->eval();
  }
  update();
  cycle_++;
  context_->time(cycle_);
}

void Bench::run_until(const std::function<bool()>& condition, uint64_t limit, const char* what) {
  uint64_t start = cycle_;
  while (!condition()) {
    if (cycle_ - start > limit) fail(std::string("timed out waiting for ") + what);
    cycle();
  }
}

void Bench::compare_shadow() {
  Vtk_frontend& a = *top_;
  Vtk_frontend& b = *shadow_;
  b.clk_i = a.clk_i;
  b.rst_ni = a.rst_ni;
  b.pred_valid_i = a.pred_valid_i;
  for (unsigned i = 0; i < 6; i++) b.pred_block_i[i] = a.pred_block_i[i];
  b.itlb_req_ready_i = a.itlb_req_ready_i;
  b.itlb_resp_valid_i = a.itlb_resp_valid_i;
  b.itlb_resp_ppn_i = a.itlb_resp_ppn_i;
  b.itlb_resp_fault_i = a.itlb_resp_fault_i;
  b.l2_req_ready_i = a.l2_req_ready_i;
  b.l2_fill_valid_i = a.l2_fill_valid_i;
  for (unsigned i = 0; i < 8; i++) b.l2_fill_data_i[i] = a.l2_fill_data_i[i];
  b.l2_fill_error_i = a.l2_fill_error_i;
  b.l2_snoop_valid_i = a.l2_snoop_valid_i;
  b.l2_snoop_line_i = a.l2_snoop_line_i;
  b.l2_snoop_ack_ready_i = a.l2_snoop_ack_ready_i;
  b.uop_ready_i = a.uop_ready_i;
  b.redirect_valid_i = a.redirect_valid_i;
  b.redirect_pc_i = a.redirect_pc_i;
  b.redirect_asid_i = a.redirect_asid_i;
  b.redirect_xlate_i = a.redirect_xlate_i;
  b.fencei_valid_i = a.fencei_valid_i;
  b.sfence_valid_i = a.sfence_valid_i;
  b.sfence_all_i = a.sfence_all_i;
  b.sfence_asid_i = a.sfence_asid_i;
  b.reg_req_valid_i = a.reg_req_valid_i;
  b.reg_req_write_i = a.reg_req_write_i;
  b.reg_req_addr_i = a.reg_req_addr_i;
  b.reg_req_wdata_i = a.reg_req_wdata_i;
  b.eval();
  if (in_reset_) return;

  auto differ = [&](const char* signal, uint64_t x, uint64_t y) {
    if (x != y)
      fail(std::string("output ") + signal + " depends on the initial state: " + hex(x) +
           " against " + hex(y) + " from another random start");
  };
  differ("pred_ready_o", a.pred_ready_o, b.pred_ready_o);
  differ("resync_valid_o", a.resync_valid_o, b.resync_valid_o);
  if (a.resync_valid_o) differ("resync_pc_o", a.resync_pc_o, b.resync_pc_o);
  differ("itlb_req_valid_o", a.itlb_req_valid_o, b.itlb_req_valid_o);
  if (a.itlb_req_valid_o) {
    differ("itlb_req_vpn_o", a.itlb_req_vpn_o, b.itlb_req_vpn_o);
    differ("itlb_req_asid_o", a.itlb_req_asid_o, b.itlb_req_asid_o);
    differ("itlb_req_xlate_o", a.itlb_req_xlate_o, b.itlb_req_xlate_o);
  }
  differ("l2_req_valid_o", a.l2_req_valid_o, b.l2_req_valid_o);
  if (a.l2_req_valid_o) differ("l2_req_line_o", a.l2_req_line_o, b.l2_req_line_o);
  differ("l2_snoop_ready_o", a.l2_snoop_ready_o, b.l2_snoop_ready_o);
  differ("l2_snoop_ack_valid_o", a.l2_snoop_ack_valid_o, b.l2_snoop_ack_valid_o);
  differ("uop_valid_o", a.uop_valid_o, b.uop_valid_o);
  for (unsigned slot = 0; slot < 6; slot++) {
    if (!((a.uop_valid_o >> slot) & 1)) continue;
    ModelUop x = model_unpack_uop(a.uop_o.data(), slot * kUopBits);
    ModelUop y = model_unpack_uop(b.uop_o.data(), slot * kUopBits);
    if (x != y)
      fail("micro-op in slot " + std::to_string(slot) + " depends on the initial state: " + x.str() +
           " against " + y.str());
  }
  differ("fencei_ready_o", a.fencei_ready_o, b.fencei_ready_o);
  differ("fencei_done_o", a.fencei_done_o, b.fencei_done_o);
  differ("sfence_ready_o", a.sfence_ready_o, b.sfence_ready_o);
  differ("sfence_done_o", a.sfence_done_o, b.sfence_done_o);
  differ("reg_req_ready_o", a.reg_req_ready_o, b.reg_req_ready_o);
  differ("reg_resp_valid_o", a.reg_resp_valid_o, b.reg_resp_valid_o);
  if (a.reg_resp_valid_o) {
    differ("reg_resp_rdata_o", a.reg_resp_rdata_o, b.reg_resp_rdata_o);
    differ("reg_resp_error_o", a.reg_resp_error_o, b.reg_resp_error_o);
  }
}

// INPUTS
void Bench::drive() {
  Vtk_frontend& d = *top_;
  in_ = Inputs();

  // Rename-side sequences: trap handling, maintenance, finishing.
  while (!steps_.empty() && steps_.front()()) steps_.pop_front();

  // The correct path stopped at a leaving block and nothing arrived from the
  // wrong path, so rename redirects on its own.
  if (leave_live_ && !diverged_ && !trapped_ && !finished_ && commit_ == leave_commit_ &&
      cycle_ - last_take_cycle_ > 64)
    diverge("no micro-op after the end of the correct path");

  // rename
  if (redirect_pending_ && cycle_ >= redirect_due_ && !in_reset_ && !finished_) {
    in_.redirect = true;
    in_.redirect_pc = redirect_target_;
    in_.redirect_context = redirect_context_;
    redirect_pending_ = false;
  }
  d.redirect_valid_i = in_.redirect;
  d.redirect_pc_i = in_.redirect_pc;
  d.redirect_asid_i = in_.redirect_context.asid;
  d.redirect_xlate_i = in_.redirect_context.xlate;
  in_.uop_ready = !rename_hold && (!trapped_ || trap_ready) && !finished_ && !in_reset_ &&
                  !random.chance(options.rename_stall);
  d.uop_ready_i = in_.uop_ready;

  // predictor
  fill_predictor();
  unsigned offer = 0;
  if (!predictor_hold && !offered_.empty() && random.chance(offer_rate)) {
    offer = unsigned(std::min<size_t>(2, offered_.size()));
    if (offer == 2 && offer_rate < 1 && random.chance(0.15)) offer = 1;
  }
  in_.pred_valid = offer == 2 ? 3 : offer;
  d.pred_valid_i = in_.pred_valid;
  uint32_t* pred = d.pred_block_i.data();
  for (unsigned i = 0; i < 6; i++) pred[i] = 0;
  for (unsigned slot = 0; slot < offer; slot++) {
    const Block& block = offered_[slot];
    unsigned base = slot * kPredBits;
    set_bits(pred, base + 44, 39, block.start_pc);
    set_bits(pred, base + 40, 4, block.end_hw);
    set_bits(pred, base + 39, 1, block.taken);
    set_bits(pred, base + 0, 39, block.next_pc);
  }

  // ITLB
  in_.itlb_ready = random.chance(itlb_ready);
  d.itlb_req_ready_i = in_.itlb_ready;
  in_.itlb_resp = !itlb_answers_.empty() && itlb_answers_.front().due <= cycle_;
  d.itlb_resp_valid_i = in_.itlb_resp;
  d.itlb_resp_ppn_i = in_.itlb_resp ? itlb_answers_.front().ppn : 0;
  d.itlb_resp_fault_i = in_.itlb_resp ? itlb_answers_.front().fault : 0;

  // L2
  in_.l2_ready = random.chance(l2_ready);
  d.l2_req_ready_i = in_.l2_ready;
  uint32_t* fill = d.l2_fill_data_i.data();
  for (unsigned i = 0; i < 8; i++) fill[i] = 0;
  d.l2_fill_error_i = 0;
  if (!l2_hold && !fills_.empty() && fills_.front().due[fills_.front().beats] <= cycle_) {
    const Fill& head = fills_.front();
    in_.fill = true;
    uint64_t address = head.line * 64 + head.beats * 32;
    for (unsigned i = 0; i < 8; i++) {
      uint32_t word = 0;
      for (unsigned b = 0; b < 4; b++) word |= uint32_t(memory.byte(address + i * 4 + b)) << (8 * b);
      fill[i] = head.poisoned ? uint32_t(random.bits()) : word;
    }
    d.l2_fill_error_i = head.error_beat == int(head.beats);
  }
  d.l2_fill_valid_i = in_.fill;
  random_snoop();
  in_.snoop = snoop_pending_;
  d.l2_snoop_valid_i = snoop_pending_;
  d.l2_snoop_line_i = snoop_pending_ ? snoop_line_ : 0;
  in_.ack_ready = random.chance(ack_ready);
  d.l2_snoop_ack_ready_i = in_.ack_ready;

  // maintenance
  in_.fencei = fence_phase_ == Phase::kRequest;
  d.fencei_valid_i = in_.fencei;
  in_.sfence = sfence_phase_ == Phase::kRequest;
  d.sfence_valid_i = in_.sfence;
  d.sfence_all_i = in_.sfence && sfence_all_;
  d.sfence_asid_i = in_.sfence ? sfence_asid_ : 0;

  // registers
  in_.reg_valid = !reg_queue_.empty() && !reg_accepted_;
  d.reg_req_valid_i = in_.reg_valid;
  d.reg_req_write_i = in_.reg_valid && reg_queue_.front().write;
  d.reg_req_addr_i = in_.reg_valid ? reg_queue_.front().address : 0;
  d.reg_req_wdata_i = in_.reg_valid ? reg_queue_.front().data : 0;
}

// OUTPUTS
void Bench::sample() {
  const Vtk_frontend& d = *top_;
  out_.pred_ready = d.pred_ready_o;
  out_.resync_valid = d.resync_valid_o;
  out_.resync_pc = d.resync_pc_o;
  out_.itlb_req_valid = d.itlb_req_valid_o;
  out_.itlb_xlate = d.itlb_req_xlate_o;
  out_.itlb_vpn = d.itlb_req_vpn_o;
  out_.itlb_asid = d.itlb_req_asid_o;
  out_.l2_req_valid = d.l2_req_valid_o;
  out_.l2_req_line = d.l2_req_line_o;
  out_.snoop_ready = d.l2_snoop_ready_o;
  out_.snoop_ack_valid = d.l2_snoop_ack_valid_o;
  out_.uop_valid = d.uop_valid_o;
  std::memcpy(out_.uop_words, d.uop_o.data(), sizeof(out_.uop_words));
  out_.fencei_ready = d.fencei_ready_o;
  out_.fencei_done = d.fencei_done_o;
  out_.sfence_ready = d.sfence_ready_o;
  out_.sfence_done = d.sfence_done_o;
  out_.reg_ready = d.reg_req_ready_o;
  out_.reg_resp_valid = d.reg_resp_valid_o;
  out_.reg_resp_error = d.reg_resp_error_o;
  out_.reg_rdata = d.reg_resp_rdata_o;
}

void Bench::check_outputs() {
  if (in_reset_) {
    if (out_.pred_ready || out_.snoop_ready || out_.fencei_ready || out_.sfence_ready ||
        out_.reg_ready)
      fail("a ready output is high while rst_ni is low");
    if (out_.uop_valid || out_.resync_valid || out_.itlb_req_valid || out_.l2_req_valid ||
        out_.snoop_ack_valid || out_.fencei_done || out_.sfence_done || out_.reg_resp_valid)
      fail("a valid output is high while rst_ni is low");
    return;
  }
  if (first_after_reset_) {
    first_after_reset_ = false;
    std::string low;
    if (!out_.pred_ready) low += " pred_ready_o";
    if (!out_.snoop_ready) low += " l2_snoop_ready_o";
    if (!out_.fencei_ready) low += " fencei_ready_o";
    if (!out_.sfence_ready) low += " sfence_ready_o";
    if (!out_.reg_ready) low += " reg_req_ready_o";
    if (!low.empty()) fail("first cycle after reset, ready low:" + low);
  }
  if (out_.uop_valid & (out_.uop_valid + 1))
    fail("uop_valid_o " + hex(out_.uop_valid) + " is not contiguous from slot 0");
  if (out_.resync_valid && out_.uop_valid) fail("micro-ops offered in the cycle of resync_valid_o");
  if (fault_stop_ && out_.uop_valid && !in_.redirect)
    fail("micro-op offered after the fault micro-op " + fault_taken_ + ", with no redirect or resync since: " +
         uop_text(model_unpack_uop(out_.uop_words, 0), get_bit(out_.uop_words, 6)));
  if (out_.snoop_ack_valid && !snoop_open_) fail("snoop ack with no snoop open");
  if (out_.fencei_done && fence_phase_ != Phase::kWait) fail("fencei_done_o with no fence.i open");
  if (out_.sfence_done && sfence_phase_ != Phase::kWait) fail("sfence_done_o with no sfence.vma open");
  if (out_.reg_resp_valid && !reg_accepted_) fail("register response with no access open");
}

// EDGE
void Bench::update() {
  if (in_reset_) return;
  bool redirect = in_.redirect;
  bool resync = out_.resync_valid;

  if (options.verbose && out_.uop_valid) {
    std::string offered;
    for (unsigned slot = 0; slot < 6 && ((out_.uop_valid >> slot) & 1); slot++)
      offered += " " + hex(model_unpack_uop(out_.uop_words, slot * kUopBits).pc);
    note(std::string("offered") + offered + (in_.uop_ready ? "" : " (not ready)"));
  }

  // rename
  uint64_t taken_before[2] = {uops_taken_[0], uops_taken_[1]};
  if (in_.uop_ready && !redirect && out_.uop_valid) {
    const uint32_t* words = out_.uop_words;
    for (unsigned slot = 0; slot < 6 && ((out_.uop_valid >> slot) & 1); slot++) {
      ModelUop uop = model_unpack_uop(words, slot * kUopBits);
      unsigned path = get_bit(words, slot * kUopBits + 6);
      take_uop(uop, path, slot);
    }
    last_take_cycle_ = cycle_;
  }

  // Every watchdog trip needs LIMIT cycles in which rename is ready and
  // takes nothing, so these cycles bound CNT_WDOG_TRIPS.
  if (in_.uop_ready && !redirect && out_.uop_valid)
    wdog_stall_ = 0;
  else if (in_.uop_ready && wdog_limit_ && ++wdog_stall_ >= wdog_limit_) {
    wdog_bound_++;
    wdog_stall_ = 0;
  }

  // A hit run is a stretch of cycles from one cycle that takes micro-ops of
  // the cache to another, with no legacy micro-op, redirect or resync.
  bool legacy_taken = uops_taken_[0] != taken_before[0];
  uint64_t cache_taken = uops_taken_[1] - taken_before[1];
  if (legacy_taken || redirect || resync) close_hit_run();
  if (cache_taken && !legacy_taken) {
    if (!run_open_) {
      run_open_ = true;
      run_start_ = cycle_;
      run_uops_ = 0;
    }
    run_uops_ += cache_taken;
    run_last_ = cycle_;
  }

  // predictor
  if (out_.pred_ready && !redirect && !resync) {
    for (unsigned slot = 0; slot < 2; slot++) {
      if (!((in_.pred_valid >> slot) & 1)) continue;
      Block block = offered_.front();
      offered_.pop_front();
      take_block(block);
    }
  }

  // redirect and resync
  if (resync) {
    resyncs_++;
    last_resync_cycle_ = cycle_;
    if (fence_phase_ == Phase::kWait) fence_saw_resync_ = true;
    if (reg_accepted_) reg_saw_resync_ = true;
    if (redirect) resyncs_with_redirect_++;
  }
  if (redirect || resync) {
    for (const BkptUpdate& update : bkpt_pending_)
      model.set_breakpoint(update.index, update.enable, update.address);
    bkpt_pending_.clear();
  }
  if (redirect) {
    redirects_++;
    note("redirect to " + hex(in_.redirect_pc) + " asid " + std::to_string(in_.redirect_context.asid) +
         (in_.redirect_context.xlate ? " xlate" : ""));
    flush();
    context_before_ = context_now_;
    context_now_ = in_.redirect_context;
    last_redirect_cycle_ = cycle_;
    diverged_ = false;
    trapped_ = false;
    if (!finished_) {
      if (commit_ < trace.size() && in_.redirect_pc == trace.pc[commit_])
        restart_correct(commit_);
      else
        restart_wrong(in_.redirect_pc);
    }
  } else if (resync) {
    note("resync to " + hex(out_.resync_pc));
    bool at_leave = leave_live_ && commit_ == leave_commit_;
    flush();
    if (finished_) {
      mode_ = Mode::kIdle;
      offered_.clear();
    } else if (blocks_since_reset_ == 0) {
      // No block was taken since reset, so the front end knows no PC to name
      // and the predictor goes back to the first block it was to send. Its
      // offers may have walked onto a planted wrong path meanwhile.
      if (restart_mode_ == Mode::kCorrect)
        restart_correct(commit_);
      else if (restart_mode_ == Mode::kWrong)
        restart_wrong(restart_pc_);
    } else if (!diverged_ && !trapped_ && commit_ < trace.size() &&
               out_.resync_pc == trace.pc[commit_]) {
      restart_correct(commit_);
    } else if (diverged_ || trapped_ || at_leave) {
      restart_wrong(out_.resync_pc);
      if (!diverged_ && !trapped_) diverge("resync after the end of the correct path");
    } else {
      fail("resync_pc_o " + hex(out_.resync_pc) + ", expected " + hex(trace.pc[commit_]) +
           " (the oldest instruction not taken, commit " + std::to_string(commit_) + ")");
    }
  }

  itlb_update();
  l2_update();
  regs_update();
  maintenance_update();

  if (!finished_ && commit_ >= trace.size() && !trace.pc.empty()) start_finish();

  // watchdog
  if (rename_hold || predictor_hold || finished_) last_progress_cycle_ = cycle_;
  if (cycle_ - last_progress_cycle_ > watchdog)
    fail("watchdog: no instruction retired for " + std::to_string(watchdog) +
         " cycles, waiting for commit " + std::to_string(commit_) + " pc " +
         (commit_ < trace.size() ? hex(trace.pc[commit_]) : std::string("end")) +
         ", FTQ mirror holds " + std::to_string(live_.size()) + " blocks and " +
         std::to_string(expected_.size()) + " expected micro-ops");
  uint64_t limit = options.max_cycles ? options.max_cycles : 200000 + 20 * trace.size();
  if (cycle_ > limit) fail("cycle limit " + std::to_string(limit) + " reached");
}

void Bench::flush() {
  live_.clear();
  expected_.clear();
  model.reset_stream();
  leave_live_ = false;
  fault_stop_ = false;

  // A drawn error whose request L2 has not taken leaves with its block
  for (uint64_t line : drawn_errors_) fill_errors_.erase(line);
  drawn_errors_.clear();
  stale_uids_.clear();
  stale_lines_.clear();
  snoop_candidates_.clear();
  offered_.clear();
}

// REGISTERS AND MAINTENANCE
void Bench::read_register(uint16_t address, std::function<void(uint64_t, bool)> done) {
  RegAccess access;
  access.address = address;
  access.done = std::move(done);
  reg_queue_.push_back(std::move(access));
}

void Bench::write_register(uint16_t address, uint64_t data, std::function<void(uint64_t, bool)> done) {
  RegAccess access;
  access.write = true;
  access.address = address;
  access.data = data;
  access.done = std::move(done);
  reg_queue_.push_back(std::move(access));
}

uint64_t Bench::read_register_now(uint16_t address, bool* error) {
  bool finished = false;
  uint64_t value = 0;
  read_register(address, [&](uint64_t data, bool failed) {
    value = data;
    if (error) *error = failed;
    finished = true;
  });
  run_until([&] { return finished; }, 2 * kTimeout, "a register read");
  return value;
}

bool Bench::write_register_now(uint16_t address, uint64_t data) {
  bool finished = false;
  bool error = false;
  write_register(address, data, [&](uint64_t, bool failed) {
    error = failed;
    finished = true;
  });
  run_until([&] { return finished; }, 2 * kTimeout, "a register write");
  return error;
}

void Bench::regs_update() {
  if (reg_queue_.empty()) return;
  RegAccess& head = reg_queue_.front();
  if (!reg_accepted_) {
    if (!in_.reg_valid) return;
    if (reg_request_cycle_ == 0) reg_request_cycle_ = cycle_;
    if (!out_.reg_ready) {
      if (cycle_ - reg_request_cycle_ > kTimeout)
        fail("register access to " + hex(head.address) + " not taken for " +
             std::to_string(kTimeout) + " cycles");
      return;
    }
    reg_accepted_ = true;
    reg_accept_cycle_ = cycle_;
    reg_request_cycle_ = 0;
    reg_saw_resync_ = false;
    if (head.write && head.address == reg::kWdog) wdog_limit_ = head.data & 0xffff;
    if (head.write && head.address == reg::kPower) sleep_after_ = head.data & 0xff;
    if (head.write && head.address == reg::kCtrl) ctrl_ = head.data;
    bool bkpt = head.write && head.address >= reg::kBkpt0 && head.address <= reg::kBkpt0 + 24 &&
                !(head.address & 7);
    if (bkpt)
      bkpt_pending_.push_back({int((head.address - reg::kBkpt0) / 8), bool(head.data & reg::kBkptEnable),
                               head.data & reg::kBkptAddressMask});
    return;
  }
  if (!out_.reg_resp_valid) {
    if (cycle_ - reg_accept_cycle_ > kTimeout)
      fail("no response to the register access at " + hex(head.address) + " for " +
           std::to_string(kTimeout) + " cycles");
    return;
  }
  bool bkpt = head.write && head.address >= reg::kBkpt0 && head.address <= reg::kBkpt0 + 24 &&
              !(head.address & 7);
  bool error = out_.reg_resp_error;
  if (!bkpt && cycle_ != reg_accept_cycle_ + 1)
    fail("register response to " + hex(head.address) + " came " +
         std::to_string(cycle_ - reg_accept_cycle_) + " cycles after the access, not 1");
  if (bkpt && !error && !reg_saw_resync_)
    fail("breakpoint register write answered without a resync before the response");
  if ((head.write || error) && out_.reg_rdata != 0)
    fail("register response data " + hex(out_.reg_rdata) + " for a write or an error, expected 0");
  RegAccess access = std::move(head);
  reg_queue_.pop_front();
  reg_accepted_ = false;
  note(std::string(access.write ? "register write " : "register read ") + hex(access.address) +
       (error ? " error" : " = " + hex(out_.reg_rdata)));
  if (access.done) access.done(out_.reg_rdata, error);
}

void Bench::request_fence_i(std::function<void()> done) {
  if (fence_phase_ != Phase::kIdle) fail("testbench issued a second fence.i");
  fence_phase_ = Phase::kRequest;
  fence_since_ = cycle_;
  fence_done_ = std::move(done);
  push_step([this] { return fence_phase_ == Phase::kIdle; });
}

void Bench::request_sfence(bool all, uint16_t asid, std::function<void()> done) {
  if (sfence_phase_ != Phase::kIdle) fail("testbench issued a second sfence.vma");
  sfence_phase_ = Phase::kRequest;
  sfence_since_ = cycle_;
  sfence_all_ = all;
  sfence_asid_ = asid;
  sfence_done_ = std::move(done);
  push_step([this] { return sfence_phase_ == Phase::kIdle; });
}

void Bench::maintenance_update() {
  if (fence_phase_ == Phase::kRequest && in_.fencei && out_.fencei_ready) {
    fence_phase_ = Phase::kWait;
    fence_since_ = cycle_;
    fence_saw_resync_ = false;
    fence_window_ = true;
    note("fence.i taken");
    // Nothing of an outstanding miss may be installed, so its beats carry
    // garbage when rename cannot take any of it before the resync.
    if (rename_hold || trapped_)
      for (Fill& fill : fills_)
        if (fill.beats == 0) fill.poisoned = true;
    for (Fill& fill : fills_) fill.fenced = true;
    for (auto& [line, state] : lines_)
      if (state == LineState::kPresent) state = LineState::kMaybe;
  } else if (fence_phase_ == Phase::kWait && out_.fencei_done) {
    if (!fence_saw_resync_) fail("fencei_done_o without a resync after the fence.i was taken");
    fence_phase_ = Phase::kIdle;
    fence_window_ = false;
    for (auto& [line, state] : lines_) state = LineState::kAbsent;
    note("fence.i done");
    if (fence_done_) {
      auto done = std::move(fence_done_);
      fence_done_ = nullptr;
      done();
    }
  } else if (fence_phase_ != Phase::kIdle && cycle_ - fence_since_ > kTimeout) {
    fail(fence_phase_ == Phase::kRequest ? "fence.i not taken" : "fence.i never completed");
  }

  if (sfence_phase_ == Phase::kRequest && in_.sfence && out_.sfence_ready) {
    sfence_phase_ = Phase::kWait;
    sfence_since_ = cycle_;
    note("sfence.vma taken");
  } else if (sfence_phase_ == Phase::kWait && out_.sfence_done) {
    sfence_phase_ = Phase::kIdle;
    note("sfence.vma done");
    if (sfence_done_) {
      auto done = std::move(sfence_done_);
      sfence_done_ = nullptr;
      done();
    }
  } else if (sfence_phase_ != Phase::kIdle && cycle_ - sfence_since_ > kTimeout) {
    fail(sfence_phase_ == Phase::kRequest ? "sfence.vma not taken" : "sfence.vma never completed");
  }
}

// PARITY UPSETS
bool Bench::is_icache_data(const std::string& name) {
  return name.find("g_way[") != std::string::npos && name.find(".u_data.") != std::string::npos;
}

// A tag row holds the tag and its parity bit in bits 30 to 0, and the bits
// above are padding that no read checks.
static int upset_width(const std::string& name, int width) {
  constexpr int kTagWordBits = 31;
  return name.find(".u_tag.") != std::string::npos ? std::min(width, kTagWordBits) : width;
}

int Bench::upset(const char* name, int row, int width) {
  if (in_reset_) return -1;
  std::string name_text = name;
  if (is_icache_data(name_text)) {
    ic_read_macros_++;
    if (ic_read_last_cycle_ != cycle_) ic_read_cycles_++;
    ic_read_last_cycle_ = cycle_;
  }
  int bit = -1;
  if (upset_hook)
    bit = upset_hook(name, row, width);
  else if (options.parity_inject > 0 && name_text.find("g_way[") != std::string::npos &&
           random.chance(options.parity_inject))
    bit = int(random.range(0, uint64_t(upset_width(name_text, width) - 1)));
  if (bit >= 0) {
    flips_++;
    note(std::string("upset ") + name + " row " + std::to_string(row) + " bit " + std::to_string(bit));
  }
  return bit;
}

}  // namespace harness

extern "C" int tk_ram_upset(const char* name, int row, int width) {
  return harness::Bench::instance ? harness::Bench::instance->upset(name, row, width) : -1;
}
