#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <tuple>
#include <vector>

namespace uc {

constexpr unsigned kLineUops = 6;
constexpr unsigned kMaxLines = 3;
constexpr unsigned kRows = 32;  // in-flight table, one row per FTQ index
constexpr unsigned kSeqModulo = 64;
constexpr unsigned kIcSets = 256;
constexpr unsigned kIcWays = 4;

enum Exc : unsigned {
  kExcNone = 0,
  kExcPage = 1,
  kExcAccess = 2,
  kExcIllegal = 3,
  kExcBreakpoint = 4,
  kExcPartial = 5,
};

// Outcome that the documents leave open or that depends on timing they do
// not fix
enum class Tri { kNo, kMaybe, kYes };

struct Uop {
  uint64_t pc = 0;
  unsigned length = 2;
  unsigned count = 1;
  unsigned fuse = 0;
  unsigned unit = 0;
  unsigned op = 0;
  unsigned rd = 0, rs1 = 0, rs2 = 0, rs3 = 0;
  unsigned rd_file = 0, rs1_file = 0, rs2_file = 0, rs3_file = 0;
  uint32_t imm = 0;
  unsigned exc = kExcNone;
  bool exc_high = false;
  unsigned path = 0;
  unsigned seq = 0;

  bool operator==(const Uop& other) const;
  bool operator!=(const Uop& other) const { return !(*this == other); }
  std::string str() const;
};

struct Pointer {
  unsigned set = 0;
  unsigned way = 0;
  bool operator==(const Pointer& other) const { return set == other.set && way == other.way; }
  bool hit_by(unsigned notice_set, unsigned notice_ways) const {
    return set == notice_set && ((notice_ways >> way) & 1u);
  }
};

struct Key {
  uint64_t window = 0;
  unsigned asid = 0;
  bool xlate = false;
  unsigned start = 0;
  unsigned end = 15;
  bool taken = false;
  bool carry = false;

  // An entry is keyed without its end and taken flag. A block's end and taken
  // flag decide whether the entry serves it (see Model::serves).
  auto tie() const { return std::tie(window, asid, xlate, start, carry); }
  bool operator<(const Key& other) const { return tie() < other.tie(); }
  bool operator==(const Key& other) const { return tie() == other.tie(); }
  std::string str() const;
};

struct Entry {
  Key key;
  std::vector<Uop> uops;  // as the decoder wrote them
  unsigned lines = 1;
  bool carry_out = false;
  unsigned carry_bits = 0;
  Pointer ptr;
  bool prev_valid = false;  // only for a carry-in entry whose straddler began in another line
  Pointer prev;
  bool sure = true;  // false once it may have been evicted or invalidated

  unsigned end() const { return key.end; }
  bool is_cut(unsigned hw) const;
  // Micro-ops that a block ending at hw takes
  size_t prefix(unsigned hw) const;
};

struct Expect {
  Tri hit = Tri::kNo;
  std::optional<Entry> entry;  // what a hit must return, cut to the block's end
  unsigned entry_lines = 0;    // lines of the whole entry
  bool prefix = false;         // the block ends before the entry
};

// What U1 reports for a block sent to the legacy path
struct LegacyBlock {
  unsigned seq = 0;
  Key key;  // carry is not known yet and is ignored
  bool taken = false;
  bool legacy_only = false;
  unsigned fault = 0;
  bool after_uoc = false;        // right behind a block sent to the micro-op cache
  bool carry_ptr_valid = false;  // U1 handed over a halfword from a cached entry
  Pointer carry_ptr;             // the line that halfword was built from
  bool ends_inside = false;      // taken on the first halfword of a 32-bit instruction
};

// What the instruction cache reports for the window of a legacy block
struct WindowReport {
  unsigned seq = 0;
  Pointer ptr;
  bool prev_valid = false;
  Pointer prev;
  unsigned halfword15 = 0;
};

struct ModelStats {
  uint64_t captures = 0, finished = 0, built = 0, aborted = 0, duplicates = 0, grants = 0,
           invalidated = 0, ambiguous_starts = 0, replacements = 0, served_legacy = 0;
  uint64_t no_cut_min = 0, no_cut_max = 0;  // blocks the unit must and may count in no_cut_o
};

// Reference model of the micro-op cache: entries, invalidation, the
// in-flight table, the build buffer and the reuse filter. Replacement is
// free, so the model never predicts which entry a full set evicts. It keeps
// such entries as unsure, and accepts a miss on them but never wrong data.
class Model {
 public:
  Model(unsigned sets, unsigned ways);

  unsigned sets() const { return sets_; }
  unsigned ways() const { return ways_; }
  unsigned set_of(uint64_t window) const { return unsigned(window & (sets_ - 1)); }
  unsigned line_limit() const { return ways_ < kMaxLines ? ways_ : kMaxLines; }
  static unsigned lines_for(size_t uops) {
    return uops == 0 ? 1 : unsigned((uops + kLineUops - 1) / kLineUops);
  }

  // Configuration
  bool uoc_en = true;
  bool filter_en = false;
  unsigned filter_interval = 4096;
  bool strict_filter = true;  // a block the filter has not seen is never built

  // A change of UOC_EN leaves the blocks in flight open, since the documents
  // do not say in which stage the unit samples it
  void set_uoc_en(bool enable);

  // CYCLE
  // Each cycle the bench calls begin(), then the invalidation inputs, then
  // lookup() and lookup_result(), then the remaining inputs, then end() with
  // the unit's build outputs.
  void begin(uint64_t cycle);

  void evict(unsigned set, unsigned ways);
  void sfence(bool all, unsigned asid);
  void fencei();
  void bkpt_write();
  void flush(bool redirect);
  void reset();

  // The one rule for lookups, the check at the aligner and the check before
  // allocation
  static bool serves(const Entry& entry, const Key& block);
  static Entry cut_to(const Entry& entry, const Key& block);
  Expect lookup(const Key& key) const;
  // A hit or miss seen on an unsure entry settles it
  void lookup_result(const Key& key, bool hit);

  // Read requests pin their ways until the last line is read, so an entry
  // invalidated under a read still holds its ways
  void read_sent(unsigned seq, const Key& key, unsigned lines);
  void read_done(unsigned seq);

  void legacy(const LegacyBlock& block);
  void uoc_block(unsigned seq);  // its FTQ index holds no legacy block now
  void window(const WindowReport& report);
  void build_uop(const Uop& uop);
  void build_done(unsigned seq);
  void grant();

  // Applies the cycle and returns the mismatches found in the build outputs
  std::vector<std::string> end(bool slot_req, bool built, bool aborted);

  // True when a candidate block whose first micro-op arrived now would be
  // captured or skipped in a way the documents fix.
  bool capture_settled() const;
  bool is_candidate(unsigned seq) const;
  bool build_busy() const { return build_.has_value(); }
  std::string build_text() const;  // the build in progress, for traces
  bool stopped() const { return stopped_; }
  const std::map<Key, Entry>& entries() const { return entries_; }
  const Entry* find(const Key& key) const;
  unsigned occupied(unsigned set) const;
  ModelStats stats;

 private:
  struct Row {
    bool valid = false;
    LegacyBlock block;
    Tri candidate = Tri::kNo;
    bool window_seen = false;
    WindowReport report;
    Tri mark = Tri::kNo;
    bool prev_marked = false;  // a notice named the previous-line pointer
    bool stale_marked = false;  // a notice named the window's previous line behind a cached block
    bool started = false;      // first micro-op or done seen
    bool checked_out = false;  // the check at the aligner keeps it out of the build buffer
    uint64_t window_cycle = 0;
  };

  enum class Phase { kCapturing, kFinished, kGranted };

  struct Build {
    Phase phase = Phase::kCapturing;
    unsigned seq = 0;
    Row row;
    std::vector<Uop> uops;
    bool carry = false;
    Tri drop = Tri::kNo;  // kYes: must not become valid
    std::string reason;
    bool abort_event = false;  // an aborted pulse is expected for this build
    uint64_t finished_at = 0;
    uint64_t granted_at = 0;
    uint64_t decided_at = 0;
    uint64_t requested_at = 0;  // last cycle with slot_req_o
    bool requested = false;
    bool flushed = false;
    bool replaces = false;  // an entry with the key ends earlier
    bool waits = false;     // for a read that pins the replaced entry's ways
    Entry entry;
  };

  struct Notice {
    unsigned set, ways;
  };

  struct Read {
    Key key;
    unsigned lines = 1;
    bool removed = false;
    uint64_t flushed_at = 0;  // 0 while the read is live
  };

  void apply_causes();
  void apply_marks();
  void apply_grant();
  void drop_build(Tri how, const std::string& why, bool event);
  void finish_build();
  void apply_notice_to_rows(const Notice& notice);
  bool build_hit_by_notice(const Notice& notice, Tri& how) const;
  Entry make_entry(const Build& build) const;
  void make_unsure(unsigned set);
  void remove(std::map<Key, Entry>::iterator it);
  void place(const Entry& entry);
  bool key_settled(const Key& key) const;
  void check_at_aligner(Row& row);
  bool entry_changed_since(const Row& row) const;
  Tri candidate_of(const Row& row) const;

  unsigned sets_, ways_;
  uint64_t now_ = 0;
  std::map<Key, Entry> entries_;
  std::map<Key, Entry> dying_;  // invalidated this cycle, lookups may still see them
  std::map<unsigned, Read> reads_;  // by seq
  std::map<Key, uint64_t> changed_at_;  // last cycle an entry of the key came, went or was planned over
  std::map<unsigned, uint64_t> set_changed_at_;  // last read sent to or entry removed from a set
  std::array<Row, kRows> rows_{};
  std::optional<Build> build_;
  bool stopped_ = false;
  uint64_t settle_after_ = 0;  // buffer state open until this cycle
  uint64_t silent_drop_at_ = 0;
  uint64_t unstopped_at_ = 0;

  // Inputs of the current cycle
  std::vector<Notice> notices_, last_notices_;
  bool sfence_ = false, sfence_all_ = false, fencei_ = false, bkpt_ = false;
  unsigned sfence_asid_ = 0;
  bool flush_ = false, redirect_ = false, grant_ = false;
  std::vector<std::string> errors_;

  // Reuse filter
  std::set<std::tuple<unsigned, uint64_t, unsigned>> filter_;
  unsigned filter_count_ = 0;
  std::map<std::tuple<unsigned, uint64_t, unsigned>, uint64_t> filter_last_;  // legacy block index
  uint64_t legacy_count_ = 0;
  uint64_t uoc_en_changed_at_ = 0;
  bool uoc_en_changed_ = false;
};

std::string hex(uint64_t value);

}  // namespace uc
