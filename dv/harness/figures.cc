#include "figures.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <vector>

namespace harness {

namespace {

constexpr uint64_t kHitRunCycles = 32;
constexpr unsigned kTopBlocks = 8;

std::string format_share(uint64_t part, uint64_t total) {
  char text[16];
  std::snprintf(text, sizeof text, "%.1f%%", total ? 100.0 * double(part) / double(total) : 0.0);
  return text;
}

const char* const kSourceNames[] = {"barred", "unprobed-cached", "unprobed-cold", "missed-cached",
                                    "missed-cold"};
const char* const kLossNames[] = {"wrong path", "unprobed cached", "missed cached", "cold", "barred"};
const char* const kBreakNames[] = {"legacy", "redirect", "resync"};

}  // namespace

Figures::Figures(Bench& bench) : bench_(bench) {
  bench_.on_taken = [this](const Block& block) { taken(block); };
  bench_.on_uop = [this](const ModelUop&, const Block& block, bool correct) { uop(block, correct); };
  bench_.on_cycle = [this]() { cycle(); };
}

// BLOCKS
// A block is sequential as the FTQ marks it: the block before it was not
// taken and no flush came between them.
void Figures::taken(const Block& block) {
  uint64_t flushes = bench_.redirects() + bench_.resyncs();
  Seen seen;
  seen.key = key_of(block);
  seen.sequential = have_previous_ && !previous_taken_ && flushes == last_flushes_;
  seen.taken = block.taken;
  seen.barred = block.bkpt_armed || block.fault != kFaultNone;
  seen.correct = block.correct;
  seen.uops = block.uops;
  if (block.uops == 0) empty_blocks_++;
  blocks_taken_[block.correct]++;
  blocks_[block.uid] = seen;
  have_previous_ = true;
  previous_taken_ = block.taken;
  last_flushes_ = flushes;
}

void Figures::uop(const Block& block, bool correct) {
  auto found = blocks_.find(block.uid);
  if (found == blocks_.end()) return;
  Seen& seen = found->second;
  bool from_cache = bench_.last_path() != 0;

  // first micro-op of the block decides its source
  if (seen.source == kUnseen) {
    if (from_cache) {
      seen.source = kFromCache;
      hit_keys_.insert(seen.key);
    } else {
      bool cached = hit_keys_.count(seen.key) != 0;
      if (seen.barred)
        seen.source = kBarred;
      else if (seen.sequential && !last_from_cache_)
        seen.source = cached ? kUnprobedCached : kUnprobedCold;
      else
        seen.source = cached ? kMissedCached : kMissedCold;
      source_blocks_[seen.source]++;
    }
    last_from_cache_ = from_cache;
  }

  if (from_cache) {
    cycle_cache_++;
    cache_uops_++;
  } else {
    cycle_legacy_++;
    source_uops_[seen.source]++;
    legacy_blocks_[{block.start_pc, seen.source}]++;
    if (!seen.correct) source_wrong_uops_[seen.source]++;
    int loss = kLossCold;
    if (!correct)
      loss = kLossWrong;
    else if (seen.source == kBarred)
      loss = kLossBarred;
    else if (seen.source == kUnprobedCached)
      loss = kLossUnprobedCached;
    else if (seen.source == kMissedCached)
      loss = kLossMissedCached;
    loss_uops_[loss]++;
    if (cycle_source_ < 0) {
      cycle_source_ = seen.source;
      cycle_start_pc_ = block.start_pc;
    }
  }

  // forget blocks far behind
  while (blocks_.size() > 256) blocks_.erase(blocks_.begin());
}

// HIT RUNS
// Called at the start of every cycle, so it closes the cycle before.
void Figures::cycle() {
  bool redirect = bench_.redirects() != seen_redirects_;
  bool resync = bench_.resyncs() != seen_resyncs_;
  seen_redirects_ = bench_.redirects();
  seen_resyncs_ = bench_.resyncs();
  uint64_t now = bench_.now() ? bench_.now() - 1 : 0;

  if (cycle_legacy_)
    close_run(kBreakLegacy, cycle_source_);
  else if (redirect)
    close_run(kBreakRedirect, -1);
  else if (resync)
    close_run(kBreakResync, -1);
  if (cycle_cache_ && !cycle_legacy_) {
    if (!run_open_) {
      run_open_ = true;
      run_start_ = now;
      run_uops_ = 0;
    }
    run_uops_ += cycle_cache_;
    run_last_ = now;
  }
  cycle_legacy_ = cycle_cache_ = 0;
  cycle_source_ = -1;
}

void Figures::close_run(int why, int source) {
  if (!run_open_) return;
  run_open_ = false;
  uint64_t cycles = run_last_ - run_start_ + 1;
  uint64_t bucket = 1;
  while (bucket * 2 <= cycles) bucket *= 2;
  run_lengths_[bucket]++;
  run_breaks_[why]++;
  if (why == kBreakLegacy && source >= 0) {
    legacy_breaks_[source]++;
    break_blocks_[{cycle_start_pc_, source}]++;
  }
  if (cycles >= kHitRunCycles) {
    run_breaks_long_[why]++;
    long_runs_++;
    long_cycles_ += cycles;
    long_uops_ += run_uops_;
  }
}

// REPORT
void Figures::print(const std::string& name) {
  cycle();
  close_run(kBreakRedirect, -1);
  uint64_t legacy = 0;
  for (uint64_t count : source_uops_) legacy += count;
  uint64_t total = legacy + cache_uops_;
  std::printf("FIGURES %s micro-ops: %" PRIu64 " from the cache, %" PRIu64 " legacy; blocks: %" PRIu64
              " on the correct path, %" PRIu64 " on a wrong path, %" PRIu64 " empty\n",
              name.c_str(), cache_uops_, legacy, blocks_taken_[1], blocks_taken_[0], empty_blocks_);
  for (int source = 0; source < kSources; source++)
    std::printf("FIGURES %s legacy %-16s %7" PRIu64 " micro-ops %5.1f%% of all, %6" PRIu64
                " blocks, %6" PRIu64 " micro-ops on a wrong path\n",
                name.c_str(), kSourceNames[source], source_uops_[source],
                total ? 100.0 * double(source_uops_[source]) / double(total) : 0.0, source_blocks_[source],
                source_wrong_uops_[source]);

  std::string losses;
  for (int loss = 0; loss < kLosses; loss++)
    losses += std::string(loss ? ", " : " ") + kLossNames[loss] + " " + std::to_string(loss_uops_[loss]) + " (" +
              format_share(loss_uops_[loss], total) + ")";
  std::printf("FIGURES %s legacy micro-ops by loss:%s\n", name.c_str(), losses.c_str());

  std::string lengths;
  for (const auto& [bucket, count] : run_lengths_)
    lengths += " " + std::to_string(bucket) + ":" + std::to_string(count);
  std::printf("FIGURES %s hit runs by cycles (power of two and up):%s\n", name.c_str(), lengths.c_str());
  for (int why = 0; why < kBreaks; why++)
    std::printf("FIGURES %s hit runs ended by %s: %" PRIu64 " (%" PRIu64 " of 32 cycles or more)\n",
                name.c_str(), kBreakNames[why], run_breaks_[why], run_breaks_long_[why]);
  for (int source = 0; source < kSources; source++)
    std::printf("FIGURES %s hit runs ended by a %s legacy block: %" PRIu64 "\n", name.c_str(),
                kSourceNames[source], legacy_breaks_[source]);

  auto print_top = [&](const std::map<std::pair<uint64_t, int>, uint64_t>& counts, const char* what) {
    std::vector<std::pair<uint64_t, std::pair<uint64_t, int>>> top;
    for (const auto& [block, count] : counts) top.push_back({count, block});
    std::sort(top.rbegin(), top.rend());
    for (size_t k = 0; k < top.size() && k < kTopBlocks; k++)
      std::printf("FIGURES %s %s %s %s: %" PRIu64 "\n", name.c_str(), what, hex(top[k].second.first).c_str(),
                  kSourceNames[top[k].second.second], top[k].first);
  };
  print_top(break_blocks_, "run breaker");
  print_top(legacy_blocks_, "legacy micro-ops of block");
  if (long_cycles_)
    std::printf("FIGURES %s long runs: %" PRIu64 ", %" PRIu64 " cycles, %.2f micro-ops per cycle\n",
                name.c_str(), long_runs_, long_cycles_, double(long_uops_) / double(long_cycles_));
}

}  // namespace harness
