`verilator_config

// Testbench packages keep their helper classes in the package file
lint_off -rule DECLFILENAME -file "*dv/*_pkg.sv"

// A priori parameters that wait for the units that use them
lint_off -rule UNUSEDPARAM -file "*rtl/jmd_pkg.sv" -match "*'APR_*"
