// Layout wrapper of dz_ace_master at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_ace_master_build (
    clk_i,
    rst_ni,
    ace_req_o,
    ace_rsp_i,
    mshr_ar_valid_i,
    mshr_ar_ready_o,
    mshr_ar_idx_i,
    mshr_ar_line_i,
    mshr_ar_op_i,
    mshr_r_valid_o,
    mshr_r_ready_i,
    mshr_r_idx_o,
    mshr_r_data_o,
    mshr_r_resp_o,
    mshr_r_last_o,
    evict_aw_valid_i,
    evict_aw_ready_o,
    evict_aw_idx_i,
    evict_aw_line_i,
    evict_aw_op_i,
    evict_w_valid_i,
    evict_w_ready_o,
    evict_w_data_i,
    evict_w_strb_i,
    evict_w_last_i,
    evict_b_valid_o,
    evict_b_idx_o,
    evict_b_resp_o,
    cmo_ar_valid_i,
    cmo_ar_ready_o,
    cmo_ar_line_i,
    cmo_ar_op_i,
    cmo_done_o,
    cmo_err_o,
    dvm_cmp_valid_i,
    dvm_cmp_ready_o,
    byp_ar_valid_i,
    byp_ar_ready_o,
    byp_ar_addr_i,
    byp_ar_size_i,
    byp_ar_lock_i,
    byp_ar_cache_i,
    byp_ar_domain_i,
    byp_ar_order_i,
    byp_r_valid_o,
    byp_r_order_o,
    byp_r_data_o,
    byp_r_resp_o,
    byp_aw_valid_i,
    byp_aw_ready_o,
    byp_aw_addr_i,
    byp_aw_size_i,
    byp_aw_lock_i,
    byp_aw_cache_i,
    byp_aw_domain_i,
    byp_aw_order_i,
    byp_w_valid_i,
    byp_w_ready_o,
    byp_w_data_i,
    byp_w_strb_i,
    byp_b_valid_o,
    byp_b_order_o,
    byp_b_resp_o,
    rack_push_i,
    rack_idx_i,
    rack_line_i,
    rack_pend_line_i,
    rack_pend_hit_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam int unsigned LineBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg);
  localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries);
  localparam int unsigned OrderBits = Cfg.order_id_bits;
  localparam int unsigned AddrBits = Cfg.pa_bits;
  localparam int unsigned DataBits = Cfg.ace_data_bits;
  localparam int unsigned StrbBits = Cfg.ace_data_bits / 8;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  output b_ace_req_t ace_req_o;
  input b_ace_rsp_t ace_rsp_i;
  input logic mshr_ar_valid_i;
  output logic mshr_ar_ready_o;
  input logic [MshrBits-1:0] mshr_ar_idx_i;
  input logic [LineBits-1:0] mshr_ar_line_i;
  input dz_mshr_pkg::dz_mshr_op_e mshr_ar_op_i;
  output logic mshr_r_valid_o;
  input logic mshr_r_ready_i;
  output logic [MshrBits-1:0] mshr_r_idx_o;
  output logic [DataBits-1:0] mshr_r_data_o;
  output logic [3:0] mshr_r_resp_o;
  output logic mshr_r_last_o;
  input logic evict_aw_valid_i;
  output logic evict_aw_ready_o;
  input logic [EvictBits-1:0] evict_aw_idx_i;
  input logic [LineBits-1:0] evict_aw_line_i;
  input dz_evict_pkg::dz_evict_op_e evict_aw_op_i;
  input logic evict_w_valid_i;
  output logic evict_w_ready_o;
  input logic [DataBits-1:0] evict_w_data_i;
  input logic [StrbBits-1:0] evict_w_strb_i;
  input logic evict_w_last_i;
  output logic evict_b_valid_o;
  output logic [EvictBits-1:0] evict_b_idx_o;
  output logic [1:0] evict_b_resp_o;
  input logic cmo_ar_valid_i;
  output logic cmo_ar_ready_o;
  input logic [LineBits-1:0] cmo_ar_line_i;
  input dz_pkg::dz_cmo_op_e cmo_ar_op_i;
  output logic cmo_done_o;
  output logic cmo_err_o;
  input logic dvm_cmp_valid_i;
  output logic dvm_cmp_ready_o;
  input logic byp_ar_valid_i;
  output logic byp_ar_ready_o;
  input logic [AddrBits-1:0] byp_ar_addr_i;
  input logic [2:0] byp_ar_size_i;
  input logic byp_ar_lock_i;
  input logic [3:0] byp_ar_cache_i;
  input logic [1:0] byp_ar_domain_i;
  input logic [OrderBits-1:0] byp_ar_order_i;
  output logic byp_r_valid_o;
  output logic [OrderBits-1:0] byp_r_order_o;
  output logic [DataBits-1:0] byp_r_data_o;
  output logic [1:0] byp_r_resp_o;
  input logic byp_aw_valid_i;
  output logic byp_aw_ready_o;
  input logic [AddrBits-1:0] byp_aw_addr_i;
  input logic [2:0] byp_aw_size_i;
  input logic byp_aw_lock_i;
  input logic [3:0] byp_aw_cache_i;
  input logic [1:0] byp_aw_domain_i;
  input logic [OrderBits-1:0] byp_aw_order_i;
  input logic byp_w_valid_i;
  output logic byp_w_ready_o;
  input logic [DataBits-1:0] byp_w_data_i;
  input logic [StrbBits-1:0] byp_w_strb_i;
  output logic byp_b_valid_o;
  output logic [OrderBits-1:0] byp_b_order_o;
  output logic [1:0] byp_b_resp_o;
  input logic rack_push_i;
  input logic [MshrBits-1:0] rack_idx_i;
  input logic [LineBits-1:0] rack_line_i;
  input logic [LineBits-1:0] rack_pend_line_i;
  output logic rack_pend_hit_o;

  dz_ace_master #(
      .Cfg(Cfg),
      .ace_req_t(b_ace_req_t),
      .ace_rsp_t(b_ace_rsp_t),
      .ar_chan_t(b_ace_ar_chan_t),
      .aw_chan_t(b_ace_aw_chan_t),
      .w_chan_t(b_ace_w_chan_t),
      .r_chan_t(b_ace_r_chan_t),
      .b_chan_t(b_ace_b_chan_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ace_req_o(ace_req_o),
      .ace_rsp_i(ace_rsp_i),
      .mshr_ar_valid_i(mshr_ar_valid_i),
      .mshr_ar_ready_o(mshr_ar_ready_o),
      .mshr_ar_idx_i(mshr_ar_idx_i),
      .mshr_ar_line_i(mshr_ar_line_i),
      .mshr_ar_op_i(mshr_ar_op_i),
      .mshr_r_valid_o(mshr_r_valid_o),
      .mshr_r_ready_i(mshr_r_ready_i),
      .mshr_r_idx_o(mshr_r_idx_o),
      .mshr_r_data_o(mshr_r_data_o),
      .mshr_r_resp_o(mshr_r_resp_o),
      .mshr_r_last_o(mshr_r_last_o),
      .evict_aw_valid_i(evict_aw_valid_i),
      .evict_aw_ready_o(evict_aw_ready_o),
      .evict_aw_idx_i(evict_aw_idx_i),
      .evict_aw_line_i(evict_aw_line_i),
      .evict_aw_op_i(evict_aw_op_i),
      .evict_w_valid_i(evict_w_valid_i),
      .evict_w_ready_o(evict_w_ready_o),
      .evict_w_data_i(evict_w_data_i),
      .evict_w_strb_i(evict_w_strb_i),
      .evict_w_last_i(evict_w_last_i),
      .evict_b_valid_o(evict_b_valid_o),
      .evict_b_idx_o(evict_b_idx_o),
      .evict_b_resp_o(evict_b_resp_o),
      .cmo_ar_valid_i(cmo_ar_valid_i),
      .cmo_ar_ready_o(cmo_ar_ready_o),
      .cmo_ar_line_i(cmo_ar_line_i),
      .cmo_ar_op_i(cmo_ar_op_i),
      .cmo_done_o(cmo_done_o),
      .cmo_err_o(cmo_err_o),
      .dvm_cmp_valid_i(dvm_cmp_valid_i),
      .dvm_cmp_ready_o(dvm_cmp_ready_o),
      .byp_ar_valid_i(byp_ar_valid_i),
      .byp_ar_ready_o(byp_ar_ready_o),
      .byp_ar_addr_i(byp_ar_addr_i),
      .byp_ar_size_i(byp_ar_size_i),
      .byp_ar_lock_i(byp_ar_lock_i),
      .byp_ar_cache_i(byp_ar_cache_i),
      .byp_ar_domain_i(byp_ar_domain_i),
      .byp_ar_order_i(byp_ar_order_i),
      .byp_r_valid_o(byp_r_valid_o),
      .byp_r_order_o(byp_r_order_o),
      .byp_r_data_o(byp_r_data_o),
      .byp_r_resp_o(byp_r_resp_o),
      .byp_aw_valid_i(byp_aw_valid_i),
      .byp_aw_ready_o(byp_aw_ready_o),
      .byp_aw_addr_i(byp_aw_addr_i),
      .byp_aw_size_i(byp_aw_size_i),
      .byp_aw_lock_i(byp_aw_lock_i),
      .byp_aw_cache_i(byp_aw_cache_i),
      .byp_aw_domain_i(byp_aw_domain_i),
      .byp_aw_order_i(byp_aw_order_i),
      .byp_w_valid_i(byp_w_valid_i),
      .byp_w_ready_o(byp_w_ready_o),
      .byp_w_data_i(byp_w_data_i),
      .byp_w_strb_i(byp_w_strb_i),
      .byp_b_valid_o(byp_b_valid_o),
      .byp_b_order_o(byp_b_order_o),
      .byp_b_resp_o(byp_b_resp_o),
      .rack_push_i(rack_push_i),
      .rack_idx_i(rack_idx_i),
      .rack_line_i(rack_line_i),
      .rack_pend_line_i(rack_pend_line_i),
      .rack_pend_hit_o(rack_pend_hit_o)
  );

endmodule
