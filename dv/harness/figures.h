#pragma once

#include "bench.h"

namespace harness {

// Where each legacy micro-op of a kernel run comes from, and what ends each
// hit run. Printed after the summary as FIGURES lines.
class Figures {
 public:
  explicit Figures(Bench& bench);
  void print(const std::string& name);

 private:
  enum Source {
    kBarred,          // legacy-only or faulted block
    kUnprobedCached,  // sequential behind a legacy block, key hit before
    kUnprobedCold,    // sequential behind a legacy block, key never hit
    kMissedCached,    // looked up and missed, key hit before
    kMissedCold,      // looked up and missed, key never hit
    kSources
  };
  // Loss classes of the legacy micro-ops. Wrong-path micro-ops form a class
  // of their own, and the cold class joins unprobed and missed cold blocks.
  enum Loss { kLossWrong, kLossUnprobedCached, kLossMissedCached, kLossCold, kLossBarred, kLosses };
  enum Break { kBreakLegacy, kBreakRedirect, kBreakResync, kBreaks };
  static constexpr int kUnseen = -2;
  static constexpr int kFromCache = -1;

  struct Seen {
    BlockKey key;
    bool sequential = false;
    bool taken = false;
    bool barred = false;
    bool correct = false;
    size_t uops = 0;
    int source = kUnseen;  // legacy source once its first micro-op is taken
  };

  void taken(const Block& block);
  void uop(const Block& block, bool correct);
  void cycle();
  void close_run(int why, int source);

  Bench& bench_;
  std::map<uint64_t, Seen> blocks_;  // by uid, until delivered
  std::set<BlockKey> hit_keys_;
  uint64_t last_flushes_ = 0;
  bool have_previous_ = false;
  bool previous_taken_ = false;
  bool last_from_cache_ = false;  // path of the last block that delivered a micro-op

  uint64_t source_uops_[kSources] = {};
  uint64_t source_blocks_[kSources] = {};
  uint64_t source_wrong_uops_[kSources] = {};
  uint64_t loss_uops_[kLosses] = {};
  uint64_t cache_uops_ = 0;
  uint64_t empty_blocks_ = 0;
  uint64_t blocks_taken_[2] = {};  // wrong path, correct path

  // hit runs, measured as the bench does
  uint64_t cycle_legacy_ = 0, cycle_cache_ = 0;
  int cycle_source_ = -1;
  uint64_t seen_redirects_ = 0, seen_resyncs_ = 0;
  bool run_open_ = false;
  uint64_t run_start_ = 0, run_last_ = 0, run_uops_ = 0;
  uint64_t run_breaks_[kBreaks] = {};
  uint64_t run_breaks_long_[kBreaks] = {};
  uint64_t legacy_breaks_[kSources] = {};
  std::map<uint64_t, uint64_t> run_lengths_;  // cycles to runs, by powers of two
  std::map<std::pair<uint64_t, int>, uint64_t> break_blocks_;  // start and source to breaks
  uint64_t cycle_start_pc_ = 0;
  std::map<std::pair<uint64_t, int>, uint64_t> legacy_blocks_;  // start and source to micro-ops
  uint64_t long_runs_ = 0, long_cycles_ = 0, long_uops_ = 0;
};

}  // namespace harness
