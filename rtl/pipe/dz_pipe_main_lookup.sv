// Main pipe stages 1 and 2: array reads, lookups, tag compare and victim choice.
module dz_pipe_main_lookup #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
    parameter type op_t = logic,
    localparam int unsigned Ways = Cfg.ways,
    localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned TreeBits = (1 << WayBits) - 1,
    localparam int unsigned SetBits = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned TagBits = dz_pkg::dz_tag_bits(Cfg),
    localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned EvictEntries = Cfg.evict_entries,
    localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned EvictCount = $clog2(Cfg.evict_entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Operations in stages 1 and 2; each stage reads only part of the record
    input logic s1_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t s1_op_i,
    input logic s2_valid_i,
    input op_t s2_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Stage-3 writes and resource changes of this cycle
    input logic s3_tag_wr_i,
    input logic [SetBits-1:0] s3_set_i,
    input logic [Ways-1:0] s3_tag_mask_i,
    input logic [TagBits-1:0] s3_tag_value_i,
    input dz_pkg::dz_state_e s3_tag_state_i,
    input logic s4_tag_wr_i,
    input logic [SetBits-1:0] s4_set_i,
    input logic [Ways-1:0] s4_tag_mask_i,
    input logic [TagBits-1:0] s4_tag_value_i,
    input dz_pkg::dz_state_e s4_tag_state_i,
    input logic s3_plru_wr_i,
    input logic [TreeBits-1:0] s3_plru_bits_i,
    input logic s3_mshr_alloc_i,
    input logic s3_mshr_release_i,
    input logic s3_ev_alloc_i,
    // Main tag copy and PLRU reads
    output logic tag_rd_en_o,
    output logic [SetBits-1:0] tag_rd_set_o,
    input logic [Ways-1:0][TagBits-1:0] tag_rd_tag_i,
    input dz_pkg::dz_state_e [Ways-1:0] tag_rd_state_i,
    input logic [Ways-1:0] tag_rd_ue_i,
    input logic [Ways-1:0] tag_rd_ce_i,
    // Load tag copy, lent to a scrub in its stage 1
    output logic alt_rd_en_o,
    output logic [SetBits-1:0] alt_rd_set_o,
    input logic [Ways-1:0][TagBits-1:0] alt_rd_tag_i,
    input dz_pkg::dz_state_e [Ways-1:0] alt_rd_state_i,
    input logic [Ways-1:0] alt_rd_ce_i,
    input logic [Ways-1:0] alt_rd_ue_i,
    output logic plru_rd_en_o,
    output logic [SetBits-1:0] plru_rd_set_o,
    input logic [TreeBits-1:0] plru_rd_bits_i,
    input logic init_active_i,
    // Store-merge buffer and replay queue lookups
    output logic [LineAddr-1:0] smb_lk_line_o,
    output logic [LineAddr-1:0] rq_lk_line_o,
    input logic rq_lk_hit_i,
    input logic rq_lk_new_i,
    input logic smb_lk_hit_i,
    // Lines that are no victim: the atomic lock, WriteClean entries and an open CMO
    input logic lock_valid_i,
    input logic [LineAddr-1:0] lock_line_i,
    input logic [EvictEntries-1:0] ev_keep_i,
    input logic [EvictEntries-1:0][LineAddr-1:0] ev_line_i,
    input logic cmo_busy_i,
    input logic [LineAddr-1:0] cmo_line_i,
    // Lines whose WriteClean has its B and whose clean state is not yet written
    input logic [EvictEntries-1:0] clean_pend_i,
    input logic [EvictEntries-1:0][LineAddr-1:0] clean_line_i,
    input logic ev_clean_valid_i,
    input logic [LineAddr-1:0] ev_clean_line_i,
    // MSHR file
    output logic [LineAddr-1:0] mshr_lk_line_o,
    input logic mshr_lk_hit_i,
    input logic [MshrBits-1:0] mshr_lk_idx_i,
    input logic [Cfg.mshrs-1:0] mshr_gen_i,
    output logic [SetBits-1:0] mshr_rsv_set_o,
    input logic [Ways-1:0] mshr_rsv_way_mask_i,
    input logic mshr_free_valid_i,
    // Eviction buffer
    output logic [LineAddr-1:0] ev_lk_line_o,
    input logic ev_lk_hit_i,
    input logic [EvictBits-1:0] ev_lk_idx_i,
    input logic [Cfg.evict_entries-1:0] ev_gen_i,
    input dz_pkg::dz_state_e ev_lk_state_i,
    input logic ev_lk_committed_i,
    input logic [EvictCount-1:0] ev_free_count_i,
    // ACE master RACK
    output logic [LineAddr-1:0] rack_pend_line_o,
    input logic rack_pend_hit_i,
    // Registered lookups of the stage-2 operation
    output logic s2_mshr_hit_o,
    output logic [MshrBits-1:0] s2_mshr_idx_o,
    output logic s2_mshr_gen_o,
    output logic [Ways-1:0] s2_rsv_o,
    output logic s2_ev_hit_o,
    output logic [EvictBits-1:0] s2_ev_idx_o,
    output logic s2_ev_gen_o,
    output dz_pkg::dz_state_e s2_ev_state_o,
    output logic s2_ev_committed_o,
    output logic s2_rack_hit_o,
    output logic s2_smb_hit_o,
    output logic s2_rq_hit_o,
    output logic s2_rq_new_o,
    output logic s2_mshr_free_o,
    output logic s2_ev_free_o,
    // Tags of the set, with the stage-3 write of this cycle applied
    output logic [Ways-1:0][TagBits-1:0] s2_tags_o,
    output dz_pkg::dz_state_e [Ways-1:0] s2_states_o,
    output logic [Ways-1:0] s2_ue_o,
    output logic [Ways-1:0] s2_ce_o,
    output logic [Ways-1:0][TagBits-1:0] s2_alt_tags_o,
    output dz_pkg::dz_state_e [Ways-1:0] s2_alt_states_o,
    output logic [Ways-1:0] s2_alt_ue_o,
    output logic [Ways-1:0] s2_alt_ce_o,
    // Compare, victim and error ways
    output logic s2_hit_o,
    output logic [WayBits-1:0] s2_hit_way_o,
    output dz_pkg::dz_state_e s2_hit_state_o,
    output logic s2_unique_o,
    output logic s2_shared_o,
    output logic [WayBits-1:0] s2_victim_way_o,
    output logic s2_victim_any_o,
    output dz_pkg::dz_state_e s2_victim_state_o,
    output logic [TreeBits-1:0] s2_plru_next_o,
    output logic [Ways-1:0] s2_cmo_way_o,
    output logic [Ways-1:0] s2_fresh_way_o,
    output logic [Ways-1:0] s2_keep_way_o,
    output logic [Ways-1:0] s2_clean_way_o,
    output logic s2_poisoned_set_o,
    output logic [WayBits-1:0] s2_ue_way_o,
    output logic s2_ue_any_o,
    output logic [WayBits-1:0] s2_ce_way_o,
    output logic s2_ce_any_o
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  logic [SetBits-1:0] s1_set;
  logic [SetBits-1:0] s2_set;

  assign s1_set           = s1_op_i.line[SetBits-1:0];
  assign s2_set           = s2_op_i.line[SetBits-1:0];

  // STAGE 1: READS AND LOOKUPS
  assign tag_rd_en_o      = s1_valid_i;
  assign tag_rd_set_o     = s1_set;
  assign plru_rd_en_o     = s1_valid_i;
  assign plru_rd_set_o    = s1_set;
  assign mshr_lk_line_o   = s1_op_i.line;
  assign mshr_rsv_set_o   = s1_set;
  assign ev_lk_line_o     = s1_op_i.line;
  assign rack_pend_line_o = s1_op_i.line;
  assign smb_lk_line_o    = s1_op_i.line;
  assign rq_lk_line_o     = s1_op_i.line;
  assign alt_rd_en_o      = s1_valid_i && (s1_op_i.op == DZ_MP_SCRUB);
  assign alt_rd_set_o     = s1_set;

  // Lookup results, and the stage-3 writes of this cycle replayed over the stage-2 read results
  logic                      s2_mshr_hit_q;
  logic      [ MshrBits-1:0] s2_mshr_idx_q;
  logic                      s2_mshr_gen_q;
  logic      [     Ways-1:0] s2_rsv_q;
  logic                      s2_ev_hit_q;
  logic      [EvictBits-1:0] s2_ev_idx_q;
  logic                      s2_ev_gen_q;
  dz_state_e                 s2_ev_state_q;
  logic                      s2_ev_committed_q;
  logic                      s2_rack_hit_q;
  logic                      s2_smb_hit_q;
  logic                      s2_rq_hit_q;
  logic                      s2_rq_new_q;
  logic                      s2_byp_tag_q;
  logic      [     Ways-1:0] s2_byp_mask_q;
  logic      [  TagBits-1:0] s2_byp_tag_value_q;
  dz_state_e                 s2_byp_state_q;
  logic                      s2_byp_late_q;
  logic      [     Ways-1:0] s2_byp_late_mask_q;
  logic      [  TagBits-1:0] s2_byp_late_value_q;
  dz_state_e                 s2_byp_late_state_q;
  logic                      s2_byp_plru_q;
  logic      [ TreeBits-1:0] s2_byp_plru_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_mshr_hit_q      <= 1'b0;
      s2_mshr_idx_q      <= '0;
      s2_mshr_gen_q      <= 1'b0;
      s2_rsv_q           <= '0;
      s2_ev_hit_q        <= 1'b0;
      s2_ev_idx_q        <= '0;
      s2_ev_gen_q        <= 1'b0;
      s2_ev_state_q      <= DZ_STATE_I;
      s2_ev_committed_q  <= 1'b0;
      s2_rack_hit_q      <= 1'b0;
      s2_smb_hit_q       <= 1'b0;
      s2_rq_hit_q        <= 1'b0;
      s2_rq_new_q        <= 1'b0;
      s2_byp_tag_q       <= 1'b0;
      s2_byp_mask_q      <= '0;
      s2_byp_tag_value_q <= '0;
      s2_byp_state_q     <= DZ_STATE_I;
      s2_byp_late_q      <= 1'b0;
      s2_byp_late_mask_q <= '0;
      s2_byp_late_value_q <= '0;
      s2_byp_late_state_q <= DZ_STATE_I;
      s2_byp_plru_q      <= 1'b0;
      s2_byp_plru_bits_q <= '0;
    end else if (s1_valid_i) begin
      s2_mshr_hit_q      <= mshr_lk_hit_i;
      s2_mshr_idx_q      <= mshr_lk_idx_i;
      s2_mshr_gen_q      <= mshr_gen_i[mshr_lk_idx_i];
      s2_rsv_q           <= mshr_rsv_way_mask_i;
      s2_ev_hit_q        <= ev_lk_hit_i;
      s2_ev_idx_q        <= ev_lk_idx_i;
      s2_ev_gen_q        <= ev_gen_i[ev_lk_idx_i];
      s2_ev_state_q      <= ev_lk_state_i;
      s2_ev_committed_q  <= ev_lk_committed_i;
      s2_rack_hit_q      <= rack_pend_hit_i;
      s2_smb_hit_q       <= smb_lk_hit_i;
      s2_rq_hit_q        <= rq_lk_hit_i;
      s2_rq_new_q        <= rq_lk_new_i;
      s2_byp_tag_q       <= s3_tag_wr_i && (s3_set_i == s1_set);
      s2_byp_mask_q      <= s3_tag_mask_i;
      s2_byp_tag_value_q <= s3_tag_value_i;
      s2_byp_state_q     <= s3_tag_state_i;
      s2_byp_late_q      <= s4_tag_wr_i && (s4_set_i == s1_set);
      s2_byp_late_mask_q <= s4_tag_mask_i;
      s2_byp_late_value_q <= s4_tag_value_i;
      s2_byp_late_state_q <= s4_tag_state_i;
      s2_byp_plru_q      <= s3_plru_wr_i && (s3_set_i == s1_set);
      s2_byp_plru_bits_q <= s3_plru_bits_i;
    end
  end

  // STAGE 2: COMPARE
  logic      [    Ways-1:0][TagBits-1:0] s2_tags;
  dz_state_e [    Ways-1:0]              s2_states;
  logic      [    Ways-1:0]              s2_ue;
  logic      [    Ways-1:0]              s2_ce;
  logic      [    Ways-1:0][TagBits-1:0] s2_alt_tags;
  dz_state_e [    Ways-1:0]              s2_alt_states;
  logic      [    Ways-1:0]              s2_alt_ue;
  logic      [    Ways-1:0]              s2_alt_ce;
  logic      [TreeBits-1:0]              s2_plru;

  // A stage-4 write of the read cycle is missed by the read too, and the younger stage-3 write
  // of the same way wins over it
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      if (s2_byp_late_q && s2_byp_late_mask_q[way] && !(s2_byp_tag_q && s2_byp_mask_q[way])) begin
        s2_tags[way]       = s2_byp_late_value_q;
        s2_states[way]     = s2_byp_late_state_q;
        s2_ue[way]         = 1'b0;
        s2_ce[way]         = 1'b0;
        s2_alt_tags[way]   = s2_byp_late_value_q;
        s2_alt_states[way] = s2_byp_late_state_q;
        s2_alt_ue[way]     = 1'b0;
        s2_alt_ce[way]     = 1'b0;
      end else if (s2_byp_tag_q && s2_byp_mask_q[way]) begin
        s2_tags[way]       = s2_byp_tag_value_q;
        s2_states[way]     = s2_byp_state_q;
        s2_ue[way]         = 1'b0;
        s2_ce[way]         = 1'b0;
        s2_alt_tags[way]   = s2_byp_tag_value_q;
        s2_alt_states[way] = s2_byp_state_q;
        s2_alt_ue[way]     = 1'b0;
        s2_alt_ce[way]     = 1'b0;
      end else begin
        s2_tags[way]       = tag_rd_tag_i[way];
        s2_states[way]     = tag_rd_state_i[way];
        s2_ue[way]         = tag_rd_ue_i[way];
        s2_ce[way]         = tag_rd_ce_i[way];
        s2_alt_tags[way]   = alt_rd_tag_i[way];
        s2_alt_states[way] = alt_rd_state_i[way];
        s2_alt_ue[way]     = alt_rd_ue_i[way];
        s2_alt_ce[way]     = alt_rd_ce_i[way];
      end
      // Lines are all Invalid while the reset sweep runs, and the RAMs hold no codes yet
      if (init_active_i) begin
        s2_states[way] = DZ_STATE_I;
        s2_ue[way]     = 1'b0;
        s2_ce[way]     = 1'b0;
        s2_alt_ue[way] = 1'b0;
        s2_alt_ce[way] = 1'b0;
      end
    end
    s2_plru = s2_byp_plru_q ? s2_byp_plru_bits_q : plru_rd_bits_i;
  end

  logic      [TagBits-1:0] s2_tag;
  logic      [   Ways-1:0] s2_hit_vec;
  logic                    s2_hit;
  logic      [WayBits-1:0] s2_hit_way;
  dz_state_e               s2_hit_state;
  logic                    s2_unique;
  logic                    s2_shared;

  assign s2_tag = s2_op_i.line[LineAddr-1:SetBits];

  for (genvar way = 0; way < Ways; way++) begin : gen_compare
    assign s2_hit_vec[way] = (s2_states[way] != DZ_STATE_I) && (s2_states[way] != DZ_STATE_PT) &&
                             !s2_ue[way] && (s2_tags[way] == s2_tag);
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
  assign s2_unique    = s2_hit && dz_state_unique(s2_hit_state);
  assign s2_shared    = s2_hit && !s2_unique;

  // Victim: an Invalid way first, else PLRU over ways neither reserved nor poisoned
  logic      [    Ways-1:0] s2_avail;
  logic      [    Ways-1:0] s2_invalid;
  logic      [ WayBits-1:0] s2_invalid_way;
  logic                     s2_invalid_any;
  logic      [ WayBits-1:0] s2_plru_way;
  logic                     s2_plru_any;
  logic      [ WayBits-1:0] s2_victim_way;
  logic                     s2_victim_any;
  dz_state_e                s2_victim_state;
  logic      [TreeBits-1:0] s2_plru_next;
  logic      [ WayBits-1:0] s2_touch_way;

  // A line with a CMO broadcast open is no victim, so its eviction never overlaps the broadcast.
  // Nor is a line under a WriteClean, which keeps its copy in the array until the B, and then
  // stays dirty there until the clean state is written. A victim read in that gap would send
  // data that memory already holds as a WriteBack.
  logic      [    Ways-1:0] s2_cmo_way;
  logic      [    Ways-1:0] s2_keep_way;
  logic      [    Ways-1:0] s2_clean_way;
  logic      [    Ways-1:0] s2_fresh_way;

  // RECENT INSTALLS
  // A way stays out of victim choice for a few cycles after its fill install, so the requests
  // that the install wakes reach their line before another miss of the set can take the way.
  // Without this, misses of one set that outnumber its free ways evict each other's fills for
  // ever.
  localparam int unsigned FreshEntries = 2;
  localparam int unsigned FreshCycles = 15;
  localparam int unsigned FreshTimerBits = $clog2(FreshCycles + 1);

  logic [FreshEntries-1:0]                     fresh_valid_q;
  logic [FreshEntries-1:0][       SetBits-1:0] fresh_set_q;
  logic [FreshEntries-1:0][       WayBits-1:0] fresh_way_q;
  logic [FreshEntries-1:0][FreshTimerBits-1:0] fresh_timer_q;
  logic                                        fresh_record;

  assign fresh_record = s2_valid_i && (s2_op_i.op == DZ_MP_INSTALL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_valid_q <= '0;
      fresh_set_q   <= '0;
      fresh_way_q   <= '0;
      fresh_timer_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < FreshEntries; entry++) begin
        if (fresh_valid_q[entry]) begin
          fresh_timer_q[entry] <= fresh_timer_q[entry] - 1'b1;
          if (fresh_timer_q[entry] == '0) begin
            fresh_valid_q[entry] <= 1'b0;
          end
        end
      end
      // The newest install takes entry 0 and the one before it moves down
      if (fresh_record) begin
        for (int unsigned entry = 1; entry < FreshEntries; entry++) begin
          fresh_valid_q[entry] <= fresh_valid_q[entry-1] && (fresh_timer_q[entry-1] != '0);
          fresh_set_q[entry]   <= fresh_set_q[entry-1];
          fresh_way_q[entry]   <= fresh_way_q[entry-1];
          fresh_timer_q[entry] <= fresh_timer_q[entry-1] - 1'b1;
        end
        fresh_valid_q[0] <= 1'b1;
        fresh_set_q[0]   <= s2_set;
        fresh_way_q[0]   <= s2_op_i.way;
        fresh_timer_q[0] <= FreshTimerBits'(FreshCycles - 1);
      end
    end
  end

  always_comb begin
    s2_fresh_way = '0;
    for (int unsigned entry = 0; entry < FreshEntries; entry++) begin
      if (fresh_valid_q[entry] && (fresh_set_q[entry] == s2_set)) begin
        s2_fresh_way[fresh_way_q[entry]] = 1'b1;
      end
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : gen_avail
    logic [EvictEntries-1:0] keep_match;
    for (genvar entry = 0; entry < EvictEntries; entry++) begin : gen_keep
      assign keep_match[entry] = ev_keep_i[entry] && ({s2_tags[way], s2_set} == ev_line_i[entry]);
    end
    logic [EvictEntries-1:0] clean_match;
    for (genvar entry = 0; entry < EvictEntries; entry++) begin : gen_clean
      assign clean_match[entry] = clean_pend_i[entry] &&
                                  ({s2_tags[way], s2_set} == clean_line_i[entry]);
    end
    assign s2_keep_way[way] = (s2_states[way] != DZ_STATE_I) && (|keep_match);
    assign s2_clean_way[way] = (s2_states[way] != DZ_STATE_I) &&
                               ((|clean_match) || (ev_clean_valid_i &&
                                                   ({s2_tags[way], s2_set} == ev_clean_line_i)));
    assign s2_cmo_way[way] = cmo_busy_i && (s2_states[way] != DZ_STATE_I) &&
                             ({s2_tags[way], s2_set} == cmo_line_i);
    assign s2_avail[way] = !s2_rsv_q[way] && !dz_state_poisoned(s2_states[way]) &&
                           (s2_states[way] != DZ_STATE_PT) && !s2_ue[way] &&
                           !(lock_valid_i && (s2_states[way] != DZ_STATE_I) &&
                             ({s2_tags[way], s2_set} == lock_line_i)) && !s2_cmo_way[way] &&
                           !s2_keep_way[way] && !s2_clean_way[way] && !s2_fresh_way[way];
    assign s2_invalid[way] = s2_avail[way] && (s2_states[way] == DZ_STATE_I);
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
      .avail_i       (s2_avail),
      .victim_way_o  (s2_plru_way),
      .victim_valid_o(s2_plru_any)
  );

  assign s2_victim_way = s2_invalid_any ? s2_invalid_way : s2_plru_way;
  assign s2_victim_any = s2_invalid_any || s2_plru_any;
  assign s2_victim_state = s2_states[s2_victim_way];
  assign s2_touch_way    = ((s2_op_i.op == DZ_MP_INSTALL) || (s2_op_i.op == DZ_MP_TOUCH)) ?
                           s2_op_i.way : s2_hit_way;

  // Resources taken or released by the operation in stage 3 are not yet visible in the
  // registered counts. An MSHR freed in stage 3 is allocated from the registered free index
  // one cycle later, when the allocating operation is in stage 3 itself.
  logic s2_mshr_free;
  logic s2_ev_free;

  assign s2_mshr_free = (mshr_free_valid_i && !s3_mshr_alloc_i) || s3_mshr_release_i;
  assign s2_ev_free   = (ev_free_count_i > (s3_ev_alloc_i ? EvictCount'(1) : EvictCount'(0)));

  // POISONED WAYS AND TAG ERRORS
  // A way whose tag was lost may have held the requested line dirty, so a miss in its set is an
  // error. So is a miss in a set whose ways are all poisoned, which has no way to offer.
  logic [   Ways-1:0] s2_pt_vec;
  logic [   Ways-1:0] s2_poisoned_vec;
  logic               s2_poisoned_set;
  logic [WayBits-1:0] s2_ue_way;
  logic               s2_ue_any;
  logic [WayBits-1:0] s2_ce_way;
  logic               s2_ce_any;

  for (genvar way = 0; way < Ways; way++) begin : gen_poisoned
    assign s2_pt_vec[way] = !s2_ue[way] && (s2_states[way] == DZ_STATE_PT);
    assign s2_poisoned_vec[way] = !s2_ue[way] && !s2_rsv_q[way] &&
                                  (dz_state_poisoned(s2_states[way]) || (s2_states[way] == DZ_STATE_PT));
  end

  assign s2_poisoned_set = (s2_pt_vec != '0) || (s2_poisoned_vec == '1);

  dz_find_first #(
      .N(Ways)
  ) u_ue_way (
      .in_i    (s2_ue),
      .onehot_o(),
      .index_o (s2_ue_way),
      .valid_o (s2_ue_any)
  );

  dz_find_first #(
      .N(Ways)
  ) u_ce_way (
      .in_i    (s2_ce),
      .onehot_o(),
      .index_o (s2_ce_way),
      .valid_o (s2_ce_any)
  );

  // RESULTS
  assign s2_mshr_hit_o     = s2_mshr_hit_q;
  assign s2_mshr_idx_o     = s2_mshr_idx_q;
  assign s2_mshr_gen_o     = s2_mshr_gen_q;
  assign s2_rsv_o          = s2_rsv_q;
  assign s2_ev_hit_o       = s2_ev_hit_q;
  assign s2_ev_idx_o       = s2_ev_idx_q;
  assign s2_ev_gen_o       = s2_ev_gen_q;
  assign s2_ev_state_o     = s2_ev_state_q;
  assign s2_ev_committed_o = s2_ev_committed_q;
  assign s2_rack_hit_o     = s2_rack_hit_q;
  assign s2_smb_hit_o      = s2_smb_hit_q;
  assign s2_rq_hit_o       = s2_rq_hit_q;
  assign s2_rq_new_o       = s2_rq_new_q;
  assign s2_mshr_free_o    = s2_mshr_free;
  assign s2_ev_free_o      = s2_ev_free;
  assign s2_tags_o         = s2_tags;
  assign s2_states_o       = s2_states;
  assign s2_ue_o           = s2_ue;
  assign s2_ce_o           = s2_ce;
  assign s2_alt_tags_o     = s2_alt_tags;
  assign s2_alt_states_o   = s2_alt_states;
  assign s2_alt_ue_o       = s2_alt_ue;
  assign s2_alt_ce_o       = s2_alt_ce;
  assign s2_hit_o          = s2_hit;
  assign s2_hit_way_o      = s2_hit_way;
  assign s2_hit_state_o    = s2_hit_state;
  assign s2_unique_o       = s2_unique;
  assign s2_shared_o       = s2_shared;
  assign s2_victim_way_o   = s2_victim_way;
  assign s2_victim_any_o   = s2_victim_any;
  assign s2_victim_state_o = s2_victim_state;
  assign s2_plru_next_o    = s2_plru_next;
  assign s2_cmo_way_o      = s2_cmo_way;
  assign s2_fresh_way_o    = s2_fresh_way;
  assign s2_keep_way_o     = s2_keep_way;
  assign s2_clean_way_o    = s2_clean_way;
  assign s2_poisoned_set_o = s2_poisoned_set;
  assign s2_ue_way_o       = s2_ue_way;
  assign s2_ue_any_o       = s2_ue_any;
  assign s2_ce_way_o       = s2_ce_way;
  assign s2_ce_any_o       = s2_ce_any;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_i && !init_active_i |-> $onehot0(
      s2_hit_vec
  ))
  else $error("dz_pipe_main_lookup: a line hits in two ways");
`endif

endmodule
