current_design $::env(DESIGN_NAME)

set clk_period 2222
set io_max_delay 444
set io_min_delay 44

# Clock uncertainty. Setup takes 30 ps for the jitter of the clock source. Hold takes 10 ps for
# the skew between the trees of neighbouring units, which no run of a single unit sees.
set setup_uncertainty 30
set hold_uncertainty 10

# Every port of a unit meets a port buffer of its neighbour, which the layout flow places at
# every port. An output drives that buffer's input and the wire to it, taken as 4 fF, and an
# input is driven by a BUFx2, the platform's own driver of a port.
set port_load 4
set port_driver BUFx2_ASAP7_75t_R

# The reset comes from the system's reset synchronizer through a buffer tree of its own. Before
# placement it is one net with a load on every control flop, which a BUFx2 could not drive, so
# its transition is given instead of a driving cell.
set reset_transition 40

set clocked [llength [get_ports -quiet clk_i]]

if {$clocked} {
  create_clock -name clk_i -period $clk_period [get_ports clk_i]
  set port_clock clk_i

  # The registers that launch a unit's inputs and capture its outputs hang on the same clock
  # tree as its own, so the ports are timed against the clock arrival at one register of the
  # unit, which the tree sets at each corner. The register is the first by name, so a unit keeps
  # it from run to run. Before placement the clock is ideal and the arrival is zero.
  set clock_pins {}
  foreach pin [all_registers -clock_pins -edge_triggered] {
    lappend clock_pins [get_full_name $pin]
  }
  set clock_pins [lsort $clock_pins]
  if {[llength $clock_pins] == 0} {
    error "no register clock pin in '$::env(DESIGN_NAME)' to time its ports against"
  }
  set reference [list -reference_pin [get_pins [lindex $clock_pins 0]]]
} else {
  # The lane ALU has no register and no clock port, so every path runs from port to port
  # between edges of a virtual clock.
  create_clock -name clk_io -period $clk_period
  set port_clock clk_io
  set reference {}
}
set data_inputs [all_inputs -no_clocks]
set reset [get_ports -quiet rst_ni]
set driven_inputs {}
foreach port $data_inputs {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend driven_inputs $port
  }
}
set_clock_uncertainty -setup $setup_uncertainty [get_clocks $port_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks $port_clock]

# Port budgets. An output must change no earlier than 44 ps after the clock edge, which is when
# an input is assumed to change at the earliest, so the hold budgets of two units add up.
set_input_delay -max $io_max_delay -clock $port_clock {*}$reference $data_inputs
set_input_delay -min $io_min_delay -clock $port_clock {*}$reference $data_inputs
set_output_delay -max $io_max_delay -clock $port_clock {*}$reference [all_outputs]
set_output_delay -min [expr {-$io_min_delay}] -clock $port_clock {*}$reference [all_outputs]

# port electrical environment
set_load $port_load [all_outputs]
if {[llength $driven_inputs] > 0} {
  set_driving_cell -lib_cell $port_driver $driven_inputs
}
if {[llength $reset] > 0} {
  set_input_transition $reset_transition $reset
}

# Before placement the reset net is unbuffered, so the recovery and removal checks of the
# asynchronous clears are left out there. The layout flow buffers the net and times them. The
# reset's paths into logic, such as the stage-A arbiter and the APB ready, keep the input
# budget of every other port.
if {[info exists ::env(AL1_BEFORE_PLACEMENT)] && [llength $reset] > 0 &&
    [llength [all_registers -async_pins]] > 0} {
  set_false_path -from $reset -to [all_registers -async_pins]
}
