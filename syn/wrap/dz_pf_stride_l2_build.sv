// Layout wrapper of dz_pf_stride at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_pf_stride_l2_build (
    clk_i,
    rst_ni,
    enable_i,
    stream_enable_i,
    degree_i,
    distance_i,
    train_valid_i,
    train_line_i,
    req_valid_o,
    req_ready_i,
    req_line_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Streams = Cfg.pf_streams;
  localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned DegreeBits = 4;
  localparam int unsigned DistanceBits = 8;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic enable_i;
  input logic [Streams-1:0] stream_enable_i;
  input logic [DegreeBits-1:0] degree_i;
  input logic [DistanceBits-1:0] distance_i;
  input logic train_valid_i;
  input logic [LineAddrBits-1:0] train_line_i;
  output logic req_valid_o;
  input logic req_ready_i;
  output logic [LineAddrBits-1:0] req_line_o;

  dz_pf_stride #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .stream_enable_i(stream_enable_i),
      .degree_i(degree_i),
      .distance_i(distance_i),
      .train_valid_i(train_valid_i),
      .train_line_i(train_line_i),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_line_o(req_line_o)
  );

endmodule
