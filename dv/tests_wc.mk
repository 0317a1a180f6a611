WC_TESTS := wc_merge wc_line_byte wc_inplace wc_wd_backpressure wc_reset wc_stage_race wc_empty_mask
