// Fixture bench of the test runner's own tests, which fails as +case= asks
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Vtb_runner.h"
#include "failures.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto model = std::make_unique<Vtb_runner>(context.get());
  std::string which;
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], "+case=", 6) == 0) which = argv[i] + 6;

  ajr::FailureTally failures;
  bool model_error_seen = false;
  int cycle = 0;
  auto fail = [&](const char* check) {
    if (failures.add(check) <= 20) std::printf("ERROR cycle %d: %s\n", cycle, check);
  };

  // Past the bench's 20 printed failures, so that a later failure shows in
  // the list of failed checks only
  for (cycle = 0; cycle < 40; ++cycle) {
    model->trip = which.rfind("assertion", 0) == 0 && cycle == 30;
    model->clk = 0;
    model->eval();
    context->timeInc(1);
    model->clk = 1;
    model->eval();
    context->timeInc(1);
    if (!model_error_seen && failures.model_error(*context)) {
      model_error_seen = true;
      fail(ajr::kModelErrorCheck);
    }
    if (which != "pass" && which != "other" && cycle < 25) fail("named check");
  }
  if (which == "other" || which == "named_then_other") fail("other check");
  if (which.empty()) fail("no +case= given");
  model->final();

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  failures.print();
  std::printf(failures.total() ? "TEST FAILED\n" : "TEST PASSED\n");
  return failures.total() ? 1 : 0;
}
