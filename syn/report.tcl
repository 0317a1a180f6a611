set results $::env(RESULTS_DIR)
set out $::env(AL1_REPORT_DIR)
set design $::env(DESIGN_NAME)
set shown_paths 20

# both corners, the slow one for setup and the fast one for hold
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/1_synth.odb
# The constraints are read from the source, because the copy written at synthesis has its
# conditions already resolved.
read_sdc $::env(SDC_FILE)

# Units kept as modules of their own, as instance:module. The netlist is linked flat, so a cell
# belongs to the unit whose instance begins its name, and every other cell to the design itself.
set units [dict create]
if {[info exists ::env(AL1_UNITS)]} {
  foreach unit $::env(AL1_UNITS) {
    lassign [split $unit :] instance module
    dict set units $instance $module
  }
}

proc domain {name} {
  set slash [string first / $name]
  if {$slash > 0 && [dict exists $::units [string range $name 0 [expr {$slash - 1}]]]} {
    return [string range $name 0 [expr {$slash - 1}]]
  }
  return $::design
}

# cell, area, macro and flop counts
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set domains [concat [dict keys $units] [list $design]]
foreach name $domains {
  dict set cells $name 0
  dict set area $name 0.0
  dict set macros $name 0
  dict set flops $name 0
  dict set macro_names $name {}
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [domain [$inst getName]]
  dict incr cells $name
  dict set area $name [expr {[dict get $area $name] + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict incr macros $name
    dict lappend macro_names $name [$inst getName]
  } elseif {[$master isSequential]} {
    dict incr flops $name
  }
}
set total_cells 0
set total_area 0.0
set total_macros 0
foreach name $domains {
  incr total_cells [dict get $cells $name]
  set total_area [expr {$total_area + [dict get $area $name]}]
  incr total_macros [dict get $macros $name]
}
set file [open $out/counts.rpt w]
puts $file "cells $total_cells"
puts $file "area [format %.1f $total_area]"
puts $file "macros $total_macros"
close $file

if {[dict size $units] > 0} {
  set file [open $out/units.rpt w]
  foreach name $domains {
    set module [expr {$name eq $design ? $design : [dict get $units $name]}]
    if {[dict get $cells $name] == 0 && $name ne $design} {
      error "no cells found in unit $name ($module)"
    }
    puts $file [format "unit %s %s %d %.1f %d %d" $name $module [dict get $cells $name] \
      [dict get $area $name] [dict get $macros $name] [dict get $flops $name]]
  }
  close $file
}

# setup paths
report_checks -path_delay max -group_path_count $shown_paths -fields {slew cap fanout net} -digits 1 > $out/setup_paths.rpt

# Hold ends at register data pins and macro inputs, which take paths within and between units.
# The block's outputs are held to their budget by the layout of the unit that drives them.
set hold_ends [all_registers -data_pins]
foreach name $domains {
  foreach macro [dict get $macro_names $name] {
    foreach pin [get_pins -of_objects [get_cells $macro]] {
      if {[get_property $pin direction] eq "input"} {
        lappend hold_ends $pin
      }
    }
  }
}
# a unit without registers, the lane ALU, has only paths from port to port
if {[llength $hold_ends] == 0} {
  set hold_ends [all_outputs]
}
report_checks -path_delay min -to $hold_ends -group_path_count $shown_paths -fields {slew cap fanout net} -digits 1 > $out/hold_paths.rpt
report_checks -path_delay min -to [all_outputs] -group_path_count 1 -digits 1 > $out/hold_output_paths.rpt

# endpoint summary
set hold_worst [find_timing_paths -path_delay min -to $hold_ends -group_path_count 1 -sort_by_slack]
if {[llength $hold_worst] == 0} {
  error "no hold check at a register or macro"
}
set hold_slack [get_property [lindex $hold_worst 0] slack]
set output_worst [find_timing_paths -path_delay min -to [all_outputs] -group_path_count 1 -sort_by_slack]
if {[llength $output_worst] == 0} {
  error "no hold check at an output"
}
set output_hold_slack [get_property [lindex $output_worst 0] slack]
set file [open $out/endpoints.rpt w]
puts $file "worst_slack [format %.1f [sta::worst_slack -max]]"
puts $file "tns [format %.1f [sta::total_negative_slack -max]]"
puts $file "failing_endpoints [sta::endpoint_violation_count max]"
puts $file "hold_slack [format %.1f $hold_slack]"
puts $file "output_hold_slack [format %.1f $output_hold_slack]"
close $file

# One line per path: section, slack, logic depth, start and end points, their units, the units
# that the path passes through in order, and the nets on which it enters each of them after the
# first. The logic depth counts the cells between the start and end points.
proc path_line {section path_end} {
  set points [get_property $path_end points]
  set start [point_name [get_property $path_end startpoint]]
  set end [point_name [get_property $path_end endpoint]]
  set through {}
  set nets {}
  set stages {}
  foreach point $points {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    set unit [domain $name]
    if {[lindex $through end] ne $unit} {
      if {[llength $through] > 0} {
        set net [$pin net]
        lappend nets [expr {$net eq "NULL" ? $name : [get_full_name $net]}]
      }
      lappend through $unit
    }
    if {![$pin is_top_level_port]} {
      dict set stages [get_full_name [$pin instance]] 1
    }
  }
  set depth [dict size $stages]
  foreach edge [list [get_property $path_end startpoint] [get_property $path_end endpoint]] {
    if {![$edge is_top_level_port]} {
      incr depth -1
    }
  }
  set slack [get_property $path_end slack]
  if {[llength $nets] == 0} {
    set nets -
  }
  return [format "%s %.1f %d %s %s %s %s %s %s" $section $slack $depth $start $end [domain $start] \
    [domain $end] [join $through ,] [join $nets ,]]
}

# The path reports are appended to by report_checks, so a heading reopens the file at its end.
proc heading {path text} {
  set file [open $path a]
  puts $file $text
  close $file
}

# registers and macros are named by instance, ports by name
proc point_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

set paths [open $out/paths.rpt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count $shown_paths] {
  puts $paths [path_line worst $path_end]
}
foreach path_end [find_timing_paths -path_delay min -to $hold_ends -group_path_count $shown_paths -sort_by_slack] {
  puts $paths [path_line hold $path_end]
}

# worst path ending in each unit
if {[dict size $units] > 0} {
  foreach name $domains {
    dict set starts $name {}
  }
  foreach cell [all_registers -cells] {
    dict lappend starts [domain [get_full_name $cell]] $cell
  }
  foreach name $domains {
    foreach macro [dict get $macro_names $name] {
      dict lappend starts $name [sta::find_instance $macro]
    }
  }

  close [open $out/unit_paths.rpt w]
  foreach name $domains {
    if {$name eq $design} {
      set module $design
      set members [concat [all_outputs] [dict get $starts $design]]
    } else {
      set module [dict get $units $name]
      set members [get_cells $name/*]
    }
    dict set ends $name $members

    set worst [find_timing_paths -path_delay max -to $members -group_path_count 1]
    if {[llength $worst] == 0} {
      if {$name ne $design} {
        error "no timing path ends in unit $name ($module)"
      }
    } else {
      puts $paths [path_line unit:$name [lindex $worst 0]]
      heading $out/unit_paths.rpt "unit $name ($module)"
      report_checks -path_delay max -to $members -fields {slew cap fanout net} -digits 1 >> $out/unit_paths.rpt
    }
  }
}

# Worst paths from the inputs and to the outputs, whose budget the SDC sets. A path end lives
# only until the next search, so each one is written before the next search starts.
set found [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -group_path_count 1 -sort_by_slack]
if {[llength $found] > 0} {
  puts $paths [path_line inputs [lindex $found 0]]
}
set found [find_timing_paths -path_delay max -to [all_outputs] -group_path_count 1 -sort_by_slack]
if {[llength $found] > 0} {
  puts $paths [path_line outputs [lindex $found 0]]
}
report_checks -path_delay max -from [all_inputs -no_clocks] -fields {slew cap fanout net} -digits 1 > $out/port_paths.rpt
report_checks -path_delay max -to [all_outputs] -fields {slew cap fanout net} -digits 1 >> $out/port_paths.rpt

# combining accumulate path, from the accumulate registers into the entry data and the bypass
# register of the atomic unit, which sit in its parts u_data and u_accum
set combining_units [dict create al1_atomic {}]
if {[dict exists $units u_atomic]} {
  dict set combining_units al1_top u_atomic/
} else {
  dict set combining_units al1_top u_atomic.
}
if {[dict exists $combining_units $design]} {
  set prefix [dict get $combining_units $design]
  set combining [get_cells -quiet [list ${prefix}u_data.data_q* ${prefix}u_accum.result_q*]]
  if {[llength $combining] == 0} {
    error "no combining entry registers found under '$prefix'"
  }
  set worst [find_timing_paths -path_delay max -to $combining -group_path_count 1]
  if {[llength $worst] == 0} {
    error "no timing path ends in the combining entry registers"
  }
  puts $paths [path_line combining [lindex $worst 0]]
  report_checks -path_delay max -to $combining -fields {slew cap fanout net} -digits 1 > $out/combining_path.rpt
}
close $paths

# Paths between units, after every other report, because the path groups below change how
# the paths of the design are grouped.
if {[dict size $units] > 0} {
  # Cells outside each unit that its nets drive. A path that starts and ends in one unit crosses
  # a boundary only through one of them.
  foreach name $domains {
    dict set entries $name {}
  }
  foreach net [$block getNets] {
    set driver {}
    set loads {}
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set driver [domain [[$iterm getInst] getName]]
      } else {
        lappend loads [[$iterm getInst] getName]
      }
    }
    foreach load $loads {
      if {$driver ne {} && [domain $load] ne $driver} {
        dict set entries $driver $load 1
      }
    }
  }

  # Worst path of every pair of units, by the units of its start and end points, with the
  # design's ports and its own logic as a unit of its own. Each pair is a path group, so one
  # search finds them all, which takes a fraction of the time of a search per pair.
  dict lappend starts $design {*}[all_inputs -no_clocks]
  foreach from $domains {
    foreach to $domains {
      if {$from ne $to || $from eq $design} {
        group_path -name $from:$to -from [dict get $starts $from] -to [dict get $ends $to]
      } elseif {[dict size [dict get $entries $from]] > 0} {
        set through {}
        foreach load [dict keys [dict get $entries $from]] {
          lappend through [sta::find_instance $load]
        }
        group_path -name $from:$to -from [dict get $starts $from] -through $through \
          -to [dict get $ends $to]
      }
    }
  }
  # worst setup and hold path of every pair, each group being a pair
  foreach {file section check} {crossing_pairs pair max crossing_hold hold min} {
    set pairs [open $out/$file.rpt w]
    foreach path_end [find_timing_paths -path_delay $check -group_path_count 1 -endpoint_path_count 1] {
      set line [path_line $section $path_end]
      if {[llength [split [lindex $line 7] ,]] > 1} {
        puts $pairs $line
      }
    }
    puts $pairs "pairs [llength $domains]"
    close $pairs
  }
  report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 -fields {slew cap fanout net} -digits 1 > $out/crossing_paths.rpt
}
