// Layout wrapper of dz_data_array at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_data_array_l2_build (
    clk_i,
    rst_ni,
    lp_rd_en_i,
    lp_rd_set_i,
    lp_rd_bank_i,
    lp_rd_protect_i,
    lp_rd_gnt_o,
    lp_rd_data_o,
    lp_rd_ce_o,
    lp_rd_ue_o,
    lp_rd_poison_o,
    lp_rd_syndrome_o,
    mp_rd_en_i,
    mp_rd_set_i,
    mp_rd_way_mask_i,
    mp_rd_bank_mask_i,
    mp_rd_sel_way_i,
    mp_rd_data_o,
    mp_rd_ce_o,
    mp_rd_ue_o,
    mp_rd_poison_o,
    mp_rd_syndrome_o,
    mp_wr_valid_i,
    mp_wr_set_i,
    mp_wr_way_i,
    mp_wr_bank_mask_i,
    mp_wr_data_i,
    mp_wr_poison_i,
    mp_wr_space_o,
    fl_wr_valid_i,
    fl_wr_ready_o,
    fl_wr_set_i,
    fl_wr_way_i,
    fl_wr_bank_mask_i,
    fl_wr_data_i,
    fl_wr_poison_i,
    fill_hold_o,
    wq_empty_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned IdxBits = dz_pkg::dz_index_bits(Cfg);
  localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg);
  localparam int unsigned Banks = dz_pkg::dz_banks(Cfg);
  localparam int unsigned BankBits = dz_pkg::dz_bank_bits(Cfg);
  localparam int unsigned DataBits = Cfg.core_data_bits;
  localparam int unsigned Words = dz_pkg::dz_bank_words(Cfg);
  localparam int unsigned CheckBits = dz_pkg::DzDataEccBits;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic lp_rd_en_i;
  input logic [IdxBits-1:0] lp_rd_set_i;
  input logic [BankBits-1:0] lp_rd_bank_i;
  input logic lp_rd_protect_i;
  output logic lp_rd_gnt_o;
  output logic [Ways-1:0][DataBits-1:0] lp_rd_data_o;
  output logic [Ways-1:0] lp_rd_ce_o;
  output logic [Ways-1:0] lp_rd_ue_o;
  output logic [Ways-1:0][Words-1:0] lp_rd_poison_o;
  output logic [Ways-1:0][Words-1:0][CheckBits-1:0] lp_rd_syndrome_o;
  input logic mp_rd_en_i;
  input logic [IdxBits-1:0] mp_rd_set_i;
  input logic [Ways-1:0] mp_rd_way_mask_i;
  input logic [Banks-1:0] mp_rd_bank_mask_i;
  input logic [WayBits-1:0] mp_rd_sel_way_i;
  output logic [Banks-1:0][DataBits-1:0] mp_rd_data_o;
  output logic [Banks-1:0] mp_rd_ce_o;
  output logic [Banks-1:0] mp_rd_ue_o;
  output logic [Banks-1:0][Words-1:0] mp_rd_poison_o;
  output logic [Banks-1:0][Words-1:0][CheckBits-1:0] mp_rd_syndrome_o;
  input logic mp_wr_valid_i;
  input logic [IdxBits-1:0] mp_wr_set_i;
  input logic [WayBits-1:0] mp_wr_way_i;
  input logic [Banks-1:0] mp_wr_bank_mask_i;
  input logic [Banks-1:0][DataBits-1:0] mp_wr_data_i;
  input logic [Banks-1:0][Words-1:0] mp_wr_poison_i;
  output logic mp_wr_space_o;
  input logic fl_wr_valid_i;
  output logic fl_wr_ready_o;
  input logic [IdxBits-1:0] fl_wr_set_i;
  input logic [WayBits-1:0] fl_wr_way_i;
  input logic [Banks-1:0] fl_wr_bank_mask_i;
  input logic [Banks-1:0][DataBits-1:0] fl_wr_data_i;
  input logic [Banks-1:0][Words-1:0] fl_wr_poison_i;
  output logic fill_hold_o;
  output logic wq_empty_o;

  dz_data_array #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lp_rd_en_i(lp_rd_en_i),
      .lp_rd_set_i(lp_rd_set_i),
      .lp_rd_bank_i(lp_rd_bank_i),
      .lp_rd_protect_i(lp_rd_protect_i),
      .lp_rd_gnt_o(lp_rd_gnt_o),
      .lp_rd_data_o(lp_rd_data_o),
      .lp_rd_ce_o(lp_rd_ce_o),
      .lp_rd_ue_o(lp_rd_ue_o),
      .lp_rd_poison_o(lp_rd_poison_o),
      .lp_rd_syndrome_o(lp_rd_syndrome_o),
      .mp_rd_en_i(mp_rd_en_i),
      .mp_rd_set_i(mp_rd_set_i),
      .mp_rd_way_mask_i(mp_rd_way_mask_i),
      .mp_rd_bank_mask_i(mp_rd_bank_mask_i),
      .mp_rd_sel_way_i(mp_rd_sel_way_i),
      .mp_rd_data_o(mp_rd_data_o),
      .mp_rd_ce_o(mp_rd_ce_o),
      .mp_rd_ue_o(mp_rd_ue_o),
      .mp_rd_poison_o(mp_rd_poison_o),
      .mp_rd_syndrome_o(mp_rd_syndrome_o),
      .mp_wr_valid_i(mp_wr_valid_i),
      .mp_wr_set_i(mp_wr_set_i),
      .mp_wr_way_i(mp_wr_way_i),
      .mp_wr_bank_mask_i(mp_wr_bank_mask_i),
      .mp_wr_data_i(mp_wr_data_i),
      .mp_wr_poison_i(mp_wr_poison_i),
      .mp_wr_space_o(mp_wr_space_o),
      .fl_wr_valid_i(fl_wr_valid_i),
      .fl_wr_ready_o(fl_wr_ready_o),
      .fl_wr_set_i(fl_wr_set_i),
      .fl_wr_way_i(fl_wr_way_i),
      .fl_wr_bank_mask_i(fl_wr_bank_mask_i),
      .fl_wr_data_i(fl_wr_data_i),
      .fl_wr_poison_i(fl_wr_poison_i),
      .fill_hold_o(fill_hold_o),
      .wq_empty_o(wq_empty_o)
  );

endmodule
