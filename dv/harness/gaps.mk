# AXI errors while DRAINING and at the cut-off cycle, deep AXI_LIMIT, LLR remainders and shared egress pages (dv/tb/tb_tests_gaps.cpp)
GAPS_TESTS := err_draining err_cutoff limit_deep llr_remainders egress_shared
TOP_TESTS += $(GAPS_TESTS)
TOP_TESTS_REDUCED += $(GAPS_TESTS)
