// Layout wrapper of dz_evict_buffer at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_evict_buffer_l2_build (
    clk_i,
    rst_ni,
    evict_notify_i,
    alloc_valid_i,
    alloc_line_i,
    alloc_state_i,
    alloc_op_i,
    alloc_data_i,
    alloc_poison_i,
    alloc_keep_i,
    alloc_idx_o,
    free_count_o,
    lk_line_i,
    lk_hit_o,
    lk_idx_o,
    lk_state_o,
    lk_committed_o,
    ent_valid_o,
    ent_line_o,
    ent_keep_o,
    snp_valid_i,
    snp_idx_i,
    snp_cmd_i,
    snp_data_o,
    snp_poison_o,
    pipe_snoop_valid_i,
    pipe_snoop_line_i,
    queue_snoop_valid_i,
    queue_snoop_line_i,
    queue_snoop_decided_i,
    hold_valid_o,
    hold_line_o,
    ac_stall_o,
    aw_valid_o,
    aw_ready_i,
    aw_idx_o,
    aw_line_o,
    aw_op_o,
    aw_unique_o,
    w_valid_o,
    w_ready_i,
    w_data_o,
    w_strb_o,
    w_last_o,
    b_valid_i,
    b_idx_i,
    b_resp_i,
    done_valid_o,
    done_idx_o,
    done_line_o,
    done_op_o,
    done_err_o,
    done_cancel_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Entries = Cfg.evict_entries;
  localparam int unsigned IdxBits = dz_pkg::dz_log2(Cfg.evict_entries);
  localparam int unsigned CountBits = $clog2(Cfg.evict_entries + 1);
  localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned LineBits = dz_pkg::dz_line_bits(Cfg);
  localparam int unsigned PoisonBits = LineBits / 64;
  localparam int unsigned AceBits = Cfg.ace_data_bits;
  localparam int unsigned StrbBits = AceBits / 8;
  localparam int unsigned PipeSnoops = 3;
  localparam int unsigned QueueSnoops = Cfg.snoop_entries + 1;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic evict_notify_i;
  input logic alloc_valid_i;
  input logic [LineAddrBits-1:0] alloc_line_i;
  input dz_pkg::dz_state_e alloc_state_i;
  input dz_evict_pkg::dz_evict_op_e alloc_op_i;
  input logic [LineBits-1:0] alloc_data_i;
  input logic [PoisonBits-1:0] alloc_poison_i;
  input logic alloc_keep_i;
  output logic [IdxBits-1:0] alloc_idx_o;
  output logic [CountBits-1:0] free_count_o;
  input logic [LineAddrBits-1:0] lk_line_i;
  output logic lk_hit_o;
  output logic [IdxBits-1:0] lk_idx_o;
  output dz_pkg::dz_state_e lk_state_o;
  output logic lk_committed_o;
  output logic [Entries-1:0] ent_valid_o;
  output logic [Entries-1:0][LineAddrBits-1:0] ent_line_o;
  output logic [Entries-1:0] ent_keep_o;
  input logic snp_valid_i;
  input logic [IdxBits-1:0] snp_idx_i;
  input dz_evict_pkg::dz_evict_snp_e snp_cmd_i;
  output logic [LineBits-1:0] snp_data_o;
  output logic [PoisonBits-1:0] snp_poison_o;
  input logic [PipeSnoops-1:0] pipe_snoop_valid_i;
  input logic [PipeSnoops-1:0][LineAddrBits-1:0] pipe_snoop_line_i;
  input logic [QueueSnoops-1:0] queue_snoop_valid_i;
  input logic [QueueSnoops-1:0][LineAddrBits-1:0] queue_snoop_line_i;
  input logic [QueueSnoops-1:0] queue_snoop_decided_i;
  output logic hold_valid_o;
  output logic [LineAddrBits-1:0] hold_line_o;
  output logic ac_stall_o;
  output logic aw_valid_o;
  input logic aw_ready_i;
  output logic [IdxBits-1:0] aw_idx_o;
  output logic [LineAddrBits-1:0] aw_line_o;
  output dz_evict_pkg::dz_evict_op_e aw_op_o;
  output logic aw_unique_o;
  output logic w_valid_o;
  input logic w_ready_i;
  output logic [AceBits-1:0] w_data_o;
  output logic [StrbBits-1:0] w_strb_o;
  output logic w_last_o;
  input logic b_valid_i;
  input logic [IdxBits-1:0] b_idx_i;
  input logic [1:0] b_resp_i;
  output logic done_valid_o;
  output logic [IdxBits-1:0] done_idx_o;
  output logic [LineAddrBits-1:0] done_line_o;
  output dz_evict_pkg::dz_evict_op_e done_op_o;
  output logic done_err_o;
  output logic done_cancel_o;

  dz_evict_buffer #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evict_notify_i(evict_notify_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_line_i(alloc_line_i),
      .alloc_state_i(alloc_state_i),
      .alloc_op_i(alloc_op_i),
      .alloc_data_i(alloc_data_i),
      .alloc_poison_i(alloc_poison_i),
      .alloc_keep_i(alloc_keep_i),
      .alloc_idx_o(alloc_idx_o),
      .free_count_o(free_count_o),
      .lk_line_i(lk_line_i),
      .lk_hit_o(lk_hit_o),
      .lk_idx_o(lk_idx_o),
      .lk_state_o(lk_state_o),
      .lk_committed_o(lk_committed_o),
      .ent_valid_o(ent_valid_o),
      .ent_line_o(ent_line_o),
      .ent_keep_o(ent_keep_o),
      .snp_valid_i(snp_valid_i),
      .snp_idx_i(snp_idx_i),
      .snp_cmd_i(snp_cmd_i),
      .snp_data_o(snp_data_o),
      .snp_poison_o(snp_poison_o),
      .pipe_snoop_valid_i(pipe_snoop_valid_i),
      .pipe_snoop_line_i(pipe_snoop_line_i),
      .queue_snoop_valid_i(queue_snoop_valid_i),
      .queue_snoop_line_i(queue_snoop_line_i),
      .queue_snoop_decided_i(queue_snoop_decided_i),
      .hold_valid_o(hold_valid_o),
      .hold_line_o(hold_line_o),
      .ac_stall_o(ac_stall_o),
      .aw_valid_o(aw_valid_o),
      .aw_ready_i(aw_ready_i),
      .aw_idx_o(aw_idx_o),
      .aw_line_o(aw_line_o),
      .aw_op_o(aw_op_o),
      .aw_unique_o(aw_unique_o),
      .w_valid_o(w_valid_o),
      .w_ready_i(w_ready_i),
      .w_data_o(w_data_o),
      .w_strb_o(w_strb_o),
      .w_last_o(w_last_o),
      .b_valid_i(b_valid_i),
      .b_idx_i(b_idx_i),
      .b_resp_i(b_resp_i),
      .done_valid_o(done_valid_o),
      .done_idx_o(done_idx_o),
      .done_line_o(done_line_o),
      .done_op_o(done_op_o),
      .done_err_o(done_err_o),
      .done_cancel_o(done_cancel_o)
  );

endmodule
