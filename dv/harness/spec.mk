# Specified outcomes left open by the other tests (dv/tb/tb_tests_spec.cpp)
SPEC_TESTS := spec_proto_owner spec_cmd_reset_with spec_cfg_limits spec_event_map spec_desc_bits spec_extremes spec_drop_states
TOP_TESTS += $(SPEC_TESTS)
TOP_TESTS_REDUCED += $(SPEC_TESTS)
