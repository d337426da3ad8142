# Data-port tests of jmd_top (dv/tb/tb_tests_ports.cpp)
PORT_TESTS := ports_smp_markers ports_smp_ceiling ports_axi_resp ports_egr_ceiling ports_llr_reset ports_smp_partial
TOP_TESTS += $(PORT_TESTS)
TOP_TESTS_REDUCED += $(PORT_TESTS)
