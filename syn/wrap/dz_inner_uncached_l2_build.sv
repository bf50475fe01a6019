// Layout wrapper of dz_inner_uncached at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_inner_uncached_l2_build (
    clk_i,
    rst_ni,
    acq_valid_i,
    acq_ready_o,
    acq_i,
    ld_valid_o,
    ld_ready_i,
    ld_req_o,
    st_valid_o,
    st_ready_i,
    st_req_o,
    ld_rsp_valid_i,
    ld_rsp_i,
    st_rsp_valid_i,
    st_rsp_i,
    gnt_valid_o,
    gnt_ready_i,
    gnt_tag_o,
    gnt_op_o,
    gnt_err_o,
    gnt_exokay_o,
    gnt_data_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Depth = 2;
  localparam int unsigned Ports = Cfg.inner_ports;
  localparam int unsigned TagBits = Cfg.core_tag_bits;
  localparam int unsigned CoreBits = Cfg.core_data_bits;

  `DZ_TYPEDEF_ALL(b, Cfg)

  function automatic dz_pkg::dz_cfg_t uc_cfg(dz_pkg::dz_cfg_t cfg);
    dz_pkg::dz_cfg_t changed;
    changed = cfg;
    changed.core_tag_bits = cfg.core_tag_bits+dz_pkg::dz_log2(cfg.inner_ports);
    return changed;
  endfunction

  localparam dz_pkg::dz_cfg_t UcCfg = uc_cfg(Cfg);
  `DZ_TYPEDEF_ALL(uc, UcCfg)

  input logic clk_i;
  input logic rst_ni;
  input logic [Ports-1:0] acq_valid_i;
  output logic [Ports-1:0] acq_ready_o;
  input b_inner_acq_t acq_i [Ports];
  output logic ld_valid_o;
  input logic ld_ready_i;
  output uc_core_ld_req_t ld_req_o;
  output logic st_valid_o;
  input logic st_ready_i;
  output uc_core_st_req_t st_req_o;
  input logic ld_rsp_valid_i;
  input uc_core_ld_rsp_t ld_rsp_i;
  input logic st_rsp_valid_i;
  input uc_core_st_rsp_t st_rsp_i;
  output logic [Ports-1:0] gnt_valid_o;
  input logic [Ports-1:0] gnt_ready_i;
  output logic [TagBits-1:0] gnt_tag_o [Ports];
  output dz_pkg::dz_gnt_op_e gnt_op_o [Ports];
  output dz_pkg::dz_err_e gnt_err_o [Ports];
  output logic [Ports-1:0] gnt_exokay_o;
  output logic [CoreBits-1:0] gnt_data_o [Ports];

  dz_inner_uncached #(
      .Cfg(Cfg),
      .acq_t(b_inner_acq_t),
      .ld_req_t(uc_core_ld_req_t),
      .st_req_t(uc_core_st_req_t),
      .ld_rsp_t(uc_core_ld_rsp_t),
      .st_rsp_t(uc_core_st_rsp_t),
      .Depth(Depth)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .acq_valid_i(acq_valid_i),
      .acq_ready_o(acq_ready_o),
      .acq_i(acq_i),
      .ld_valid_o(ld_valid_o),
      .ld_ready_i(ld_ready_i),
      .ld_req_o(ld_req_o),
      .st_valid_o(st_valid_o),
      .st_ready_i(st_ready_i),
      .st_req_o(st_req_o),
      .ld_rsp_valid_i(ld_rsp_valid_i),
      .ld_rsp_i(ld_rsp_i),
      .st_rsp_valid_i(st_rsp_valid_i),
      .st_rsp_i(st_rsp_i),
      .gnt_valid_o(gnt_valid_o),
      .gnt_ready_i(gnt_ready_i),
      .gnt_tag_o(gnt_tag_o),
      .gnt_op_o(gnt_op_o),
      .gnt_err_o(gnt_err_o),
      .gnt_exokay_o(gnt_exokay_o),
      .gnt_data_o(gnt_data_o)
  );

endmodule
