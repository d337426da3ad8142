# Egress tests: other contexts' rate while one LLR sink grants one beat at a time
TOP_TESTS += trickle trickle_heavy
TOP_TESTS_REDUCED += trickle trickle_heavy
