// Layout wrapper of dz_ace_bypass at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_ace_bypass_build (
    clk_i,
    rst_ni,
    ld_valid_i,
    ld_ready_o,
    ld_req_i,
    st_valid_i,
    st_ready_o,
    st_req_i,
    ld_rsp_valid_o,
    ld_rsp_o,
    st_rsp_valid_o,
    st_rsp_o,
    wr_pending_o,
    rd_err_valid_o,
    rd_err_addr_o,
    wr_err_valid_o,
    wr_err_addr_o,
    wr_err_posted_o,
    ar_valid_o,
    ar_ready_i,
    ar_addr_o,
    ar_size_o,
    ar_lock_o,
    ar_cache_o,
    ar_domain_o,
    ar_order_o,
    r_valid_i,
    r_order_i,
    r_data_i,
    r_resp_i,
    aw_valid_o,
    aw_ready_i,
    aw_addr_o,
    aw_size_o,
    aw_lock_o,
    aw_cache_o,
    aw_domain_o,
    aw_order_o,
    w_valid_o,
    w_ready_i,
    w_data_o,
    w_strb_o,
    b_valid_i,
    b_order_i,
    b_resp_i
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam bit PostedStores = 1'b1;
  localparam int unsigned OrderBits = Cfg.order_id_bits;
  localparam int unsigned AddrBits = Cfg.pa_bits;
  localparam int unsigned DataBits = Cfg.ace_data_bits;
  localparam int unsigned StrbBits = Cfg.ace_data_bits / 8;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic ld_valid_i;
  output logic ld_ready_o;
  input b_core_ld_req_t ld_req_i;
  input logic st_valid_i;
  output logic st_ready_o;
  input b_core_st_req_t st_req_i;
  output logic ld_rsp_valid_o;
  output b_core_ld_rsp_t ld_rsp_o;
  output logic st_rsp_valid_o;
  output b_core_st_rsp_t st_rsp_o;
  output logic wr_pending_o;
  output logic rd_err_valid_o;
  output logic [AddrBits-1:0] rd_err_addr_o;
  output logic wr_err_valid_o;
  output logic [AddrBits-1:0] wr_err_addr_o;
  output logic wr_err_posted_o;
  output logic ar_valid_o;
  input logic ar_ready_i;
  output logic [AddrBits-1:0] ar_addr_o;
  output logic [2:0] ar_size_o;
  output logic ar_lock_o;
  output logic [3:0] ar_cache_o;
  output logic [1:0] ar_domain_o;
  output logic [OrderBits-1:0] ar_order_o;
  input logic r_valid_i;
  input logic [OrderBits-1:0] r_order_i;
  input logic [DataBits-1:0] r_data_i;
  input logic [1:0] r_resp_i;
  output logic aw_valid_o;
  input logic aw_ready_i;
  output logic [AddrBits-1:0] aw_addr_o;
  output logic [2:0] aw_size_o;
  output logic aw_lock_o;
  output logic [3:0] aw_cache_o;
  output logic [1:0] aw_domain_o;
  output logic [OrderBits-1:0] aw_order_o;
  output logic w_valid_o;
  input logic w_ready_i;
  output logic [DataBits-1:0] w_data_o;
  output logic [StrbBits-1:0] w_strb_o;
  input logic b_valid_i;
  input logic [OrderBits-1:0] b_order_i;
  input logic [1:0] b_resp_i;

  dz_ace_bypass #(
      .Cfg(Cfg),
      .ld_req_t(b_core_ld_req_t),
      .st_req_t(b_core_st_req_t),
      .ld_rsp_t(b_core_ld_rsp_t),
      .st_rsp_t(b_core_st_rsp_t),
      .PostedStores(PostedStores)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ld_valid_i(ld_valid_i),
      .ld_ready_o(ld_ready_o),
      .ld_req_i(ld_req_i),
      .st_valid_i(st_valid_i),
      .st_ready_o(st_ready_o),
      .st_req_i(st_req_i),
      .ld_rsp_valid_o(ld_rsp_valid_o),
      .ld_rsp_o(ld_rsp_o),
      .st_rsp_valid_o(st_rsp_valid_o),
      .st_rsp_o(st_rsp_o),
      .wr_pending_o(wr_pending_o),
      .rd_err_valid_o(rd_err_valid_o),
      .rd_err_addr_o(rd_err_addr_o),
      .wr_err_valid_o(wr_err_valid_o),
      .wr_err_addr_o(wr_err_addr_o),
      .wr_err_posted_o(wr_err_posted_o),
      .ar_valid_o(ar_valid_o),
      .ar_ready_i(ar_ready_i),
      .ar_addr_o(ar_addr_o),
      .ar_size_o(ar_size_o),
      .ar_lock_o(ar_lock_o),
      .ar_cache_o(ar_cache_o),
      .ar_domain_o(ar_domain_o),
      .ar_order_o(ar_order_o),
      .r_valid_i(r_valid_i),
      .r_order_i(r_order_i),
      .r_data_i(r_data_i),
      .r_resp_i(r_resp_i),
      .aw_valid_o(aw_valid_o),
      .aw_ready_i(aw_ready_i),
      .aw_addr_o(aw_addr_o),
      .aw_size_o(aw_size_o),
      .aw_lock_o(aw_lock_o),
      .aw_cache_o(aw_cache_o),
      .aw_domain_o(aw_domain_o),
      .aw_order_o(aw_order_o),
      .w_valid_o(w_valid_o),
      .w_ready_i(w_ready_i),
      .w_data_o(w_data_o),
      .w_strb_o(w_strb_o),
      .b_valid_i(b_valid_i),
      .b_order_i(b_order_i),
      .b_resp_i(b_resp_i)
  );

endmodule
