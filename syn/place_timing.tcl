source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_3_place_gp.odb 2_floorplan.sdc

set reports $::env(REPORTS_DIR)

# Wires estimated from global placement, ideal clock, resets not yet buffered
source $::env(PLATFORM_DIR)/setRC.tcl
estimate_parasitics -placement
sta::set_recovery_removal_checks_enabled 0

report_checks -corner WC -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/place_gp_setup_wc.txt

set out [open $reports/place_gp_summary.txt w]
puts $out [format "design      %s" $::env(DESIGN_NAME)]
puts $out "instances   [llength [get_cells -hierarchical *]]"
puts $out "setup wns   [format %.1f [worst_slack -corner WC -max]] ps (WC)"
puts $out "setup tns   [format %.1f [total_negative_slack -corner WC -max]] ps (WC)"
puts $out "failing     [sta::endpoint_violation_count max] endpoints (WC)"
close $out
