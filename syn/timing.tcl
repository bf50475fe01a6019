source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

set reports $::env(REPORTS_DIR)
set paths 20

# Resets are not buffered before placement, so only data pins are timed here
sta::set_recovery_removal_checks_enabled 0

# SETUP AT THE SLOW CORNER
report_checks -corner WC -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/synth_setup_wc.txt
report_checks -corner WC -path_delay max -group_path_count 2000 -endpoint_path_count 1 \
  -format end -digits 1 > $reports/synth_setup_wc_ends.txt

# PORT PATHS AT THE SLOW CORNER
set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
report_checks -corner WC -path_delay max -from $inputs -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $reports/synth_setup_wc_inputs.txt
report_checks -corner WC -path_delay max -to [all_outputs] -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $reports/synth_setup_wc_outputs.txt

# HOLD AT THE FAST CORNER
report_checks -corner BC -path_delay min -group_path_count $paths -endpoint_path_count 1 \
  -digits 1 > $reports/synth_hold_bc.txt

# PATH GROUPS
# Paths are grouped by start and end register with bit indices removed, and each group
# keeps its worst slack, its endpoint count and the instances its worst path crosses.
proc base_name { name } {
  regsub -all {\[[0-9]+\]} $name {} name
  regsub {\$_[A-Za-z0-9_]+_(/[A-Za-z0-9]+)?$} $name {} name
  return $name
}

proc path_groups { file slack_limit limit } {
  set groups [dict create]
  set order {}
  foreach path [find_timing_paths -path_delay max -corner WC -group_path_count $limit \
                  -endpoint_path_count 1 -slack_max $slack_limit] {
    set start [base_name [get_full_name [get_property $path startpoint]]]
    set end [base_name [get_full_name [get_property $path endpoint]]]
    set slack [get_property $path slack]
    set key "$start -> $end"
    if { [dict exists $groups $key] } {
      dict set groups $key count [expr {[dict get $groups $key count] + 1}]
      continue
    }
    set blocks {}
    set points [get_property $path points]
    foreach point $points {
      set block [file dirname [file dirname [get_full_name [get_property $point pin]]]]
      set block [base_name $block]
      if { [lindex $blocks end] != $block } {
        lappend blocks $block
      }
    }
    dict set groups $key [dict create start $start end $end slack $slack count 1 \
      cells [expr {[llength $points] / 2}] blocks $blocks]
    lappend order $key
  }

  set out [open $file w]
  puts $out [format "%-9s %-5s %-5s %s" slack ends cells path]
  foreach key $order {
    set group [dict get $groups $key]
    puts $out [format "%-9.1f %-5d %-5d %s" [dict get $group slack] [dict get $group count] \
      [dict get $group cells] [dict get $group start]]
    puts $out [format "%21s -> %s" "" [dict get $group end]]
    puts $out [format "%21s through %s" "" [join [dict get $group blocks] ", "]]
  }
  close $out
  return [llength $order]
}

set failing_groups [path_groups $reports/synth_violations_wc.txt 0 100000]
path_groups $reports/synth_critical_wc.txt 500 300000

# SUMMARY
set cells [get_cells -hierarchical *]
set leaves 0
set macros 0
set flops 0
set area 0.0
set macro_area 0.0
foreach cell $cells {
  set master [get_lib_cell -of_objects $cell -quiet]
  if { $master == "" } {
    continue
  }
  incr leaves
  set name [get_name $master]
  set cell_area [get_property $master area]
  set area [expr {$area + $cell_area}]
  if { [string match fake* $name] } {
    incr macros
    set macro_area [expr {$macro_area + $cell_area}]
  } elseif { [string match DFF* $name] || [string match ASYNC_DFF* $name] } {
    incr flops
  }
}

set summary [open $reports/synth_summary.txt w]
puts $summary "design      $::env(DESIGN_NICKNAME)"
puts $summary "cells       $leaves"
puts $summary "flops       $flops"
puts $summary "macros      $macros"
puts $summary "area        [format %.0f $area] um2, macros [format %.0f $macro_area] um2"
puts $summary "setup wns   [format %.1f [worst_slack -corner WC -max]] ps (WC)"
puts $summary "setup tns   [format %.1f [total_negative_slack -corner WC -max]] ps (WC)"
puts $summary "failing     [sta::endpoint_violation_count max] endpoints in $failing_groups groups (WC)"
puts $summary "hold wns    [format %.1f [worst_slack -corner BC -min]] ps (BC)"

# BUFFERED ESTIMATE
# Synthesis leaves high-fanout nets unbuffered (the L2 reset sweep drives the write ports of
# every tag macro through a few cells), so the netlist is timed again after the resizer has
# buffered them for slew, capacitance and fanout, still with no wire load. This netlist is
# not written out.
repair_design
report_checks -corner WC -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/synth_setup_wc_buffered.txt
set buffered_groups [path_groups $reports/synth_violations_wc_buffered.txt 0 100000]
path_groups $reports/synth_critical_wc_buffered.txt 250 300000

puts $summary "buffered    [expr {[llength [get_cells -hierarchical *]] - [llength $cells]}] cells added"
puts $summary "setup wns   [format %.1f [worst_slack -corner WC -max]] ps (WC, buffered)"
puts $summary "setup tns   [format %.1f [total_negative_slack -corner WC -max]] ps (WC, buffered)"
puts $summary "failing     [sta::endpoint_violation_count max] endpoints in $buffered_groups groups (WC, buffered)"
puts $summary "hold wns    [format %.1f [worst_slack -corner BC -min]] ps (BC, buffered)"
close $summary

