#pragma once

#include <cstddef>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tk {

// Writes the coverage of one model's context to a file of its own, named
// after the one given by +verilator+coverage+file+, so that every bench of a
// testbench run is kept. Nothing is written unless the model was built with
// coverage.
inline void write_coverage(VerilatedContext& context) {
#if VM_COVERAGE
  static int written = 0;
  context.coveragep()->write(Verilated::defaultContextp()->coverageFilename() + "." + std::to_string(written++));
#else
  (void)context;
#endif
}

// Stimulus source that hands out the items of a list in order and returns
// false once they are all gone.
template <typename Item>
std::function<bool(Item&)> list_source(std::vector<Item> items) {
  auto shared = std::make_shared<std::vector<Item>>(std::move(items));
  auto index = std::make_shared<std::size_t>(0);
  return [shared, index](Item& item) {
    if (*index >= shared->size()) return false;
    item = (*shared)[(*index)++];
    return true;
  };
}

// Tally of a testbench's tests and the names of those that failed
struct TestResults {
  int tests = 0;
  int failed = 0;
  std::vector<std::string> failing;
  void add(const std::string& name, bool good) {
    ++tests;
    if (!good) {
      ++failed;
      failing.push_back(name);
    }
  }
};

}  // namespace tk
