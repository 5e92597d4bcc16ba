// Exit functions of the unit testbenches for coverage builds. They end the
// run with exit(), which skips the coverage write at the end of main, so
// these write the database first.

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

static void lkb_cov_exit(int code) {
  std::fflush(stdout);
  Verilated::threadContextp()->coveragep()->write();
  std::exit(code);
}

extern "C" void lkb_dp_exit(int code) { lkb_cov_exit(code); }
extern "C" void lkb_opmem_exit(int code) { lkb_cov_exit(code); }
extern "C" void lkb_cov_dpi_exit(int code) { lkb_cov_exit(code); }
