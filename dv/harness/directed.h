#pragma once

#include <string>
#include <vector>

#include "bench.h"

namespace harness {

std::vector<std::string> directed_tests();
int run_directed(const Options& options, int argc, char** argv);

}  // namespace harness
