// Tests on the two-lane build with P = 32 and 8 taps
#include "Vajr_top_p32_l2.h"
#include "tests.h"

int main(int argc, char** argv) {
  return ajr::run_test<Vajr_top_p32_l2>(ajr::small_build(2, 32, 8), argc, argv);
}
