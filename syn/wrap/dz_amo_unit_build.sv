// Layout wrapper of dz_amo_unit at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_amo_unit_build (
    clk_i,
    rst_ni,
    lr_valid_i,
    lr_ready_o,
    lr_req_i,
    at_valid_i,
    at_ready_o,
    at_req_i,
    busy_o,
    byp_valid_o,
    byp_ready_i,
    byp_req_o,
    smb_empty_i,
    stores_done_i,
    older_load_i,
    snoop_hold_i,
    store_error_i,
    store_error_take_o,
    drain_all_o,
    mp_valid_o,
    mp_ready_i,
    mp_write_o,
    mp_kind_o,
    mp_line_o,
    mp_bank_o,
    mp_data_o,
    mp_mask_o,
    mp_rsp_valid_i,
    mp_rsp_kind_i,
    mp_rsp_mshr_i,
    mp_rsp_gen_i,
    mp_rsp_fail_i,
    mp_rsp_data_i,
    mp_rsp_poison_i,
    mshr_done_valid_i,
    mshr_done_idx_i,
    mshr_done_gen_i,
    mshr_done_err_i,
    resv_valid_o,
    resv_line_o,
    resv_clear_i,
    byp_resv_clear_i,
    lock_valid_o,
    lock_line_o,
    window_valid_o,
    window_line_o,
    window_held_i,
    lr_window_i,
    ld_rsp_valid_o,
    ld_rsp_ready_i,
    ld_rsp_o,
    st_rsp_valid_o,
    st_rsp_ready_i,
    st_rsp_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned WordBits = Cfg.core_data_bits;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned BankBits = dz_pkg::dz_bank_bits(Cfg);
  localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg);

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic lr_valid_i;
  output logic lr_ready_o;
  input b_core_ld_req_t lr_req_i;
  input logic at_valid_i;
  output logic at_ready_o;
  input b_core_st_req_t at_req_i;
  output logic busy_o;
  output logic byp_valid_o;
  input logic byp_ready_i;
  output b_core_st_req_t byp_req_o;
  input logic smb_empty_i;
  input logic stores_done_i;
  input logic older_load_i;
  input logic snoop_hold_i;
  input logic store_error_i;
  output logic store_error_take_o;
  output logic drain_all_o;
  output logic mp_valid_o;
  input logic mp_ready_i;
  output logic mp_write_o;
  output dz_pipe_pkg::dz_at_kind_e mp_kind_o;
  output logic [LineAddr-1:0] mp_line_o;
  output logic [BankBits-1:0] mp_bank_o;
  output logic [WordBits-1:0] mp_data_o;
  output logic [WordBytes-1:0] mp_mask_o;
  input logic mp_rsp_valid_i;
  input dz_pipe_pkg::dz_sr_kind_e mp_rsp_kind_i;
  input logic [MshrBits-1:0] mp_rsp_mshr_i;
  input logic mp_rsp_gen_i;
  input logic mp_rsp_fail_i;
  input logic [WordBits-1:0] mp_rsp_data_i;
  input logic mp_rsp_poison_i;
  input logic mshr_done_valid_i;
  input logic [MshrBits-1:0] mshr_done_idx_i;
  input logic mshr_done_gen_i;
  input logic mshr_done_err_i;
  output logic resv_valid_o;
  output logic [LineAddr-1:0] resv_line_o;
  input logic resv_clear_i;
  input logic byp_resv_clear_i;
  output logic lock_valid_o;
  output logic [LineAddr-1:0] lock_line_o;
  output logic window_valid_o;
  output logic [LineAddr-1:0] window_line_o;
  input logic window_held_i;
  input logic [15:0] lr_window_i;
  output logic ld_rsp_valid_o;
  input logic ld_rsp_ready_i;
  output b_core_ld_rsp_t ld_rsp_o;
  output logic st_rsp_valid_o;
  input logic st_rsp_ready_i;
  output b_core_st_rsp_t st_rsp_o;

  dz_amo_unit #(
      .Cfg(Cfg),
      .ld_req_t(b_core_ld_req_t),
      .st_req_t(b_core_st_req_t),
      .ld_rsp_t(b_core_ld_rsp_t),
      .st_rsp_t(b_core_st_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lr_valid_i(lr_valid_i),
      .lr_ready_o(lr_ready_o),
      .lr_req_i(lr_req_i),
      .at_valid_i(at_valid_i),
      .at_ready_o(at_ready_o),
      .at_req_i(at_req_i),
      .busy_o(busy_o),
      .byp_valid_o(byp_valid_o),
      .byp_ready_i(byp_ready_i),
      .byp_req_o(byp_req_o),
      .smb_empty_i(smb_empty_i),
      .stores_done_i(stores_done_i),
      .older_load_i(older_load_i),
      .snoop_hold_i(snoop_hold_i),
      .store_error_i(store_error_i),
      .store_error_take_o(store_error_take_o),
      .drain_all_o(drain_all_o),
      .mp_valid_o(mp_valid_o),
      .mp_ready_i(mp_ready_i),
      .mp_write_o(mp_write_o),
      .mp_kind_o(mp_kind_o),
      .mp_line_o(mp_line_o),
      .mp_bank_o(mp_bank_o),
      .mp_data_o(mp_data_o),
      .mp_mask_o(mp_mask_o),
      .mp_rsp_valid_i(mp_rsp_valid_i),
      .mp_rsp_kind_i(mp_rsp_kind_i),
      .mp_rsp_mshr_i(mp_rsp_mshr_i),
      .mp_rsp_gen_i(mp_rsp_gen_i),
      .mp_rsp_fail_i(mp_rsp_fail_i),
      .mp_rsp_data_i(mp_rsp_data_i),
      .mp_rsp_poison_i(mp_rsp_poison_i),
      .mshr_done_valid_i(mshr_done_valid_i),
      .mshr_done_idx_i(mshr_done_idx_i),
      .mshr_done_gen_i(mshr_done_gen_i),
      .mshr_done_err_i(mshr_done_err_i),
      .resv_valid_o(resv_valid_o),
      .resv_line_o(resv_line_o),
      .resv_clear_i(resv_clear_i),
      .byp_resv_clear_i(byp_resv_clear_i),
      .lock_valid_o(lock_valid_o),
      .lock_line_o(lock_line_o),
      .window_valid_o(window_valid_o),
      .window_line_o(window_line_o),
      .window_held_i(window_held_i),
      .lr_window_i(lr_window_i),
      .ld_rsp_valid_o(ld_rsp_valid_o),
      .ld_rsp_ready_i(ld_rsp_ready_i),
      .ld_rsp_o(ld_rsp_o),
      .st_rsp_valid_o(st_rsp_valid_o),
      .st_rsp_ready_i(st_rsp_ready_i),
      .st_rsp_o(st_rsp_o)
  );

endmodule
