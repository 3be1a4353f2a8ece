#include <cinttypes>
#include <cstdlib>
#include <cstring>
#include <string>

#include "environment.h"
#include "tests.h"

#if VM_COVERAGE
#include "verilated.h"
#include "verilated_cov.h"
#endif

namespace {

bool Option(const char* argument, const char* name, std::string* value) {
  size_t length = std::strlen(name);
  if (std::strncmp(argument, name, length) != 0) return false;
  *value = argument + length;
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  tb::Options options;
  std::string value;
  for (int i = 1; i < argc; ++i) {
    if (Option(argv[i], "+test=", &value)) {
      options.test = value;
    } else if (Option(argv[i], "+case=", &value)) {
      options.case_file = value;
    } else if (Option(argv[i], "+seed=", &value)) {
      options.seed = std::strtoull(value.c_str(), nullptr, 0);
    } else if (Option(argv[i], "+credit_start_delay=", &value)) {
      options.credit_start_delay = std::atoi(value.c_str());
    } else if (std::strcmp(argv[i], "+no_directory_view") == 0) {
      options.directory_view = false;
    } else if (std::strcmp(argv[i], "+verbose") == 0) {
      options.verbose = true;
    } else if (std::strcmp(argv[i], "+list") == 0) {
      for (const auto& test : tb::Tests()) std::printf("%s\n", test.first.c_str());
      return 0;
    } else {
      options.simulator_arguments.push_back(argv[i]);
    }
  }

  std::string name = options.case_file.empty() ? options.test : options.case_file;
  auto test = tb::Tests().find(options.test);
  if (options.case_file.empty() && test == tb::Tests().end()) {
    std::printf("FAIL %s: no such test\n", options.test.c_str());
    return 2;
  }

  tb::Report::Get().SetVerbose(options.verbose);
  bool passed = false;
  {
    tb::Environment env(options);
    env.directory_check.enabled = options.directory_view;
    std::printf("INFO build %s, seed %" PRIu64 ", test %s\n", env.config.name.c_str(), options.seed, name.c_str());
    passed = options.case_file.empty() ? test->second(env) : tb::RunCaseFile(env, options.case_file);
    passed = env.directory_check.Finish() && passed;
    passed = passed && tb::Report::Get().Errors() == 0;
    std::printf("INFO %" PRIu64 " cycles, %" PRIu64 " reads checked, %d errors\n", env.Cycle(),
                env.scoreboard.reads_checked, tb::Report::Get().Errors());
#if VM_COVERAGE
    // The counters live in the model, so they are written before the environment deletes it.
    // The file is the one named by +verilator+coverage+file+, coverage.dat by default.
    Verilated::threadContextp()->coveragep()->write();
#endif
  }
  std::printf("%s %s\n", passed ? "RESULT PASS" : "RESULT FAIL", name.c_str());
  return passed ? 0 : 1;
}
