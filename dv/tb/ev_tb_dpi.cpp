// Coverage write-out for the top-level testbench, which ends through exit() with its own code
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" int ev_tb_coverage_write(const char* filename) {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(filename);
  return 1;
#else
  (void)filename;
  return 0;
#endif
}
