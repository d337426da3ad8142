// Coverage data writer called from the bound cover-point module's final block
#include "Vjmd_top__Dpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// The file name comes from +verilator+coverage+file+ on the command line
void jmd_coverage_write() { Verilated::threadContextp()->coveragep()->write(); }
