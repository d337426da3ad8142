# Register map, AXI4-Lite channel timing and resets in mid-traffic (dv/tb/tb_tests_regs_reset.cpp)
REGS_RESET_TESTS := regs_map regs_axil reset_global_live reset_ctx_live
TOP_TESTS += $(REGS_RESET_TESTS)
TOP_TESTS_REDUCED += $(REGS_RESET_TESTS)
