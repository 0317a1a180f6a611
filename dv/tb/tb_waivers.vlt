`verilator_config

// The reference model's functions are kept out of line, because inlined they made one clocked
// block of tens of megabytes of C++ that took over an hour to compile. They touch the model's
// state, which only its own clocked blocks and the tests' clocked code read, so the scheduling
// hazard that this rule warns of does not arise.
lint_off -rule IMPURE -file "*dv/tb/tb_ref_model.sv"
