current_design $::env(DESIGN_NAME)

set clk_period 2222
set io_max_delay 444
set io_min_delay 44

# The lane ALU has no register and no clock port, so only its ports are timed.
set clocked [llength [get_ports -quiet clk_i]]
if {$clocked} {
  create_clock -name clk_i -period $clk_period [get_ports clk_i]
}

# Clock insertion delay of each unit in ps, keyed by the unit and its parameter overrides. The
# registers that launch a unit's inputs and capture its outputs hang on the same clock tree as
# its own, so the ports are timed against a virtual clock with that delay as source latency.
# Each figure is the shortest clock arrival at the unit's register and macro clock pins at the
# slow corner. A first figure is read from the unit's tree with make pnr PNR_STOP=cts, and once
# the unit is routed, from its routed tree, which comes out shorter. One figure serves both
# corners, and the fast corner's tree is about a third shorter, so the shortest arrival is taken
# rather than the mean to keep fast-corner output hold from being padded for a later edge than
# any neighbour sees. A first figure is the unrepaired tree's shortest arrival scaled by 0.79, the
# ratio of the tag pipe's routed tree to its unrepaired one, because a port latency taken from the
# unrepaired tree failed output hold at the fast corner on the tag pipe. The register block and
# the epoch manager take their routed trees, because their first runs routed to trees longer than
# the scaled figure. The return path takes its routed tree, because its run at 300 ps routed to a
# tree 11.9% shorter and failed fast-corner output hold.
set insertion_delays {
  al1_tag_pipe 245
  al1_ret_path 264
  {al1_data_banks Banks 2} 324
  {al1_link RspLines 4} 231
  al1_regs 123
  al1_epoch_mgr 140
  al1_mshr 193
  {al1_cmb_ctrl Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32} 150
  {al1_cmb_data CmbEntries 4} 216
  al1_cmb_accum 197
  {al1_store_path Waves 8} 300
}

set unit [string trim [concat $::env(DESIGN_NAME) \
  [expr {[info exists ::env(VERILOG_TOP_PARAMS)] ? $::env(VERILOG_TOP_PARAMS) : ""}]]]
if {[info exists ::env(AL1_BEFORE_PLACEMENT)]} {
  # The core clock is ideal before placement, so the virtual clock is ideal as well.
  set io_latency 0
} elseif {!$clocked} {
  # Every path of a unit without a clock runs from port to port, launched and captured by the
  # virtual clock, so its latency cancels out.
  set io_latency 0
} elseif {[dict exists $insertion_delays $unit]} {
  set io_latency [dict get $insertion_delays $unit]
} elseif {[info exists ::env(AL1_MEASURE_TREE)] || ![info exists ::env(AL1_LAYOUT)]} {
  # A run that only builds the clock tree to measure it, or a synthesis outside the layout
  # flow, takes the ports from an ideal clock.
  set io_latency 0
} else {
  error "no clock insertion delay for '$unit', measure it with make pnr PNR_STOP=cts"
}

create_clock -name clk_io -period $clk_period
# A virtual clock keeps only source latency once the clock tree is propagated.
set_clock_latency -source $io_latency [get_clocks clk_io]

# ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock clk_io $data_inputs
set_input_delay -min $io_min_delay -clock clk_io $data_inputs
set_output_delay -max $io_max_delay -clock clk_io [all_outputs]
set_output_delay -min $io_min_delay -clock clk_io [all_outputs]

# Before placement the reset is one unbuffered net with a load on every control flop, so the
# timing check after synthesis leaves its recovery and removal paths out. The layout flow
# buffers the net and times it.
if {[info exists ::env(AL1_BEFORE_PLACEMENT)]} {
  set_false_path -from [get_ports rst_ni]
}
