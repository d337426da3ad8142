`verilator_config

// Testbench packages keep their helper classes in the package file
lint_off -rule DECLFILENAME -file "*dv/*_pkg.sv"
