RESET_TESTS := reset_short
