+incdir+rtl/include
+incdir+rtl/prim
rtl/pkg/dz_pkg.sv
rtl/pipe/dz_pipe_pkg.sv
rtl/mshr/dz_mshr_pkg.sv
rtl/evict/dz_evict_pkg.sv
rtl/prim/dz_find_first.sv
rtl/prim/dz_onehot_to_bin.sv
rtl/prim/dz_fifo.sv
rtl/prim/dz_rr_arb.sv
rtl/prim/dz_rst_sync.sv
rtl/prim/dz_clk_gate.sv
rtl/prim/dz_secded_enc.sv
rtl/prim/dz_secded_dec.sv
rtl/prim/dz_sram_sp.sv
rtl/prim/dz_sram_sp_macro.sv
rtl/prim/dz_sram_1r1w.sv
rtl/prim/dz_sram_1r1w_macro.sv
rtl/tag/dz_tag_array.sv
rtl/tag/dz_tag_lookup.sv
rtl/tag/dz_tag_plru.sv
rtl/tag/dz_tag_plru_tree.sv
rtl/data/dz_data_bank_queue.sv
rtl/data/dz_data_array.sv
rtl/data/dz_data_scrub.sv
rtl/mshr/dz_mshr_fill.sv
rtl/mshr/dz_mshr_file.sv
rtl/evict/dz_evict_buffer.sv
rtl/ace/dz_ace_master.sv
rtl/ace/dz_ace_bypass.sv
rtl/snoop/dz_snoop_unit.sv
rtl/apb/dz_apb_regs.sv
rtl/pipe/dz_pipe_core_if.sv
rtl/pipe/dz_pipe_load.sv
rtl/pipe/dz_pipe_replay.sv
rtl/pipe/dz_pipe_snoop_resp.sv
rtl/pipe/dz_pipe_main_arb.sv
rtl/pipe/dz_pipe_main_lookup.sv
rtl/pipe/dz_pipe_main_maint.sv
rtl/pipe/dz_pipe_main_decide.sv
rtl/pipe/dz_pipe_main_commit.sv
rtl/pipe/dz_pipe_main.sv
rtl/smb/dz_smb_buffer.sv
rtl/amo/dz_amo_alu.sv
rtl/amo/dz_amo_unit.sv
rtl/maint/dz_maint_engine.sv
rtl/pf/dz_pf_stride.sv
rtl/top/dz_cache_outer.sv
rtl/top/dz_l1_cache.sv
rtl/top/dz_l1_build.sv
