// Tests on the 4 + 1 lane build with P = 64 and 16 taps
#include "Vajr_top_p64_l4.h"
#include "tests.h"

int main(int argc, char** argv) {
  return ajr::run_test<Vajr_top_p64_l4>(ajr::small_build(4, 64, 16), argc, argv);
}
