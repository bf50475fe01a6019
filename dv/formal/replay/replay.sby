[tasks]
prove_r4 prove
cover_r4

[options]
prove: mode prove
prove: depth 8
cover_r4: mode cover
cover_r4: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS dz_pkg.sv dz_pipe_pkg.sv dz_find_first.sv dz_onehot_to_bin.sv dz_rr_arb.sv dz_pipe_replay.sv dz_pipe_replay_formal.sv --top dz_pipe_replay_formal -G Entries=4
prep -top dz_pipe_replay_formal
memory_map

[files]
../../rtl/pkg/dz_pkg.sv
../../rtl/pipe/dz_pipe_pkg.sv
../../rtl/prim/dz_find_first.sv
../../rtl/prim/dz_onehot_to_bin.sv
../../rtl/prim/dz_rr_arb.sv
../../rtl/pipe/dz_pipe_replay.sv
replay/dz_pipe_replay_formal.sv
