// Tests on the one-lane build with P = 32 and 8 taps
#include "Vajr_top_p32_l1.h"
#include "tests.h"

int main(int argc, char** argv) {
  return ajr::run_test<Vajr_top_p32_l1>(ajr::small_build(1, 32, 8), argc, argv);
}
