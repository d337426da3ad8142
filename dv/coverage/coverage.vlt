`verilator_config

// The cover-point module reads a few fields of wide structs and lives in cover_points.sv
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/cover_points.sv"
lint_off -rule DECLFILENAME -file "*dv/coverage/cover_points.sv"

// The latency monitor is testbench code, so its lines are kept out of the data
coverage_off -file "*dv/tb/tb_latency_monitor.sv"
