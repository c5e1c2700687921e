#pragma once

#include <string>
#include <vector>

#include "bench.h"

namespace harness {

std::vector<std::string> directed_tests();
int run_directed(const Options& options, int argc, char** argv);

// Two-block fetch tests (pairs.cc). run_pair_test returns false for a name
// it does not hold.
std::vector<std::string> pair_tests();
bool run_pair_test(const Options& options, int argc, char** argv, int& status);

}  // namespace harness
