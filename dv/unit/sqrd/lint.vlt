`verilator_config

// A build of this unit alone uses only part of the package
lint_off -rule UNUSEDPARAM -file "*rtl/jmd_pkg.sv"
