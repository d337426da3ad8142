# A priori LLR tests of jmd_top (dv/tb/tb_tests_apri.cpp). apri_exhaustive
# needs all 16 hypotheses of Nt 2 QPSK in the list, so it runs on the full
# build only, whose K_MAX is 16.
APRIORI_TESTS := apri_modes apri_zero apri_saturate apri_mixed apri_withheld apri_rate16 apri_halfword apri_drain \
	apri_length apri_drops apri_withhold apri_ctx_reset apri_global_reset apri_latency apri_latency_loaded
TOP_TESTS += $(APRIORI_TESTS) apri_exhaustive
TOP_TESTS_REDUCED += $(APRIORI_TESTS)
