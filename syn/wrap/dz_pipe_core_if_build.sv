// Layout wrapper of dz_pipe_core_if at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_pipe_core_if_build (
    clk_i,
    rst_ni,
    core_req_i,
    core_rsp_o,
    init_done_i,
    lp_valid_o,
    lp_tag_o,
    lp_addr_o,
    lp_size_o,
    rq_lp_pending_i,
    rq_space_i,
    ld_stop_i,
    bubble_o,
    smb_valid_o,
    smb_addr_o,
    smb_size_o,
    smb_data_o,
    smb_has_free_i,
    lr_valid_o,
    lr_ready_i,
    lr_req_o,
    at_valid_o,
    at_ready_i,
    at_req_o,
    at_byp_valid_i,
    at_byp_ready_o,
    at_byp_req_i,
    at_busy_i,
    mt_busy_i,
    mt_valid_o,
    mt_ready_i,
    mt_req_o,
    zero_valid_o,
    zero_line_o,
    byp_ld_valid_o,
    byp_ld_ready_i,
    byp_ld_req_o,
    byp_st_valid_o,
    byp_st_ready_i,
    byp_st_req_o,
    byp_resv_clear_o,
    lp_rsp_valid_i,
    lp_rsp_i,
    byp_ld_rsp_valid_i,
    byp_ld_rsp_i,
    at_ld_rsp_valid_i,
    at_ld_rsp_ready_o,
    at_ld_rsp_i,
    byp_st_rsp_valid_i,
    byp_st_rsp_i,
    at_st_rsp_valid_i,
    at_st_rsp_ready_o,
    at_st_rsp_i,
    mt_st_rsp_valid_i,
    mt_st_rsp_ready_o,
    mt_st_rsp_i
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam int unsigned CoreTag = Cfg.core_tag_bits;
  localparam int unsigned PaBits = Cfg.pa_bits;
  localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned WordBits = Cfg.core_data_bits;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input b_core_req_t core_req_i;
  output b_core_rsp_t core_rsp_o;
  input logic init_done_i;
  output logic lp_valid_o;
  output logic [CoreTag-1:0] lp_tag_o;
  output logic [PaBits-1:0] lp_addr_o;
  output logic [2:0] lp_size_o;
  input logic rq_lp_pending_i;
  input logic rq_space_i;
  input logic ld_stop_i;
  output logic bubble_o;
  output logic smb_valid_o;
  output logic [PaBits-1:0] smb_addr_o;
  output logic [2:0] smb_size_o;
  output logic [WordBits-1:0] smb_data_o;
  input logic smb_has_free_i;
  output logic lr_valid_o;
  input logic lr_ready_i;
  output b_core_ld_req_t lr_req_o;
  output logic at_valid_o;
  input logic at_ready_i;
  output b_core_st_req_t at_req_o;
  input logic at_byp_valid_i;
  output logic at_byp_ready_o;
  input b_core_st_req_t at_byp_req_i;
  input logic at_busy_i;
  input logic mt_busy_i;
  output logic mt_valid_o;
  input logic mt_ready_i;
  output b_core_st_req_t mt_req_o;
  output logic zero_valid_o;
  output logic [LineAddr-1:0] zero_line_o;
  output logic byp_ld_valid_o;
  input logic byp_ld_ready_i;
  output b_core_ld_req_t byp_ld_req_o;
  output logic byp_st_valid_o;
  input logic byp_st_ready_i;
  output b_core_st_req_t byp_st_req_o;
  output logic byp_resv_clear_o;
  input logic lp_rsp_valid_i;
  input b_core_ld_rsp_t lp_rsp_i;
  input logic byp_ld_rsp_valid_i;
  input b_core_ld_rsp_t byp_ld_rsp_i;
  input logic at_ld_rsp_valid_i;
  output logic at_ld_rsp_ready_o;
  input b_core_ld_rsp_t at_ld_rsp_i;
  input logic byp_st_rsp_valid_i;
  input b_core_st_rsp_t byp_st_rsp_i;
  input logic at_st_rsp_valid_i;
  output logic at_st_rsp_ready_o;
  input b_core_st_rsp_t at_st_rsp_i;
  input logic mt_st_rsp_valid_i;
  output logic mt_st_rsp_ready_o;
  input b_core_st_rsp_t mt_st_rsp_i;

  dz_pipe_core_if #(
      .Cfg(Cfg),
      .core_req_t(b_core_req_t),
      .core_rsp_t(b_core_rsp_t),
      .ld_req_t(b_core_ld_req_t),
      .st_req_t(b_core_st_req_t),
      .ld_rsp_t(b_core_ld_rsp_t),
      .st_rsp_t(b_core_st_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_req_i(core_req_i),
      .core_rsp_o(core_rsp_o),
      .init_done_i(init_done_i),
      .lp_valid_o(lp_valid_o),
      .lp_tag_o(lp_tag_o),
      .lp_addr_o(lp_addr_o),
      .lp_size_o(lp_size_o),
      .rq_lp_pending_i(rq_lp_pending_i),
      .rq_space_i(rq_space_i),
      .ld_stop_i(ld_stop_i),
      .bubble_o(bubble_o),
      .smb_valid_o(smb_valid_o),
      .smb_addr_o(smb_addr_o),
      .smb_size_o(smb_size_o),
      .smb_data_o(smb_data_o),
      .smb_has_free_i(smb_has_free_i),
      .lr_valid_o(lr_valid_o),
      .lr_ready_i(lr_ready_i),
      .lr_req_o(lr_req_o),
      .at_valid_o(at_valid_o),
      .at_ready_i(at_ready_i),
      .at_req_o(at_req_o),
      .at_byp_valid_i(at_byp_valid_i),
      .at_byp_ready_o(at_byp_ready_o),
      .at_byp_req_i(at_byp_req_i),
      .at_busy_i(at_busy_i),
      .mt_busy_i(mt_busy_i),
      .mt_valid_o(mt_valid_o),
      .mt_ready_i(mt_ready_i),
      .mt_req_o(mt_req_o),
      .zero_valid_o(zero_valid_o),
      .zero_line_o(zero_line_o),
      .byp_ld_valid_o(byp_ld_valid_o),
      .byp_ld_ready_i(byp_ld_ready_i),
      .byp_ld_req_o(byp_ld_req_o),
      .byp_st_valid_o(byp_st_valid_o),
      .byp_st_ready_i(byp_st_ready_i),
      .byp_st_req_o(byp_st_req_o),
      .byp_resv_clear_o(byp_resv_clear_o),
      .lp_rsp_valid_i(lp_rsp_valid_i),
      .lp_rsp_i(lp_rsp_i),
      .byp_ld_rsp_valid_i(byp_ld_rsp_valid_i),
      .byp_ld_rsp_i(byp_ld_rsp_i),
      .at_ld_rsp_valid_i(at_ld_rsp_valid_i),
      .at_ld_rsp_ready_o(at_ld_rsp_ready_o),
      .at_ld_rsp_i(at_ld_rsp_i),
      .byp_st_rsp_valid_i(byp_st_rsp_valid_i),
      .byp_st_rsp_i(byp_st_rsp_i),
      .at_st_rsp_valid_i(at_st_rsp_valid_i),
      .at_st_rsp_ready_o(at_st_rsp_ready_o),
      .at_st_rsp_i(at_st_rsp_i),
      .mt_st_rsp_valid_i(mt_st_rsp_valid_i),
      .mt_st_rsp_ready_o(mt_st_rsp_ready_o),
      .mt_st_rsp_i(mt_st_rsp_i)
  );

endmodule
