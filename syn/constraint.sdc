# 400 MHz, one clock shared by the core side, ACE and APB
current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# The logic and wire beyond each port get 30% of the period
set_input_delay  -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay  -min [expr {$clk_period * 0.05}] -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# RESET
# A unit's rst_ni is the synchronized reset of the top, so it keeps the port delays above and
# its release is timed by the recovery and removal checks of every flop it resets. At a top,
# rst_ni is the raw asynchronous reset. It goes to the synchronizer and gates the handshake
# outputs low, which the synchronized reset already holds low for the cycles after release.
if { [lsearch -exact {dz_l1_build dz_l2_build} $::env(DESIGN_NAME)] >= 0 } {
  set sync_cells [get_cells -hierarchical -quiet *u_rst_sync*]
  if { [llength $sync_cells] == 0 } {
    error "constraint.sdc: no reset synchronizer found in $::env(DESIGN_NAME)"
  }
  set_false_path -from [get_ports rst_ni] -to $sync_cells
  set_false_path -from [get_ports rst_ni] -to [all_outputs]
}
