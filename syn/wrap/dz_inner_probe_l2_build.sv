// Layout wrapper of dz_inner_probe at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_inner_probe_l2_build (
    clk_i,
    rst_ni,
    pipe_valid_i,
    pipe_ready_o,
    pipe_line_i,
    pipe_mask_i,
    pipe_op_i,
    pipe_owner_i,
    pipe_watch_i,
    pipe_snoop_i,
    pipe_idx_o,
    early_valid_i,
    early_line_i,
    early_mask_i,
    early_owner_i,
    early_op_i,
    early_taken_o,
    early_idx_o,
    close_valid_i,
    close_owner_i,
    close_mask_i,
    close_answer_i,
    close_silent_i,
    close_merge_i,
    close_always_i,
    close_snoop_i,
    close_data_i,
    close_poison_i,
    close_mshr_valid_i,
    close_mshr_idx_i,
    close_done_o,
    close_has_data_o,
    close_data_o,
    close_poison_o,
    busy_valid_i,
    busy_line_i,
    victim_valid_i,
    gnt_valid_i,
    gnt_line_i,
    unacked_valid_i,
    unacked_line_i,
    prb_valid_o,
    prb_ready_i,
    prb_o,
    rel_valid_i,
    rel_op_i,
    rel_line_i,
    rel_data_i,
    rel_poison_i,
    lk_line_i,
    lk_hit_o,
    lk_idx_o,
    lk_owner_i,
    lk_snoop_i,
    lk_own_hit_o,
    lk_own_idx_o,
    lk_other_hit_o,
    lk_other_idx_o,
    ent_valid_o,
    ent_line_o,
    done_valid_o,
    done_ready_i,
    done_idx_o,
    done_owner_o,
    done_early_o,
    done_silent_o,
    done_merge_o,
    done_always_o,
    done_snoop_o,
    done_line_o,
    done_has_data_o,
    done_data_o,
    done_poison_o,
    done_answer_i,
    mshr_hold_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Entries = 4+Cfg.snoop_entries;
  localparam int unsigned SnoopEntries = Cfg.snoop_entries;
  localparam int unsigned OwnerBits = dz_pkg::dz_log2(Cfg.snoop_entries);
  localparam int unsigned UnackedDepth = 8;
  localparam int unsigned Ports = Cfg.inner_ports;
  localparam int unsigned IdxBits = dz_pkg::dz_log2(Entries);
  localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned LineBits = dz_pkg::dz_line_bits(Cfg);
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg);

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic pipe_valid_i;
  output logic pipe_ready_o;
  input logic [LineAddrBits-1:0] pipe_line_i;
  input logic [Ports-1:0] pipe_mask_i;
  input dz_pkg::dz_prb_op_e pipe_op_i;
  input logic [OwnerBits-1:0] pipe_owner_i;
  input logic pipe_watch_i;
  input logic pipe_snoop_i;
  output logic [IdxBits-1:0] pipe_idx_o;
  input logic early_valid_i;
  input logic [LineAddrBits-1:0] early_line_i;
  input logic [Ports-1:0] early_mask_i;
  input logic [OwnerBits-1:0] early_owner_i;
  input dz_pkg::dz_prb_op_e early_op_i;
  output logic early_taken_o;
  output logic [IdxBits-1:0] early_idx_o;
  input logic close_valid_i;
  input logic [OwnerBits-1:0] close_owner_i;
  input logic [Ports-1:0] close_mask_i;
  input logic close_answer_i;
  input logic close_silent_i;
  input logic close_merge_i;
  input logic close_always_i;
  input logic [3:0] close_snoop_i;
  input logic [LineBits-1:0] close_data_i;
  input logic close_poison_i;
  input logic close_mshr_valid_i;
  input logic [MshrBits-1:0] close_mshr_idx_i;
  output logic close_done_o;
  output logic close_has_data_o;
  output logic [LineBits-1:0] close_data_o;
  output logic close_poison_o;
  input logic [1:0] busy_valid_i;
  input logic [LineAddrBits-1:0] busy_line_i [2];
  input logic victim_valid_i;
  input logic [Ports-1:0] gnt_valid_i;
  input logic [LineAddrBits-1:0] gnt_line_i [Ports];
  input logic [UnackedDepth-1:0] unacked_valid_i [Ports];
  input logic [LineAddrBits-1:0] unacked_line_i [Ports][UnackedDepth];
  output logic [Ports-1:0] prb_valid_o;
  input logic [Ports-1:0] prb_ready_i;
  output b_inner_prb_t prb_o [Ports];
  input logic [Ports-1:0] rel_valid_i;
  input dz_pkg::dz_rel_op_e rel_op_i [Ports];
  input logic [LineAddrBits-1:0] rel_line_i [Ports];
  input logic [LineBits-1:0] rel_data_i [Ports];
  input logic [Ports-1:0] rel_poison_i;
  input logic [LineAddrBits-1:0] lk_line_i;
  output logic lk_hit_o;
  output logic [IdxBits-1:0] lk_idx_o;
  input logic [OwnerBits-1:0] lk_owner_i;
  input logic lk_snoop_i;
  output logic lk_own_hit_o;
  output logic [IdxBits-1:0] lk_own_idx_o;
  output logic lk_other_hit_o;
  output logic [IdxBits-1:0] lk_other_idx_o;
  output logic [Entries-1:0] ent_valid_o;
  output logic [LineAddrBits-1:0] ent_line_o [Entries];
  output logic done_valid_o;
  input logic done_ready_i;
  output logic [IdxBits-1:0] done_idx_o;
  output logic [OwnerBits-1:0] done_owner_o;
  output logic done_early_o;
  output logic done_silent_o;
  output logic done_merge_o;
  output logic done_always_o;
  output logic [3:0] done_snoop_o;
  output logic [LineAddrBits-1:0] done_line_o;
  output logic done_has_data_o;
  output logic [LineBits-1:0] done_data_o;
  output logic done_poison_o;
  input logic done_answer_i;
  output logic [Mshrs-1:0] mshr_hold_o;

  dz_inner_probe #(
      .Cfg(Cfg),
      .prb_t(b_inner_prb_t),
      .Entries(Entries),
      .SnoopEntries(SnoopEntries),
      .OwnerBits(OwnerBits),
      .UnackedDepth(UnackedDepth)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pipe_valid_i(pipe_valid_i),
      .pipe_ready_o(pipe_ready_o),
      .pipe_line_i(pipe_line_i),
      .pipe_mask_i(pipe_mask_i),
      .pipe_op_i(pipe_op_i),
      .pipe_owner_i(pipe_owner_i),
      .pipe_watch_i(pipe_watch_i),
      .pipe_snoop_i(pipe_snoop_i),
      .pipe_idx_o(pipe_idx_o),
      .early_valid_i(early_valid_i),
      .early_line_i(early_line_i),
      .early_mask_i(early_mask_i),
      .early_owner_i(early_owner_i),
      .early_op_i(early_op_i),
      .early_taken_o(early_taken_o),
      .early_idx_o(early_idx_o),
      .close_valid_i(close_valid_i),
      .close_owner_i(close_owner_i),
      .close_mask_i(close_mask_i),
      .close_answer_i(close_answer_i),
      .close_silent_i(close_silent_i),
      .close_merge_i(close_merge_i),
      .close_always_i(close_always_i),
      .close_snoop_i(close_snoop_i),
      .close_data_i(close_data_i),
      .close_poison_i(close_poison_i),
      .close_mshr_valid_i(close_mshr_valid_i),
      .close_mshr_idx_i(close_mshr_idx_i),
      .close_done_o(close_done_o),
      .close_has_data_o(close_has_data_o),
      .close_data_o(close_data_o),
      .close_poison_o(close_poison_o),
      .busy_valid_i(busy_valid_i),
      .busy_line_i(busy_line_i),
      .victim_valid_i(victim_valid_i),
      .gnt_valid_i(gnt_valid_i),
      .gnt_line_i(gnt_line_i),
      .unacked_valid_i(unacked_valid_i),
      .unacked_line_i(unacked_line_i),
      .prb_valid_o(prb_valid_o),
      .prb_ready_i(prb_ready_i),
      .prb_o(prb_o),
      .rel_valid_i(rel_valid_i),
      .rel_op_i(rel_op_i),
      .rel_line_i(rel_line_i),
      .rel_data_i(rel_data_i),
      .rel_poison_i(rel_poison_i),
      .lk_line_i(lk_line_i),
      .lk_hit_o(lk_hit_o),
      .lk_idx_o(lk_idx_o),
      .lk_owner_i(lk_owner_i),
      .lk_snoop_i(lk_snoop_i),
      .lk_own_hit_o(lk_own_hit_o),
      .lk_own_idx_o(lk_own_idx_o),
      .lk_other_hit_o(lk_other_hit_o),
      .lk_other_idx_o(lk_other_idx_o),
      .ent_valid_o(ent_valid_o),
      .ent_line_o(ent_line_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_idx_o(done_idx_o),
      .done_owner_o(done_owner_o),
      .done_early_o(done_early_o),
      .done_silent_o(done_silent_o),
      .done_merge_o(done_merge_o),
      .done_always_o(done_always_o),
      .done_snoop_o(done_snoop_o),
      .done_line_o(done_line_o),
      .done_has_data_o(done_has_data_o),
      .done_data_o(done_data_o),
      .done_poison_o(done_poison_o),
      .done_answer_i(done_answer_i),
      .mshr_hold_o(mshr_hold_o)
  );

endmodule
