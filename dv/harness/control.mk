# Control and status registers through jmd_top (dv/tb/tb_tests_control.cpp)
CONTROL_TESTS := ctl_stop ctl_commit ctl_quiesce
TOP_TESTS += $(CONTROL_TESTS)
TOP_TESTS_REDUCED += $(CONTROL_TESTS)
