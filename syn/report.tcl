set results $::env(RESULTS_DIR)
set out $::env(AL1_REPORT_DIR)

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $results/1_synth.odb
# The constraints are read from the source, because the copy written at synthesis has its
# conditions already resolved.
read_sdc $::env(SDC_FILE)

# cell and macro counts
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
set file [open $out/counts.rpt w]
puts $file "cells $cells"
puts $file "macros $macros"
close $file

# setup paths
report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} -digits 1 > $out/setup_paths.rpt

# endpoint summary
set file [open $out/endpoints.rpt w]
puts $file "worst_slack [format %.1f [sta::worst_slack -max]]"
puts $file "tns [format %.1f [sta::total_negative_slack -max]]"
puts $file "failing_endpoints [sta::endpoint_violation_count max]"
close $file

# combining accumulate path, from the accumulate registers into the entry data and the bypass
# register of the atomic unit
set combining_units {al1_top u_atomic. al1_atomic {}}
if {[dict exists $combining_units $::env(DESIGN_NAME)]} {
  set prefix [dict get $combining_units $::env(DESIGN_NAME)]
  set combining [get_cells -quiet [list ${prefix}data_q* ${prefix}result_q*]]
  if {[llength $combining] == 0} {
    error "no combining entry registers found"
  }
  report_checks -path_delay max -to $combining -digits 1 > $out/combining_path.rpt
}
