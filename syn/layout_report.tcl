source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "$spef not found, so the routed parasitics cannot be read"
}
read_spef $spef

set out $::env(AL1_REPORT_DIR)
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
