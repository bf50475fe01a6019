// Layout wrapper of dz_tag_plru at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_tag_plru_l2_build (
    clk_i,
    rst_ni,
    rd_en_i,
    rd_set_i,
    rd_bits_o,
    wr_en_i,
    wr_set_i,
    wr_bits_i,
    init_i,
    init_set_i
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned IdxBits = dz_pkg::dz_index_bits(Cfg);
  localparam int unsigned TreeBits = (1 << dz_pkg::dz_way_bits(Cfg)) - 1;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic rd_en_i;
  input logic [IdxBits-1:0] rd_set_i;
  output logic [TreeBits-1:0] rd_bits_o;
  input logic wr_en_i;
  input logic [IdxBits-1:0] wr_set_i;
  input logic [TreeBits-1:0] wr_bits_i;
  input logic init_i;
  input logic [IdxBits-1:0] init_set_i;

  dz_tag_plru #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_en_i(rd_en_i),
      .rd_set_i(rd_set_i),
      .rd_bits_o(rd_bits_o),
      .wr_en_i(wr_en_i),
      .wr_set_i(wr_set_i),
      .wr_bits_i(wr_bits_i),
      .init_i(init_i),
      .init_set_i(init_set_i)
  );

endmodule
