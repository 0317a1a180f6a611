AMOERR_TESTS := amoerr_data amoerr_cut amoerr_mixed amoerr_overcredit
