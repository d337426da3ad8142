# Register timing: when writes take effect, and what the end of a reset clears
TOP_TESTS += regs_timing_clear regs_timing_cmd regs_timing_reset
TOP_TESTS_REDUCED += regs_timing_clear regs_timing_cmd regs_timing_reset
