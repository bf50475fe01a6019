// Layout wrapper of dz_inner_port at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_inner_port0_l2_build (
    clk_i,
    rst_ni,
    enable_i,
    acq_valid_i,
    acq_ready_o,
    acq_i,
    req_valid_o,
    req_ready_i,
    req_o,
    req_src_o,
    uc_valid_o,
    uc_ready_i,
    gnt_in_valid_i,
    gnt_in_ready_o,
    gnt_in_tag_i,
    gnt_in_op_i,
    gnt_in_grant_i,
    gnt_in_err_i,
    gnt_in_exokay_i,
    gnt_in_track_i,
    gnt_in_data_i,
    gnt_done_o,
    uc_gnt_valid_i,
    uc_gnt_ready_o,
    uc_gnt_tag_i,
    uc_gnt_op_i,
    uc_gnt_err_i,
    uc_gnt_exokay_i,
    uc_gnt_data_i,
    gnt_valid_o,
    gnt_o,
    gnt_ack_i,
    track_valid_i,
    track_line_i,
    track_ready_o,
    lk_line_i,
    lk_hit_o,
    unacked_valid_o,
    unacked_line_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Port = 0;
  localparam int unsigned AcqDepth = 2;
  localparam int unsigned GntDepth = 4;
  localparam int unsigned UnackedDepth = 8;
  localparam int unsigned TrackReserve = 4;
  localparam int unsigned PortBits = dz_pkg::dz_log2(Cfg.inner_ports);
  localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned LineBits = dz_pkg::dz_line_bits(Cfg);
  localparam int unsigned TagBits = Cfg.core_tag_bits;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic enable_i;
  input logic acq_valid_i;
  output logic acq_ready_o;
  input b_inner_acq_t acq_i;
  output logic req_valid_o;
  input logic req_ready_i;
  output b_inner_acq_t req_o;
  output logic [PortBits-1:0] req_src_o;
  output logic uc_valid_o;
  input logic uc_ready_i;
  input logic gnt_in_valid_i;
  output logic gnt_in_ready_o;
  input logic [TagBits-1:0] gnt_in_tag_i;
  input dz_pkg::dz_gnt_op_e gnt_in_op_i;
  input dz_pkg::dz_grant_e gnt_in_grant_i;
  input dz_pkg::dz_err_e gnt_in_err_i;
  input logic gnt_in_exokay_i;
  input logic gnt_in_track_i;
  input logic [LineBits-1:0] gnt_in_data_i;
  output logic gnt_done_o;
  input logic uc_gnt_valid_i;
  output logic uc_gnt_ready_o;
  input logic [TagBits-1:0] uc_gnt_tag_i;
  input dz_pkg::dz_gnt_op_e uc_gnt_op_i;
  input dz_pkg::dz_err_e uc_gnt_err_i;
  input logic uc_gnt_exokay_i;
  input logic [Cfg.core_data_bits-1:0] uc_gnt_data_i;
  output logic gnt_valid_o;
  output b_inner_gnt_t gnt_o;
  input logic gnt_ack_i;
  input logic track_valid_i;
  input logic [LineAddrBits-1:0] track_line_i;
  output logic track_ready_o;
  input logic [LineAddrBits-1:0] lk_line_i;
  output logic lk_hit_o;
  output logic [UnackedDepth-1:0] unacked_valid_o;
  output logic [LineAddrBits-1:0] unacked_line_o [UnackedDepth];

  dz_inner_port #(
      .Cfg(Cfg),
      .acq_t(b_inner_acq_t),
      .gnt_t(b_inner_gnt_t),
      .Port(Port),
      .AcqDepth(AcqDepth),
      .GntDepth(GntDepth),
      .UnackedDepth(UnackedDepth),
      .TrackReserve(TrackReserve)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .acq_valid_i(acq_valid_i),
      .acq_ready_o(acq_ready_o),
      .acq_i(acq_i),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_o(req_o),
      .req_src_o(req_src_o),
      .uc_valid_o(uc_valid_o),
      .uc_ready_i(uc_ready_i),
      .gnt_in_valid_i(gnt_in_valid_i),
      .gnt_in_ready_o(gnt_in_ready_o),
      .gnt_in_tag_i(gnt_in_tag_i),
      .gnt_in_op_i(gnt_in_op_i),
      .gnt_in_grant_i(gnt_in_grant_i),
      .gnt_in_err_i(gnt_in_err_i),
      .gnt_in_exokay_i(gnt_in_exokay_i),
      .gnt_in_track_i(gnt_in_track_i),
      .gnt_in_data_i(gnt_in_data_i),
      .gnt_done_o(gnt_done_o),
      .uc_gnt_valid_i(uc_gnt_valid_i),
      .uc_gnt_ready_o(uc_gnt_ready_o),
      .uc_gnt_tag_i(uc_gnt_tag_i),
      .uc_gnt_op_i(uc_gnt_op_i),
      .uc_gnt_err_i(uc_gnt_err_i),
      .uc_gnt_exokay_i(uc_gnt_exokay_i),
      .uc_gnt_data_i(uc_gnt_data_i),
      .gnt_valid_o(gnt_valid_o),
      .gnt_o(gnt_o),
      .gnt_ack_i(gnt_ack_i),
      .track_valid_i(track_valid_i),
      .track_line_i(track_line_i),
      .track_ready_o(track_ready_o),
      .lk_line_i(lk_line_i),
      .lk_hit_o(lk_hit_o),
      .unacked_valid_o(unacked_valid_o),
      .unacked_line_o(unacked_line_o)
  );

endmodule
