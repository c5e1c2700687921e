#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "bench.h"
#include "directed.h"
#include "figures.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: tk_harness --elf FILE --commits FILE [--uoc on|off] [--mispredict P]\n"
               "                  [--mispredict-model stress|branch]\n"
               "                  [--l2-latency N] [--rename-stall P] [--seed N] [--snoop-rate P]\n"
               "                  [--fill-error-rate P] [--fence-i] [--parity-inject P] [--max-cycles N]\n"
               "                  [--legacy-ipc] [--uoc-rate] [--figures] [--no-monitors]\n"
               "       tk_harness --test NAME [--elf FILE] [--seed N] [options as above]\n"
               "       tk_harness --list\n");
}

bool number(const char* text, double& value) {
  char* end = nullptr;
  value = std::strtod(text, &end);
  return end && *end == 0 && end != text;
}

bool integer(const char* text, uint64_t& value) {
  char* end = nullptr;
  value = std::strtoull(text, &end, 0);
  return end && *end == 0 && end != text;
}

}  // namespace

int main(int argc, char** argv) {
  harness::Options options;
  bool list = false;
  bool figures = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.empty() || arg[0] == '+') continue;  // simulator plusargs
    auto value = [&]() -> const char* {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "%s needs a value\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    auto probability = [&](double& target) {
      const char* text = value();
      if (!number(text, target) || target < 0 || target > 1) {
        std::fprintf(stderr, "%s takes a probability from 0 to 1, not %s\n", arg.c_str(), text);
        std::exit(2);
      }
    };
    uint64_t whole = 0;
    if (arg == "--elf") {
      options.elf = value();
    } else if (arg == "--commits") {
      options.commits = value();
    } else if (arg == "--uoc") {
      std::string mode = value();
      if (mode != "on" && mode != "off") {
        std::fprintf(stderr, "--uoc takes on or off\n");
        return 2;
      }
      options.uoc = mode == "on";
    } else if (arg == "--mispredict") {
      probability(options.mispredict);
    } else if (arg == "--mispredict-model") {
      std::string model = value();
      if (model != "stress" && model != "branch") {
        std::fprintf(stderr, "--mispredict-model takes stress or branch\n");
        return 2;
      }
      options.mispredict_model =
          model == "branch" ? harness::MispredictModel::kBranch : harness::MispredictModel::kStress;
    } else if (arg == "--rename-stall") {
      probability(options.rename_stall);
    } else if (arg == "--snoop-rate") {
      probability(options.snoop_rate);
    } else if (arg == "--fill-error-rate") {
      probability(options.fill_error_rate);
    } else if (arg == "--parity-inject") {
      probability(options.parity_inject);
    } else if (arg == "--l2-latency") {
      if (!integer(value(), whole) || whole < 1 || whole > 1000) {
        std::fprintf(stderr, "--l2-latency takes 1 to 1000 cycles\n");
        return 2;
      }
      options.l2_latency = unsigned(whole);
    } else if (arg == "--seed") {
      if (!integer(value(), options.seed)) {
        std::fprintf(stderr, "--seed takes a number\n");
        return 2;
      }
    } else if (arg == "--max-cycles") {
      if (!integer(value(), options.max_cycles)) {
        std::fprintf(stderr, "--max-cycles takes a number\n");
        return 2;
      }
    } else if (arg == "--fence-i") {
      options.fence_i = true;
    } else if (arg == "--legacy-ipc") {
      options.legacy_ipc = true;
    } else if (arg == "--uoc-rate") {
      options.uoc_rate = true;
    } else if (arg == "--test") {
      options.test = value();
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else if (arg == "--figures") {
      figures = true;
    } else if (arg == "--no-monitors") {
      options.monitors = false;
    } else if (arg == "--list") {
      list = true;
    } else {
      std::fprintf(stderr, "unknown option %s\n", arg.c_str());
      usage();
      return 2;
    }
  }

  if (list) {
    for (const std::string& name : harness::directed_tests()) std::printf("%s\n", name.c_str());
    for (const std::string& name : harness::pair_tests()) std::printf("%s\n", name.c_str());
    for (const std::string& name : harness::prefix_tests()) std::printf("%s\n", name.c_str());
    for (const std::string& name : harness::fault_tests()) std::printf("%s\n", name.c_str());
    return 0;
  }
  int status = 0;
  if (!options.test.empty() && harness::run_pair_test(options, argc, argv, status)) return status;
  if (!options.test.empty() && harness::run_prefix_test(options, argc, argv, status)) return status;
  if (!options.test.empty() && harness::run_fault_test(options, argc, argv, status)) return status;
  if (!options.test.empty()) return harness::run_directed(options, argc, argv);
  if (options.elf.empty() || options.commits.empty()) {
    usage();
    return 2;
  }

  harness::Bench bench(options, argc, argv);
  std::string error;
  if (!bench.load(error)) {
    std::fprintf(stderr, "%s\n", error.c_str());
    std::printf("FAIL %s: %s\n", options.elf.c_str(), error.c_str());
    return 1;
  }
  if (!bench.program.patches.empty() && !options.fence_i)
    std::fprintf(stderr, "note: %s rewrites its code and runs without --fence-i\n", options.elf.c_str());
  std::string name = options.elf;
  size_t slash = name.find_last_of('/');
  if (slash != std::string::npos) name = name.substr(slash + 1);
  if (name.size() > 4 && name.compare(name.size() - 4, 4, ".elf") == 0) name.resize(name.size() - 4);
  std::unique_ptr<harness::Figures> breakdown;
  if (figures) breakdown = std::make_unique<harness::Figures>(bench);
  status = bench.run(name);
  if (breakdown) breakdown->print(name);
  return status;
}
