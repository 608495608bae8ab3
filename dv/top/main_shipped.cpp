// Tests on the shipped build
#include "Vajr_top.h"
#include "tests.h"

int main(int argc, char** argv) { return ajr::run_test<Vajr_top>(ajr::shipped_build(), argc, argv); }
