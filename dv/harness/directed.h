#pragma once

#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace harness {

std::vector<std::string> directed_tests();
int run_directed(const Options& options, int argc, char** argv);

// Trace helpers shared by the directed and pair tests.
unsigned mutate_line(Bench& bench, uint64_t line, const Context& context = Context());
std::set<uint64_t> trace_lines(Bench& bench);

// Two-block fetch tests (pairs.cc). run_pair_test returns false for a name
// it does not hold.
std::vector<std::string> pair_tests();
bool run_pair_test(const Options& options, int argc, char** argv, int& status);

// Prefix, replacement and line buffer tests of the micro-op cache (prefix.cc)
std::vector<std::string> prefix_tests();
bool run_prefix_test(const Options& options, int argc, char** argv, int& status);

}  // namespace harness
