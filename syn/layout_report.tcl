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

# cell and macro counts
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only $master] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}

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
