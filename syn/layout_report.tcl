source $::env(SCRIPTS_DIR)/load.tcl
set out $::env(AL1_REPORT_DIR)

# clock insertion delay at the register and macro clock pins, and the arrival at the register
# clock pin that the ports are timed against
proc report_tree {out sdc} {
  set clocked [llength [get_clocks -quiet clk_i]]
  foreach corner $::env(CORNERS) {
    set rpt $out/[string tolower $corner]_latency.rpt
    if {$clocked} {
      report_clock_latency -clock [get_clocks clk_i] -scene $corner -digits 1 > $rpt
    } else {
      set file [open $rpt w]
      puts $file "no clock clk_i"
      close $file
    }
  }
  set file [open $sdc]
  set text [read $file]
  close $file
  set file [open $out/reference.rpt w]
  if {![regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $text -> pin]} {
    puts $file "no reference pin"
  } else {
    # a register name holds brackets, which a pin pattern would take as a character class
    set reference {}
    foreach clock_pin [all_registers -clock_pins] {
      if {[get_full_name $clock_pin] eq $pin} {
        set reference $clock_pin
      }
    }
    if {$reference eq {}} {
      error "reference pin $pin not found"
    }
    puts $file "pin $pin"
    foreach corner $::env(CORNERS) {
      sta::redirect_string_begin
      report_arrival -scene $corner -digits 1 $reference
      set report [sta::redirect_string_end]
      if {![regexp {\(clk_i \^\) r ([-0-9.]+):([-0-9.]+)} $report -> early late]} {
        error "no rising clock arrival at $pin"
      }
      puts $file "[string tolower $corner] [format %.1f $early]"
    }
  }
  close $file
}

if {[info exists ::env(AL1_TREE_ONLY)]} {
  load_design 4_1_cts.odb 4_cts.sdc
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
  report_tree $out $::env(RESULTS_DIR)/4_cts.sdc
  exit
}

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "$spef not found, so the routed parasitics cannot be read"
}
read_spef $spef
report_tree $out $::env(RESULTS_DIR)/6_final.sdc

set block [ord::get_db_block]

# cell and macro counts and area, fill and tap cells left out
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set file [open $out/layout.rpt w]
puts $file "cells $cells"
puts $file "macros $macros"
puts $file "cell_area [format %.1f $area]"
puts $file "core_area [format %.1f $core_area]"
puts $file "unrouted_nets $unrouted"
foreach corner $::env(CORNERS) {
  foreach {check minmax} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$minmax]
    set tns [sta::total_negative_slack -corner $corner -$minmax]
    puts $file "[string tolower $corner]_${check}_slack [format %.1f $slack]"
    puts $file "[string tolower $corner]_${check}_tns [format %.1f $tns]"
  }
}
puts $file "setup_failing_endpoints [sta::endpoint_violation_count max]"
puts $file "hold_failing_endpoints [sta::endpoint_violation_count min]"
close $file

# worst paths of each corner and check
foreach corner $::env(CORNERS) {
  foreach {check minmax} {setup max hold min} {
    report_checks -corner $corner -path_delay $minmax -group_path_count 5 -digits 1 \
      > $out/[string tolower $corner]_${check}_paths.rpt
  }
}

# ports or endpoints without constraints
check_setup -unconstrained_endpoints > $out/unconstrained.rpt
