// Layout wrapper of dz_mshr_file at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_mshr_file_l2_build (
    clk_i,
    rst_ni,
    ent_valid_o,
    ent_line_o,
    ent_way_o,
    ent_op_o,
    ent_phase_o,
    ent_upgrade_o,
    ent_lost_o,
    ent_store_o,
    ent_prefetch_o,
    ent_err_o,
    mp_lk_line_i,
    mp_lk_hit_o,
    mp_lk_idx_o,
    lp_lk_line_i,
    lp_lk_hit_o,
    lp_lk_idx_o,
    rsv_set_i,
    rsv_way_mask_o,
    free_valid_o,
    free_idx_o,
    free_count_o,
    cmd_valid_i,
    cmd_planned_i,
    cmd_op_i,
    cmd_idx_i,
    cmd_line_i,
    cmd_way_i,
    cmd_req_op_i,
    cmd_prefetch_i,
    cmd_store_i,
    ar_valid_o,
    ar_ready_i,
    ar_idx_o,
    ar_line_o,
    ar_op_o,
    r_valid_i,
    r_ready_o,
    r_idx_i,
    r_data_i,
    r_resp_i,
    r_last_i,
    fl_wr_valid_o,
    fl_wr_ready_i,
    fl_wr_set_o,
    fl_wr_way_o,
    fl_wr_bank_mask_o,
    fl_wr_data_o,
    fl_wr_poison_o,
    inst_valid_o,
    inst_ready_i,
    inst_idx_o,
    inst_line_o,
    inst_way_o,
    inst_state_o,
    inst_err_o,
    inst_wake_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned IdxBits = dz_pkg::dz_mshr_bits(Cfg);
  localparam int unsigned CountBits = $clog2(Cfg.mshrs + 1);
  localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned SetBits = dz_pkg::dz_index_bits(Cfg);
  localparam int unsigned Ways = Cfg.ways;
  localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg);
  localparam int unsigned Banks = dz_pkg::dz_banks(Cfg);
  localparam int unsigned BankWordBits = Cfg.core_data_bits;
  localparam int unsigned BankPoisonBits = BankWordBits / 64;
  localparam int unsigned AceBits = Cfg.ace_data_bits;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  output logic [Mshrs-1:0] ent_valid_o;
  output logic [Mshrs-1:0][LineAddrBits-1:0] ent_line_o;
  output logic [Mshrs-1:0][WayBits-1:0] ent_way_o;
  output dz_mshr_pkg::dz_mshr_op_e [Mshrs-1:0] ent_op_o;
  output dz_mshr_pkg::dz_mshr_phase_e [Mshrs-1:0] ent_phase_o;
  output logic [Mshrs-1:0] ent_upgrade_o;
  output logic [Mshrs-1:0] ent_lost_o;
  output logic [Mshrs-1:0] ent_store_o;
  output logic [Mshrs-1:0] ent_prefetch_o;
  output logic [Mshrs-1:0] ent_err_o;
  input logic [LineAddrBits-1:0] mp_lk_line_i;
  output logic mp_lk_hit_o;
  output logic [IdxBits-1:0] mp_lk_idx_o;
  input logic [LineAddrBits-1:0] lp_lk_line_i;
  output logic lp_lk_hit_o;
  output logic [IdxBits-1:0] lp_lk_idx_o;
  input logic [SetBits-1:0] rsv_set_i;
  output logic [Ways-1:0] rsv_way_mask_o;
  output logic free_valid_o;
  output logic [IdxBits-1:0] free_idx_o;
  output logic [CountBits-1:0] free_count_o;
  input logic cmd_valid_i;
  input logic cmd_planned_i;
  input dz_mshr_pkg::dz_mshr_cmd_e cmd_op_i;
  input logic [IdxBits-1:0] cmd_idx_i;
  input logic [LineAddrBits-1:0] cmd_line_i;
  input logic [WayBits-1:0] cmd_way_i;
  input dz_mshr_pkg::dz_mshr_op_e cmd_req_op_i;
  input logic cmd_prefetch_i;
  input logic cmd_store_i;
  output logic ar_valid_o;
  input logic ar_ready_i;
  output logic [IdxBits-1:0] ar_idx_o;
  output logic [LineAddrBits-1:0] ar_line_o;
  output dz_mshr_pkg::dz_mshr_op_e ar_op_o;
  input logic r_valid_i;
  output logic r_ready_o;
  input logic [IdxBits-1:0] r_idx_i;
  input logic [AceBits-1:0] r_data_i;
  input logic [3:0] r_resp_i;
  input logic r_last_i;
  output logic fl_wr_valid_o;
  input logic fl_wr_ready_i;
  output logic [SetBits-1:0] fl_wr_set_o;
  output logic [WayBits-1:0] fl_wr_way_o;
  output logic [Banks-1:0] fl_wr_bank_mask_o;
  output logic [Banks-1:0][BankWordBits-1:0] fl_wr_data_o;
  output logic [Banks-1:0][BankPoisonBits-1:0] fl_wr_poison_o;
  output logic inst_valid_o;
  input logic inst_ready_i;
  output logic [IdxBits-1:0] inst_idx_o;
  output logic [LineAddrBits-1:0] inst_line_o;
  output logic [WayBits-1:0] inst_way_o;
  output dz_pkg::dz_state_e inst_state_o;
  output logic inst_err_o;
  output logic inst_wake_o;

  dz_mshr_file #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ent_valid_o(ent_valid_o),
      .ent_line_o(ent_line_o),
      .ent_way_o(ent_way_o),
      .ent_op_o(ent_op_o),
      .ent_phase_o(ent_phase_o),
      .ent_upgrade_o(ent_upgrade_o),
      .ent_lost_o(ent_lost_o),
      .ent_store_o(ent_store_o),
      .ent_prefetch_o(ent_prefetch_o),
      .ent_err_o(ent_err_o),
      .mp_lk_line_i(mp_lk_line_i),
      .mp_lk_hit_o(mp_lk_hit_o),
      .mp_lk_idx_o(mp_lk_idx_o),
      .lp_lk_line_i(lp_lk_line_i),
      .lp_lk_hit_o(lp_lk_hit_o),
      .lp_lk_idx_o(lp_lk_idx_o),
      .rsv_set_i(rsv_set_i),
      .rsv_way_mask_o(rsv_way_mask_o),
      .free_valid_o(free_valid_o),
      .free_idx_o(free_idx_o),
      .free_count_o(free_count_o),
      .cmd_valid_i(cmd_valid_i),
      .cmd_planned_i(cmd_planned_i),
      .cmd_op_i(cmd_op_i),
      .cmd_idx_i(cmd_idx_i),
      .cmd_line_i(cmd_line_i),
      .cmd_way_i(cmd_way_i),
      .cmd_req_op_i(cmd_req_op_i),
      .cmd_prefetch_i(cmd_prefetch_i),
      .cmd_store_i(cmd_store_i),
      .ar_valid_o(ar_valid_o),
      .ar_ready_i(ar_ready_i),
      .ar_idx_o(ar_idx_o),
      .ar_line_o(ar_line_o),
      .ar_op_o(ar_op_o),
      .r_valid_i(r_valid_i),
      .r_ready_o(r_ready_o),
      .r_idx_i(r_idx_i),
      .r_data_i(r_data_i),
      .r_resp_i(r_resp_i),
      .r_last_i(r_last_i),
      .fl_wr_valid_o(fl_wr_valid_o),
      .fl_wr_ready_i(fl_wr_ready_i),
      .fl_wr_set_o(fl_wr_set_o),
      .fl_wr_way_o(fl_wr_way_o),
      .fl_wr_bank_mask_o(fl_wr_bank_mask_o),
      .fl_wr_data_o(fl_wr_data_o),
      .fl_wr_poison_o(fl_wr_poison_o),
      .inst_valid_o(inst_valid_o),
      .inst_ready_i(inst_ready_i),
      .inst_idx_o(inst_idx_o),
      .inst_line_o(inst_line_o),
      .inst_way_o(inst_way_o),
      .inst_state_o(inst_state_o),
      .inst_err_o(inst_err_o),
      .inst_wake_o(inst_wake_o)
  );

endmodule
