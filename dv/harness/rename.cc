#include <cinttypes>
#include <cstdio>
#include <memory>

#include "bench.h"

namespace harness {

namespace {

// Hit runs shorter than this are warm-up or loop exits, not steady state.
constexpr uint64_t kHitRunCycles = 32;

}  // namespace

std::string uop_text(const ModelUop& uop, unsigned path) {
  return uop.str() + (path ? " path uoc" : " path legacy");
}

// MICRO-OPS TAKEN BY RENAME
void Bench::take_uop(const ModelUop& uop, unsigned path, unsigned slot) {
  if (fault_stop_)
    fail("micro-op in slot " + std::to_string(slot) + " taken after the fault micro-op " + fault_taken_ +
         ", with no redirect or resync between them: " + uop_text(uop, path));
  uops_taken_[path]++;
  insts_taken_ += uop.count;
  last_path_ = path;
  if (!options.uoc && path) fail("micro-op from the micro-op cache while it is disabled: " + uop.str());
  Block* found = nullptr;
  for (Block& each : live_)
    if (each.seq == uop.seq) {
      found = &each;
      break;
    }
  if (!found)
    fail("micro-op in slot " + std::to_string(slot) + " belongs to no block the FTQ holds: " +
         uop_text(uop, path));

  if (on_delivery) on_delivery(uop, *found, path);

  // PATH RULES
  if (found->path < 0) {
    found->path = int(path);
    if (path) {
      uoc_blocks_++;
      // An entry is keyed without its end and serves blocks that end at its
      // cuts, so the blocks of one key need one build between them.
      uoc_keys_.insert(entry_key_of(*found));
      uoc_lines_needed_ += found->uops == 0 ? 1 : (found->uops + 5) / 6;
    }
  } else if (found->path != int(path)) {
    fail("block seq " + std::to_string(found->seq) + " at " + hex(found->start_pc) +
         " delivered by both paths: " + uop_text(uop, path));
  }
  if (path && found->bkpt_armed)
    fail("micro-op from the micro-op cache for a block with an armed breakpoint in [start - 2, end]: " +
         uop_text(uop, path));
  Block block = *found;
  if (expected_.empty())
    fail("micro-op in slot " + std::to_string(slot) +
         " not expected, every micro-op of the blocks taken was delivered: " + uop_text(uop, path));
  ModelUop want = expected_.front();
  expected_.pop_front();
  if (want != uop)
    fail("micro-op stream, slot " + std::to_string(slot) + ": expected " + want.str() + ", seen " +
         uop_text(uop, path));
  note("uop " + uop.str() + (path ? " uoc" : ""));
  check_generation(uop, block, path);

  // Nothing fetched before a snoop's ack, from a line it invalidated, may be
  // delivered after the ack. A partial marker is decoded from its first
  // halfword alone, because the rest of the instruction lies past its block.
  if (!stale_uids_.empty() && stale_uids_.count(block.uid) && uop.exc != kExcPageFault &&
      uop.exc != kExcAccessFault) {
    unsigned bytes = uop.exc == kExcPartial ? 2 : uop.length;
    uint64_t lines[3] = {block.line, line_of(block.context, uop.pc),
                         line_of(block.context, uop.pc + bytes - 1)};
    for (uint64_t line : lines)
      if (stale_lines_.count({block.uid, line}))
        fail("micro-op " + uop.str() + " delivered after the ack of the snoop of line " + hex(line) +
             ", from a block fetched before the snoop");
  }

  if (uop.exc == kExcPageFault || uop.exc == kExcAccessFault) {
    fault_stop_ = true;
    fault_taken_ = uop_text(uop, path) + " taken at cycle " + std::to_string(cycle_);
  }
  if (uop.exc == kExcPartial) partial_seen++;
  if (finished_) return;
  if (trapped_ || diverged_) {
    uops_discarded_++;
    if (on_uop) on_uop(uop, block, false);
    return;
  }
  if (!block.correct) {
    wrong_path(block, uop);
    return;
  }
  if (commit_ < block.cbegin)
    fail("micro-ops lost: the correct path expects commit " + std::to_string(commit_) + " pc " +
         hex(trace.pc[commit_]) + ", seen " + uop.str() + " from the block of commits " +
         std::to_string(block.cbegin) + " on");
  // A block [15..15] whose page faults reports the fault for the straddler,
  // which the next block holds.
  bool empty_fault = (uop.exc == kExcPageFault || uop.exc == kExcAccessFault) &&
                     block.cbegin == block.cend && commit_ == block.cend;
  if (commit_ >= block.cend && !empty_fault) {
    if (block.leaves) {
      wrong_path(block, uop);
      return;
    }
    fail("micro-op " + uop.str() + " beyond the instructions of its block (commits " +
         std::to_string(block.cbegin) + " to " + std::to_string(block.cend) + ")");
  }
  commit_check(uop, block);
}

// Maps a micro-op onto the commit order: its eliminated nops, then its own
// instruction or pair.
void Bench::commit_check(const ModelUop& uop, const Block& block) {
  unsigned own = uop.fuse ? 2 : 1;
  if (uop.count < own) fail("micro-op count below its own instructions: " + uop.str());
  size_t at = commit_ + uop.count - own;
  if (at + own > trace.size()) fail("micro-op runs past the end of the commit order: " + uop.str());
  for (size_t j = commit_; j < at; j++) {
    if (trace.pc[j + 1] != trace.pc[j] + trace.length[j] || trace.special.count(j))
      fail("commit order: micro-op " + uop.str() + " counts commit " + std::to_string(j) + " at " +
           hex(trace.pc[j]) + " as an eliminated nop in a run that is not sequential");
  }
  if (trace.pc[at] != uop.pc)
    fail("commit order: expected pc " + hex(trace.pc[at]) + " (commit " + std::to_string(at) +
         "), seen " + uop.str());

  // A planted taken end on the first halfword of an instruction gives a
  // partial micro-op at that instruction. Its eliminated nops retire, and
  // rename redirects to the instruction.
  if (uop.exc == kExcPartial && block.leaves && at == block.cend) {
    commit_ = at;
    last_progress_cycle_ = cycle_;
    last_commit_cycle_ = cycle_;
    wrong_path(block, uop);
    return;
  }

  auto special = trace.special.find(at);
  if (uop.exc != kExcNone && retried_fault(uop, block) &&
      (special == trace.special.end() || special->second.exc != uop.exc)) {
    // The instruction is not executed, so rename traps and redirects to it.
    exceptions_seen[uop.exc]++;
    commit_ = at;
    last_progress_cycle_ = cycle_;
    last_commit_cycle_ = cycle_;
    note("trap on " + uop.str() + ", retried");
    if (on_uop) on_uop(uop, block, true);
    trapped_ = true;
    redirect_after_trap(context_now_);
    return;
  }
  if (uop.exc != kExcNone) {
    if (special == trace.special.end() || special->second.exc != uop.exc)
      fail("exception micro-op on the correct path that the trace does not expect: " + uop.str());
    if (special->second.exc_high >= 0 && bool(special->second.exc_high) != uop.exc_high)
      fail("exc_high " + std::to_string(uop.exc_high) + " at " + hex(uop.pc) + ", expected " +
           std::to_string(special->second.exc_high));
    exceptions_seen[uop.exc]++;
    commit_ = at + 1;
    last_progress_cycle_ = cycle_;
    last_commit_cycle_ = cycle_;
    if (on_uop) on_uop(uop, block, true);
    enter_special(at);
    return;
  }
  for (size_t j = at; j < at + own; j++) {
    auto entry = trace.special.find(j);
    if (entry != trace.special.end() && entry->second.exc != kExcNone)
      fail("expected exception " + std::to_string(entry->second.exc) + " at " + hex(trace.pc[j]) +
           ", seen " + uop.str());
  }
  if (own == 2) {
    if (trace.pc[at + 1] != trace.pc[at] + trace.length[at] ||
        uop.length != unsigned(trace.length[at] + trace.length[at + 1]))
      fail("commit order: fused micro-op " + uop.str() + " does not cover commits " +
           std::to_string(at) + " and " + std::to_string(at + 1));
  } else if (uop.length != trace.length[at]) {
    fail("micro-op length " + std::to_string(uop.length) + ", the instruction at " + hex(uop.pc) +
         " has " + std::to_string(trace.length[at]) + " bytes");
  }
  commit_ = at + own;
  last_progress_cycle_ = cycle_;
  last_commit_cycle_ = cycle_;
  fused_seen[uop.fuse]++;
  if (on_uop) on_uop(uop, block, true);

  for (size_t j = at; j < at + own; j++) {
    if (trace.special.count(j)) {
      enter_special(j);
      return;
    }
  }
  if (block.leaves && commit_ > block.cend)
    fail("micro-op " + uop.str() + " crosses the end of the correct path at commit " +
         std::to_string(block.cend));
  if (block.leaves && commit_ == block.cend && random.chance(0.5)) diverge("end of the correct path");
}

void Bench::wrong_path(const Block& block, const ModelUop& uop) {
  if (!leave_live_ || commit_ != leave_commit_)
    fail("micro-op " + uop.str() + " is off the correct path, which expects commit " +
         std::to_string(commit_) + " pc " +
         (commit_ < trace.size() ? hex(trace.pc[commit_]) : std::string("end")) +
         (leave_live_ ? ", and the planted misprediction leaves it at commit " + std::to_string(leave_commit_)
                      : ", and no misprediction explains it"));
  uops_discarded_++;
  diverge("wrong-path micro-op");
  if (on_uop) on_uop(uop, block, false);
}

void Bench::diverge(const char* why) {
  if (diverged_ || trapped_ || finished_ || commit_ >= trace.size()) return;
  diverged_ = true;
  divergences_++;
  note(std::string("rename redirects: ") + why);
  schedule_redirect(trace.pc[commit_], context_now_, random.range(0, redirect_delay));
}

void Bench::schedule_redirect(uint64_t pc, const Context& context, uint64_t delay) {
  redirect_pending_ = true;
  redirect_due_ = cycle_ + 1 + delay;
  redirect_target_ = pc;
  redirect_context_ = context;
}

void Bench::redirect_now() {
  if (diverged_ || trapped_ || finished_ || commit_ >= trace.size()) return;
  redirect_pending_ = true;
  redirect_due_ = cycle_;
  redirect_target_ = trace.pc[commit_];
  redirect_context_ = context_now_;
}

void Bench::enter_special(size_t index) {
  trapped_ = true;
  const Special& special = trace.special.at(index);
  note("special " + (special.name.empty() ? std::string("entry") : special.name) + " at " +
       hex(trace.pc[index]));
  Context next = special.set_context ? special.context : context_now_;
  if (special.action) special.action(*this);
  redirect_after_trap(next);
}

// The steps a handler pushed come first.
void Bench::redirect_after_trap(const Context& next) {
  auto remaining = std::make_shared<uint64_t>(random.range(1, redirect_delay));
  push_step([remaining] { return (*remaining)-- == 0; });
  push_step([this, next] {
    if (commit_ < trace.size()) schedule_redirect(trace.pc[commit_], next, 0);
    return true;
  });
}

// A fill error drawn at random is in no trace, and neither is a
// translation fault of a test that lets rename retry it. A trace entry of
// another kind at the same commit takes effect on the retry.
bool Bench::retried_fault(const ModelUop& uop, const Block& block) const {
  if (block.fill_error) return uop.exc == kExcAccessFault;
  return retry_faults && block.fault != kFaultNone && uop.exc == block.fault;
}

// END OF RUN
void Bench::start_finish() {
  finished_ = true;
  mode_ = Mode::kIdle;
  offered_.clear();
  steps_.clear();
  redirect_pending_ = false;
  last_commit_cycle_ = cycle_;
  note("trace complete");
  push_step([this] {
    return !snoop_busy() && fence_phase_ == Phase::kIdle && sfence_phase_ == Phase::kIdle &&
           reg_queue_.empty();
  });
  if (!check_counters) {
    push_step([this] {
      done_ = true;
      return true;
    });
    return;
  }
  static const uint16_t kRead[] = {reg::kStatus,      reg::kErrinfo,      reg::kUopsUoc,
                                   reg::kUopsLegacy,  reg::kInsts,        reg::kIcDataReads,
                                   reg::kUocLookups,  reg::kUocHits,      reg::kUocBuilds,
                                   reg::kUocAborts,   reg::kParityErrors, reg::kSnoopHits,
                                   reg::kResyncs,     reg::kWdogTrips,    reg::kGatedCycles,
                                   reg::kCycles,      reg::kUocLines,     reg::kUocBankReads,
                                   reg::kUocNoCut};
  push_step([this] {
    for (uint16_t address : kRead)
      read_register(address, [this, address](uint64_t value, bool error) {
        if (error) fail("register read of " + hex(address) + " gave an error");
        final_registers_[address] = value;
        if (address == reg::kUocBuilds) builds_seen_at_read_ = builds_seen_;
        if (address == reg::kIcDataReads) {
          ic_read_cycles_at_read_ = ic_read_cycles_;
          ic_read_macros_at_read_ = ic_read_macros_;
        }
        if (address == reg::kCycles) final_registers_[0xfff] = cycle_ - 1;
      });
    return true;
  });
  push_step([this] {
    if (!reg_queue_.empty()) return false;
    check_final_registers();
    done_ = true;
    return true;
  });
}

void Bench::check_final_registers() {
  std::string errors;
  auto value = [this](uint16_t address) { return final_registers_[address]; };
  auto within = [&errors](const char* name, uint64_t seen, uint64_t low, uint64_t high) {
    if (seen < low || seen > high) {
      errors += std::string(errors.empty() ? "" : "; ") + name + " reads " + std::to_string(seen) +
                ", the testbench counted " + std::to_string(low);
      if (high != low) errors += " to " + std::to_string(high);
    }
  };
  within("CNT_UOPS_LEGACY", value(reg::kUopsLegacy), uops_taken_[0], uops_taken_[0]);
  within("CNT_UOPS_UOC", value(reg::kUopsUoc), uops_taken_[1], uops_taken_[1]);
  within("CNT_INSTS", value(reg::kInsts), insts_taken_, insts_taken_);
  within("CNT_RESYNCS", value(reg::kResyncs), resyncs_ - resyncs_with_redirect_, resyncs_);
  within("CNT_SNOOP_HITS", value(reg::kSnoopHits), snoop_hits_min_, snoop_hits_max_);
  within("CNT_WDOG_TRIPS", value(reg::kWdogTrips), 0, wdog_bound_);
  if (value(reg::kWdogTrips) == 0) within("STATUS forced", (value(reg::kStatus) >> 2) & 1, 0, 0);
  uint64_t since_reset = final_registers_[0xfff] - reset_release_;
  within("CNT_CYCLES", value(reg::kCycles), since_reset > 2 ? since_reset - 2 : 0, since_reset + 2);
  within("CNT_UOC_BANK_READS", value(reg::kUocBankReads), 0, value(reg::kUocLines));
  if (flips_ == 0) {
    within("CNT_PARITY_ERRORS", value(reg::kParityErrors), 0, 0);
    within("ERRINFO", value(reg::kErrinfo), 0, 0);
  } else if (value(reg::kParityErrors) > 0 && !(value(reg::kErrinfo) & 1)) {
    errors += std::string(errors.empty() ? "" : "; ") + "ERRINFO not valid after parity errors";
  }
  if (!options.uoc) {
    within("CNT_UOC_LOOKUPS", value(reg::kUocLookups), 0, 0);
    within("CNT_UOC_HITS", value(reg::kUocHits), 0, 0);
    within("CNT_UOC_BUILDS", value(reg::kUocBuilds), 0, 0);
    within("CNT_UOC_ABORTS", value(reg::kUocAborts), 0, 0);
    within("CNT_UOC_LINES", value(reg::kUocLines), 0, 0);
    within("CNT_UOC_NO_CUT", value(reg::kUocNoCut), 0, 0);
    // The idle timer counts only cache hits, so the path gates only with
    // SLEEP_AFTER 0.
    if (sleep_after_ != 0) within("CNT_GATED_CYCLES", value(reg::kGatedCycles), 0, 0);
    within("STATUS stream mode", value(reg::kStatus) & 1, 0, 0);
    if (sleep_after_ != 0) within("STATUS gated", (value(reg::kStatus) >> 1) & 1, 0, 0);
  }
  if (value(reg::kIcDataReads) == 0 && blocks_taken_ > 0)
    errors += std::string(errors.empty() ? "" : "; ") + "CNT_IC_DATA_READS reads 0";

  // Every cycle with a data macro read is at least one read, and no read
  // touches no macro.
  within("CNT_IC_DATA_READS", value(reg::kIcDataReads), ic_read_cycles_at_read_, ic_read_macros_at_read_);

  // A block from the cache needed a hit, and its key needed a build.
  auto at_most = [&errors](const char* name, uint64_t seen, const char* bound_name, uint64_t bound) {
    if (seen > bound)
      errors += std::string(errors.empty() ? "" : "; ") + name + " " + std::to_string(seen) + " exceeds " +
                bound_name + " " + std::to_string(bound);
  };
  // Every entry that became valid was seen on mon_build_o, give or take one
  // in the cycles around the read.
  if (options.monitors)
    within("CNT_UOC_BUILDS", value(reg::kUocBuilds), builds_seen_at_read_ ? builds_seen_at_read_ - 1 : 0,
           builds_seen_at_read_ + 1);
  at_most("CNT_UOC_HITS", value(reg::kUocHits), "CNT_UOC_LOOKUPS", value(reg::kUocLookups));
  at_most("blocks delivered from the cache", uoc_blocks_, "CNT_UOC_HITS", value(reg::kUocHits));
  at_most("keys delivered from the cache", uoc_keys_.size(), "CNT_UOC_BUILDS", value(reg::kUocBuilds));
  // A served block reads the lines that hold its micro-ops, and at most three
  within("CNT_UOC_LINES", value(reg::kUocLines), uoc_lines_needed_, 3 * value(reg::kUocHits));
  at_most("CNT_GATED_CYCLES", value(reg::kGatedCycles), "CNT_CYCLES", value(reg::kCycles));
  if (!errors.empty()) fail("counters: " + errors);
}

void Bench::close_hit_run() {
  if (!run_open_) return;
  run_open_ = false;
  uint64_t cycles = run_last_ - run_start_ + 1;
  if (cycles < kHitRunCycles) return;
  steady_cycles_ += cycles;
  steady_uops_ += run_uops_;
  steady_runs_++;
}

// Target figures from the counters read through the register port. The
// instruction cache reads are compared with the cache-off run by the test
// target.
void Bench::print_measurements() {
  if (final_registers_.empty()) return;
  const std::string& name = name_;
  uint64_t from_cache = final_register(reg::kUopsUoc);
  uint64_t from_legacy = final_register(reg::kUopsLegacy);
  uint64_t insts = final_register(reg::kInsts);
  uint64_t reads = final_register(reg::kIcDataReads);
  double per_kilo = trace.size() ? 1000.0 * double(reads) / double(trace.size()) : 0;
  std::printf("COUNTERS %s: uops_uoc %" PRIu64 " uops_legacy %" PRIu64 " insts %" PRIu64 " ic_data_reads %" PRIu64
              " lookups %" PRIu64 " hits %" PRIu64 " builds %" PRIu64 " aborts %" PRIu64 " gated %" PRIu64
              " wdog %" PRIu64 " uoc_lines %" PRIu64 " uoc_bank_reads %" PRIu64 " no_cut %" PRIu64 "\n",
              name.c_str(), from_cache, from_legacy, insts, reads, final_register(reg::kUocLookups),
              final_register(reg::kUocHits), final_register(reg::kUocBuilds), final_register(reg::kUocAborts),
              final_register(reg::kGatedCycles), final_register(reg::kWdogTrips), final_register(reg::kUocLines),
              final_register(reg::kUocBankReads), final_register(reg::kUocNoCut));
  std::printf("ICREADS %s uoc %s %.2f per 1000 instructions\n", name.c_str(), options.uoc ? "on" : "off",
              per_kilo);
  if (!options.uoc) return;
  double share = from_cache + from_legacy ? 100.0 * double(from_cache) / double(from_cache + from_legacy) : 0;
  std::printf("SHARE %s %.1f%% of micro-ops from the micro-op cache, target 85%% %s\n", name.c_str(), share,
              share >= 85.0 ? "met" : "missed");
  if (!options.uoc_rate) return;
  double rate = steady_cycles_ ? double(steady_uops_) / double(steady_cycles_) : 0;
  double covered = from_cache ? 100.0 * double(steady_uops_) / double(from_cache) : 0;
  std::printf("UPC %s %.2f micro-ops per cycle from the micro-op cache, target 5.50 %s (%" PRIu64
              " hit runs, %" PRIu64 " cycles, %" PRIu64 " micro-ops, %.1f%% of the cache micro-ops)\n",
              name.c_str(), rate, rate >= 5.5 ? "met" : "missed", steady_runs_, steady_cycles_, steady_uops_,
              covered);
}

int Bench::run(const std::string& name) {
  execute(name);
  summary();
  return 0;
}

void Bench::execute(const std::string& name) {
  begin(name);
  while (!done_) cycle();
  if (options.fill_error_rate > 0 && exceptions_seen[kExcAccessFault] == 0)
    fail("no fill error reached rename on the correct path, of " + std::to_string(fill_errors_drawn_) + " drawn");
}

void Bench::begin(const std::string& name) {
  name_ = name;
  reset(10);
  if (!options.uoc) {
    bool error = write_register_now(reg::kCtrl, 0x6);
    if (error) fail("write of CTRL gave an error");
  }
  restart_correct(0);
  last_progress_cycle_ = cycle_;
}

void Bench::resume() {
  restart_correct(commit_);
  last_progress_cycle_ = cycle_;
}

void Bench::summary() {
  const std::string& name = name_;
  close_hit_run();
  uint64_t cycles = last_commit_cycle_ - reset_release_;
  double ipc = cycles ? double(trace.size()) / double(cycles) : 0;
  std::printf(
      "PASS %s: %zu instructions, %" PRIu64 " micro-ops (%" PRIu64 " discarded), %" PRIu64
      " cycles, IPC %.2f, %" PRIu64 " blocks, %" PRIu64 " redirects, %" PRIu64 " resyncs, %" PRIu64
      " snoops, %" PRIu64 " upsets, %" PRIu64 " L2 requests, %" PRIu64 " ITLB lookups\n",
      name.c_str(), trace.size(), uops_taken_[0] + uops_taken_[1], uops_discarded_, cycles, ipc,
      blocks_taken_, redirects_, resyncs_, snoops_, flips_, l2_request_total_, itlb_lookups_);
  if (options.fill_error_rate > 0)
    std::printf("FILL ERRORS %s: %" PRIu64 " drawn, %" PRIu64 " access faults taken on the correct path\n",
                name.c_str(), fill_errors_drawn_, exceptions_seen[kExcAccessFault]);
  if (snoops_)
    std::printf("GENERATIONS %s: %" PRIu64 " micro-ops checked against an acked snoop of their lines, %" PRIu64
                " entries seen built\n",
                name.c_str(), generation_checks_, builds_seen_);
  if (options.mispredict_model == MispredictModel::kBranch)
    std::printf("MISPREDICT %s branch model: %" PRIu64 " of %" PRIu64
                " correct-path blocks planted (%.2f%%), drawn at %.3f among the %.1f%% of blocks that can be"
                " mispredicted\n",
                name.c_str(), branch_planted_, branch_blocks_,
                branch_blocks_ ? 100.0 * double(branch_planted_) / double(branch_blocks_) : 0.0, branch_draw_,
                100.0 * branch_eligible_);
  if (options.legacy_ipc)
    std::printf("IPC %s %.2f target 3.60 %s\n", name.c_str(), ipc, ipc >= 3.6 ? "met" : "missed");
  print_measurements();
  std::fflush(stdout);
}

}  // namespace harness
