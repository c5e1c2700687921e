#pragma once

#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace harness {

std::vector<std::string> directed_tests();
int run_directed(const Options& options, int argc, char** argv);

// Setup and trace helpers shared by the test files
using Symbols = std::map<std::string, uint64_t>;
Symbols load_symbols(Bench& bench);
uint64_t symbol(Bench& bench, const Symbols& symbols, const std::string& name);
void need_cache(Bench& bench);
unsigned mutate_line(Bench& bench, uint64_t line, const Context& context = Context());
std::set<uint64_t> trace_lines(Bench& bench);

// A test that runs on its own program (--elf). run_program_test returns
// false for a name that the list does not hold.
struct ProgramTest {
  const char* name;
  void (*body)(Bench&);
};
std::vector<std::string> program_test_names(const std::vector<ProgramTest>& tests);
bool run_program_test(const std::vector<ProgramTest>& tests, const Options& options, int argc, char** argv,
                      int& status);

// Two-block fetch tests (pairs.cc)
std::vector<std::string> pair_tests();
bool run_pair_test(const Options& options, int argc, char** argv, int& status);

// Prefix, replacement and line buffer tests of the micro-op cache (prefix.cc)
std::vector<std::string> prefix_tests();
bool run_prefix_test(const Options& options, int argc, char** argv, int& status);

// Silence after a fetch fault (faults.cc)
std::vector<std::string> fault_tests();
bool run_fault_test(const Options& options, int argc, char** argv, int& status);

}  // namespace harness
