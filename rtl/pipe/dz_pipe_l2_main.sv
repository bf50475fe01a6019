// L2 main pipe: tags and directory first, then the hit way's line, grants, probes, victims and snoops.
module dz_pipe_l2_main #(
    parameter  dz_pkg::dz_cfg_t Cfg          = dz_pkg::DzL2Default,
    parameter  type             acq_t        = logic,
    parameter  int unsigned     ProbeEntries = 4,
    localparam int unsigned     Ways         = Cfg.ways,
    localparam int unsigned     WayBits      = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned     TreeBits     = (1 << WayBits) - 1,
    localparam int unsigned     SetBits      = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned     TagBits      = dz_pkg::dz_tag_bits(Cfg),
    localparam int unsigned     LineAddr     = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     LineBits     = dz_pkg::dz_line_bits(Cfg),
    localparam int unsigned     LineWords    = LineBits / 64,
    localparam int unsigned     Banks        = dz_pkg::dz_banks(Cfg),
    localparam int unsigned     Ports        = Cfg.inner_ports,
    localparam int unsigned     PortBits     = dz_pkg::dz_log2(Cfg.inner_ports),
    localparam int unsigned     DirBits      = Cfg.inner_ports + 1,
    localparam int unsigned     Mshrs        = Cfg.mshrs,
    localparam int unsigned     MshrBits     = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned     EvictBits    = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned     EvictCount   = $clog2(Cfg.evict_entries + 1),
    localparam int unsigned     SlotBits     = dz_pkg::dz_log2(Cfg.snoop_entries),
    localparam int unsigned     RqBits       = dz_pkg::dz_log2(Cfg.replay_entries),
    localparam int unsigned     ProbeBits    = dz_pkg::dz_log2(ProbeEntries),
    localparam int unsigned     CoreTag      = Cfg.core_tag_bits,
    localparam int unsigned     WaitBits     = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_active_i,
    // Fill installs
    input logic inst_valid_i,
    output logic inst_ready_o,
    input logic [MshrBits-1:0] inst_idx_i,
    input logic [LineAddr-1:0] inst_line_i,
    input logic [WayBits-1:0] inst_way_i,
    input dz_pkg::dz_state_e inst_state_i,
    input logic inst_err_i,
    // Snoops
    input logic snp_valid_i,
    output logic snp_ready_o,
    input logic [SlotBits-1:0] snp_slot_i,
    input logic [LineAddr-1:0] snp_line_i,
    input logic [3:0] snp_type_i,
    output logic snp_rsp_valid_o,
    output logic [SlotBits-1:0] snp_rsp_slot_o,
    output logic snp_rsp_retry_o,
    output logic [4:0] snp_rsp_cr_o,
    output logic [LineBits-1:0] snp_rsp_data_o,
    output logic [2:0] pipe_snoop_valid_o,
    output logic [2:0][LineAddr-1:0] pipe_snoop_line_o,
    // Completed probe jobs, whose data is merged into the line
    input logic pd_valid_i,
    output logic pd_ready_o,
    input logic [ProbeBits-1:0] pd_idx_i,
    input logic [LineAddr-1:0] pd_line_i,
    input logic pd_has_data_i,
    input logic [LineBits-1:0] pd_data_i,
    input logic pd_poison_i,
    input logic [SlotBits-1:0] pd_owner_i,
    input logic pd_early_i,  // its snoop waits for the answers
    input logic pd_silent_i,
    input logic pd_merge_i,
    input logic [3:0] pd_snoop_i,
    output logic pd_wake_o,
    output logic [ProbeBits-1:0] pd_wake_idx_o,
    // Puts from the release buffers
    input logic [Ports-1:0] put_valid_i,
    output logic [Ports-1:0] put_ready_o,
    input dz_pkg::dz_rel_op_e put_op_i[Ports],
    input logic [LineAddr-1:0] put_line_i[Ports],
    input logic [LineBits-1:0] put_data_i[Ports],
    input logic [Ports-1:0] put_poison_i,
    // Acquires
    input logic acq_valid_i,
    output logic acq_ready_o,
    // Only the tag, opcode and address of an acquire are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_t acq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PortBits-1:0] acq_src_i,
    input logic [RqBits-1:0] acq_idx_i,
    output logic [Ports-1:0] port_ok_o,
    output logic rq_upd_valid_o,
    output logic [RqBits-1:0] rq_upd_idx_o,
    output logic rq_upd_done_o,
    output logic [2:0] rq_upd_cond_o,
    output logic [WaitBits-1:0] rq_upd_wait_o,
    // Grants to the inner ports
    input logic [Ports-1:0] track_ready_i,
    output logic [Ports-1:0] track_valid_o,
    output logic [LineAddr-1:0] track_line_o,
    output logic [Ports-1:0] gnt_valid_o,
    input logic [Ports-1:0] gnt_ready_i,
    output logic [CoreTag-1:0] gnt_tag_o,
    output dz_pkg::dz_gnt_op_e gnt_op_o,
    output dz_pkg::dz_grant_e gnt_grant_o,
    output dz_pkg::dz_err_e gnt_err_o,
    output logic gnt_track_o,
    output logic [LineBits-1:0] gnt_data_o,
    input logic [Ports-1:0] gnt_done_i,  // last beat of a grant left
    // Probe table
    input logic prb_ready_i,
    output logic prb_valid_o,
    output logic [LineAddr-1:0] prb_line_o,
    output logic [Ports-1:0] prb_mask_o,
    output dz_pkg::dz_prb_op_e prb_op_o,
    output logic prb_snoop_o,
    output logic [SlotBits-1:0] prb_owner_o,
    input logic [ProbeBits-1:0] prb_idx_i,
    output logic [1:0] prb_busy_valid_o,
    output logic [LineAddr-1:0] prb_busy_line_o[2],
    output logic [LineAddr-1:0] prb_lk_line_o,
    input logic prb_lk_hit_i,
    input logic [ProbeBits-1:0] prb_lk_idx_i,
    output logic [SlotBits-1:0] prb_lk_owner_o,
    output logic prb_lk_snoop_o,
    input logic prb_lk_own_hit_i,
    input logic prb_lk_other_hit_i,
    input logic [ProbeBits-1:0] prb_lk_other_idx_i,
    output logic prb_close_valid_o,
    output logic [SlotBits-1:0] prb_close_owner_o,
    output logic [Ports-1:0] prb_close_mask_o,
    output logic prb_close_silent_o,
    output logic prb_close_merge_o,
    output logic [3:0] prb_close_snoop_o,
    output logic [LineBits-1:0] prb_close_data_o,
    output logic prb_close_poison_o,
    input logic prb_close_done_i,
    input logic prb_close_has_data_i,
    input logic [LineBits-1:0] prb_close_data_i,
    input logic prb_close_poison_i,
    input logic [ProbeEntries-1:0] prb_ent_valid_i,
    input logic [LineAddr-1:0] prb_ent_line_i[ProbeEntries],
    // Tag array
    output logic tag_rd_en_o,
    output logic [SetBits-1:0] tag_rd_set_o,
    input logic [Ways-1:0][TagBits-1:0] tag_rd_tag_i,
    input dz_pkg::dz_state_e [Ways-1:0] tag_rd_state_i,
    input logic [Ways-1:0][DirBits-1:0] tag_rd_dir_i,
    input logic [Ways-1:0] tag_rd_ue_i,
    output logic tag_wr_en_o,
    output logic [SetBits-1:0] tag_wr_set_o,
    output logic [Ways-1:0] tag_wr_way_mask_o,
    output logic [TagBits-1:0] tag_wr_tag_o,
    output dz_pkg::dz_state_e tag_wr_state_o,
    output logic [DirBits-1:0] tag_wr_dir_o,
    // PLRU
    output logic plru_rd_en_o,
    output logic [SetBits-1:0] plru_rd_set_o,
    input logic [TreeBits-1:0] plru_rd_bits_i,
    output logic plru_wr_en_o,
    output logic [SetBits-1:0] plru_wr_set_o,
    output logic [TreeBits-1:0] plru_wr_bits_o,
    // Data array
    output logic data_rd_en_o,
    output logic [SetBits-1:0] data_rd_set_o,
    output logic [WayBits-1:0] data_rd_way_o,
    output logic [Banks-1:0] data_rd_bank_mask_o,
    input logic [LineBits-1:0] data_rd_data_i,
    input logic [LineWords-1:0] data_rd_poison_i,
    output logic data_wr_valid_o,
    output logic [SetBits-1:0] data_wr_set_o,
    output logic [WayBits-1:0] data_wr_way_o,
    output logic [Banks-1:0] data_wr_bank_mask_o,
    output logic [LineBits-1:0] data_wr_data_o,
    output logic [LineWords-1:0] data_wr_poison_o,
    input logic data_wr_space_i,
    // MSHR file
    output logic [LineAddr-1:0] mshr_lk_line_o,
    input logic mshr_lk_hit_i,
    input logic [MshrBits-1:0] mshr_lk_idx_i,
    output logic [SetBits-1:0] mshr_rsv_set_o,
    input logic [Ways-1:0] mshr_rsv_way_mask_i,
    input dz_mshr_pkg::dz_mshr_op_e [Mshrs-1:0] mshr_ent_op_i,
    input dz_mshr_pkg::dz_mshr_phase_e [Mshrs-1:0] mshr_ent_phase_i,
    input logic [Mshrs-1:0] mshr_ent_lost_i,
    input logic mshr_free_valid_i,
    input logic [MshrBits-1:0] mshr_free_idx_i,
    output logic mshr_cmd_valid_o,
    output dz_mshr_pkg::dz_mshr_cmd_e mshr_cmd_op_o,
    output logic [MshrBits-1:0] mshr_cmd_idx_o,
    output logic [LineAddr-1:0] mshr_cmd_line_o,
    output logic [WayBits-1:0] mshr_cmd_way_o,
    output dz_mshr_pkg::dz_mshr_op_e mshr_cmd_req_op_o,
    output logic mshr_done_valid_o,
    output logic [MshrBits-1:0] mshr_done_idx_o,
    // Eviction buffer
    output logic [LineAddr-1:0] ev_lk_line_o,
    input logic ev_lk_hit_i,
    input logic [EvictBits-1:0] ev_lk_idx_i,
    input dz_pkg::dz_state_e ev_lk_state_i,
    input logic ev_lk_committed_i,
    input logic [EvictCount-1:0] ev_free_count_i,
    output logic ev_alloc_valid_o,
    output logic [LineAddr-1:0] ev_alloc_line_o,
    output dz_pkg::dz_state_e ev_alloc_state_o,
    output dz_evict_pkg::dz_evict_op_e ev_alloc_op_o,
    output logic [LineBits-1:0] ev_alloc_data_o,
    output logic [LineWords-1:0] ev_alloc_poison_o,
    output logic ev_snp_valid_o,
    output logic [EvictBits-1:0] ev_snp_idx_o,
    output dz_evict_pkg::dz_evict_snp_e ev_snp_cmd_o,
    input logic [LineBits-1:0] ev_snp_data_i,
    input logic evict_notify_i,
    // ACE master RACK
    output logic rack_push_o,
    output logic [LineAddr-1:0] rack_line_o,
    output logic [LineAddr-1:0] rack_pend_line_o,
    input logic rack_pend_hit_i,
    // Activity
    output logic busy_o
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;
  import dz_mshr_pkg::*;
  import dz_evict_pkg::*;
  import dz_inner_pkg::*;

  localparam int unsigned IdxBits = 6;
  localparam int unsigned GntDepth = 4;  // grant queue entries of each inner port
  localparam int unsigned CreditBits = $clog2(GntDepth + 1);
  localparam logic [2:0] CondProbe = DZ_RQ_WAY;
  localparam logic [2:0] CondWay = 3'd6;  // as in dz_pipe_l2_replay

  typedef enum logic [2:0] {
    OP_INSTALL = 3'd0,
    OP_SNOOP   = 3'd1,
    OP_MERGE   = 3'd2,  // probe data back into the line
    OP_PUT     = 3'd3,
    OP_ACQ     = 3'd4
  } op_kind_e;

  // OPERATION RECORD
  typedef struct packed {
    op_kind_e            kind;
    logic [LineAddr-1:0] line;
    logic [WayBits-1:0]  way;         // install
    logic [IdxBits-1:0]  idx;         // MSHR, snoop slot, replay entry or probe entry
    logic [3:0]          snoop;
    dz_state_e           inst_state;
    logic                inst_err;
    logic [PortBits-1:0] src;
    logic [CoreTag-1:0]  tag;
    dz_acq_op_e          acq_op;
    dz_rel_op_e          rel_op;
    logic                has_data;
    logic                poison;
    logic                snoop_rule;  // merge: new state from the snoop that took the data
  } op_t;

  // MSHR WAITERS
  // The acquire that allocated an MSHR is granted by that MSHR's install.
  logic       [PortBits-1:0] waiter_src_q[Mshrs];
  logic       [ CoreTag-1:0] waiter_tag_q[Mshrs];
  dz_acq_op_e                waiter_op_q [Mshrs];

  // STAGE VALIDS AND RECORDS
  logic                      s1_valid_q;
  logic                      s2_valid_q;
  logic                      s3_valid_q;
  op_t                       s1_op_q;
  op_t                       s2_op_q;
  // Stage 3 needs only part of the record; the rest is left for synthesis to trim
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                       s3_op_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [ SetBits-1:0] s1_set;
  logic       [ SetBits-1:0] s2_set;
  logic       [ SetBits-1:0] s3_set;

  assign s1_set = s1_op_q.line[SetBits-1:0];
  assign s2_set = s2_op_q.line[SetBits-1:0];
  assign s3_set = s3_op_q.line[SetBits-1:0];

  function automatic logic set_busy(logic [SetBits-1:0] set);
    return (s1_valid_q && (s1_set == set)) || (s2_valid_q && (s2_set == set));
  endfunction

  // Data writers are spaced so that the registered queue space always covers them
  logic s1_writes;
  logic s2_writes;
  logic s3_writes;
  logic writer_ok;

  assign writer_ok = data_wr_space_i && !s1_writes && !s2_writes && !s3_writes;

  // GRANT CREDITS
  // One credit per slot of an inner port's grant queue. An operation that may grant to an L1
  // takes a credit in stage 0. It comes back in stage 3 when no grant is made, or when the
  // grant's last beat has left, so a hand-over always finds room.
  logic [CreditBits-1:0] credit_q    [Ports];
  logic [     Ports-1:0] credit_take;
  logic [     Ports-1:0] credit_back;

  for (genvar port = 0; port < Ports; port++) begin : gen_port_ok
    assign port_ok_o[port] = (credit_q[port] != '0) && track_ready_i[port];
  end

  // STAGE 0: ARBITRATION
  logic [PortBits-1:0] inst_src;
  logic                inst_ok;
  logic                snp_ok;
  logic                pd_ok;
  logic                put_ok;
  logic                acq_ok;
  logic [   Ports-1:0] put_pick;
  logic [PortBits-1:0] put_idx;
  logic                put_any;
  logic                put_writes;

  assign inst_src = waiter_src_q[inst_idx_i];

  dz_find_first #(
      .N(Ports)
  ) u_put_pick (
      .in_i    (put_valid_i),
      .onehot_o(put_pick),
      .index_o (put_idx),
      .valid_o (put_any)
  );

  assign put_writes = (put_op_i[put_idx] == DZ_REL_PUT_DIRTY);

  logic inst_writes;

  // Only a MakeUnique install writes data (the zero line)
  assign inst_writes = (mshr_ent_op_i[inst_idx_i] == DZ_MSHR_MAKE_UNIQUE);
  assign inst_ok = inst_valid_i && !set_busy(
      inst_line_i[SetBits-1:0]
  ) && port_ok_o[inst_src] && (writer_ok || !inst_writes);
  assign snp_ok = snp_valid_i && !set_busy(snp_line_i[SetBits-1:0]);
  // Finished probe jobs with nothing to write are taken without a pipe operation
  logic pd_direct;
  logic pd_free;
  logic pd_merge_take;
  logic pd_direct_take;

  assign pd_direct = pd_silent_i || (pd_early_i && !(pd_has_data_i && pd_merge_i));
  assign pd_direct_take = pd_valid_i && pd_direct && (pd_silent_i || pd_free);
  assign pd_ok = pd_valid_i && !pd_direct && (!pd_early_i || pd_free) &&
                 !set_busy(pd_line_i[SetBits-1:0]) && writer_ok;
  assign put_ok = put_any && !set_busy(
      put_line_i[put_idx][SetBits-1:0]
  ) && (writer_ok || !put_writes);
  assign acq_ok = acq_valid_i && !init_active_i && !set_busy(
      acq_i.addr[dz_offset_bits(Cfg)+:SetBits]
  );

  logic s0_valid;
  op_t  s0_op;
  logic s0_writes;

  always_comb begin
    inst_ready_o  = 1'b0;
    snp_ready_o   = 1'b0;
    pd_merge_take = 1'b0;
    put_ready_o  = '0;
    acq_ready_o  = 1'b0;
    credit_take  = '0;
    s0_valid     = 1'b1;
    s0_writes    = 1'b0;
    s0_op        = '0;
    if (inst_ok) begin
      inst_ready_o          = 1'b1;
      s0_op.kind            = OP_INSTALL;
      s0_op.line            = inst_line_i;
      s0_op.way             = inst_way_i;
      s0_op.idx             = IdxBits'(inst_idx_i);
      s0_op.inst_state      = inst_state_i;
      s0_op.inst_err        = inst_err_i;
      s0_op.src             = inst_src;
      s0_op.tag             = waiter_tag_q[inst_idx_i];
      s0_op.acq_op          = waiter_op_q[inst_idx_i];
      s0_writes             = inst_writes;
      credit_take[inst_src] = 1'b1;
    end else if (snp_ok) begin
      snp_ready_o = 1'b1;
      s0_op.kind  = OP_SNOOP;
      s0_op.line  = snp_line_i;
      s0_op.idx   = IdxBits'(snp_slot_i);
      s0_op.snoop = snp_type_i;
    end else if (pd_ok) begin
      pd_merge_take    = 1'b1;
      s0_op.kind       = OP_MERGE;
      s0_op.line       = pd_line_i;
      s0_op.idx        = IdxBits'(pd_idx_i);
      s0_op.has_data   = pd_has_data_i;
      s0_op.poison     = pd_poison_i;
      s0_op.snoop      = pd_snoop_i;
      s0_op.snoop_rule = pd_merge_i;
      s0_writes      = 1'b1;
    end else if (put_ok) begin
      put_ready_o    = put_pick;
      s0_op.kind     = OP_PUT;
      s0_op.line     = put_line_i[put_idx];
      s0_op.src      = put_idx;
      s0_op.rel_op   = put_op_i[put_idx];
      s0_op.has_data = put_writes;
      s0_op.poison   = put_poison_i[put_idx];
      s0_writes      = put_writes;
    end else if (acq_ok) begin
      acq_ready_o = 1'b1;
      s0_op.kind = OP_ACQ;
      s0_op.line = acq_i.addr[Cfg.pa_bits-1:dz_offset_bits(Cfg)];
      s0_op.idx = IdxBits'(acq_idx_i);
      s0_op.src = acq_src_i;
      s0_op.tag = acq_i.tag;
      s0_op.acq_op = acq_i.op;
      credit_take[acq_src_i] = 1'b1;
    end else begin
      s0_valid = 1'b0;
    end
  end

  // Line data of a Put or a probe answer, for its stage-3 write. Writers are spaced, so one
  // register serves them, and operations without data never load it.
  logic [LineBits-1:0] wdata_q;

  always_ff @(posedge clk_i) begin
    if (s0_valid && s0_writes) begin
      wdata_q <= pd_merge_take ? pd_data_i : put_data_i[put_idx];
    end
  end

  // STAGE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s1_op_q    <= '0;
      s2_op_q    <= '0;
      s3_op_q    <= '0;
      s1_writes  <= 1'b0;
      s2_writes  <= 1'b0;
      s3_writes  <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s1_writes  <= s0_valid && s0_writes;
      s2_writes  <= s1_valid_q && s1_writes;
      s3_writes  <= s2_valid_q && s2_writes;
      if (s0_valid) begin
        s1_op_q <= s0_op;
      end
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
      end
      if (s2_valid_q) begin
        s3_op_q <= s2_op_q;
      end
    end
  end

  // STAGE 1: READS AND LOOKUPS
  assign tag_rd_en_o      = s1_valid_q;
  assign tag_rd_set_o     = s1_set;
  assign plru_rd_en_o     = s1_valid_q;
  assign plru_rd_set_o    = s1_set;
  assign mshr_lk_line_o   = s1_op_q.line;
  assign mshr_rsv_set_o   = s1_set;
  assign ev_lk_line_o     = s1_op_q.line;
  assign rack_pend_line_o = s1_op_q.line;
  assign prb_lk_line_o    = s1_op_q.line;
  assign prb_busy_valid_o = {s2_valid_q, s1_valid_q};
  assign prb_busy_line_o  = '{s1_op_q.line, s2_op_q.line};
  assign prb_lk_owner_o   = SlotBits'(s1_op_q.idx);
  assign prb_lk_snoop_o   = s1_op_q.kind == OP_SNOOP;

  // Stage-3 results of this cycle, replayed over the stage-2 read
  logic                      s3_tag_wr;
  logic      [  WayBits-1:0] s3_tag_way;
  logic      [  TagBits-1:0] s3_tag_value;
  dz_state_e                 s3_tag_state;
  logic      [  DirBits-1:0] s3_tag_dir;
  logic                      s3_plru_wr;
  logic      [ TreeBits-1:0] s3_plru_bits;
  logic                      s3_mshr_alloc;
  logic                      s3_prb_alloc;
  logic                      s3_victim;
  logic                      s4_victim_q;
  logic      [ LineAddr-1:0] s3_victim_line;
  logic      [ LineAddr-1:0] s4_victim_line_q;

  logic                      s2_mshr_hit_q;
  logic      [ MshrBits-1:0] s2_mshr_idx_q;
  logic      [     Ways-1:0] s2_rsv_q;
  logic                      s2_ev_hit_q;
  logic      [EvictBits-1:0] s2_ev_idx_q;
  dz_state_e                 s2_ev_state_q;
  logic                      s2_ev_committed_q;
  logic                      s2_rack_hit_q;
  logic                      s2_prb_hit_q;
  logic      [ProbeBits-1:0] s2_prb_idx_q;
  logic                      s2_prb_own_q;
  logic                      s2_prb_other_q;
  logic      [ProbeBits-1:0] s2_prb_other_idx_q;
  logic                      s2_collide_q;  // line leaving for, or entering, a table this cycle
  logic                      s2_byp_tag_q;
  logic      [  WayBits-1:0] s2_byp_way_q;
  logic      [  TagBits-1:0] s2_byp_tag_value_q;
  dz_state_e                 s2_byp_state_q;
  logic      [  DirBits-1:0] s2_byp_dir_q;
  logic                      s2_byp_plru_q;
  logic      [ TreeBits-1:0] s2_byp_plru_bits_q;

  // MSHRs, probe jobs and victims entered in stage 3 or 4 are not yet in the lookups
  logic                      s1_collide;

  assign s1_collide = (s3_mshr_alloc && (s3_op_q.line == s1_op_q.line)) ||
                      (s3_prb_alloc && (prb_line_o == s1_op_q.line)) ||
                      (s3_victim && (s3_victim_line == s1_op_q.line)) ||
                      (s4_victim_q && (s4_victim_line_q == s1_op_q.line));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_mshr_hit_q      <= 1'b0;
      s2_mshr_idx_q      <= '0;
      s2_rsv_q           <= '0;
      s2_ev_hit_q        <= 1'b0;
      s2_ev_idx_q        <= '0;
      s2_ev_state_q      <= DZ_STATE_I;
      s2_ev_committed_q  <= 1'b0;
      s2_rack_hit_q      <= 1'b0;
      s2_prb_hit_q       <= 1'b0;
      s2_prb_idx_q       <= '0;
      s2_prb_own_q       <= 1'b0;
      s2_prb_other_q     <= 1'b0;
      s2_prb_other_idx_q <= '0;
      s2_collide_q       <= 1'b0;
      s2_byp_tag_q       <= 1'b0;
      s2_byp_way_q       <= '0;
      s2_byp_tag_value_q <= '0;
      s2_byp_state_q     <= DZ_STATE_I;
      s2_byp_dir_q       <= '0;
      s2_byp_plru_q      <= 1'b0;
      s2_byp_plru_bits_q <= '0;
    end else if (s1_valid_q) begin
      s2_mshr_hit_q      <= mshr_lk_hit_i;
      s2_mshr_idx_q      <= mshr_lk_idx_i;
      s2_rsv_q           <= mshr_rsv_way_mask_i;
      s2_ev_hit_q        <= ev_lk_hit_i;
      s2_ev_idx_q        <= ev_lk_idx_i;
      s2_ev_state_q      <= ev_lk_state_i;
      s2_ev_committed_q  <= ev_lk_committed_i;
      s2_rack_hit_q      <= rack_pend_hit_i;
      s2_prb_hit_q       <= prb_lk_hit_i;
      s2_prb_idx_q       <= prb_lk_idx_i;
      s2_prb_own_q       <= prb_lk_own_hit_i;
      s2_prb_other_q     <= prb_lk_other_hit_i;
      s2_prb_other_idx_q <= prb_lk_other_idx_i;
      s2_collide_q       <= s1_collide;
      s2_byp_tag_q       <= s3_tag_wr && (s3_set == s1_set);
      s2_byp_way_q       <= s3_tag_way;
      s2_byp_tag_value_q <= s3_tag_value;
      s2_byp_state_q     <= s3_tag_state;
      s2_byp_dir_q       <= s3_tag_dir;
      s2_byp_plru_q      <= s3_plru_wr && (s3_set == s1_set);
      s2_byp_plru_bits_q <= s3_plru_bits;
    end
  end

  // STAGE 2: COMPARE
  logic      [    Ways-1:0][TagBits-1:0] s2_tags;
  dz_state_e [    Ways-1:0]              s2_states;
  logic      [    Ways-1:0][DirBits-1:0] s2_dirs;
  logic      [    Ways-1:0]              s2_ue;
  logic      [TreeBits-1:0]              s2_plru;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      if (s2_byp_tag_q && (WayBits'(way) == s2_byp_way_q)) begin
        s2_tags[way]   = s2_byp_tag_value_q;
        s2_states[way] = s2_byp_state_q;
        s2_dirs[way]   = s2_byp_dir_q;
        s2_ue[way]     = 1'b0;
      end else begin
        s2_tags[way]   = tag_rd_tag_i[way];
        s2_states[way] = tag_rd_state_i[way];
        s2_dirs[way]   = tag_rd_dir_i[way];
        s2_ue[way]     = tag_rd_ue_i[way];
      end
      // Lines are all Invalid while the reset sweep runs
      if (init_active_i) begin
        s2_states[way] = DZ_STATE_I;
        s2_dirs[way]   = '0;
      end
    end
    s2_plru = s2_byp_plru_q ? s2_byp_plru_bits_q : plru_rd_bits_i;
  end

  logic      [TagBits-1:0] s2_tag;
  logic      [   Ways-1:0] s2_hit_vec;
  logic                    s2_hit;
  logic      [WayBits-1:0] s2_hit_way;
  dz_state_e               s2_hit_state;
  logic      [DirBits-1:0] s2_hit_dir;

  assign s2_tag = s2_op_q.line[LineAddr-1:SetBits];

  for (genvar way = 0; way < Ways; way++) begin : gen_compare
    assign s2_hit_vec[way] = (s2_states[way] != DZ_STATE_I) && !s2_ue[way] &&
                             (s2_tags[way] == s2_tag);
  end

  dz_find_first #(
      .N(Ways)
  ) u_hit_way (
      .in_i    (s2_hit_vec),
      .onehot_o(),
      .index_o (s2_hit_way),
      .valid_o (s2_hit)
  );

  assign s2_hit_state = s2_hit ? s2_states[s2_hit_way] : DZ_STATE_I;
  assign s2_hit_dir   = s2_hit ? s2_dirs[s2_hit_way] : '0;

  // Victim: an Invalid way first, else PLRU over ways that are free to leave. A way held by an
  // L1 is taken only when every candidate is, because its probes cost a round trip.
  logic      [    Ways-1:0] s2_probe_busy;
  logic      [    Ways-1:0] s2_avail;
  logic      [    Ways-1:0] s2_unheld;
  logic      [    Ways-1:0] s2_cand;
  logic      [    Ways-1:0] s2_invalid;
  logic      [ WayBits-1:0] s2_invalid_way;
  logic                     s2_invalid_any;
  logic      [ WayBits-1:0] s2_plru_way;
  logic                     s2_plru_any;
  logic      [ WayBits-1:0] s2_victim_way;
  logic                     s2_victim_any;
  dz_state_e                s2_victim_state;
  logic      [   Ports-1:0] s2_victim_held;
  logic      [TreeBits-1:0] s2_plru_next;
  logic      [ WayBits-1:0] s2_touch_way;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_probe_busy[way] = 1'b0;
      for (int unsigned entry = 0; entry < ProbeEntries; entry++) begin
        s2_probe_busy[way] |= prb_ent_valid_i[entry] &&
                              (prb_ent_line_i[entry] == {s2_tags[way], s2_set});
      end
      s2_avail[way]  = !s2_rsv_q[way] && (s2_states[way] != DZ_STATE_PD) && !s2_ue[way] &&
                       !s2_probe_busy[way];
      s2_unheld[way] = s2_avail[way] &&
                       ((s2_states[way] == DZ_STATE_I) || (s2_dirs[way][Ports-1:0] == '0));
    end
    s2_cand    = (s2_unheld != '0) ? s2_unheld : s2_avail;
    s2_invalid = s2_cand;
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_invalid[way] = s2_cand[way] && (s2_states[way] == DZ_STATE_I);
    end
  end

  dz_find_first #(
      .N(Ways)
  ) u_invalid_way (
      .in_i    (s2_invalid),
      .onehot_o(),
      .index_o (s2_invalid_way),
      .valid_o (s2_invalid_any)
  );

  dz_tag_plru_tree #(
      .Cfg(Cfg)
  ) u_plru_tree (
      .bits_i        (s2_plru),
      .touch_way_i   (s2_touch_way),
      .bits_o        (s2_plru_next),
      .avail_i       (s2_cand),
      .victim_way_o  (s2_plru_way),
      .victim_valid_o(s2_plru_any)
  );

  logic s2_all_poisoned;

  always_comb begin
    s2_all_poisoned = 1'b1;
    for (int unsigned way = 0; way < Ways; way++) begin
      s2_all_poisoned &= (s2_states[way] == DZ_STATE_PD) || s2_ue[way];
    end
  end

  assign s2_victim_way   = s2_invalid_any ? s2_invalid_way : s2_plru_way;
  assign s2_victim_any   = s2_invalid_any || s2_plru_any;
  assign s2_victim_state = s2_states[s2_victim_way];
  assign s2_victim_held  = (s2_victim_state == DZ_STATE_I) ? '0 :
                           s2_dirs[s2_victim_way][Ports-1:0];
  assign s2_touch_way    = (s2_op_q.kind == OP_INSTALL) ? s2_op_q.way : s2_hit_way;

  // Resources taken in stage 3 and 4 are not yet in the registered counts
  logic s2_mshr_free;
  logic s2_ev_free;

  assign s2_mshr_free = mshr_free_valid_i && !s3_mshr_alloc;
  assign s2_ev_free   = (ev_free_count_i > (EvictCount'(s3_victim) + EvictCount'(s4_victim_q)));

  // Snoop answers from the array and from an eviction entry
  logic [4:0] s2_snp_cr;
  dz_state_e s2_snp_state;
  logic [4:0] s2_ev_cr;
  dz_state_e s2_ev_next;

  dz_pipe_snoop_resp u_snoop_array (
      .snoop_i(s2_op_q.snoop),
      .state_i(s2_hit_state),
      .cr_o   (s2_snp_cr),
      .state_o(s2_snp_state)
  );

  dz_pipe_snoop_resp u_snoop_evict (
      .snoop_i(s2_op_q.snoop),
      .state_i(s2_ev_state_q),
      .cr_o   (s2_ev_cr),
      .state_o(s2_ev_next)
  );

  // The same snoop on the line made dirty by an L1's data: the answer when a probed L1 sends
  // data, and the state a merge of that data writes
  logic [4:0] s2_snp_cr_dirty;
  dz_state_e  s2_snp_state_dirty;
  dz_state_e  s2_hit_dirty;

  always_comb begin
    case (s2_hit_state)
      DZ_STATE_UC: s2_hit_dirty = DZ_STATE_UD;
      DZ_STATE_SC: s2_hit_dirty = DZ_STATE_SD;
      default:     s2_hit_dirty = s2_hit_state;
    endcase
  end

  dz_pipe_snoop_resp u_snoop_dirty (
      .snoop_i(s2_op_q.snoop),
      .state_i(s2_hit_dirty),
      .cr_o   (s2_snp_cr_dirty),
      .state_o(s2_snp_state_dirty)
  );

  // Directory decision of the operation
  dz_dir_req_e               s2_dir_req;
  logic        [DirBits-1:0] s2_dir_in;
  logic                      s2_l2_unique;
  logic        [  Ports-1:0] s2_dir_probe;
  dz_prb_op_e                s2_dir_probe_op;
  logic        [DirBits-1:0] s2_dir_next;
  dz_grant_e                 s2_dir_grant;
  logic                      s2_dir_data;
  logic                      s2_dir_need_unique;
  logic                      s2_dir_wait;
  dz_state_e                 s2_inst_next;

  function automatic dz_dir_req_e acq_dir_req(dz_acq_op_e op);
    case (op)
      DZ_ACQ_GET_SHARED: return DZ_DIR_GET_SHARED;
      DZ_ACQ_GET_UNIQUE: return DZ_DIR_GET_UNIQUE;
      DZ_ACQ_UPGRADE:    return DZ_DIR_UPGRADE;
      DZ_ACQ_ZERO:       return DZ_DIR_ZERO;
      default:           return DZ_DIR_NONE;
    endcase
  endfunction

  // State an install writes: a CleanUnique keeps the line's dirtiness
  always_comb begin
    s2_inst_next = s2_op_q.inst_state;
    if (mshr_ent_op_i[MshrBits'(s2_op_q.idx)] == DZ_MSHR_CLEAN_UNIQUE) begin
      s2_inst_next = dz_state_dirty(s2_states[s2_op_q.way]) ? DZ_STATE_UD : DZ_STATE_UC;
    end
  end

  always_comb begin
    s2_dir_req   = DZ_DIR_NONE;
    s2_dir_in    = s2_hit_dir;
    s2_l2_unique = s2_hit && dz_state_unique(s2_hit_state);
    case (s2_op_q.kind)
      OP_INSTALL: begin
        s2_dir_req = acq_dir_req(s2_op_q.acq_op);
        s2_dir_in    = (mshr_ent_op_i[MshrBits'(s2_op_q.idx)] == DZ_MSHR_CLEAN_UNIQUE) ?
                       s2_dirs[s2_op_q.way] : '0;
        s2_l2_unique = dz_state_unique(s2_inst_next);
      end
      OP_ACQ:  s2_dir_req = acq_dir_req(s2_op_q.acq_op);
      OP_PUT:  s2_dir_req = DZ_DIR_PUT;
      OP_SNOOP: s2_dir_req = dz_dir_snoop_kind(s2_op_q.snoop);
      default: s2_dir_req = DZ_DIR_NONE;
    endcase
  end

  dz_inner_dir #(
      .Cfg(Cfg)
  ) u_dir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (s2_valid_q && (s2_hit || (s2_op_q.kind == OP_INSTALL)) && !init_active_i),
      .dir_i        (s2_dir_in),
      .req_i        (s2_dir_req),
      .src_i        (s2_op_q.src),
      .l2_unique_i  (s2_l2_unique),
      .probe_mask_o (s2_dir_probe),
      .probe_op_o   (s2_dir_probe_op),
      .dir_o        (s2_dir_next),
      .grant_o      (s2_dir_grant),
      .grant_data_o (s2_dir_data),
      .need_unique_o(s2_dir_need_unique),
      .wait_o       (s2_dir_wait)
  );

  // Directory after the probes alone: probed L1s leave, or lose their Unique bit
  function automatic logic [DirBits-1:0] dir_after_probe(logic [DirBits-1:0] dir,
                                                         logic [Ports-1:0] mask, dz_prb_op_e op);
    logic [DirBits-1:0] next;
    next = dir;
    if (op == DZ_PRB_INVAL) begin
      next[Ports-1:0] = dir[Ports-1:0] & ~mask;
      next[Ports]     = 1'b0;
    end else if (op == DZ_PRB_SHARED) begin
      next[Ports] = 1'b0;
    end
    return next;
  endfunction

  // STAGE 2: DECISION
  typedef struct packed {
    logic                tag_wr;
    logic [WayBits-1:0]  tag_way;
    logic [TagBits-1:0]  tag_value;
    dz_state_e           tag_state;
    logic [DirBits-1:0]  tag_dir;
    logic                plru_wr;
    logic [TreeBits-1:0] plru_bits;
    logic                data_rd;
    logic [WayBits-1:0]  data_way;
    logic                data_wr;
    logic                zero;
    logic                mshr_cmd;
    dz_mshr_cmd_e        mshr_op;
    logic [MshrBits-1:0] mshr_idx;
    logic [WayBits-1:0]  mshr_way;
    dz_mshr_op_e         mshr_req;
    logic                mshr_done;
    logic                waiter_wr;
    logic                victim;
    dz_state_e           victim_state;
    logic                ev_snp;
    dz_evict_snp_e       ev_snp_cmd;
    logic                snp_from_evict;
    logic [4:0]          snp_cr;
    logic                retry;
    logic                rack;
    logic                prb_alloc;
    logic [Ports-1:0]    prb_mask;
    dz_prb_op_e          prb_op;
    logic                prb_snoop;
    logic                snp_wait;     // answered when the snoop's probe job has its answers
    logic                snp_park;     // answered with a retry once a probe job ends
    logic                snp_park_any;
    logic [ProbeBits-1:0] snp_park_idx;
    logic                snp_close;    // the snoop's early probe job needs nothing from it
    logic                snp_merge;    // L1 data stays in the line after the snoop
    logic [4:0]          snp_cr_dirty;
    logic                grant;
    dz_gnt_op_e          gnt_op;
    dz_grant_e           gnt_grant;
    dz_err_e             gnt_err;
    logic                gnt_track;
    logic                rq_done;
    logic [2:0]          rq_cond;
    logic [WaitBits-1:0] rq_wait;
  } decision_t;

  decision_t s2_dec;

  // Probe first, then retry once the probe data is back in the line
  function automatic decision_t probe_then_wait(decision_t base, logic [WayBits-1:0] way,
                                                logic [Ports-1:0] mask, dz_prb_op_e op);
    decision_t dec;
    dec = base;
    if (!prb_ready_i) begin
      dec.rq_cond = DZ_RQ_READY;
      dec.retry   = 1'b1;
    end else begin
      dec.prb_alloc = 1'b1;
      dec.prb_mask  = mask;
      dec.prb_op    = op;
      dec.tag_wr    = 1'b1;
      dec.tag_way   = way;
      dec.tag_value = s2_tags[way];
      dec.tag_state = s2_states[way];
      dec.tag_dir   = dir_after_probe(s2_dirs[way], mask, op);
      dec.rq_cond   = CondProbe;
      dec.retry     = 1'b1;
    end
    return dec;
  endfunction

  // Grant of a line held here, with the new directory bits
  function automatic decision_t grant_hit(decision_t base, logic [WayBits-1:0] way,
                                          dz_state_e state, logic data, dz_grant_e grant);
    decision_t dec;
    dec           = base;
    dec.tag_wr    = 1'b1;
    dec.tag_way   = way;
    dec.tag_state = state;
    dec.tag_dir   = s2_dir_next;
    dec.plru_wr   = 1'b1;
    dec.data_rd   = data;
    dec.data_way  = way;
    dec.grant     = 1'b1;
    dec.gnt_op    = data ? DZ_GNT_DATA : DZ_GNT_ACK;
    dec.gnt_grant = grant;
    dec.gnt_track = 1'b1;
    dec.gnt_err   = (state == DZ_STATE_PD) ? DZ_ERR_ECC : DZ_ERR_NONE;
    return dec;
  endfunction

  always_comb begin
    s2_dec           = '0;
    s2_dec.tag_value = s2_tag;
    s2_dec.plru_bits = s2_plru_next;
    s2_dec.data_way  = s2_hit_way;
    s2_dec.snp_cr    = s2_snp_cr;
    s2_dec.rq_done   = 1'b1;
    s2_dec.rq_cond   = DZ_RQ_READY;
    s2_dec.gnt_op    = DZ_GNT_DATA;
    s2_dec.gnt_grant = DZ_GRANT_SHARED;
    s2_dec.gnt_err   = DZ_ERR_NONE;
    case (s2_op_q.kind)
      OP_INSTALL: begin
        s2_dec.rack     = 1'b1;
        s2_dec.mshr_cmd = 1'b1;
        s2_dec.mshr_idx = MshrBits'(s2_op_q.idx);
        s2_dec.mshr_op  = DZ_MSHR_CMD_FREE;
        if (s2_op_q.inst_err) begin
          // Nothing is installed and the waiter gets the full beat count with the error.
          // Dirty data that arrived with an error has no other owner: keep it poisoned.
          s2_dec.mshr_done = 1'b1;
          s2_dec.grant     = 1'b1;
          s2_dec.gnt_op    = (s2_op_q.acq_op == DZ_ACQ_ZERO) ? DZ_GNT_ACK : DZ_GNT_DATA;
          s2_dec.gnt_err   = DZ_ERR_BUS;
          s2_dec.gnt_track = 1'b1;
          if (s2_op_q.inst_state == DZ_STATE_PD) begin
            s2_dec.tag_wr    = 1'b1;
            s2_dec.tag_way   = s2_op_q.way;
            s2_dec.tag_state = DZ_STATE_PD;
            s2_dec.tag_dir   = '0;
          end
        end else if ((mshr_ent_op_i[s2_dec.mshr_idx] == DZ_MSHR_CLEAN_UNIQUE) &&
                     (mshr_ent_lost_i[s2_dec.mshr_idx] || !s2_hit)) begin
          // The Shared copy was taken while the upgrade was pending: fetch the line again
          s2_dec.mshr_op  = DZ_MSHR_CMD_REISSUE;
          s2_dec.mshr_req = DZ_MSHR_READ_UNIQUE;
        end else begin
          s2_dec = grant_hit(s2_dec, s2_op_q.way, s2_inst_next, s2_dir_data, s2_dir_grant);
          s2_dec.mshr_done = 1'b1;
          if (mshr_ent_op_i[s2_dec.mshr_idx] == DZ_MSHR_MAKE_UNIQUE) begin
            // Zero: the way holds the zero line before any snoop can see it
            s2_dec.tag_state = DZ_STATE_UD;
            s2_dec.zero      = 1'b1;
            s2_dec.data_wr   = 1'b1;
          end
        end
      end

      OP_SNOOP: begin
        s2_dec.rq_done = 1'b0;
        s2_dec.snp_close = s2_prb_own_q;
        if (s2_collide_q) begin
          s2_dec.retry     = 1'b1;
          s2_dec.snp_close = 1'b0;
        end else if (s2_prb_other_q) begin
          // Another probe job of the line goes first, and its data may land in the line
          s2_dec.snp_park     = 1'b1;
          s2_dec.snp_park_idx = s2_prb_other_idx_q;
          s2_dec.snp_close    = 1'b0;
        end else if (s2_ev_hit_q) begin
          if (s2_ev_committed_q) begin
            s2_dec.retry     = 1'b1;
            s2_dec.snp_close = 1'b0;
          end else begin
            s2_dec.snp_cr         = s2_ev_cr;
            s2_dec.snp_from_evict = 1'b1;
            if (s2_ev_next == DZ_STATE_I) begin
              s2_dec.ev_snp     = 1'b1;
              s2_dec.ev_snp_cmd = DZ_EVICT_SNP_CANCEL;
            end else if (dz_state_dirty(s2_ev_state_q) && !dz_state_dirty(s2_ev_next)) begin
              s2_dec.ev_snp = 1'b1;
              s2_dec.ev_snp_cmd = dz_state_unique(s2_ev_next) ? DZ_EVICT_SNP_TO_CLEAN :
                  DZ_EVICT_SNP_TO_SHARED_CLEAN;
            end else if (dz_state_unique(s2_ev_state_q) && !dz_state_unique(s2_ev_next)) begin
              s2_dec.ev_snp     = 1'b1;
              s2_dec.ev_snp_cmd = DZ_EVICT_SNP_TO_SHARED;
            end
          end
        end else if (s2_rack_hit_q ||
                     (s2_mshr_hit_q && (mshr_ent_phase_i[s2_mshr_idx_q] >= DZ_MSHR_FIRST_BEAT))) begin
          s2_dec.retry     = 1'b1;
          s2_dec.snp_close = 1'b0;
        end else if (s2_hit && (s2_dir_probe != '0) && !s2_prb_own_q && !prb_ready_i) begin
          s2_dec.snp_park     = 1'b1;
          s2_dec.snp_park_any = 1'b1;
        end else if (s2_hit) begin
          s2_dec.tag_wr    = (s2_snp_state != s2_hit_state) || (s2_dir_probe != '0);
          s2_dec.tag_way   = s2_hit_way;
          s2_dec.tag_state = s2_snp_state;
          s2_dec.tag_dir   = (s2_snp_state == DZ_STATE_I) ? '0 : s2_hit_dir;
          s2_dec.data_rd   = s2_snp_cr[CrDataTransfer];
          if ((s2_dir_probe != '0) || s2_prb_own_q) begin
            // The state changes now and the answer waits for the L1s, whose dirty data, if
            // any, is newer than the line read here. The early probe job may hold such data
            // even when the directory lists no L1 any more, because an acquire's probe took
            // the line from the L1 after the early answer. A snoop without an early probe job
            // opens one now.
            s2_dec.tag_dir      = (s2_snp_state == DZ_STATE_I) ? '0 : s2_dir_next;
            s2_dec.snp_wait     = 1'b1;
            s2_dec.snp_close    = 1'b0;
            s2_dec.snp_merge    = s2_snp_state != DZ_STATE_I;
            s2_dec.snp_cr_dirty = s2_snp_cr_dirty;
            s2_dec.prb_mask     = s2_dir_probe;
            s2_dec.prb_op       = s2_dir_probe_op;
            s2_dec.prb_alloc    = !s2_prb_own_q;
            s2_dec.prb_snoop    = 1'b1;
          end
          // An invalidated Shared copy under a pending upgrade must be fetched again
          if (s2_mshr_hit_q && (s2_snp_state == DZ_STATE_I)) begin
            s2_dec.mshr_cmd = 1'b1;
            s2_dec.mshr_op  = DZ_MSHR_CMD_MARK_LOST;
            s2_dec.mshr_idx = s2_mshr_idx_q;
          end
        end
      end

      OP_MERGE: begin
        s2_dec.rq_done = 1'b0;
        if (s2_hit && s2_op_q.has_data) begin
          s2_dec.tag_wr = 1'b1;
          s2_dec.tag_way = s2_hit_way;
          s2_dec.tag_dir = s2_hit_dir;
          s2_dec.tag_state = s2_op_q.poison ? DZ_STATE_PD :
              dz_state_unique(s2_hit_state) ? DZ_STATE_UD : DZ_STATE_SD;
          if (s2_op_q.snoop_rule && !s2_op_q.poison && (s2_snp_state_dirty != DZ_STATE_I)) begin
            s2_dec.tag_state = s2_snp_state_dirty;
          end
          s2_dec.data_wr = 1'b1;
          s2_dec.data_way = s2_hit_way;
        end
      end

      OP_PUT: begin
        // A Put whose line has left was already merged by the probe table: drop it
        s2_dec.rq_done = 1'b0;
        if (s2_hit) begin
          s2_dec.tag_wr    = 1'b1;
          s2_dec.tag_way   = s2_hit_way;
          s2_dec.tag_state = s2_hit_state;
          s2_dec.tag_dir   = s2_dir_next;
          if (s2_op_q.has_data) begin
            s2_dec.tag_state = s2_op_q.poison ? DZ_STATE_PD :
                dz_state_unique(s2_hit_state) ? DZ_STATE_UD : DZ_STATE_SD;
            s2_dec.data_wr = 1'b1;
            s2_dec.data_way = s2_hit_way;
          end
        end
      end

      OP_ACQ: begin
        s2_dec.rq_done = 1'b0;
        if (s2_dir_req == DZ_DIR_NONE) begin
          // Uncached accesses and cache-block operations are not served by this pipe yet
          s2_dec.rq_done = 1'b1;
          s2_dec.grant   = 1'b1;
          s2_dec.gnt_op  = (s2_op_q.acq_op == DZ_ACQ_UC_READ) ? DZ_GNT_UDATA : DZ_GNT_ACK;
          s2_dec.gnt_err = DZ_ERR_BUS;
        end else if (s2_collide_q) begin
          s2_dec.retry = 1'b1;
        end else if (s2_prb_hit_q) begin
          s2_dec.rq_cond = CondProbe;
          s2_dec.rq_wait = WaitBits'(s2_prb_idx_q);
        end else if (s2_ev_hit_q) begin
          s2_dec.rq_cond = DZ_RQ_EVICT;
          s2_dec.rq_wait = WaitBits'(s2_ev_idx_q);
        end else if (s2_mshr_hit_q) begin
          s2_dec.rq_cond = DZ_RQ_MSHR;
          s2_dec.rq_wait = WaitBits'(s2_mshr_idx_q);
        end else if (s2_hit) begin
          if (s2_dir_wait) begin
            // The L1's Put of this line is still on its way
            s2_dec.retry = 1'b1;
          end else if (s2_dir_probe != '0) begin
            s2_dec = probe_then_wait(s2_dec, s2_hit_way, s2_dir_probe, s2_dir_probe_op);
          end else if (s2_dir_need_unique && !s2_l2_unique) begin
            // Make the line Unique on ACE, no victim; the install grants it
            if (!s2_mshr_free) begin
              s2_dec.rq_cond = DZ_RQ_ANY_MSHR;
            end else begin
              s2_dec.mshr_cmd  = 1'b1;
              s2_dec.mshr_op   = DZ_MSHR_CMD_ALLOC;
              s2_dec.mshr_idx  = mshr_free_idx_i;
              s2_dec.mshr_way  = s2_hit_way;
              s2_dec.mshr_req  = DZ_MSHR_CLEAN_UNIQUE;
              s2_dec.waiter_wr = 1'b1;
              s2_dec.rq_done   = 1'b1;
            end
          end else begin
            s2_dec = grant_hit(s2_dec, s2_hit_way, s2_hit_state, s2_dir_data, s2_dir_grant);
            s2_dec.rq_done = 1'b1;
          end
        end else if (s2_all_poisoned) begin
          // The lost line may be the one asked for, and it may have been dirty
          s2_dec.rq_done   = 1'b1;
          s2_dec.grant     = 1'b1;
          s2_dec.gnt_op    = (s2_op_q.acq_op == DZ_ACQ_ZERO) ? DZ_GNT_ACK : DZ_GNT_DATA;
          s2_dec.gnt_err   = DZ_ERR_ECC;
          s2_dec.gnt_track = 1'b1;
        end else if (!s2_mshr_free) begin
          s2_dec.rq_cond = DZ_RQ_ANY_MSHR;
        end else if (!s2_victim_any) begin
          s2_dec.rq_cond = CondWay;
        end else if (s2_victim_held != '0) begin
          // Back-invalidate the victim's L1 copies before it may leave
          s2_dec = probe_then_wait(s2_dec, s2_victim_way, s2_victim_held, DZ_PRB_INVAL);
        end else if ((s2_victim_state != DZ_STATE_I) && !s2_ev_free) begin
          s2_dec.rq_cond = CondWay;
        end else begin
          s2_dec.mshr_cmd = 1'b1;
          s2_dec.mshr_op = DZ_MSHR_CMD_ALLOC;
          s2_dec.mshr_idx = mshr_free_idx_i;
          s2_dec.mshr_way = s2_victim_way;
          s2_dec.mshr_req  = (s2_op_q.acq_op == DZ_ACQ_ZERO) ? DZ_MSHR_MAKE_UNIQUE :
                             (s2_op_q.acq_op == DZ_ACQ_GET_SHARED) ? DZ_MSHR_READ_SHARED :
                             DZ_MSHR_READ_UNIQUE;
          s2_dec.waiter_wr = 1'b1;
          s2_dec.rq_done = 1'b1;
          if (s2_victim_state != DZ_STATE_I) begin
            s2_dec.victim       = 1'b1;
            s2_dec.victim_state = s2_victim_state;
            s2_dec.data_rd      = 1'b1;
            s2_dec.data_way     = s2_victim_way;
            s2_dec.tag_wr       = 1'b1;
            s2_dec.tag_way      = s2_victim_way;
            s2_dec.tag_value    = s2_tags[s2_victim_way];
            s2_dec.tag_state    = DZ_STATE_I;
            s2_dec.tag_dir      = '0;
          end
        end
      end

      default: s2_dec.rq_done = 1'b0;
    endcase
  end

  // STAGE 3: WRITES, TABLES, HIT-WAY READ
  decision_t                 s3_dec_q;
  logic      [EvictBits-1:0] s3_ev_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_dec_q    <= '0;
      s3_ev_idx_q <= '0;
    end else begin
      s3_dec_q <= s2_valid_q ? s2_dec : '0;
      if (s2_valid_q) begin
        s3_ev_idx_q <= s2_ev_idx_q;
      end
    end
  end

  assign s3_tag_wr = s3_valid_q && s3_dec_q.tag_wr;
  assign s3_tag_way = s3_dec_q.tag_way;
  assign s3_tag_value = s3_dec_q.tag_value;
  assign s3_tag_state = s3_dec_q.tag_state;
  assign s3_tag_dir = s3_dec_q.tag_dir;
  assign s3_plru_wr = s3_valid_q && s3_dec_q.plru_wr;
  assign s3_plru_bits = s3_dec_q.plru_bits;
  assign s3_mshr_alloc = s3_valid_q && s3_dec_q.mshr_cmd && (s3_dec_q.mshr_op == DZ_MSHR_CMD_ALLOC);
  assign s3_prb_alloc = s3_valid_q && s3_dec_q.prb_alloc;
  assign s3_victim = s3_valid_q && s3_dec_q.victim;
  assign s3_victim_line = {s3_dec_q.tag_value, s3_set};

  assign tag_wr_en_o = s3_tag_wr;
  assign tag_wr_set_o = s3_set;
  assign tag_wr_way_mask_o = Ways'(1) << s3_dec_q.tag_way;
  assign tag_wr_tag_o = s3_tag_value;
  assign tag_wr_state_o = s3_tag_state;
  assign tag_wr_dir_o = s3_tag_dir;
  assign plru_wr_en_o = s3_plru_wr;
  assign plru_wr_set_o = s3_set;
  assign plru_wr_bits_o = s3_plru_bits;

  // The hit way, or the victim, is read only now that the tag compare has named it
  assign data_rd_en_o = s3_valid_q && s3_dec_q.data_rd;
  assign data_rd_set_o = s3_set;
  assign data_rd_way_o = s3_dec_q.data_way;
  assign data_rd_bank_mask_o = '1;

  assign data_wr_valid_o = s3_valid_q && s3_dec_q.data_wr;
  assign data_wr_set_o = s3_set;
  assign data_wr_way_o = (s3_op_q.kind == OP_INSTALL) ? s3_op_q.way : s3_dec_q.data_way;
  assign data_wr_bank_mask_o = '1;
  assign data_wr_data_o = s3_dec_q.zero ? '0 : wdata_q;
  assign data_wr_poison_o = (s3_dec_q.zero || !s3_op_q.poison) ? '0 : '1;

  // MSHR commands and waiters
  assign mshr_cmd_valid_o = s3_valid_q && s3_dec_q.mshr_cmd;
  assign mshr_cmd_op_o = s3_dec_q.mshr_op;
  assign mshr_cmd_idx_o = s3_dec_q.mshr_idx;
  assign mshr_cmd_line_o = s3_op_q.line;
  assign mshr_cmd_way_o = s3_dec_q.mshr_way;
  assign mshr_cmd_req_op_o = s3_dec_q.mshr_req;
  assign mshr_done_valid_o = s3_valid_q && s3_dec_q.mshr_done;
  assign mshr_done_idx_o = s3_dec_q.mshr_idx;
  assign rack_push_o = s3_valid_q && s3_dec_q.rack;
  assign rack_line_o = s3_op_q.line;

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && s3_dec_q.waiter_wr) begin
      waiter_src_q[mshr_free_idx_i] <= s3_op_q.src;
      waiter_tag_q[mshr_free_idx_i] <= s3_op_q.tag;
      waiter_op_q[mshr_free_idx_i]  <= s3_op_q.acq_op;
    end
  end

  // Probe jobs
  assign prb_valid_o = s3_prb_alloc;
  assign prb_line_o  = {s3_dec_q.tag_value, s3_set};
  assign prb_mask_o  = s3_dec_q.prb_mask;
  assign prb_op_o    = s3_dec_q.prb_op;
  assign prb_snoop_o = s3_dec_q.prb_snoop;
  assign prb_owner_o = SlotBits'(s3_op_q.idx);

  // Eviction entries seen by snoops, before their commit
  assign ev_snp_valid_o = s3_valid_q && s3_dec_q.ev_snp;
  assign ev_snp_idx_o   = s3_ev_idx_q;
  assign ev_snp_cmd_o   = s3_dec_q.ev_snp_cmd;

  // Acquire outcomes
  always_comb begin
    rq_upd_valid_o = s3_valid_q && (s3_op_q.kind == OP_ACQ);
    rq_upd_idx_o = RqBits'(s3_op_q.idx);
    rq_upd_done_o = s3_dec_q.rq_done;
    rq_upd_cond_o  = s3_dec_q.retry ? (s3_dec_q.prb_alloc ? CondProbe : DZ_RQ_READY) :
                     s3_dec_q.rq_cond;
    // The probe table's free index is read when the job is written, not when it was decided
    rq_upd_wait_o = s3_dec_q.prb_alloc ? WaitBits'(prb_idx_i) : s3_dec_q.rq_wait;
  end

  // Grant decisions
  for (genvar port = 0; port < Ports; port++) begin : gen_track
    assign track_valid_o[port] = s3_valid_q && s3_dec_q.grant && s3_dec_q.gnt_track &&
                                 (s3_op_q.src == PortBits'(port));
    assign credit_back[port]   = (s3_valid_q && !s3_dec_q.grant &&
                                  ((s3_op_q.kind == OP_ACQ) || (s3_op_q.kind == OP_INSTALL)) &&
                                  (s3_op_q.src == PortBits'(port))) || gnt_done_i[port];
  end

  assign track_line_o = s3_op_q.line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        credit_q[port] <= CreditBits'(GntDepth);
      end
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        credit_q[port] <= credit_q[port] - CreditBits'(credit_take[port]) +
                          CreditBits'(credit_back[port]);
      end
    end
  end

  // STAGE 4: ARRAY DATA
  typedef struct packed {
    logic                grant;
    logic [PortBits-1:0] src;
    logic [CoreTag-1:0]  tag;
    dz_gnt_op_e          gnt_op;
    dz_grant_e           gnt_grant;
    dz_err_e             gnt_err;
    logic                gnt_track;
    logic                data_rd;
  } grant_meta_t;

  grant_meta_t                s4_gnt_q;
  logic                       s4_snp_q;
  logic        [SlotBits-1:0] s4_slot_q;
  logic                       s4_retry_q;
  logic        [         4:0] s4_cr_q;
  logic                       s4_from_evict_q;
  logic        [LineBits-1:0] s4_ev_data_q;
  dz_state_e                  s4_victim_state_q;
  logic                       s4_wait_q;
  logic                       s4_close_q;
  logic                       s4_merge_q;
  logic        [         3:0] s4_snoop_q;
  logic        [   Ports-1:0] s4_prb_mask_q;
  logic        [         4:0] s4_cr_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_gnt_q          <= '0;
      s4_snp_q          <= 1'b0;
      s4_slot_q         <= '0;
      s4_retry_q        <= 1'b0;
      s4_cr_q           <= '0;
      s4_from_evict_q   <= 1'b0;
      s4_victim_q       <= 1'b0;
      s4_victim_line_q  <= '0;
      s4_victim_state_q <= DZ_STATE_I;
      s4_wait_q         <= 1'b0;
      s4_close_q        <= 1'b0;
      s4_merge_q        <= 1'b0;
      s4_snoop_q        <= '0;
      s4_prb_mask_q     <= '0;
      s4_cr_dirty_q     <= '0;
    end else begin
      s4_gnt_q.grant     <= s3_valid_q && s3_dec_q.grant;
      s4_gnt_q.src       <= s3_op_q.src;
      s4_gnt_q.tag       <= s3_op_q.tag;
      s4_gnt_q.gnt_op    <= s3_dec_q.gnt_op;
      s4_gnt_q.gnt_grant <= s3_dec_q.gnt_grant;
      s4_gnt_q.gnt_err   <= s3_dec_q.gnt_err;
      s4_gnt_q.gnt_track <= s3_dec_q.gnt_track;
      s4_gnt_q.data_rd   <= s3_dec_q.data_rd;
      s4_snp_q           <= s3_valid_q && (s3_op_q.kind == OP_SNOOP) && !s3_dec_q.snp_park;
      s4_wait_q          <= s3_dec_q.snp_wait;
      s4_close_q         <= s3_dec_q.snp_close;
      s4_merge_q         <= s3_dec_q.snp_merge;
      s4_snoop_q         <= s3_op_q.snoop;
      s4_prb_mask_q      <= s3_dec_q.prb_mask;
      s4_cr_dirty_q      <= s3_dec_q.snp_cr_dirty;
      s4_slot_q          <= SlotBits'(s3_op_q.idx);
      s4_retry_q         <= s3_dec_q.retry;
      s4_cr_q            <= s3_dec_q.snp_cr;
      s4_from_evict_q    <= s3_dec_q.snp_from_evict;
      s4_victim_q        <= s3_victim;
      s4_victim_line_q   <= s3_victim_line;
      s4_victim_state_q  <= s3_dec_q.victim_state;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && s3_dec_q.snp_from_evict) begin
      s4_ev_data_q <= ev_snp_data_i;
    end
  end

  // SNOOP ANSWERS
  // A snoop that waits for its probe job closes it now with the line read here. When every
  // L1 has answered already, the answer leaves at once with the newest data.
  logic                s4_poison;
  logic                s4_rsp_valid;
  logic [         4:0] s4_rsp_cr;
  logic [LineBits-1:0] s4_rsp_data;
  logic                s4_wait_more;

  assign s4_poison          = !s4_from_evict_q && (data_rd_poison_i != '0);
  assign prb_close_valid_o  = s4_snp_q && (s4_wait_q || s4_close_q);
  assign prb_close_owner_o  = SlotBits'(s4_slot_q);
  assign prb_close_mask_o   = s4_prb_mask_q;
  assign prb_close_silent_o = s4_close_q;
  assign prb_close_merge_o  = s4_merge_q;
  assign prb_close_snoop_o  = s4_snoop_q;
  assign prb_close_data_o   = data_rd_data_i;
  assign prb_close_poison_o = s4_poison && s4_cr_q[CrDataTransfer];

  assign s4_wait_more = s4_snp_q && s4_wait_q && !prb_close_done_i;
  assign s4_rsp_valid = s4_snp_q && !s4_wait_more;

  always_comb begin
    s4_rsp_cr   = s4_cr_q;
    s4_rsp_data = s4_from_evict_q ? s4_ev_data_q : data_rd_data_i;
    if (s4_cr_q[CrDataTransfer] && s4_poison) begin
      s4_rsp_cr[CrError] = 1'b1;
    end
    if (s4_wait_q && prb_close_has_data_i) begin
      s4_rsp_cr   = s4_cr_dirty_q;
      s4_rsp_data = prb_close_data_i;
      if (s4_cr_dirty_q[CrDataTransfer] && prb_close_poison_i) begin
        s4_rsp_cr[CrError] = 1'b1;
      end
    end
  end

  logic pd_answer;

  assign pd_answer = pd_valid_i && pd_ready_o && pd_early_i && !pd_silent_i;

  dz_pipe_l2_snoop #(
      .Cfg         (Cfg),
      .ProbeEntries(ProbeEntries)
  ) u_snoop_answer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s4_valid_i     (s4_rsp_valid),
      .s4_slot_i      (s4_slot_q),
      .s4_retry_i     (s4_retry_q),
      .s4_cr_i        (s4_rsp_cr),
      .s4_data_i      (s4_rsp_data),
      .wait_valid_i   (s4_wait_more),
      .wait_slot_i    (s4_slot_q),
      .wait_cr_clean_i(s4_cr_q),
      .wait_cr_dirty_i(s4_cr_dirty_q),
      .park_valid_i   (s3_valid_q && (s3_op_q.kind == OP_SNOOP) && s3_dec_q.snp_park),
      .park_slot_i    (SlotBits'(s3_op_q.idx)),
      .park_any_i     (s3_dec_q.snp_park_any),
      .park_idx_i     (s3_dec_q.snp_park_idx),
      .prb_ent_valid_i(prb_ent_valid_i),
      .prb_room_i     (prb_ready_i),
      .pd_fire_i      (pd_valid_i && pd_ready_o),
      .pd_idx_i       (pd_idx_i),
      .pd_answer_i    (pd_answer),
      .pd_owner_i     (pd_owner_i),
      .pd_has_data_i  (pd_has_data_i),
      .pd_data_i      (pd_data_i),
      .pd_poison_i    (pd_poison_i),
      .pd_free_o      (pd_free),
      .rsp_valid_o    (snp_rsp_valid_o),
      .rsp_slot_o     (snp_rsp_slot_o),
      .rsp_retry_o    (snp_rsp_retry_o),
      .rsp_cr_o       (snp_rsp_cr_o),
      .rsp_data_o     (snp_rsp_data_o)
  );

  // Victim to the eviction buffer; a clean victim is dropped when Evict messages are off
  assign ev_alloc_valid_o = s4_victim_q && (dz_state_dirty(s4_victim_state_q) || evict_notify_i);
  assign ev_alloc_line_o = s4_victim_line_q;
  assign ev_alloc_state_o = s4_victim_state_q;
  assign ev_alloc_op_o = dz_state_dirty(s4_victim_state_q) ? DZ_EVICT_WRITE_BACK : DZ_EVICT_EVICT;
  assign ev_alloc_data_o = data_rd_data_i;
  assign ev_alloc_poison_o = data_rd_poison_i;

  // STAGE 5 AND HAND-OVER
  // The line is registered after the array read and again at the hand-over to the inner port.
  grant_meta_t                s5_gnt_q;
  logic        [LineBits-1:0] s5_data_q;
  /* verilator lint_off UNUSEDSIGNAL */
  grant_meta_t                ho_gnt_q;  // its read flag has done its job by now
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [LineBits-1:0] ho_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_gnt_q <= '0;
      ho_gnt_q <= '0;
    end else begin
      s5_gnt_q <= s4_gnt_q;
      if (s4_gnt_q.data_rd && (data_rd_poison_i != '0) && (s4_gnt_q.gnt_err == DZ_ERR_NONE)) begin
        s5_gnt_q.gnt_err <= DZ_ERR_ECC;
      end
      ho_gnt_q <= s5_gnt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_gnt_q.grant) begin
      s5_data_q <= s4_gnt_q.data_rd ? data_rd_data_i : '0;
    end
    if (s5_gnt_q.grant) begin
      ho_data_q <= s5_data_q;
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_gnt
    assign gnt_valid_o[port] = ho_gnt_q.grant && (ho_gnt_q.src == PortBits'(port));
  end

  assign gnt_tag_o = ho_gnt_q.tag;
  assign gnt_op_o = ho_gnt_q.gnt_op;
  assign gnt_grant_o = ho_gnt_q.gnt_grant;
  assign gnt_err_o = ho_gnt_q.gnt_err;
  assign gnt_track_o = ho_gnt_q.gnt_track;
  assign gnt_data_o = ho_data_q;

  // Probe jobs done: waiters of the job are woken as it leaves the probe table
  assign pd_ready_o = pd_merge_take || pd_direct_take;
  assign pd_wake_o = pd_valid_i && pd_ready_o;
  assign pd_wake_idx_o = pd_idx_i;

  assign pipe_snoop_valid_o = {
    s3_valid_q && (s3_op_q.kind == OP_SNOOP),
    s2_valid_q && (s2_op_q.kind == OP_SNOOP),
    s1_valid_q && (s1_op_q.kind == OP_SNOOP)
  };
  assign pipe_snoop_line_o = {s3_op_q.line, s2_op_q.line, s1_op_q.line};

  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_gnt_q.grant || s5_gnt_q.grant ||
                  ho_gnt_q.grant || s4_snp_q || s4_victim_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.mshrs <= (1 << WaitBits) && Cfg.evict_entries <= (1 << WaitBits))
    else $fatal(1, "dz_pipe_l2_main: wait index too narrow");
    assert (Cfg.replay_entries <= (1 << IdxBits) && Cfg.snoop_entries <= (1 << IdxBits))
    else $fatal(1, "dz_pipe_l2_main: operation index too narrow");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q && s2_valid_q |-> s1_set != s2_set)
  else $error("dz_pipe_l2_main: two operations on one set in stages 1 and 2");

  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q && !init_active_i |-> $onehot0(
      s2_hit_vec
  ))
  else $error("dz_pipe_l2_main: a line hits in two ways");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_cmd_valid_o && (mshr_cmd_op_o == DZ_MSHR_CMD_ALLOC) |-> mshr_free_valid_i)
  else $error("dz_pipe_l2_main: MSHR allocation without a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_valid_o & ~gnt_ready_i) == '0)
  else $error("dz_pipe_l2_main: grant handed over to a full grant queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) prb_valid_o |-> prb_mask_o != '0)
  else $error("dz_pipe_l2_main: probe job without a probe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_q && (s2_op_q.kind == OP_INSTALL) && !s2_op_q.inst_err |->
                   s2_dir_probe == '0)
  else $error("dz_pipe_l2_main: install that would need probes");

  for (genvar port = 0; port < Ports; port++) begin : gen_credit_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     credit_take[port] |-> credit_q[port] != '0)
    else $error("dz_pipe_l2_main: grant credit taken with none left");

    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(credit_q[port]) <= GntDepth)
    else $error("dz_pipe_l2_main: more grant credits than queue slots");
  end
`endif

endmodule
