# Read master against an adversarial memory, LLR port stalls, resets and short egress space (dv/tb/tb_tests_memory_llr.cpp)
MEMORY_LLR_TESTS := mem_adversary mem_4k_align mem_limit mem_err_beats mem_err_resetting llr_stall llr_reset_cut \
	llr_egress_short
TOP_TESTS += $(MEMORY_LLR_TESTS)
TOP_TESTS_REDUCED += $(MEMORY_LLR_TESTS)
