RESET_TESTS := reset_short reset_pulse
