// Layout wrapper of dz_inner_release at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_inner_release_l2_build (
    clk_i,
    rst_ni,
    enable_i,
    rel_valid_i,
    rel_ready_o,
    rel_i,
    out_op_o,
    out_line_o,
    out_data_o,
    out_poison_o,
    put_valid_o,
    put_ready_i,
    ans_valid_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Entries = 2;
  localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned LineBits = dz_pkg::dz_line_bits(Cfg);

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic enable_i;
  input logic rel_valid_i;
  output logic rel_ready_o;
  input b_inner_rel_t rel_i;
  output dz_pkg::dz_rel_op_e out_op_o;
  output logic [LineAddrBits-1:0] out_line_o;
  output logic [LineBits-1:0] out_data_o;
  output logic out_poison_o;
  output logic put_valid_o;
  input logic put_ready_i;
  output logic ans_valid_o;

  dz_inner_release #(
      .Cfg(Cfg),
      .rel_t(b_inner_rel_t),
      .Entries(Entries)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .rel_valid_i(rel_valid_i),
      .rel_ready_o(rel_ready_o),
      .rel_i(rel_i),
      .out_op_o(out_op_o),
      .out_line_o(out_line_o),
      .out_data_o(out_data_o),
      .out_poison_o(out_poison_o),
      .put_valid_o(put_valid_o),
      .put_ready_i(put_ready_i),
      .ans_valid_o(ans_valid_o)
  );

endmodule
