`verilator_config

// The disable condition of every concurrent assertion samples rst_ni on the clock, and this
// is reported as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
