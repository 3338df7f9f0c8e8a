// =============================================================================
// wry_cov_write.cpp : coverage data file per testbench run
// =============================================================================
#include <string>
#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Each run of the suite writes its own file, named by process id, because
// the runner starts every test with the same plusargs.
extern "C" void wry_cov_write(const char* folder) {
  if (!folder || !*folder) return;
  std::string path = std::string(folder) + "/run_" + std::to_string(getpid()) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path.c_str());
}
