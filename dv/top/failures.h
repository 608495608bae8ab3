// Failed checks of a C++ bench, counted by check for the test runner
#pragma once

#include <cstdint>
#include <cstdio>
#include <map>
#include <string>

#include "verilated.h"

namespace ajr {

// The runner never excuses these checks, whatever a test's KNOWN_ERROR says
constexpr const char* kModelErrorCheck = "the model reported an error (RTL assertion or $error)";

class FailureTally {
 public:
  // Counts one failure of `check` and returns the run's total
  int add(const std::string& check) {
    ++counts_[check];
    return ++total_;
  }
  int total() const { return total_; }

  // A failed assertion or $error stops the model unless the error limit is
  // raised (+verilator+error+limit), and then only its error count shows it
  bool model_error(const VerilatedContext& context) const {
    return context.gotError() || context.errorCount() > 0;
  }

  // One line per distinct failed check, printed before the verdict line
  void print() const {
    std::printf("failed checks: %zu\n", counts_.size());
    for (const auto& entry : counts_)
      std::printf("failed %lld times: %s\n", (long long)entry.second, entry.first.c_str());
  }

 private:
  std::map<std::string, int64_t> counts_;
  int total_ = 0;
};

}  // namespace ajr
