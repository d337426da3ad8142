// Coverage data writer called from the bound cover-point module's final block
#include "Vjmd_top__Dpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// The file name comes from +verilator+coverage+file+ on the command line. A
// run without it, such as a measurement or a run by hand, writes nothing, so
// no coverage.dat lands in the working folder.
void jmd_coverage_write() {
  const char *file = Verilated::commandArgsPlusMatch("verilator+coverage+file+");
  if (file && *file) Verilated::threadContextp()->coveragep()->write();
}
