#include "uc_model.h"

#include <algorithm>
#include <cstdio>

namespace uc {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

bool Uop::operator==(const Uop& o) const {
  return pc == o.pc && length == o.length && count == o.count && fuse == o.fuse &&
         unit == o.unit && op == o.op && rd == o.rd && rs1 == o.rs1 && rs2 == o.rs2 &&
         rs3 == o.rs3 && rd_file == o.rd_file && rs1_file == o.rs1_file &&
         rs2_file == o.rs2_file && rs3_file == o.rs3_file && imm == o.imm && exc == o.exc &&
         exc_high == o.exc_high && path == o.path && seq == o.seq;
}

std::string Uop::str() const {
  char text[200];
  std::snprintf(text, sizeof text,
                "pc %s len %u count %u fuse %u unit %u op %u rd %u rs %u/%u/%u files %u%u%u%u "
                "imm %s exc %u%s path %u seq %u",
                hex(pc).c_str(), length, count, fuse, unit, op, rd, rs1, rs2, rs3, rd_file,
                rs1_file, rs2_file, rs3_file, hex(imm).c_str(), exc, exc_high ? " high" : "",
                path, seq);
  return text;
}

std::string Key::str() const {
  char text[120];
  std::snprintf(text, sizeof text, "window %s asid %u xlate %u [%u..%u]%s carry %u",
                hex(window).c_str(), asid, xlate, start, end, taken ? " taken" : "", carry);
  return text;
}

// CUTS
// The last halfword of a micro-op, counted from its window. A straddler ends
// at halfword 0.
static int last_halfword(const Uop& uop, uint64_t window) {
  uint64_t offset = (uop.pc + uop.length - 2 - (window << 5)) & ((uint64_t(1) << 39) - 1);
  return offset < 32 ? int(offset / 2) : -1;
}

bool Entry::is_cut(unsigned hw) const {
  if (hw == key.end) return true;
  for (const Uop& uop : uops)
    if (last_halfword(uop, key.window) == int(hw)) return true;
  return false;
}

size_t Entry::prefix(unsigned hw) const {
  size_t count = 0;
  while (count < uops.size() && last_halfword(uops[count], key.window) <= int(hw)) ++count;
  return count;
}

Model::Model(unsigned sets, unsigned ways) : sets_(sets), ways_(ways) {}

bool Model::serves(const Entry& entry, const Key& block) {
  if (!(entry.key == block) || !entry.is_cut(block.end)) return false;
  return !(block.taken && block.end == entry.end() && entry.carry_out);
}

Entry Model::cut_to(const Entry& entry, const Key& block) {
  Entry cut = entry;
  if (block.end == entry.end()) return cut;
  cut.uops.resize(entry.prefix(block.end));
  cut.lines = lines_for(cut.uops.size());
  cut.carry_out = false;
  cut.key.end = block.end;
  return cut;
}

// STATE QUERIES
const Entry* Model::find(const Key& key) const {
  auto found = entries_.find(key);
  return found == entries_.end() ? nullptr : &found->second;
}

unsigned Model::occupied(unsigned set) const {
  unsigned lines = 0;
  for (const auto& [key, entry] : entries_)
    if (set_of(key.window) == set) lines += entry.lines;
  return lines;
}

bool Model::is_candidate(unsigned seq) const {
  const Row& row = rows_[seq % kRows];
  return row.valid && row.block.seq == seq && candidate_of(row) != Tri::kNo;
}

// A block kept out at the window report may be a candidate after all when
// its entry went before the unit's check
Tri Model::candidate_of(const Row& row) const {
  if (row.checked_out && entry_changed_since(row)) return Tri::kMaybe;
  return row.candidate;
}

std::string Model::build_text() const {
  if (!build_) return "none";
  const char* phase = build_->phase == Phase::kCapturing ? "capturing"
                      : build_->phase == Phase::kFinished ? "finished"
                                                          : "granted";
  return std::string(phase) + " seq " + std::to_string(build_->seq) + " " + build_->row.block.key.str() +
         (build_->drop == Tri::kYes ? " dropped" : build_->drop == Tri::kMaybe ? " maybe dropped" : "") +
         (build_->reason.empty() ? "" : " (" + build_->reason + ")");
}

bool Model::capture_settled() const {
  if (!build_) return now_ > settle_after_;
  if (build_->drop != Tri::kNo) return false;
  return build_->phase == Phase::kFinished || build_->phase == Phase::kCapturing;
}

// CYCLE INPUTS
void Model::begin(uint64_t cycle) {
  now_ = cycle;
  dying_.clear();
  notices_.clear();
  sfence_ = sfence_all_ = fencei_ = bkpt_ = false;
  flush_ = redirect_ = grant_ = false;
  errors_.clear();
}

void Model::read_sent(unsigned seq, const Key& key, unsigned lines) {
  Read read;
  read.key = key;
  read.lines = lines;
  read.removed = entries_.count(key) == 0;  // hit in the cycle of its invalidation
  reads_[seq] = read;
  set_changed_at_[set_of(key.window)] = now_;
}

void Model::place(const Entry& entry) {
  entries_.erase(entry.key);
  entries_[entry.key] = entry;
  changed_at_[entry.key] = now_;
}

// True when no entry of the key came, went or was planned over lately, so the
// check at the aligner has one answer whatever cycle the unit makes it in
bool Model::key_settled(const Key& key) const {
  auto changed = changed_at_.find(key);
  if (changed != changed_at_.end() && now_ <= changed->second + 8) return false;
  if (dying_.count(key)) return false;
  if (build_ && build_->row.block.key == key && build_->phase != Phase::kCapturing) return false;
  const Entry* entry = find(key);
  return !entry || entry->sure;
}

void Model::check_at_aligner(Row& row) {
  const Key& key = row.block.key;
  const Entry* entry = find(key);
  bool settled = key_settled(key);
  bool served = entry && serves(*entry, key);
  bool no_cut = entry && entry->end() > key.end && !entry->is_cut(key.end);
  bool eligible = row.candidate != Tri::kNo;
  if (served) ++stats.served_legacy;
  // A block that the filter may keep out need not be counted
  bool certain = row.candidate == Tri::kYes;
  if (no_cut && settled && certain && !row.block.ends_inside) ++stats.no_cut_min;
  if (no_cut || !settled) ++stats.no_cut_max;
  if (!eligible) return;
  if ((served || no_cut) && settled) {
    row.candidate = Tri::kNo;
    row.checked_out = true;
  } else if (served || no_cut || !settled) {
    row.candidate = Tri::kMaybe;
  }
}

void Model::read_done(unsigned seq) { reads_.erase(seq); }

void Model::remove(std::map<Key, Entry>::iterator it) {
  for (auto& [seq, read] : reads_)
    if (read.key == it->first) read.removed = true;
  dying_[it->first] = it->second;
  changed_at_[it->first] = now_;
  set_changed_at_[set_of(it->first.window)] = now_;
  entries_.erase(it);
  ++stats.invalidated;
}

void Model::evict(unsigned set, unsigned ways) {
  notices_.push_back({set, ways});
  for (auto it = entries_.begin(); it != entries_.end();) {
    const Entry& entry = it->second;
    bool hit = entry.ptr.hit_by(set, ways) ||
               (entry.key.carry && entry.prev_valid && entry.prev.hit_by(set, ways));
    auto next = std::next(it);
    if (hit) remove(it);
    it = next;
  }
}

void Model::sfence(bool all, unsigned asid) {
  sfence_ = true;
  sfence_all_ = all;
  sfence_asid_ = asid;
  for (auto it = entries_.begin(); it != entries_.end();) {
    auto next = std::next(it);
    if (all || it->first.asid == asid) remove(it);
    it = next;
  }
}

void Model::fencei() {
  fencei_ = true;
  while (!entries_.empty()) remove(entries_.begin());
}

void Model::bkpt_write() { bkpt_ = true; }

void Model::flush(bool redirect) {
  flush_ = true;
  redirect_ = redirect_ || redirect;
}

void Model::reset() {
  entries_.clear();
  dying_.clear();
  rows_ = {};
  build_.reset();
  stopped_ = false;
  settle_after_ = now_ + 1;
  filter_.clear();
  filter_count_ = 0;
  filter_last_.clear();
  legacy_count_ = 0;
  reads_.clear();
  changed_at_.clear();
  set_changed_at_.clear();
  uoc_en_changed_ = false;
  notices_.clear();
  last_notices_.clear();
}

void Model::set_uoc_en(bool enable) {
  if (enable == uoc_en) return;
  uoc_en = enable;
  uoc_en_changed_ = true;
  uoc_en_changed_at_ = now_;
  for (Row& row : rows_)
    if (row.valid && !row.block.legacy_only && row.block.fault == 0 && !stopped_)
      row.candidate = Tri::kMaybe;
  drop_build(Tri::kMaybe, "UOC_EN changed", false);
}

// LOOKUP
Expect Model::lookup(const Key& key) const {
  Expect expect;
  auto found = entries_.find(key);
  if (found != entries_.end() && serves(found->second, key)) {
    expect.hit = found->second.sure ? Tri::kYes : Tri::kMaybe;
    expect.entry = cut_to(found->second, key);
    expect.entry_lines = found->second.lines;
    expect.prefix = key.end != found->second.end();
    return expect;
  }
  auto dying = dying_.find(key);
  if (dying != dying_.end() && serves(dying->second, key)) {
    expect.hit = Tri::kMaybe;
    expect.entry = cut_to(dying->second, key);
    expect.entry_lines = dying->second.lines;
    return expect;
  }
  // A granted build becomes valid in a cycle the documents leave open
  if (build_ && build_->phase == Phase::kGranted && serves(build_->entry, key)) {
    expect.hit = Tri::kMaybe;
    expect.entry = cut_to(build_->entry, key);
    expect.entry_lines = build_->entry.lines;
  }
  return expect;
}

void Model::lookup_result(const Key& key, bool hit) {
  auto found = entries_.find(key);
  if (found == entries_.end() || found->second.sure) return;
  if (!serves(found->second, key)) return;
  if (hit) {
    found->second.sure = true;
  } else {
    changed_at_[key] = now_;
    entries_.erase(found);
  }
}

// IN-FLIGHT TABLE
void Model::uoc_block(unsigned seq) { rows_[seq % kRows] = Row{}; }

void Model::legacy(const LegacyBlock& block) {
  Row& row = rows_[block.seq % kRows];
  row = Row{};
  row.valid = true;
  row.block = block;

  // Reuse filter
  auto hashed = std::make_tuple(block.key.asid, block.key.window, block.key.start);
  bool seen = filter_.count(hashed) != 0;
  filter_.insert(hashed);
  if (++filter_count_ >= filter_interval && filter_interval != 0) {
    filter_.clear();
    filter_count_ = 0;
  }

  // Without the strict filter the hash may alias and the clear may fall a
  // block or two either way, so only a sighting well inside the current
  // interval is certain
  uint64_t index = legacy_count_++;
  auto last = filter_last_.find(hashed);
  bool inside = last != filter_last_.end();
  if (inside && filter_interval != 0)
    inside = last->second >= 2 && (last->second - 2) / filter_interval == (index + 2) / filter_interval;
  filter_last_[hashed] = index;
  Tri filter;
  if (!filter_en) filter = Tri::kYes;
  else if (strict_filter) filter = seen ? Tri::kYes : Tri::kNo;
  else filter = inside ? Tri::kYes : Tri::kMaybe;

  bool eligible = uoc_en && !block.legacy_only && block.fault == 0 && !stopped_;
  row.candidate = eligible ? filter : Tri::kNo;
  if (uoc_en_changed_ && now_ <= uoc_en_changed_at_ + 3 && !block.legacy_only && block.fault == 0 &&
      !stopped_)
    row.candidate = Tri::kMaybe;
}

void Model::window(const WindowReport& report) {
  Row& row = rows_[report.seq % kRows];
  if (!row.valid || row.block.seq != report.seq) {
    errors_.push_back("bench: window report for seq " + std::to_string(report.seq) +
                      " without a legacy block");
    return;
  }
  row.window_seen = true;
  row.report = report;
  row.window_cycle = now_;
  check_at_aligner(row);

  // The window left the cache one cycle after its I2, so the notice of the
  // cycle before also applies to it
  for (const Notice& notice : last_notices_) {
    if (report.ptr.hit_by(notice.set, notice.ways)) row.mark = Tri::kYes;
    if (report.prev_valid && report.prev.hit_by(notice.set, notice.ways)) {
      if (row.block.after_uoc) row.stale_marked = true;
      else row.prev_marked = true;
    }
  }
}

void Model::apply_notice_to_rows(const Notice& notice) {
  for (Row& row : rows_) {
    if (row.valid && row.block.carry_ptr_valid && row.block.carry_ptr.hit_by(notice.set, notice.ways))
      row.prev_marked = true;
    if (!row.valid || !row.window_seen) continue;
    if (row.report.ptr.hit_by(notice.set, notice.ways)) row.mark = Tri::kYes;
    if (row.report.prev_valid && row.report.prev.hit_by(notice.set, notice.ways)) {
      if (row.block.after_uoc) row.stale_marked = true;
      else row.prev_marked = true;
    }
  }
}

// BUILD BUFFER
void Model::build_uop(const Uop& uop) {
  Row& row = rows_[uop.seq % kRows];
  if (!row.valid || row.block.seq != uop.seq) {
    errors_.push_back("bench: micro-op for seq " + std::to_string(uop.seq) +
                      " without a legacy block");
    return;
  }
  if (build_ && build_->phase == Phase::kCapturing && build_->seq == uop.seq) {
    build_->uops.push_back(uop);
    if (uop.exc != kExcNone) drop_build(Tri::kYes, "exception", uop.exc != kExcPartial);
    if (build_->uops.size() > kLineUops * line_limit()) drop_build(Tri::kYes, "too many lines", true);
    return;
  }
  if (row.started) return;
  row.started = true;
  if (candidate_of(row) == Tri::kNo || stopped_) return;
  if (build_ || now_ <= settle_after_) {
    if (!capture_settled()) ++stats.ambiguous_starts;
    return;
  }
  build_ = Build{};
  build_->seq = uop.seq;
  build_->row = row;
  build_->uops.push_back(uop);
  if (candidate_of(row) == Tri::kMaybe) drop_build(Tri::kMaybe, "open candidate", false);
  if (entry_changed_since(row)) drop_build(Tri::kMaybe, "entry changed after the check", false);
  apply_marks();
  if (uop.exc != kExcNone) drop_build(Tri::kYes, "exception", uop.exc != kExcPartial);
  ++stats.captures;
}

void Model::build_done(unsigned seq) {
  Row& row = rows_[seq % kRows];
  if (!row.valid || row.block.seq != seq) {
    errors_.push_back("bench: done report for seq " + std::to_string(seq) +
                      " without a legacy block");
    return;
  }
  if (build_ && build_->phase == Phase::kCapturing && build_->seq == seq) {
    build_->row = row;
    finish_build();
    return;
  }
  if (row.started) return;
  row.started = true;
  if (candidate_of(row) == Tri::kNo || stopped_) return;
  if (build_ || now_ <= settle_after_) {
    if (!capture_settled()) ++stats.ambiguous_starts;
    return;
  }
  // A block with no micro-op starts and ends in its done report
  build_ = Build{};
  build_->seq = seq;
  build_->row = row;
  if (candidate_of(row) == Tri::kMaybe) drop_build(Tri::kMaybe, "open candidate", false);
  if (entry_changed_since(row)) drop_build(Tri::kMaybe, "entry changed after the check", false);
  ++stats.captures;
  finish_build();
}

void Model::drop_build(Tri how, const std::string& why, bool event) {
  if (!build_ || how == Tri::kNo) return;
  if (how == Tri::kYes && build_->drop != Tri::kYes) {
    // A build already doubtful may never have been captured, so it owes no pulse
    build_->abort_event = event && build_->drop == Tri::kNo;
    build_->drop = Tri::kYes;
    build_->decided_at = now_;
    build_->reason = why;
  } else if (build_->drop == Tri::kNo) {
    build_->drop = Tri::kMaybe;
    build_->decided_at = now_;
    build_->reason = why;
  }
}

Entry Model::make_entry(const Build& build) const {
  Entry entry;
  entry.key = build.row.block.key;
  entry.key.carry = build.carry;
  entry.uops = build.uops;
  entry.lines = lines_for(build.uops.size());
  uint64_t base = build.row.block.key.window << 5;
  bool ends_at_14 = build.uops.empty()
                        ? true
                        : build.uops.back().pc + build.uops.back().length == base + 30;
  entry.carry_out = !build.row.block.taken && build.row.block.key.end == 15 && ends_at_14;
  entry.carry_bits = build.row.report.halfword15;
  entry.ptr = build.row.report.ptr;
  if (build.row.block.carry_ptr_valid) {
    entry.prev_valid = build.carry;
    entry.prev = build.row.block.carry_ptr;
  } else {
    entry.prev_valid = build.carry && build.row.report.prev_valid && !build.row.block.after_uoc;
    entry.prev = build.row.report.prev;
  }
  return entry;
}

bool Model::entry_changed_since(const Row& row) const {
  auto changed = changed_at_.find(row.block.key);
  return changed != changed_at_.end() && changed->second + 8 >= row.window_cycle;
}

// Marks that the buffer can see as soon as the block's carry-in is known
void Model::apply_marks() {
  Build& build = *build_;
  const Row& row = rows_[build.seq % kRows];
  if (!row.valid || row.block.seq != build.seq) return;
  build.row = row;
  uint64_t window = row.block.key.window;
  bool known = !build.uops.empty() || build.phase != Phase::kCapturing;
  bool carry = !build.uops.empty() && (build.uops.front().pc >> 5) != window;
  drop_build(row.mark, "marked in flight", false);
  if (row.prev_marked && known) drop_build(carry ? Tri::kYes : Tri::kMaybe, "previous line", false);
  if (row.stale_marked) drop_build(Tri::kMaybe, "window's previous line", false);
  if (carry) {
    const Row& before = rows_[(build.seq + kSeqModulo - 1) % kRows];
    if (before.valid && before.block.seq == (build.seq + kSeqModulo - 1) % kSeqModulo) {
      drop_build(before.mark, "previous block marked", false);
      // The row before is marked by its own previous-line pointer too, and the
      // unit may or may not look at that pointer for a block without carry-in
      if (before.prev_marked || before.stale_marked)
        drop_build(Tri::kMaybe, "previous block's previous line", false);
    }
  }
}

void Model::finish_build() {
  Build& build = *build_;
  const Row& row = build.row;
  uint64_t window = row.block.key.window;
  build.carry = !build.uops.empty() && (build.uops.front().pc >> 5) != window;
  build.phase = Phase::kFinished;
  build.finished_at = now_;
  ++stats.finished;

  if (!row.window_seen) errors_.push_back("bench: done report before the window report");
  for (const Uop& uop : build.uops)
    if (uop.exc != kExcNone) drop_build(Tri::kYes, "exception", uop.exc != kExcPartial);
  if (lines_for(build.uops.size()) > line_limit()) drop_build(Tri::kYes, "too many lines", true);
  apply_marks();
  if (stopped_) drop_build(Tri::kYes, "builds stopped by sfence.vma", false);
  build.entry = make_entry(build);
}

void Model::grant() { grant_ = true; }

bool Model::build_hit_by_notice(const Notice& notice, Tri& how) const {
  const Row& row = build_->row;
  how = Tri::kNo;
  bool carry_line = row.block.carry_ptr_valid && row.block.carry_ptr.hit_by(notice.set, notice.ways);
  if (!row.window_seen && !carry_line) return false;
  bool report_prev = row.window_seen && row.report.prev_valid &&
                     row.report.prev.hit_by(notice.set, notice.ways);
  if (row.window_seen && row.report.ptr.hit_by(notice.set, notice.ways)) how = Tri::kYes;
  if (how == Tri::kNo && !carry_line && report_prev && row.block.after_uoc) {
    how = Tri::kMaybe;
  } else if (how == Tri::kNo && (carry_line || report_prev)) {
    bool carry_known = build_->phase != Phase::kCapturing || !build_->uops.empty();
    bool carry = !build_->uops.empty() && (build_->uops.front().pc >> 5) != row.block.key.window;
    how = carry_known && !carry ? Tri::kMaybe : carry_known ? Tri::kYes : Tri::kMaybe;
  }
  return how != Tri::kNo;
}

// The entries of a set whose victims are open may leave in the next cycles
void Model::make_unsure(unsigned set) {
  for (auto& [key, entry] : entries_)
    if (set_of(key.window) == set) {
      entry.sure = false;
      changed_at_[key] = now_;
    }
}

// CYCLE END
void Model::apply_causes() {
  for (const Notice& notice : notices_) {
    Tri how;
    if (build_ && build_hit_by_notice(notice, how))
      drop_build(how, "eviction notice", build_->phase == Phase::kGranted && how == Tri::kYes);
    if (build_ && build_->phase != Phase::kGranted) {
      // A mark on the row before reaches a carry-in build as it is captured
      unsigned before_seq = (build_->seq + kSeqModulo - 1) % kSeqModulo;
      const Row& before = rows_[before_seq % kRows];
      bool no_carry = !build_->uops.empty() &&
                      (build_->uops.front().pc >> 5) == build_->row.block.key.window;
      // A row behind a cached block is also named by the line its handed-over
      // halfword was built from
      bool named = (before.window_seen &&
                    (before.report.ptr.hit_by(notice.set, notice.ways) ||
                     (before.report.prev_valid && before.report.prev.hit_by(notice.set, notice.ways)))) ||
                   (before.block.carry_ptr_valid && before.block.carry_ptr.hit_by(notice.set, notice.ways));
      if (!no_carry && before.valid && before.block.seq == before_seq && named)
        drop_build(Tri::kMaybe, "previous block's line", false);
    }
  }
  if (sfence_ && build_) {
    bool match = sfence_all_ || build_->row.block.key.asid == sfence_asid_;
    if (build_->phase == Phase::kGranted)
      drop_build(match ? Tri::kYes : Tri::kMaybe, "sfence.vma", match);
    else
      drop_build(Tri::kYes, "sfence.vma", build_->phase == Phase::kFinished);
  }
  if (fencei_) drop_build(Tri::kYes, "fence.i", true);
  if (bkpt_ && build_) {
    drop_build(build_->phase == Phase::kGranted ? Tri::kMaybe : Tri::kYes, "breakpoint write",
               build_->phase != Phase::kGranted);
  }
  if (flush_ && build_ && build_->phase == Phase::kCapturing) {
    drop_build(Tri::kYes, "flush before the done report", true);
    build_->flushed = true;
  }
}

void Model::apply_grant() {
  ++stats.grants;
  if (!build_ || build_->phase != Phase::kFinished) {
    errors_.push_back("slot_req_o high with no finished build waiting");
    return;
  }
  build_->phase = Phase::kGranted;
  build_->granted_at = now_;
  const Key& key = build_->entry.key;
  auto found = entries_.find(key);
  const Entry* old = nullptr;
  if (found != entries_.end()) {
    const Entry& entry = found->second;
    if (serves(entry, key)) {
      drop_build(entry.sure ? Tri::kYes : Tri::kMaybe, "duplicate", true);
    } else if (entry.end() < key.end) {
      // The old tags leave when the new ones are written, so lookups may miss from now on
      old = &entry;
      build_->replaces = true;
      found->second.sure = false;
      changed_at_[key] = now_;
    } else {
      // The documents do not say what the slot does with a block that a longer
      // entry made valid after the check at the aligner has no cut for
      drop_build(Tri::kMaybe, "longer entry without a cut", false);
    }
  } else if (dying_.count(key)) {
    drop_build(Tri::kMaybe, "duplicate", false);
  }
  if (build_->drop != Tri::kYes) {
    unsigned set = set_of(key.window);
    unsigned window_lines = 0;
    for (const auto& [other, entry] : entries_)
      if (other.window == key.window) window_lines += entry.lines;
    unsigned lines = build_->entry.lines;
    // The replaced entry's ways are free for the plan unless a read still pins them
    unsigned old_lines = 0;
    if (old) {
      bool read_open = false;
      for (const auto& [seq, read] : reads_)
        if (!read.removed && read.key == key) read_open = true;
      window_lines -= old->lines;
      old_lines = old->lines;
      if (read_open) {
        build_->waits = true;
        make_unsure(set);
        drop_build(Tri::kMaybe, "replaced entry pinned by a read", false);
      }
    }
    std::set<Key> pinned_keys;
    unsigned pinned = 0;
    for (const auto& [seq, read] : reads_)
      if (read.removed && set_of(read.key.window) == set && pinned_keys.insert(read.key).second)
        pinned += read.lines;
    // The plan is made before the slot, so the ways that an invalidation in
    // the slot cycle frees still count as taken
    unsigned freed = 0;
    for (const auto& [other, entry] : dying_) {
      if (set_of(other.window) == set && !pinned_keys.count(other)) freed += entry.lines;
      if (other.window == key.window) window_lines += entry.lines;
    }
    if (occupied(set) + pinned + freed + lines > ways_ + old_lines ||
        window_lines + lines > line_limit()) {
      // Victims are free to choose, and a set whose ways are pinned by reads
      // may leave the build no way at all
      make_unsure(set);
      drop_build(Tri::kMaybe, "no free way", false);
    }
  }
}

std::vector<std::string> Model::end(bool slot_req, bool built, bool aborted) {
  // This cycle's causes may show in aborted_o at once; built_o reflects the
  // state the cycle started with
  Tri drop_at_start = build_ ? build_->drop : Tri::kNo;
  bool granted_at_start = build_ && build_->phase == Phase::kGranted;
  std::string reason_at_start = build_ ? build_->reason : "";
  apply_causes();
  if (grant_) apply_grant();

  if (built && aborted) errors_.push_back("built_o and aborted_o in the same cycle");
  if (built) {
    if (!build_ || !granted_at_start) {
      errors_.push_back("built_o without a granted build");
    } else if (drop_at_start == Tri::kYes) {
      errors_.push_back("built_o for a build that must be dropped (" + reason_at_start + ")");
      build_.reset();
    } else if (now_ < build_->granted_at + 1) {
      errors_.push_back("built_o in the grant cycle, before any line was written");
      build_.reset();
    } else {
      Entry entry = build_->entry;
      entry.sure = drop_at_start == Tri::kNo;
      if (build_->replaces) ++stats.replacements;
      place(entry);
      ++stats.built;
      build_.reset();
      // A build made valid in this cycle still meets this cycle's invalidations
      for (const Notice& notice : notices_) evict(notice.set, notice.ways);
      if (sfence_) sfence(sfence_all_, sfence_asid_);
      if (fencei_) fencei();
    }
    settle_after_ = now_ + 1;
  } else if (aborted) {
    if (build_ && build_->drop != Tri::kNo) {
      ++stats.aborted;
      if (build_->reason == "duplicate") ++stats.duplicates;
      build_.reset();
    } else if (build_) {
      errors_.push_back(std::string("aborted_o for a build that must complete (") +
                        (build_->phase == Phase::kCapturing ? "capturing seq " + std::to_string(build_->seq)
                                                            : build_->entry.key.str()) +
                        ")");
      build_.reset();
    } else if (silent_drop_at_ != 0 && now_ <= silent_drop_at_ + 12) {
      // A build the model let go silently may report late
      ++stats.aborted;
    } else if (stopped_ || now_ <= unstopped_at_ + 12) {
      // While builds are stopped the buffer may capture and drop on its own
      ++stats.aborted;
    } else {
      errors_.push_back("aborted_o with no build in progress");
    }
    settle_after_ = now_ + 1;
  }

  // In-flight table
  for (const Notice& notice : notices_) apply_notice_to_rows(notice);
  if (sfence_) {
    for (Row& row : rows_)
      if (row.valid && (sfence_all_ || row.block.key.asid == sfence_asid_)) row.mark = Tri::kYes;
    stopped_ = true;
  }
  // A flushed read may keep its ways pinned while it drains
  for (auto it = reads_.begin(); it != reads_.end();) {
    if (flush_ && it->second.flushed_at == 0) it->second.flushed_at = now_;
    auto next = std::next(it);
    if (it->second.flushed_at != 0 && now_ > it->second.flushed_at + 16) reads_.erase(it);
    it = next;
  }
  if (flush_) {
    for (Row& row : rows_) row = Row{};
    if (redirect_ && stopped_) {
      stopped_ = false;
      unstopped_at_ = now_;
    }
  }

  // Deadlines
  if (build_) {
    Build& build = *build_;
    if (slot_req) {
      build.requested = true;
      build.requested_at = now_;
    }
    // A lookup or an invalidation that changes the build's set holds the
    // request until the tags plan again, so the wait counts from the last one.
    // A build may also wait while reads pin ways of its set.
    unsigned build_set = set_of(build.entry.key.window);
    auto changed = set_changed_at_.find(build_set);
    uint64_t plan_from = std::max(build.finished_at,
                                  changed == set_changed_at_.end() ? uint64_t(0) : changed->second);
    for (const auto& [seq, read] : reads_)
      if (set_of(read.key.window) == build_set) plan_from = now_;
    if (build.phase == Phase::kFinished && build.drop == Tri::kNo && !build.requested &&
        now_ > plan_from + 8) {
      errors_.push_back("finished build of " + build.entry.key.str() +
                        " never raised slot_req_o");
      build_.reset();
      settle_after_ = now_ + 1;
    } else if (build.phase == Phase::kGranted &&
               now_ > build.granted_at + build.entry.lines + 6 + (build.waits ? 400 : 0)) {
      errors_.push_back("granted build of " + build.entry.key.str() +
                        " gave neither built_o nor aborted_o");
      build_.reset();
      settle_after_ = now_ + 1;
    } else if (build.phase != Phase::kGranted && build.drop != Tri::kNo && !slot_req) {
      // A dropped build may leave without asking for its slot. A build also
      // lowers its request for a few cycles while the tags replan, so the
      // wait counts from its last request.
      bool capture_over = build.phase == Phase::kFinished || build.flushed;
      uint64_t since = std::max({build.finished_at, build.decided_at, build.requested_at});
      unsigned wait = build.abort_event ? 10 : build.drop == Tri::kMaybe ? 8 : 3;
      if (capture_over && now_ >= since + wait) {
        if (build.abort_event)
          errors_.push_back("no aborted_o for a build dropped by " + build.reason);
        build_.reset();
        settle_after_ = now_ + 1;
        silent_drop_at_ = now_;
      }
    }
  }

  last_notices_ = notices_;
  return errors_;
}

}  // namespace uc
