`verilator_config

// UNUSEDPARAM in the L2 pipe package: a unit that is the top of its own run uses only the
// constants of the package that its own logic needs, where the whole L2 uses them all.
lint_off -rule UNUSEDPARAM -file "*rtl/pipe/dz_pipe_l2_pkg.sv"
