source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)

# Propagated clocks and extracted wires from the finish step
set_propagated_clock [all_clocks]
if { ![file exists $results/6_final.spef] } {
  puts "error: $results/6_final.spef is missing, the finish step did not extract parasitics"
  exit 1
}
read_spef $results/6_final.spef

# The release of reset is timed on every flop it reaches
sta::set_recovery_removal_checks_enabled 1

# DETAILED REPORTS
foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -fields {slew cap fanout} -digits 1 > $reports/route_setup_[string tolower $corner].txt
  report_checks -corner $corner -path_delay min -group_path_count 5 -endpoint_path_count 1 \
    -digits 1 > $reports/route_hold_[string tolower $corner].txt
}

# RESET RELEASE
# Recovery and removal at each corner, from the reset port through its buffer tree
foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -from [get_ports rst_ni] -endpoint_path_count 1 \
    -digits 1 > $reports/route_recovery_[string tolower $corner].txt
  report_checks -corner $corner -path_delay min -from [get_ports rst_ni] -endpoint_path_count 1 \
    -digits 1 > $reports/route_removal_[string tolower $corner].txt
}
proc reset_slack { corner delay } {
  set paths [find_timing_paths -from [get_ports rst_ni] -corner $corner -path_delay $delay \
               -group_path_count 1 -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    puts "error: no timed path from rst_ni at $corner"
    exit 1
  }
  return [get_property [lindex $paths 0] slack]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire was never routed
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } { continue }
  if { [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}] < 2 } { continue }
  if { [$net getWire] eq "NULL" } { incr unrouted }
}

# SUMMARY
set out [open $reports/route_summary.txt w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "instances [llength [get_cells -hierarchical *]]"
puts $out "setup_wc [format %.1f [worst_slack -corner WC -max]]"
puts $out "hold_wc [format %.1f [worst_slack -corner WC -min]]"
puts $out "setup_bc [format %.1f [worst_slack -corner BC -max]]"
puts $out "hold_bc [format %.1f [worst_slack -corner BC -min]]"
puts $out "reset_recovery_wc [format %.1f [reset_slack WC max]]"
puts $out "reset_removal_bc [format %.1f [reset_slack BC min]]"
puts $out "unrouted_nets $unrouted"
close $out
