// ============================================================================
// pen_cov_dump.cpp : coverage file writer called from the final block
// ============================================================================

#include <verilated.h>
#include <verilated_cov.h>

// The file name is the context's own, set by +verilator+coverage+file+NAME
extern "C" void pen_cov_dump_write() {
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write();
}
