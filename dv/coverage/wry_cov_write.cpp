// =============================================================================
// wry_cov_write.cpp : coverage data file of one testbench run
// =============================================================================
#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void wry_cov_write(const char* path) {
  if (!path || !*path) return;
  Verilated::threadContextp()->coveragep()->write(path);
}
