// Layout wrapper of dz_maint_engine at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_maint_engine_build (
    clk_i,
    rst_ni,
    req_valid_i,
    req_ready_o,
    req_i,
    rsp_valid_o,
    rsp_ready_i,
    rsp_o,
    flush_start_i,
    flush_invalidate_i,
    flush_busy_o,
    busy_o,
    init_done_o,
    init_active_o,
    init_wr_o,
    init_set_o,
    mp_valid_o,
    mp_ready_i,
    mp_op_o,
    mp_line_o,
    mp_way_o,
    mp_invalidate_o,
    mp_cbo_o,
    mp_rsp_valid_i,
    mp_rsp_kind_i,
    mp_rsp_wait_i,
    mp_rsp_gen_i,
    mp_rsp_bcast_i,
    mp_rsp_own_mshr_i,
    mshr_done_valid_i,
    mshr_done_idx_i,
    mshr_done_gen_i,
    mshr_done_err_i,
    mshr_done_line_i,
    evict_done_valid_i,
    evict_done_idx_i,
    evict_done_gen_i,
    evict_done_err_i,
    evict_done_cancel_i,
    cmo_valid_o,
    cmo_ready_i,
    cmo_line_o,
    cmo_op_o,
    cmo_done_i,
    cmo_err_i,
    smb_empty_i,
    store_mshr_pending_i,
    uncached_write_pending_i,
    evict_empty_i,
    store_error_i,
    store_error_o,
    store_error_take_i,
    drain_all_o,
    stores_done_o,
    zero_valid_o,
    zero_line_o,
    cmo_busy_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned SetBits = dz_pkg::dz_index_bits(Cfg);
  localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg);
  localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg);
  localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries);
  localparam int unsigned WaitBits = dz_pkg::dz_log2( (Cfg.mshrs > Cfg.evict_entries) ? Cfg.mshrs : Cfg.evict_entries );

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic req_valid_i;
  output logic req_ready_o;
  input b_core_st_req_t req_i;
  output logic rsp_valid_o;
  input logic rsp_ready_i;
  output b_core_st_rsp_t rsp_o;
  input logic flush_start_i;
  input logic flush_invalidate_i;
  output logic flush_busy_o;
  output logic busy_o;
  output logic init_done_o;
  output logic init_active_o;
  output logic init_wr_o;
  output logic [SetBits-1:0] init_set_o;
  output logic mp_valid_o;
  input logic mp_ready_i;
  output dz_pipe_pkg::dz_mp_op_e mp_op_o;
  output logic [LineAddr-1:0] mp_line_o;
  output logic [WayBits-1:0] mp_way_o;
  output logic mp_invalidate_o;
  output dz_pkg::dz_st_op_e mp_cbo_o;
  input logic mp_rsp_valid_i;
  input dz_pipe_pkg::dz_sr_kind_e mp_rsp_kind_i;
  input logic [WaitBits-1:0] mp_rsp_wait_i;
  input logic mp_rsp_gen_i;
  input logic mp_rsp_bcast_i;
  input logic mp_rsp_own_mshr_i;
  input logic mshr_done_valid_i;
  input logic [MshrBits-1:0] mshr_done_idx_i;
  input logic mshr_done_gen_i;
  input logic mshr_done_err_i;
  input logic [LineAddr-1:0] mshr_done_line_i;
  input logic evict_done_valid_i;
  input logic [EvictBits-1:0] evict_done_idx_i;
  input logic evict_done_gen_i;
  input logic evict_done_err_i;
  input logic evict_done_cancel_i;
  output logic cmo_valid_o;
  input logic cmo_ready_i;
  output logic [LineAddr-1:0] cmo_line_o;
  output dz_pkg::dz_cmo_op_e cmo_op_o;
  input logic cmo_done_i;
  input logic cmo_err_i;
  input logic smb_empty_i;
  input logic store_mshr_pending_i;
  input logic uncached_write_pending_i;
  input logic evict_empty_i;
  input logic store_error_i;
  output logic store_error_o;
  input logic store_error_take_i;
  output logic drain_all_o;
  output logic stores_done_o;
  output logic zero_valid_o;
  output logic [LineAddr-1:0] zero_line_o;
  output logic cmo_busy_o;

  dz_maint_engine #(
      .Cfg(Cfg),
      .st_req_t(b_core_st_req_t),
      .st_rsp_t(b_core_st_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i(req_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o(rsp_o),
      .flush_start_i(flush_start_i),
      .flush_invalidate_i(flush_invalidate_i),
      .flush_busy_o(flush_busy_o),
      .busy_o(busy_o),
      .init_done_o(init_done_o),
      .init_active_o(init_active_o),
      .init_wr_o(init_wr_o),
      .init_set_o(init_set_o),
      .mp_valid_o(mp_valid_o),
      .mp_ready_i(mp_ready_i),
      .mp_op_o(mp_op_o),
      .mp_line_o(mp_line_o),
      .mp_way_o(mp_way_o),
      .mp_invalidate_o(mp_invalidate_o),
      .mp_cbo_o(mp_cbo_o),
      .mp_rsp_valid_i(mp_rsp_valid_i),
      .mp_rsp_kind_i(mp_rsp_kind_i),
      .mp_rsp_wait_i(mp_rsp_wait_i),
      .mp_rsp_gen_i(mp_rsp_gen_i),
      .mp_rsp_bcast_i(mp_rsp_bcast_i),
      .mp_rsp_own_mshr_i(mp_rsp_own_mshr_i),
      .mshr_done_valid_i(mshr_done_valid_i),
      .mshr_done_idx_i(mshr_done_idx_i),
      .mshr_done_gen_i(mshr_done_gen_i),
      .mshr_done_err_i(mshr_done_err_i),
      .mshr_done_line_i(mshr_done_line_i),
      .evict_done_valid_i(evict_done_valid_i),
      .evict_done_idx_i(evict_done_idx_i),
      .evict_done_gen_i(evict_done_gen_i),
      .evict_done_err_i(evict_done_err_i),
      .evict_done_cancel_i(evict_done_cancel_i),
      .cmo_valid_o(cmo_valid_o),
      .cmo_ready_i(cmo_ready_i),
      .cmo_line_o(cmo_line_o),
      .cmo_op_o(cmo_op_o),
      .cmo_done_i(cmo_done_i),
      .cmo_err_i(cmo_err_i),
      .smb_empty_i(smb_empty_i),
      .store_mshr_pending_i(store_mshr_pending_i),
      .uncached_write_pending_i(uncached_write_pending_i),
      .evict_empty_i(evict_empty_i),
      .store_error_i(store_error_i),
      .store_error_o(store_error_o),
      .store_error_take_i(store_error_take_i),
      .drain_all_o(drain_all_o),
      .stores_done_o(stores_done_o),
      .zero_valid_o(zero_valid_o),
      .zero_line_o(zero_line_o),
      .cmo_busy_o(cmo_busy_o)
  );

endmodule
