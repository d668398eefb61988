// Coverage counts must survive a failing test, so $fatal and assertion errors
// write the coverage file before the run ends. This replaces Verilator's
// default vl_fatal, which aborts without writing it.
#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
  (void)hier;
  VerilatedContext* const context = Verilated::threadContextp();
  context->gotError(true);
  context->gotFinish(true);
  if (filename && filename[0]) {
    VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
  } else {
    VL_PRINTF("%%Error: %s\n", msg);
  }
  context->coveragep()->write();
  Verilated::runFlushCallbacks();
  VL_PRINTF("Aborting...\n");
  Verilated::runFlushCallbacks();
  Verilated::runExitCallbacks();
  std::exit(1);
}
