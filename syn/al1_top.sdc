current_design $::env(DESIGN_NAME)

set clk_period 2222
set io_max_delay 444
set io_min_delay 44

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock clk_i $data_inputs
set_input_delay -min $io_min_delay -clock clk_i $data_inputs
set_output_delay -max $io_max_delay -clock clk_i [all_outputs]
set_output_delay -min $io_min_delay -clock clk_i [all_outputs]

# Before placement the reset is one unbuffered net with a load on every control flop, so the
# timing check after synthesis leaves its recovery and removal paths out. The layout flow
# buffers the net and times it.
if {[info exists ::env(AL1_BEFORE_PLACEMENT)]} {
  set_false_path -from [get_ports rst_ni]
}
