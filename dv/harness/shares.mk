# Committed shares through jmd_top (dv/tb/tb_tests_shares.cpp): a commitment
# withdrawn under load, every context committed up to the limit, and RATE
# writes refused
SHARE_TESTS := rate_removed iso_committed_all rate_refused
TOP_TESTS += $(SHARE_TESTS)
TOP_TESTS_REDUCED += $(SHARE_TESTS)
