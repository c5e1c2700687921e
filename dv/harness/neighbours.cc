#include <algorithm>

#include "bench.h"

namespace harness {

namespace {

constexpr uint64_t kVaMask = (uint64_t(1) << 39) - 1;

}  // namespace

// PREDICTOR
void Bench::restart_correct(size_t commit) {
  offered_.clear();
  if (commit >= trace.size()) {
    mode_ = restart_mode_ = Mode::kIdle;
    return;
  }
  mode_ = restart_mode_ = Mode::kCorrect;
  predict_commit_ = commit;
  predict_start_ = trace.pc[commit];
  predict_context_ = context_now_;
}

void Bench::restart_wrong(uint64_t pc) {
  offered_.clear();
  mode_ = restart_mode_ = Mode::kWrong;
  wrong_pc_ = restart_pc_ = pc & kVaMask & ~uint64_t(1);
  wrong_first_ = wrong_pc_;
  wrong_commit_ = commit_;
  predict_context_ = context_now_;
}

void Bench::fill_predictor() {
  while (offered_.size() < 2 && mode_ != Mode::kIdle) offered_.push_back(next_block());
}

uint64_t Bench::wrong_target(uint64_t near, uint64_t avoid_a, uint64_t avoid_b) {
  for (int attempt = 0; attempt < 64; attempt++) {
    uint64_t target;
    if (wrong_path_target) {
      target = wrong_path_target();
    } else if (random.chance(0.6)) {
      uint64_t low = near > exec_low_ + 1024 ? near - 1024 : exec_low_;
      uint64_t high = std::min(near + 1024, exec_high_ - 2);
      if (high < low) high = low;
      target = random.range(low, high);
    } else {
      target = random.range(exec_low_, exec_high_ - 2);
    }
    target &= ~uint64_t(1);
    if (target != avoid_a && target != avoid_b) return target;
  }
  return (avoid_a + 64) & ~uint64_t(1);
}

// Walks the trace from commit and start. Returns the block the correct path
// takes and leaves commit and start at the next one.
Block Bench::correct_block(size_t& commit, uint64_t& start, bool plant, std::vector<Span>* spans_out) {
  Block block;
  uint64_t window = start >> 5;
  uint64_t base = window << 5;
  block.start_pc = start;
  block.correct = true;
  block.cbegin = commit;
  block.context = predict_context_;
  block.kind = "correct";

  std::vector<Span> spans;
  size_t i = commit;
  while (true) {
    if (i >= trace.size()) fail("predictor walked past the end of the trace");
    uint64_t pc = trace.pc[i];
    unsigned length = trace.length[i];
    int first = int(int64_t(pc - base) >> 1);
    int last = first + int(length / 2) - 1;
    if (first < -1 || first > 15 || (first == -1 && length != 4) || (first < int((start >> 1) & 15) && first != -1))
      fail("trace entry " + std::to_string(i) + " at " + hex(pc) + " does not follow the block at " +
           hex(start));
    if (first == 15 && length == 4) {
      // straddler: left for the next block
      block.end_hw = 15;
      block.taken = false;
      block.cend = i;
      start = base + 32;
      commit = i;
      break;
    }
    spans.push_back({i, first, last});
    bool special = trace.special.count(i) != 0;
    bool final = i + 1 == trace.size();
    uint64_t sequential = pc + length;
    if (final) {
      block.end_hw = unsigned(last);
      block.taken = true;
      block.next_pc = pc;
      block.cend = i + 1;
      block.kind = "final";
      commit = i + 1;
      start = pc;
      return block;
    }
    if (special) {
      // The predictor knows nothing of the trap or redirect and runs on.
      block.end_hw = 15;
      block.taken = false;
      block.cend = i + 1;
      block.leaves = true;
      block.kind = "special";
      commit = i + 1;
      start = base + 32;
      return block;
    }
    if (trace.pc[i + 1] != sequential) {
      block.end_hw = unsigned(last);
      block.taken = true;
      block.next_pc = trace.pc[i + 1];
      block.cend = i + 1;
      commit = i + 1;
      start = trace.pc[i + 1];
      break;
    }
    if ((sequential >> 5) != window) {
      block.end_hw = 15;
      block.taken = false;
      block.cend = i + 1;
      commit = i + 1;
      start = sequential;
      break;
    }
    i++;
  }
  if (spans_out) *spans_out = spans;

  // PLANTED MISPREDICTIONS
  if (plant && options.mispredict > 0 && options.mispredict_model == MispredictModel::kBranch) {
    plant_branch(block, spans);
    return block;
  }
  int low = int((block.start_pc >> 1) & 15);
  int high = block.taken ? int(block.end_hw) - 1 : 15;
  int forced = plant && plant_end ? plant_end(block) : -1;
  if (forced < low || forced > high) forced = -1;
  if (forced < 0 && (!plant || options.mispredict <= 0 || !random.chance(options.mispredict))) return block;
  std::vector<int> partial_points;
  for (const Span& span : spans)
    if (span.last > span.first && span.first >= low && span.first <= high) partial_points.push_back(span.first);
  if (!block.taken && block.cend < trace.size() && trace.length[block.cend] == 4 &&
      trace.pc[block.cend] == base + 30 && high == 15)
    partial_points.push_back(15);

  std::vector<char> kinds;
  if (block.taken) {
    kinds.push_back('A');
    kinds.push_back('C');
  }
  if (high >= low) kinds.push_back('B');
  if (kinds.empty()) return block;
  char kind = kinds[random.range(0, kinds.size() - 1)];
  if (mispredict_partial && !partial_points.empty() && random.range(0, 99) < mispredict_partial)
    kind = 'P';
  if (forced >= 0)
    kind = std::find(partial_points.begin(), partial_points.end(), forced) != partial_points.end() ? 'P' : 'B';

  block.leaves = true;
  if (kind == 'A') {
    block.kind = "taken predicted not taken";
    block.taken = false;
    block.end_hw = 15;
  } else if (kind == 'C') {
    block.kind = "wrong target";
    block.next_pc = wrong_target(block.next_pc, block.next_pc, block.next_pc);
  } else {
    int h = forced >= 0 ? forced
            : kind == 'P' ? partial_points[random.range(0, partial_points.size() - 1)]
                          : int(random.range(uint64_t(low), uint64_t(high)));
    block.kind = kind == 'P' ? "taken inside an instruction" : "early taken";
    size_t cend = block.cend;
    for (const Span& span : spans) {
      if (span.last > h) {
        cend = span.index;
        break;
      }
    }
    block.cend = cend;
    block.end_hw = unsigned(h);
    block.taken = true;
    uint64_t after = base + 2 * uint64_t(h + 1);
    uint64_t correct = cend < trace.size() ? trace.pc[cend] : after;
    block.next_pc = wrong_target(after, after, correct);
  }
  return block;
}

Block Bench::next_block() {
  if (mode_ == Mode::kCorrect) {
    size_t commit = predict_commit_;
    uint64_t start = predict_start_;
    Block block = correct_block(commit, start, true);
    if (block.leaves && stop_after_special && block.kind == std::string("special")) {
      mode_ = Mode::kIdle;
    } else if (block.leaves) {
      mode_ = Mode::kWrong;
      wrong_pc_ = block.taken ? block.next_pc : ((block.start_pc >> 5) + 1) << 5;
      wrong_first_ = wrong_pc_;
      wrong_commit_ = block.cend;
      if (branch_resume_) {
        wrong_pc_ = branch_start_;
        wrong_first_ = branch_first_;
        branch_resume_ = false;
      }
    } else if (commit >= trace.size()) {
      mode_ = Mode::kIdle;
    } else {
      predict_commit_ = commit;
      predict_start_ = start;
    }
    return block;
  }

  if (options.mispredict_model == MispredictModel::kBranch && !wrong_path_target)
    return predicted_wrong_block();
  Block block;
  block.context = predict_context_;
  block.kind = "wrong path";
  uint64_t base = wrong_pc_ & ~uint64_t(31);
  block.start_pc = wrong_pc_;
  unsigned start_hw = unsigned((wrong_pc_ >> 1) & 15);
  if (random.chance(0.25)) {
    block.taken = true;
    block.end_hw = unsigned(random.range(start_hw, 15));
    block.next_pc = wrong_target(wrong_pc_, ~uint64_t(0), ~uint64_t(0));
    wrong_pc_ = block.next_pc;
  } else {
    block.end_hw = 15;
    wrong_pc_ = (base + 32) & kVaMask;
  }
  return block;
}

// BRANCH MODEL
// A block can be mispredicted at a conditional branch (other than one to
// the next instruction), or at an indirect jump or return that ends it and
// took another target earlier in the trace. Only such blocks are drawn, with
// a probability of the rate over their share of the blocks of a walk of
// the whole trace, so that the rate stays a share of every block.
uint32_t Bench::code_at(const Context& context, uint64_t va) const {
  auto halfword = [&](uint64_t at) -> uint32_t {
    Translation result = translate(context, (at & kVaMask) >> 12);
    if (result.fault) return 0;
    return memory.halfword((result.ppn << 12) | (at & 0xfff));
  };
  uint32_t low = halfword(va);
  if (tk::instruction_length(low) == 2) return low;
  return low | halfword(va + 2) << 16;
}

std::vector<Bench::BranchPoint> Bench::branch_points(const Block& block, const std::vector<Span>& spans) const {
  std::vector<BranchPoint> points;
  for (size_t k = 0; k < spans.size(); k++) {
    uint64_t pc = trace.pc[spans[k].index];
    BranchPoint point;
    point.span = k;
    point.flow = flow_of(code_at(block.context, pc), pc);
    if (point.flow.kind == Flow::kBranch && point.flow.target != pc + trace.length[spans[k].index]) {
      points.push_back(point);
    } else if (point.flow.kind == Flow::kIndirect && k + 1 == spans.size() && block.taken) {
      point.targets = indirect_.earlier(pc, spans[k].index, block.next_pc);
      if (!point.targets.empty()) points.push_back(point);
    }
  }
  return points;
}

void Bench::prepare_branch_model() {
  branch_ready_ = true;
  indirect_.build(trace, [this](uint64_t va) { return code_at(trace.initial, va); });
  Context saved = predict_context_;
  predict_context_ = trace.initial;
  uint64_t blocks = 0, eligible = 0;
  size_t commit = 0;
  uint64_t start = trace.pc.empty() ? 0 : trace.pc[0];
  while (commit < trace.size()) {
    size_t before = commit;
    std::vector<Span> spans;
    Block block = correct_block(commit, start, false, &spans);
    blocks++;
    if (!branch_points(block, spans).empty()) eligible++;
    if (block.leaves) {
      commit = block.cend;
      if (commit >= trace.size()) break;
      start = trace.pc[commit];
    }
    if (commit == before && start == block.start_pc) break;
  }
  predict_context_ = saved;
  branch_eligible_ = blocks ? double(eligible) / double(blocks) : 0;
  branch_draw_ = eligible ? std::min(1.0, options.mispredict / branch_eligible_) : 0;
}

void Bench::plant_branch(Block& block, const std::vector<Span>& spans) {
  if (!branch_ready_) prepare_branch_model();
  branch_blocks_++;
  std::vector<BranchPoint> points = branch_points(block, spans);
  if (points.empty() || !random.chance(branch_draw_)) return;
  branch_planted_++;
  const BranchPoint& point = points[random.range(0, points.size() - 1)];
  const Span& span = spans[point.span];
  uint64_t pc = trace.pc[span.index];
  uint64_t base = block.start_pc & ~uint64_t(31);
  block.leaves = true;
  branch_resume_ = true;

  if (point.flow.kind == Flow::kIndirect) {
    block.kind = "indirect jump to an earlier target";
    block.next_pc = point.targets[random.range(0, point.targets.size() - 1)];
    branch_start_ = branch_first_ = block.next_pc;
    return;
  }
  if (point.span + 1 == spans.size() && block.taken) {
    // The branch falls through, and the block runs on as predicted.
    block.kind = "taken branch predicted not taken";
    uint64_t start = block.start_pc;
    uint64_t first = pc + trace.length[span.index];
    block.taken = false;
    block.end_hw = 15;
    if (first == base + 32) {
      branch_start_ = branch_first_ = first;
      return;
    }
    PredictedBlock rest = predict_block(
        start, first, [this](uint64_t va) { return code_at(predict_context_, va); },
        [this, &block](uint64_t at, uint64_t& target) { return indirect_.last(at, block.cend, target); });
    block.end_hw = rest.end_hw;
    block.taken = rest.taken;
    block.next_pc = rest.next_pc;
    branch_start_ = start & kVaMask;
    branch_first_ = first & kVaMask;
    return;
  }
  block.kind = "branch predicted taken";
  block.end_hw = unsigned(span.last);
  block.taken = true;
  block.next_pc = point.flow.target;
  block.cend = span.index + 1;
  branch_start_ = branch_first_ = block.next_pc;
}

Block Bench::predicted_wrong_block() {
  uint64_t start = wrong_pc_, first = wrong_first_;
  PredictedBlock cut = predict_block(
      start, first, [this](uint64_t va) { return code_at(predict_context_, va); },
      [this](uint64_t at, uint64_t& target) { return indirect_.last(at, wrong_commit_, target); });
  Block block;
  block.context = predict_context_;
  block.kind = "predicted wrong path";
  block.start_pc = cut.start_pc;
  block.end_hw = cut.end_hw;
  block.taken = cut.taken;
  block.next_pc = cut.next_pc;
  wrong_pc_ = start & kVaMask;
  wrong_first_ = first & kVaMask;
  return block;
}

void Bench::take_block(Block block) {
  block.seq = next_seq_;
  next_seq_ = (next_seq_ + 1) % 64;
  block.uid = next_uid_++;
  block.taken_cycle = cycle_;
  blocks_taken_++;
  blocks_since_reset_++;
  if (first_offer_cycle_ == 0) first_offer_cycle_ = cycle_;

  Context context = block.context;
  Translation translation = translate(context, (block.start_pc & kVaMask) >> 12);
  block.fault = translation.fault;
  block.line = pa_of(context, block.start_pc) >> 6;
  if (options.fill_error_rate > 0) draw_fill_error(block);
  if (on_block) on_block(block);

  ModelBlock model_block;
  model_block.start_pc = block.start_pc;
  model_block.end_hw = block.end_hw;
  model_block.taken = block.taken;
  model_block.next_pc = block.next_pc;
  model_block.seq = block.seq;
  model_block.fault = block.fault;
  model_block.fill_error = block.fill_error;
  auto fetch = [this, context](uint64_t va) -> uint16_t {
    Translation result = translate(context, (va & kVaMask) >> 12);
    if (result.fault) return 0;
    return memory.halfword((result.ppn << 12) | (va & 0xfff));
  };
  std::vector<ModelUop> uops = model.block(model_block, fetch);
  if (!model.error().empty()) fail("testbench predictor broke a rule: " + model.error());
  block.uops = uops.size();
  for (const ModelUop& uop : uops) expected_.push_back(uop);
  uint64_t base = block.start_pc & kVaMask & ~uint64_t(31);
  block.carry = !uops.empty() && uops.front().pc == ((base - 2) & kVaMask);
  for (uint64_t pc = block.start_pc - 2; pc <= base + 2 * block.end_hw; pc += 2)
    if (model.breakpoint_at(pc)) block.bkpt_armed = true;
  note("block seq " + std::to_string(block.seq) + " " + hex(block.start_pc) + " [" +
       std::to_string((block.start_pc >> 1) & 15) + ".." + std::to_string(block.end_hw) + "]" +
       (block.taken ? " taken to " + hex(block.next_pc) : "") + " " + block.kind +
       (block.correct ? " commits " + std::to_string(block.cbegin) + ".." + std::to_string(block.cend) : "") +
       ", " + std::to_string(uops.size()) + " micro-ops");
  if (block.leaves && block.correct) {
    leave_live_ = true;
    leave_commit_ = block.cend;
  }
  if (on_taken) on_taken(block);
  live_.push_back(block);
  if (live_.size() > 64) live_.pop_front();
}

// ITLB
void Bench::itlb_update() {
  if (in_.itlb_resp) itlb_answers_.pop_front();
  if (!(out_.itlb_req_valid && in_.itlb_ready)) return;
  if (itlb_answers_.size() >= 4) fail("a fifth ITLB request while four are outstanding");
  Context request;
  request.asid = out_.itlb_asid;
  request.xlate = out_.itlb_xlate;
  // A lookup already in flight at the redirect may still leave with the old
  // context for a cycle.
  if (request != context_now_ && !(cycle_ <= last_redirect_cycle_ + 1 && request == context_before_))
    fail("ITLB request for vpn " + hex(out_.itlb_vpn) + " carries asid " + std::to_string(request.asid) +
         " xlate " + std::to_string(request.xlate) + ", the fetch context is asid " +
         std::to_string(context_now_.asid) + " xlate " + std::to_string(context_now_.xlate));
  Translation result = translate(request, out_.itlb_vpn);
  ItlbAnswer answer;
  answer.due = std::max(cycle_ + random.range(1, std::max(1u, itlb_latency)), itlb_last_due_ + 1);
  answer.ppn = uint32_t(result.ppn);
  answer.fault = result.fault;
  itlb_last_due_ = answer.due;
  itlb_answers_.push_back(answer);
  itlb_lookups_++;
}

// L2
void Bench::arm_fill_error(uint64_t line, unsigned beat) { fill_errors_[line] = beat; }

// An error is drawn only for a block that will send the next request of
// its line: the line is absent, no request, fill or snoop of it is open, and
// no older block since the last flush shares it. A snoop that poisoned the
// fill would void the error, so random snoops leave such lines alone.
void Bench::draw_fill_error(Block& block) {
  uint64_t line = block.line;
  if (finished_ || block.fault != kFaultNone || fill_errors_.count(line) || line_state(line) != LineState::kAbsent)
    return;
  if ((out_.l2_req_valid && out_.l2_req_line == line) || ((snoop_pending_ || snoop_open_) && snoop_line_ == line))
    return;
  for (const Fill& fill : fills_)
    if (fill.line == line) return;
  for (const Block& older : live_)
    if (older.line == line) return;
  if (!random.chance(options.fill_error_rate)) return;
  block.fill_error = true;
  fill_errors_[line] = unsigned(random.range(0, 1));
  drawn_errors_.insert(line);
  fill_errors_drawn_++;
}

LineState Bench::line_state(uint64_t line) const {
  auto found = lines_.find(line);
  LineState state = found == lines_.end() ? LineState::kAbsent : found->second;
  // The victim of a fill under way may already be invalid, so a fill's line
  // counts toward its set.
  auto set = set_lines_.find(unsigned(line & 255));
  size_t lines = set == set_lines_.end() ? 0 : set->second.size();
  for (const Fill& fill : fills_)
    if ((fill.line & 255) == (line & 255) && (set == set_lines_.end() || !set->second.count(fill.line))) lines++;
  bool crowded = lines > 4;
  if (state == LineState::kPresent && (crowded || flips_ > 0)) state = LineState::kMaybe;
  return state;
}

void Bench::fill_complete(const Fill& fill) {
  set_lines_[unsigned(fill.line & 255)].insert(fill.line);
  LineState state = (fill.poisoned || fill.fenced || fill.error_any) ? LineState::kAbsent : LineState::kPresent;
  if ((fence_window_ || fill.snooped) && state == LineState::kPresent) state = LineState::kMaybe;
  lines_[fill.line] = state;
  if (snoop_open_ && fill.line == snoop_line_) snoop_fill_seen_ = true;
}

void Bench::send_snoop(uint64_t line, std::function<void()> accepted, std::function<void()> acked) {
  if (snoop_busy()) fail("testbench sent a snoop while one is open");
  snoop_pending_ = true;
  snoop_line_ = line;
  snoop_accepted_ = std::move(accepted);
  snoop_acked_ = std::move(acked);
}

void Bench::random_snoop() {
  if (options.snoop_rate <= 0 || snoop_busy() || finished_ || in_reset_) return;
  if (!random.chance(options.snoop_rate)) return;
  uint64_t line;
  unsigned choice = unsigned(random.range(0, 3));
  if (choice <= 1 && !live_.empty())
    line = live_[random.range(0, live_.size() - 1)].line;
  else if (choice == 2 && !fills_.empty())
    line = fills_.front().line;
  else
    line = pa_of(context_now_, random.range(exec_low_, exec_high_ - 1)) >> 6;
  if (fill_errors_.count(line)) return;
  for (const Fill& fill : fills_)
    if (fill.line == line && fill.error_beat >= 0) return;
  snoop_pending_ = true;
  snoop_line_ = line;
  snoop_accepted_ = nullptr;
  snoop_acked_ = nullptr;
}

void Bench::l2_update() {
  if (in_.fill) {
    Fill& head = fills_.front();
    if (!head.poisoned) bytes_generation_[head.line] = head.generation;
    if (head.error_beat == int(head.beats)) head.error_any = true;
    head.beats++;
    if (head.beats == 2) {
      note("fill line " + hex(head.line) + " complete" +
           (head.poisoned ? " (poisoned)" : head.snooped ? " (requested during its snoop)" : ""));
      fill_complete(head);
      fills_.pop_front();
    }
  }

  if (out_.l2_req_valid && in_.l2_ready) {
    if (!fills_.empty())
      fail("L2 request for line " + hex(out_.l2_req_line) + " while the miss of line " +
           hex(fills_.front().line) + " is outstanding");
    Fill fill;
    fill.line = out_.l2_req_line;
    fill.accept = cycle_;
    fill.generation = generation_[fill.line];
    // The snoop's poison step may come after this request, and the design
    // may then drop the fill, although L2 answers it with the new bytes.
    fill.snooped = snoop_open_ && fill.line == snoop_line_;
    unsigned latency = options.l2_latency;
    unsigned spread = latency / 4;
    uint64_t delay = std::max<uint64_t>(1, latency - spread + random.range(0, 2 * spread));
    fill.due[0] = cycle_ + delay;
    fill.due[1] = fill.due[0] + (random.chance(0.6) ? 1 : random.range(2, 4));
    auto error = fill_errors_.find(fill.line);
    if (error != fill_errors_.end()) {
      fill.error_beat = int(error->second);
      fill_errors_.erase(error);
      drawn_errors_.erase(fill.line);
    }
    fills_.push_back(fill);
    l2_requests_[fill.line]++;
    l2_request_total_++;
    note("L2 request line " + hex(fill.line) + (fill.error_beat >= 0 ? " (fill error)" : ""));

    // A miss on a snooped line after the snoop was taken shows that the line
    // was read again from L2, which answers with the new bytes. Every block
    // that uses the line, a straddler's first halfword included, is let off,
    // because the testbench cannot see which of them read the cache before
    // the invalidation.
    if (snoop_open_ && fill.line == snoop_line_) snoop_candidates_.clear();
    for (const Block& block : live_) {
      if (stale_lines_.erase({block.uid, fill.line})) {
        bool other = false;
        for (const auto& entry : stale_lines_) other |= entry.first == block.uid;
        if (!other) stale_uids_.erase(block.uid);
      }
    }
  }

  if (snoop_pending_ && out_.snoop_ready) {
    snoop_pending_ = false;
    snoop_open_ = true;
    snoop_accept_ = cycle_;
    snoop_fill_seen_ = false;
    snoops_++;
    snoop_generation_ = ++generation_[snoop_line_];
    LineState state = line_state(snoop_line_);
    note("snoop line " + hex(snoop_line_) +
         (state == LineState::kPresent ? " (present)" : state == LineState::kMaybe ? " (maybe present)" : " (absent)"));
    // A fence.i open at the same time may clear the line first.
    if (state == LineState::kPresent && fence_phase_ == Phase::kIdle) snoop_hits_min_++;
    if (state != LineState::kAbsent) snoop_hits_max_++;
    for (Fill& fill : fills_) {
      if (fill.line != snoop_line_) continue;
      if (fill.beats == 0) {
        // Poisoned: the beats come after the snoop's tag read bound, and carry
        // garbage because they must be neither installed nor used.
        fill.poisoned = true;
        fill.due[0] = std::max(fill.due[0], cycle_ + 9);
        fill.due[1] = std::max(fill.due[1], fill.due[0] + 1);
      } else {
        snoop_hits_max_++;
      }
    }
    snoop_candidates_.clear();
    for (const Block& block : live_) snoop_candidates_.insert(block.uid);
    if (snoop_accepted_) {
      auto callback = std::move(snoop_accepted_);
      snoop_accepted_ = nullptr;
      callback();
    }
  }

  if (snoop_open_ && out_.snoop_ack_valid && in_.ack_ready) {
    snoop_open_ = false;
    last_ack_cycle_ = cycle_;
    uint64_t& acked = acked_generation_[snoop_line_];
    acked = std::max(acked, snoop_generation_);
    lines_[snoop_line_] = snoop_fill_seen_ ? LineState::kMaybe : LineState::kAbsent;
    for (const Block& block : live_)
      if (snoop_candidates_.count(block.uid)) {
        stale_uids_.insert(block.uid);
        stale_lines_.insert({block.uid, snoop_line_});
      }
    snoop_candidates_.clear();
    note("snoop ack line " + hex(snoop_line_));
    if (snoop_acked_) {
      auto callback = std::move(snoop_acked_);
      snoop_acked_ = nullptr;
      callback();
    }
  } else if (snoop_open_ && cycle_ - snoop_accept_ > 5000) {
    fail("snoop of line " + hex(snoop_line_) + " not acked for 5000 cycles");
  }

}

// STALE DELIVERY
// Every window the instruction cache hands to the aligner is tagged with the
// generation of the bytes it read, and of the line of a straddler's first
// halfword carried in from the block before. An entry of the micro-op cache
// takes the tags of the block it was built from. No micro-op may be
// delivered from bytes of a generation whose snoop has been acked, and a
// micro-op's bytes are those of the lines that its instruction spans.
uint64_t Bench::bytes_generation(uint64_t line) const {
  if (in_.fill && !fills_.front().poisoned && fills_.front().line == line) return fills_.front().generation;
  auto found = bytes_generation_.find(line);
  if (found != bytes_generation_.end()) return found->second;
  auto current = generation_.find(line);
  return current == generation_.end() ? 0 : current->second;
}

void Bench::watch_generations() {
  if (in_reset_ || !options.monitors) return;
  const Vtk_frontend& d = *top_;
  constexpr unsigned kSeqBits = 6;
  constexpr unsigned kLineBits = 38;
  for (unsigned k = 0; k < 2; k++) {
    if (!((d.mon_window_valid_o >> k) & 1)) continue;
    unsigned seq = (d.mon_window_seq_o >> (k * kSeqBits)) & 63;
    uint64_t line = 0;
    for (unsigned bit = 0; bit < kLineBits; bit++)
      line |= uint64_t((d.mon_window_line_o[(k * kLineBits + bit) / 32] >> ((k * kLineBits + bit) % 32)) & 1) << bit;
    const Block* block = live_block(seq);
    if (!block) continue;  // dropped by a flush in this cycle
    if (block->fault == kFaultNone && line != block->line)
      fail("window of block seq " + std::to_string(seq) + " at " + hex(block->start_pc) + " names PA line " +
           hex(line) + ", its translation gives " + hex(block->line));
    Fetched fetched;
    fetched.uid = block->uid;
    fetched.key = entry_key_of(*block);
    fetched.tags.push_back({block->line, bytes_generation(block->line)});

    // The straddler's first halfword, from the block before or from the
    // micro-op cache entry that left it dangling
    const Block* before = block->carry ? live_block((seq + 63) % 64) : nullptr;
    if (before && before->line != block->line) {
      const Fetched& previous = fetched_[before->seq];
      auto entry = entry_tags_.find(entry_key_of(*before));
      if (previous.uid == before->uid && !previous.tags.empty())
        fetched.tags.push_back(previous.tags.front());
      else if (entry != entry_tags_.end() && !entry->second.empty())
        fetched.tags.push_back(entry->second.front());
    }
    fetched_[seq] = fetched;
  }

  if (d.mon_build_o) {
    unsigned seq = d.mon_build_seq_o & 63;
    const Fetched& fetched = fetched_[seq];
    if (fetched.uid == 0)
      fail("a micro-op cache entry became valid for block seq " + std::to_string(seq) +
           ", whose window the instruction cache never handed over");
    entry_tags_[fetched.key] = fetched.tags;
    builds_seen_++;
    last_build_cycle_ = cycle_;
  }
}

void Bench::check_generation(const ModelUop& uop, const Block& block, unsigned path) {
  if (!options.monitors) return;
  if (uop.exc == kExcPageFault || uop.exc == kExcAccessFault) return;
  const std::vector<LineTag>* tags = nullptr;
  if (path) {
    auto entry = entry_tags_.find(entry_key_of(block));
    if (entry == entry_tags_.end())
      fail("micro-op " + uop.str() + " from the micro-op cache for block seq " + std::to_string(block.seq) +
           " at " + hex(block.start_pc) + ", whose key no entry seen since reset was built for");
    tags = &entry->second;
  } else if (fetched_[block.seq].uid == block.uid) {
    tags = &fetched_[block.seq].tags;
  }
  if (!tags) return;

  // A tag counts for the micro-ops whose bytes lie in its line, so the
  // carried straddler's line binds the straddler alone. A partial marker is
  // decoded from its first halfword.
  unsigned bytes = uop.exc == kExcPartial ? 2 : uop.length;
  uint64_t first = line_of(block.context, uop.pc), last = line_of(block.context, uop.pc + bytes - 1);
  for (const LineTag& tag : *tags) {
    if (tag.line != first && tag.line != last) continue;
    auto acked = acked_generation_.find(tag.line);
    if (acked == acked_generation_.end()) continue;
    generation_checks_++;
    if (tag.generation < acked->second)
      fail("micro-op " + uop.str() + (path ? " from the micro-op cache" : " from the legacy path") +
           " was built from generation " + std::to_string(tag.generation) + " of line " + hex(tag.line) +
           ", and the snoop that ended that generation was acked (line at generation " +
           std::to_string(acked->second) + ")");
  }
}

std::vector<Bench::FillView> Bench::l2_outstanding() const {
  std::vector<FillView> view;
  for (const Fill& fill : fills_) view.push_back({fill.line, fill.beats, fill.poisoned});
  return view;
}

std::vector<Block> Bench::plan(size_t count) {
  std::vector<Block> blocks;
  size_t commit = 0;
  uint64_t start = trace.pc.empty() ? 0 : trace.pc[0];
  Context saved = predict_context_;
  predict_context_ = trace.initial;
  while (blocks.size() < count && commit < trace.size()) {
    size_t before = commit;
    Block block = correct_block(commit, start, false);
    block.line = pa_of(block.context, block.start_pc) >> 6;
    blocks.push_back(block);
    if (block.leaves) {
      // continue after a special as the core would, from its next entry
      commit = block.cend;
      if (commit >= trace.size()) break;
      start = trace.pc[commit];
    }
    if (commit == before && start == block.start_pc) break;
  }
  predict_context_ = saved;
  return blocks;
}

void Bench::insert_entry(size_t at, uint64_t pc, unsigned length, const Special& special) {
  if (at < commit_) fail("testbench inserted a trace entry behind rename");
  trace.pc.insert(trace.pc.begin() + long(at), pc);
  trace.length.insert(trace.length.begin() + long(at), uint8_t(length));
  std::map<size_t, Special> moved;
  for (auto& [index, entry] : trace.special) moved[index >= at ? index + 1 : index] = entry;
  moved[at] = special;
  trace.special = std::move(moved);
  auto shift = [at](size_t& index) {
    if (index >= at) index++;
  };
  shift(predict_commit_);
  shift(leave_commit_);
  for (Block& block : live_) {
    shift(block.cbegin);
    shift(block.cend);
  }
  offered_.clear();
  if (mode_ == Mode::kCorrect) predict_start_ = trace.pc[predict_commit_];
}

void Bench::end_trace(size_t minimum, size_t tail) {
  size_t walked = std::max({commit_, predict_commit_, leave_commit_});
  for (const Block& block : live_) walked = std::max(walked, block.cend);
  for (const Block& block : offered_) walked = std::max(walked, block.cend);
  size_t at = std::max({minimum, commit_ + tail, walked + 1});
  if (at >= trace.size()) return;
  trace.pc.resize(at);
  trace.length.resize(at);
  trace.special.erase(trace.special.lower_bound(at), trace.special.end());
  note("trace ends at commit " + std::to_string(at));
}

}  // namespace harness
