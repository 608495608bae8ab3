// Tests on the 8 + 1 lane build with P = 32 and 8 taps
#include "Vajr_top_p32_l8.h"
#include "tests.h"

int main(int argc, char** argv) {
  return ajr::run_test<Vajr_top_p32_l8>(ajr::small_build(8, 32, 8), argc, argv);
}
