# Corner-case tests of jmd_top (dv/tb/tb_tests_corner.cpp)
CORNER_TESTS := corner_singular corner_ties corner_saturation corner_modes corner_reset_stages corner_reset_access
TOP_TESTS += $(CORNER_TESTS)
TOP_TESTS_REDUCED += $(CORNER_TESTS)
