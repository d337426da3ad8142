# Interface rules stated where the specification was silent (dv/tb/tb_tests_rules.cpp)
RULES_TESTS := rules_regs rules_ceilings rules_commands rules_credits rules_drops rules_drain rules_reset rules_dropped_block
TOP_TESTS += $(RULES_TESTS)
TOP_TESTS_REDUCED += $(RULES_TESTS)
