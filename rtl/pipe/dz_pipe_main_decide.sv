// Main pipe stage 2: the decision of each operation from its lookups and tag compare.
module dz_pipe_main_decide #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
    parameter type op_t = logic,
    parameter type decision_t = logic,
    localparam int unsigned Ways = Cfg.ways,
    localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned TreeBits = (1 << WayBits) - 1,
    localparam int unsigned SetBits = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned TagBits = dz_pkg::dz_tag_bits(Cfg),
    localparam int unsigned TagSyndromeBits = dz_pkg::dz_tag_word_bits(Cfg) -
        dz_pkg::dz_tag_entry_bits(Cfg),
    localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned LineBytes = Cfg.line_bytes,
    localparam int unsigned WordBits = Cfg.core_data_bits,
    localparam int unsigned WordBytes = WordBits / 8,
    localparam int unsigned Banks = dz_pkg::dz_banks(Cfg),
    localparam int unsigned Mshrs = Cfg.mshrs,
    localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned MshrCount = $clog2(Cfg.mshrs + 1),
    localparam int unsigned PfReserve = dz_pipe_pkg::dz_pf_reserve(Cfg),
    localparam int unsigned EvictEntries = Cfg.evict_entries,
    localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned EvictCount = $clog2(Cfg.evict_entries + 1),
    localparam int unsigned SmbBits = dz_pkg::dz_log2(Cfg.smb_entries),
    localparam int unsigned RqBits = dz_pkg::dz_log2(Cfg.replay_entries),
    localparam int unsigned WaitBits = dz_pkg::dz_log2(
        (Cfg.mshrs > Cfg.evict_entries) ? Cfg.mshrs : Cfg.evict_entries
    )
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
    input logic s3_tag_late_i,  // the stage-3 operation writes its tag in stage 4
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
    // Lines waiting to turn clean after their WriteClean
    input logic [EvictEntries-1:0] clean_pend_i,
    input logic [EvictEntries-1:0][LineAddr-1:0] clean_line_i,
    input logic ev_clean_valid_i,
    input logic [LineAddr-1:0] ev_clean_line_i,
    // Main tag copy and PLRU reads
    output logic tag_rd_en_o,
    output logic [SetBits-1:0] tag_rd_set_o,
    input logic [Ways-1:0][TagBits-1:0] tag_rd_tag_i,
    input dz_pkg::dz_state_e [Ways-1:0] tag_rd_state_i,
    input logic [Ways-1:0] tag_rd_ue_i,
    input logic [Ways-1:0] tag_rd_ce_i,
    input logic [Ways-1:0][TagSyndromeBits-1:0] tag_rd_syndrome_i,
    // Load tag copy, lent to a scrub in its stage 1
    output logic alt_rd_en_o,
    output logic [SetBits-1:0] alt_rd_set_o,
    input logic [Ways-1:0][TagBits-1:0] alt_rd_tag_i,
    input dz_pkg::dz_state_e [Ways-1:0] alt_rd_state_i,
    input logic [Ways-1:0] alt_rd_ce_i,
    input logic [Ways-1:0] alt_rd_ue_i,
    input logic [Ways-1:0][TagSyndromeBits-1:0] alt_rd_syndrome_i,
    output logic plru_rd_en_o,
    output logic [SetBits-1:0] plru_rd_set_o,
    input logic [TreeBits-1:0] plru_rd_bits_i,
    input logic init_active_i,
    // Data read issued in stage 2 from registered state only
    output logic data_rd_en_o,
    output logic [SetBits-1:0] data_rd_set_o,
    output logic [Ways-1:0] data_rd_way_mask_o,
    output logic [Banks-1:0] data_rd_bank_mask_o,
    // Store-merge buffer and replay queue lookups
    output logic [LineAddr-1:0] smb_lk_line_o,
    output logic [LineAddr-1:0] rq_lk_line_o,
    input logic rq_lk_hit_i,
    input logic rq_lk_new_i,
    input logic smb_lk_hit_i,
    output logic [SmbBits-1:0] smb_rd_idx_o,
    input logic [LineBytes-1:0] smb_rd_mask_i,
    output logic smb_inst_valid_o,
    output logic [LineAddr-1:0] smb_inst_line_o,
    input logic smb_inst_hit_i,
    input logic [SmbBits-1:0] smb_inst_idx_i,
    // Reservation, atomic lock and LR window
    input logic resv_valid_i,
    input logic [LineAddr-1:0] resv_line_i,
    input logic lock_valid_i,
    input logic [LineAddr-1:0] lock_line_i,
    input logic [EvictEntries-1:0] ev_keep_i,  // WriteClean entries
    input logic [EvictEntries-1:0][LineAddr-1:0] ev_line_i,
    input logic window_valid_i,
    input logic [LineAddr-1:0] window_line_i,
    // MSHR file
    output logic [LineAddr-1:0] mshr_lk_line_o,
    input logic mshr_lk_hit_i,
    input logic [MshrBits-1:0] mshr_lk_idx_i,
    input logic [Mshrs-1:0] mshr_gen_i,
    output logic [SetBits-1:0] mshr_rsv_set_o,
    input logic [Ways-1:0] mshr_rsv_way_mask_i,
    input dz_mshr_pkg::dz_mshr_op_e [Mshrs-1:0] mshr_ent_op_i,
    input dz_mshr_pkg::dz_mshr_phase_e [Mshrs-1:0] mshr_ent_phase_i,
    input logic [Mshrs-1:0] mshr_ent_upgrade_i,
    input logic [Mshrs-1:0] mshr_ent_lost_i,
    input logic mshr_free_valid_i,
    input logic [MshrBits-1:0] mshr_free_idx_i,
    input logic [MshrCount-1:0] mshr_free_count_i,
    // Eviction buffer
    output logic [LineAddr-1:0] ev_lk_line_o,
    input logic ev_lk_hit_i,
    input logic [EvictBits-1:0] ev_lk_idx_i,
    input logic [Cfg.evict_entries-1:0] ev_gen_i,
    input dz_pkg::dz_state_e ev_lk_state_i,
    input logic ev_lk_committed_i,
    input logic [EvictCount-1:0] ev_free_count_i,
    input logic cmo_busy_i,
    input logic [LineAddr-1:0] cmo_line_i,
    // ACE master RACK
    output logic [LineAddr-1:0] rack_pend_line_o,
    input logic rack_pend_hit_i,
    // Decision
    output decision_t s2_dec_o,
    output logic [EvictBits-1:0] s2_ev_idx_o,
    output logic s2_mshr_gen_o,
    output logic s2_ev_gen_o
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;
  import dz_mshr_pkg::*;
  import dz_evict_pkg::*;

  logic [SetBits-1:0] s2_set;
  logic [TagBits-1:0] s2_tag;

  assign s2_set = s2_op_i.line[SetBits-1:0];
  assign s2_tag = s2_op_i.line[LineAddr-1:SetBits];

  // STAGES 1 AND 2: LOOKUPS AND COMPARE
  logic s2_mshr_hit_q;
  logic [MshrBits-1:0] s2_mshr_idx_q;
  logic [Ways-1:0] s2_rsv_q;
  logic s2_ev_hit_q;
  logic [EvictBits-1:0] s2_ev_idx_q;
  dz_state_e s2_ev_state_q;
  logic s2_ev_committed_q;
  logic s2_rack_hit_q;
  logic s2_smb_hit_q;
  logic s2_rq_hit_q;
  logic s2_rq_new_q;
  logic s2_rq_wait;
  logic s2_mshr_free;
  logic s2_ev_free;
  logic [Ways-1:0][TagBits-1:0] s2_tags;
  dz_state_e [Ways-1:0] s2_states;
  logic [Ways-1:0] s2_ue;
  logic [Ways-1:0] s2_ce;
  logic [Ways-1:0][TagBits-1:0] s2_alt_tags;
  dz_state_e [Ways-1:0] s2_alt_states;
  logic [Ways-1:0] s2_alt_ue;
  logic [Ways-1:0] s2_alt_ce;
  logic s2_hit;
  logic [WayBits-1:0] s2_hit_way;
  dz_state_e s2_hit_state;
  logic s2_unique;
  logic s2_shared;
  logic [WayBits-1:0] s2_victim_way;
  logic s2_victim_any;
  dz_state_e s2_victim_state;
  logic [TreeBits-1:0] s2_plru_next;
  logic [Ways-1:0] s2_cmo_way;
  logic [Ways-1:0] s2_fresh_way;
  logic [Ways-1:0] s2_keep_way;
  logic [Ways-1:0] s2_clean_way;
  logic s2_poisoned_set;
  logic [WayBits-1:0] s2_ue_way;
  logic s2_ue_any;
  logic [WayBits-1:0] s2_ce_way;
  logic s2_ce_any;

  dz_pipe_main_lookup #(
      .Cfg (Cfg),
      .op_t(op_t)
  ) u_lookup (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s1_valid_i         (s1_valid_i),
      .s1_op_i            (s1_op_i),
      .s2_valid_i         (s2_valid_i),
      .s2_op_i            (s2_op_i),
      .s3_tag_wr_i        (s3_tag_wr_i),
      .s3_set_i           (s3_set_i),
      .s3_tag_mask_i      (s3_tag_mask_i),
      .s3_tag_value_i     (s3_tag_value_i),
      .s3_tag_state_i     (s3_tag_state_i),
      .s4_tag_wr_i        (s4_tag_wr_i),
      .s4_set_i           (s4_set_i),
      .s4_tag_mask_i      (s4_tag_mask_i),
      .s4_tag_value_i     (s4_tag_value_i),
      .s4_tag_state_i     (s4_tag_state_i),
      .s3_plru_wr_i       (s3_plru_wr_i),
      .s3_plru_bits_i     (s3_plru_bits_i),
      .s3_mshr_alloc_i    (s3_mshr_alloc_i),
      .s3_mshr_release_i  (s3_mshr_release_i),
      .s3_ev_alloc_i      (s3_ev_alloc_i),
      .tag_rd_en_o        (tag_rd_en_o),
      .tag_rd_set_o       (tag_rd_set_o),
      .tag_rd_tag_i       (tag_rd_tag_i),
      .tag_rd_state_i     (tag_rd_state_i),
      .tag_rd_ue_i        (tag_rd_ue_i),
      .tag_rd_ce_i        (tag_rd_ce_i),
      .alt_rd_en_o        (alt_rd_en_o),
      .alt_rd_set_o       (alt_rd_set_o),
      .alt_rd_tag_i       (alt_rd_tag_i),
      .alt_rd_state_i     (alt_rd_state_i),
      .alt_rd_ce_i        (alt_rd_ce_i),
      .alt_rd_ue_i        (alt_rd_ue_i),
      .plru_rd_en_o       (plru_rd_en_o),
      .plru_rd_set_o      (plru_rd_set_o),
      .plru_rd_bits_i     (plru_rd_bits_i),
      .init_active_i      (init_active_i),
      .smb_lk_line_o      (smb_lk_line_o),
      .rq_lk_line_o       (rq_lk_line_o),
      .rq_lk_hit_i        (rq_lk_hit_i),
      .rq_lk_new_i        (rq_lk_new_i),
      .smb_lk_hit_i       (smb_lk_hit_i),
      .lock_valid_i       (lock_valid_i),
      .lock_line_i        (lock_line_i),
      .ev_keep_i          (ev_keep_i),
      .ev_line_i          (ev_line_i),
      .cmo_busy_i         (cmo_busy_i),
      .cmo_line_i         (cmo_line_i),
      .clean_pend_i       (clean_pend_i),
      .clean_line_i       (clean_line_i),
      .ev_clean_valid_i   (ev_clean_valid_i),
      .ev_clean_line_i    (ev_clean_line_i),
      .mshr_lk_line_o     (mshr_lk_line_o),
      .mshr_lk_hit_i      (mshr_lk_hit_i),
      .mshr_lk_idx_i      (mshr_lk_idx_i),
      .mshr_gen_i         (mshr_gen_i),
      .mshr_rsv_set_o     (mshr_rsv_set_o),
      .mshr_rsv_way_mask_i(mshr_rsv_way_mask_i),
      .mshr_free_valid_i  (mshr_free_valid_i),
      .ev_lk_line_o       (ev_lk_line_o),
      .ev_lk_hit_i        (ev_lk_hit_i),
      .ev_lk_idx_i        (ev_lk_idx_i),
      .ev_gen_i           (ev_gen_i),
      .ev_lk_state_i      (ev_lk_state_i),
      .ev_lk_committed_i  (ev_lk_committed_i),
      .ev_free_count_i    (ev_free_count_i),
      .rack_pend_line_o   (rack_pend_line_o),
      .rack_pend_hit_i    (rack_pend_hit_i),
      .s2_mshr_hit_o      (s2_mshr_hit_q),
      .s2_mshr_idx_o      (s2_mshr_idx_q),
      .s2_mshr_gen_o      (s2_mshr_gen_o),
      .s2_rsv_o           (s2_rsv_q),
      .s2_ev_hit_o        (s2_ev_hit_q),
      .s2_ev_idx_o        (s2_ev_idx_q),
      .s2_ev_gen_o        (s2_ev_gen_o),
      .s2_ev_state_o      (s2_ev_state_q),
      .s2_ev_committed_o  (s2_ev_committed_q),
      .s2_rack_hit_o      (s2_rack_hit_q),
      .s2_smb_hit_o       (s2_smb_hit_q),
      .s2_rq_hit_o        (s2_rq_hit_q),
      .s2_rq_new_o        (s2_rq_new_q),
      .s2_mshr_free_o     (s2_mshr_free),
      .s2_ev_free_o       (s2_ev_free),
      .s2_tags_o          (s2_tags),
      .s2_states_o        (s2_states),
      .s2_ue_o            (s2_ue),
      .s2_ce_o            (s2_ce),
      .s2_alt_tags_o      (s2_alt_tags),
      .s2_alt_states_o    (s2_alt_states),
      .s2_alt_ue_o        (s2_alt_ue),
      .s2_alt_ce_o        (s2_alt_ce),
      .s2_hit_o           (s2_hit),
      .s2_hit_way_o       (s2_hit_way),
      .s2_hit_state_o     (s2_hit_state),
      .s2_unique_o        (s2_unique),
      .s2_shared_o        (s2_shared),
      .s2_victim_way_o    (s2_victim_way),
      .s2_victim_any_o    (s2_victim_any),
      .s2_victim_state_o  (s2_victim_state),
      .s2_plru_next_o     (s2_plru_next),
      .s2_cmo_way_o       (s2_cmo_way),
      .s2_fresh_way_o     (s2_fresh_way),
      .s2_keep_way_o      (s2_keep_way),
      .s2_clean_way_o     (s2_clean_way),
      .s2_poisoned_set_o  (s2_poisoned_set),
      .s2_ue_way_o        (s2_ue_way),
      .s2_ue_any_o        (s2_ue_any),
      .s2_ce_way_o        (s2_ce_way),
      .s2_ce_any_o        (s2_ce_any)
  );

  function automatic logic [2:0] op_source(dz_mp_op_e op);
    case (op)
      DZ_MP_LOAD:                             return DZ_ES_LOAD;
      DZ_MP_SNOOP:                            return DZ_ES_SNOOP;
      DZ_MP_DRAIN, DZ_MP_AMO_RD, DZ_MP_AMO_WR: return DZ_ES_STORE;
      DZ_MP_CBO, DZ_MP_FLUSH:                 return DZ_ES_MAINT;
      DZ_MP_INSTALL:                          return DZ_ES_FILL;
      default:                                return DZ_ES_SCRUB;
    endcase
  endfunction

  // A prefetch leaves the specification's reserve of MSHRs free for demand misses
  logic s2_pf_mshr_ok;

  assign s2_pf_mshr_ok = mshr_free_count_i > MshrCount'(PfReserve + (s3_mshr_alloc_i ? 1 : 0));

  // Snoop answer from the array state and from an eviction entry
  logic [4:0] s2_snp_cr;
  dz_state_e s2_snp_state;
  logic [4:0] s2_ev_cr;
  dz_state_e s2_ev_next;

  dz_pipe_snoop_resp u_snoop_array (
      .snoop_i(s2_op_i.snoop),
      .state_i(s2_hit_state),
      .cr_o   (s2_snp_cr),
      .state_o(s2_snp_state)
  );

  // A snoop that passes dirtiness and keeps the line (CleanShared) writes its tag after the data
  // check. An uncorrectable word leaves the line dirty for its repair to poison, because the
  // interconnect writes no data that comes with Error.
  logic s2_snp_keep;

  assign s2_snp_keep = s2_snp_cr[CrPassDirty] && (s2_snp_state != DZ_STATE_I);

  // A line whose WriteClean has raised AWVALID cannot be written before the line is clean, so a
  // snoop acts on it at once as on the clean state that the B will leave
  dz_state_e s2_clean_state;
  logic [4:0] s2_cln_cr;
  dz_state_e s2_cln_state;

  assign s2_clean_state = (s2_hit_state == DZ_STATE_UD) ? DZ_STATE_UC :
                          (s2_hit_state == DZ_STATE_SD) ? DZ_STATE_SC : s2_hit_state;

  dz_pipe_snoop_resp u_snoop_clean (
      .snoop_i(s2_op_i.snoop),
      .state_i(s2_clean_state),
      .cr_o   (s2_cln_cr),
      .state_o(s2_cln_state)
  );

  dz_pipe_snoop_resp u_snoop_evict (
      .snoop_i(s2_op_i.snoop),
      .state_i(s2_ev_state_q),
      .cr_o   (s2_ev_cr),
      .state_o(s2_ev_next)
  );

  // STAGE 2: DECISION
  decision_t s2_dec;
  logic      s2_drain_victim;  // the drain claimed every bank
  logic      s2_load_skip;  // the replayed load claimed no bank
  logic      s2_zero_skip;  // the CBO_ZERO claimed no bank

  // Miss handling shared by loads, drains and atomics: MSHR allocation with a victim
  function automatic decision_t miss_path(decision_t base, logic want_unique, logic whole_line);
    decision_t dec;
    dec = base;
    // One transaction a line on the bus: no read while a CMO of the line is open
    if (cmo_busy_i && (cmo_line_i == s2_op_i.line)) begin
      dec.rsp_kind = DZ_SR_RETRY;
    end else if (s2_ev_hit_q) begin
      dec.rsp_kind = DZ_SR_EVICT;
      dec.rsp_wait = WaitBits'(s2_ev_idx_q);
    end else if (s2_mshr_hit_q) begin
      dec.rsp_kind = DZ_SR_MSHR;
      dec.rsp_wait = WaitBits'(s2_mshr_idx_q);
      if (want_unique) begin
        dec.mshr_cmd = 1'b1;
        dec.mshr_idx = s2_mshr_idx_q;
        dec.mshr_op  = (mshr_ent_op_i[s2_mshr_idx_q] == DZ_MSHR_READ_SHARED) ?
                       DZ_MSHR_CMD_SET_UPGRADE : DZ_MSHR_CMD_MERGE_STORE;
      end
    end else if (!s2_mshr_free) begin
      dec.rsp_kind = DZ_SR_RETRY;
      dec.wait_any = 1'b1;
    end else if (want_unique && s2_shared) begin
      // Upgrade in place, no victim. A CBO_ZERO needs no data, so it asks for MakeUnique.
      dec.mshr_cmd = 1'b1;
      dec.mshr_op  = DZ_MSHR_CMD_ALLOC;
      dec.mshr_idx = mshr_free_idx_i;
      dec.mshr_way = s2_hit_way;
      dec.mshr_req = whole_line ? DZ_MSHR_MAKE_UNIQUE : DZ_MSHR_CLEAN_UNIQUE;
      dec.rsp_kind = DZ_SR_MSHR;
      dec.rsp_wait = WaitBits'(mshr_free_idx_i);
    end else if (s2_poisoned_set) begin
      dec.rsp_kind  = DZ_SR_ERROR;
      dec.err_valid = 1'b1;
      dec.err_class = DZ_EC_POISON;
    end else if (!s2_victim_any || ((s2_victim_state != DZ_STATE_I) && !s2_ev_free)) begin
      // The end of a CMO, of a fresh fill's hold or of a line's turn to clean wakes no waiter
      // for a way, so a set held by one retries at once
      dec.rsp_kind = DZ_SR_RETRY;
      dec.wait_way = s2_victim_any || !(|(s2_cmo_way | s2_fresh_way | s2_clean_way));
    end else if ((s2_victim_state != DZ_STATE_I) &&
                 (((s2_op_i.op == DZ_MP_DRAIN) && !s2_drain_victim) ||
                  ((s2_op_i.op == DZ_MP_LOAD) && s2_load_skip) ||
                  ((s2_op_i.op == DZ_MP_CBO) && s2_zero_skip))) begin
      // Only the store banks were read: come back with the flag, which claims every bank
      dec.rsp_kind     = DZ_SR_RETRY;
      dec.victim_retry = 1'b1;
    end else begin
      dec.mshr_cmd = 1'b1;
      dec.mshr_op = DZ_MSHR_CMD_ALLOC;
      dec.mshr_idx = mshr_free_idx_i;
      dec.mshr_way = s2_victim_way;
      dec.mshr_req = whole_line ? DZ_MSHR_MAKE_UNIQUE :
                     want_unique ? DZ_MSHR_READ_UNIQUE : DZ_MSHR_READ_SHARED;
      dec.rsp_kind = DZ_SR_MSHR;
      dec.rsp_wait = WaitBits'(mshr_free_idx_i);
      if (s2_victim_state != DZ_STATE_I) begin
        dec.ev_alloc   = 1'b1;
        dec.ev_state   = s2_victim_state;
        dec.data_rd    = 1'b1;
        dec.data_way   = s2_victim_way;
        dec.data_banks = '1;
        dec.tag_wr     = 1'b1;
        dec.tag_mask   = Ways'(1) << s2_victim_way;
        dec.tag_value  = s2_tags[s2_victim_way];
        dec.tag_state  = DZ_STATE_I;
        dec.resv_clear = resv_valid_i && ({s2_tags[s2_victim_way], s2_set} == resv_line_i);
        // A dirty victim that reads uncorrectable stays and is poisoned by its repair
        dec.ue_cancel  = dz_state_dirty(s2_victim_state);
        dec.err_source = DZ_ES_WRITEBACK;
      end
    end
    return dec;
  endfunction

  logic s2_locked;
  logic s2_windowed;
  logic s2_clean_pend;

  always_comb begin
    s2_clean_pend = ev_clean_valid_i && (ev_clean_line_i == s2_op_i.line);
    for (int unsigned entry = 0; entry < EvictEntries; entry++) begin
      s2_clean_pend |= clean_pend_i[entry] && (clean_line_i[entry] == s2_op_i.line);
    end
  end

  assign s2_locked   = lock_valid_i && (lock_line_i == s2_op_i.line);
  assign s2_windowed = window_valid_i && (window_line_i == s2_op_i.line);

  logic [Banks-1:0] s2_store_banks;
  logic [Banks-1:0] s2_whole_banks;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      s2_store_banks[bank] = |smb_rd_mask_i[bank*WordBytes+:WordBytes];
      s2_whole_banks[bank] = &smb_rd_mask_i[bank*WordBytes+:WordBytes];
    end
  end

  // VICTIM FLAG OF STORE ENTRIES
  // A drain claims every bank only on a pass after one that met a valid victim, so drains that
  // hit leave the load pipe its banks. The flag stays while the entry retries.
  logic [Cfg.smb_entries-1:0] drain_victim_q;
  logic                       s2_victim_retry;

  assign s2_drain_victim = drain_victim_q[SmbBits'(s2_op_i.idx)];
  assign s2_victim_retry = s2_dec.victim_retry ||
                           (s2_drain_victim && (s2_dec.rsp_kind == DZ_SR_RETRY));

  // SKIP FLAG OF REPLAYED LOADS
  // A replayed load claims every bank when a victim can be read, but after a pass that found no
  // way to take it claims none until a pass meets a usable victim. Misses of one set that retry
  // for a way would otherwise take every bank from the load pipe on each pass, and the loads that
  // a fill woke could not reach the fresh line before its hold ends.
  logic [Cfg.replay_entries-1:0] load_skip_q;

  assign s2_load_skip = load_skip_q[RqBits'(s2_op_i.idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_skip_q <= '0;
    end else if (s2_valid_i && (s2_op_i.op == DZ_MP_LOAD)) begin
      load_skip_q[RqBits'(s2_op_i.idx)] <= (s2_dec.rsp_kind == DZ_SR_RETRY) &&
                                           !s2_dec.wait_any && !s2_dec.victim_retry;
    end
  end

  // The maintenance engine has one CBO in flight, so CBO_ZERO keeps a single flag of that kind
  logic zero_skip_q;

  assign s2_zero_skip = zero_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_skip_q <= 1'b0;
    end else if (s2_valid_i && (s2_op_i.op == DZ_MP_CBO) && (s2_op_i.cbo == DZ_ST_CBO_ZERO)) begin
      zero_skip_q <= (s2_dec.rsp_kind == DZ_SR_RETRY) && !s2_dec.wait_any &&
                     !s2_dec.victim_retry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_victim_q <= '0;
    end else if (s2_valid_i) begin
      if (s2_op_i.op == DZ_MP_DRAIN) begin
        drain_victim_q[SmbBits'(s2_op_i.idx)] <= s2_victim_retry;
      end
      if (s2_dec.smb_fill) begin
        drain_victim_q[s2_dec.smb_idx] <= 1'b0;
      end
    end
  end

  // Defaults of every operation
  decision_t s2_base;

  always_comb begin
    s2_base            = '0;
    s2_base.tag_value  = s2_tag;
    s2_base.plru_bits  = s2_plru_next;
    s2_base.data_way   = s2_hit_way;
    s2_base.rsp_kind   = DZ_SR_DONE;
    s2_base.err_source = op_source(s2_op_i.op);
  end

  // CBOs, flush steps, repairs and scrubs
  decision_t s2_maint_dec;
  logic      s2_maint_miss;

  dz_pipe_main_maint #(
      .Cfg       (Cfg),
      .op_t      (op_t),
      .decision_t(decision_t)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s2_valid_i       (s2_valid_i),
      .s2_op_i          (s2_op_i),
      .base_i           (s2_base),
      .s2_tags_i        (s2_tags),
      .s2_states_i      (s2_states),
      .s2_ue_i          (s2_ue),
      .s2_ce_i          (s2_ce),
      .tag_rd_syndrome_i(tag_rd_syndrome_i),
      .s2_alt_tags_i    (s2_alt_tags),
      .s2_alt_states_i  (s2_alt_states),
      .s2_alt_ue_i      (s2_alt_ue),
      .s2_alt_ce_i      (s2_alt_ce),
      .alt_rd_syndrome_i(alt_rd_syndrome_i),
      .s2_rsv_i         (s2_rsv_q),
      .s2_hit_i         (s2_hit),
      .s2_hit_way_i     (s2_hit_way),
      .s2_hit_state_i   (s2_hit_state),
      .s2_unique_i      (s2_unique),
      .s2_rq_hit_i      (s2_rq_wait),
      .s2_mshr_hit_i    (s2_mshr_hit_q),
      .s2_mshr_idx_i    (s2_mshr_idx_q),
      .s2_ev_hit_i      (s2_ev_hit_q),
      .s2_ev_idx_i      (s2_ev_idx_q),
      .s2_ev_free_i     (s2_ev_free),
      .s2_write_way_i   (s2_keep_way | s2_clean_way),
      .resv_valid_i     (resv_valid_i),
      .resv_line_i      (resv_line_i),
      .dec_o            (s2_maint_dec),
      .miss_o           (s2_maint_miss)
  );

  always_comb begin
    s2_dec = s2_base;
    case (s2_op_i.op)
      DZ_MP_INSTALL: begin
        s2_dec.rack     = 1'b1;
        s2_dec.mshr_cmd = 1'b1;
        s2_dec.mshr_idx = MshrBits'(s2_op_i.idx);
        s2_dec.mshr_op  = DZ_MSHR_CMD_FREE;
        if (s2_op_i.inst_err) begin
          // Dirty data that arrived with an error has no other owner: keep it poisoned
          s2_dec.mshr_done = 1'b1;
          if (dz_state_poisoned(s2_op_i.inst_state)) begin
            s2_dec.tag_wr    = 1'b1;
            s2_dec.tag_mask  = Ways'(1) << s2_op_i.way;
            s2_dec.tag_state = s2_op_i.inst_state;
          end
        end else if ((mshr_ent_op_i[s2_dec.mshr_idx] == DZ_MSHR_CLEAN_UNIQUE) &&
                     (mshr_ent_lost_i[s2_dec.mshr_idx] || !s2_hit)) begin
          // The Shared copy was taken while the upgrade was pending: fetch the line again
          s2_dec.mshr_op  = DZ_MSHR_CMD_REISSUE;
          s2_dec.mshr_req = DZ_MSHR_READ_UNIQUE;
        end else begin
          s2_dec.tag_wr   = 1'b1;
          s2_dec.tag_mask = Ways'(1) << s2_op_i.way;
          s2_dec.plru_wr  = 1'b1;
          if (mshr_ent_op_i[s2_dec.mshr_idx] == DZ_MSHR_CLEAN_UNIQUE) begin
            s2_dec.tag_state = dz_state_poisoned(s2_hit_state) ? DZ_STATE_PD :
                               dz_state_dirty(s2_hit_state) ? DZ_STATE_UD : DZ_STATE_UC;
          end else if (mshr_ent_op_i[s2_dec.mshr_idx] == DZ_MSHR_MAKE_UNIQUE) begin
            // The way holds the whole-line store entry, or the zero line of Zicboz, before any
            // snoop or load can see it
            s2_dec.tag_state  = DZ_STATE_UD;
            s2_dec.zero       = !smb_inst_hit_i;
            s2_dec.smb_fill   = smb_inst_hit_i;
            s2_dec.smb_idx    = smb_inst_idx_i;
            s2_dec.data_wr    = 1'b1;
            s2_dec.data_way   = s2_op_i.way;
            s2_dec.data_banks = '1;
          end else begin
            s2_dec.tag_state = s2_op_i.inst_state;
          end
          if (mshr_ent_upgrade_i[s2_dec.mshr_idx] && !dz_state_unique(
                  s2_op_i.inst_state
              ) && (mshr_ent_op_i[s2_dec.mshr_idx] == DZ_MSHR_READ_SHARED)) begin
            s2_dec.mshr_op  = DZ_MSHR_CMD_REISSUE;
            s2_dec.mshr_req = DZ_MSHR_CLEAN_UNIQUE;
          end else begin
            s2_dec.mshr_done = 1'b1;
          end
        end
      end

      DZ_MP_SNOOP: begin
        s2_dec.snp_cr = s2_snp_cr;
        if (s2_ev_hit_q && s2_hit && !s2_ev_committed_q) begin
          // The array copy of a WriteClean line is the owner: answer from it and cancel the write
          s2_dec.ev_snp = 1'b1;
          s2_dec.ev_snp_cmd = DZ_EVICT_SNP_CANCEL;
          s2_dec.snp_keep = s2_snp_keep;
          s2_dec.tag_wr = (s2_snp_state != s2_hit_state);
          s2_dec.tag_mask = Ways'(1) << s2_hit_way;
          s2_dec.tag_state = s2_snp_state;
          s2_dec.data_rd = s2_snp_cr[CrDataTransfer];
          s2_dec.data_banks = '1;
          s2_dec.resv_clear = resv_valid_i && (resv_line_i == s2_op_i.line) &&
              !dz_state_unique(s2_snp_state);
        end else if (s2_ev_hit_q && !s2_ev_committed_q) begin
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
        end else if (s2_rack_hit_q ||
                     (s2_mshr_hit_q && (mshr_ent_phase_i[s2_mshr_idx_q] >= DZ_MSHR_FIRST_BEAT))) begin
          s2_dec.rsp_retry = 1'b1;
        end else if (s2_locked) begin
          s2_dec.rsp_retry = 1'b1;
          s2_dec.snp_lock  = 1'b1;
        end else if (s2_windowed && s2_hit) begin
          s2_dec.rsp_retry   = 1'b1;
          s2_dec.window_held = 1'b1;
        end else if (s2_hit && (s2_ev_hit_q || s2_clean_pend)) begin
          // WriteClean in flight or its clean state still to be written: act on the clean state.
          // A committed entry holds the CR until its B.
          s2_dec.snp_cr = s2_cln_cr;
          s2_dec.tag_wr = (s2_cln_state != s2_hit_state);
          s2_dec.tag_mask = Ways'(1) << s2_hit_way;
          s2_dec.tag_state = s2_cln_state;
          s2_dec.data_rd = s2_cln_cr[CrDataTransfer];
          s2_dec.data_banks = '1;
          s2_dec.resv_clear = resv_valid_i && (resv_line_i == s2_op_i.line) &&
              !dz_state_unique(s2_cln_state);
          if (s2_ev_hit_q) begin
            s2_dec.rsp_kind = DZ_SR_EVICT;
            s2_dec.rsp_wait = WaitBits'(s2_ev_idx_q);
          end
        end else if (s2_ev_hit_q) begin
          // WriteBack or Evict with AWVALID raised: the line is Invalid here once its B arrives,
          // because a miss to it waits for the entry, so the CR is known and held until the B
          s2_dec.snp_cr   = '0;
          s2_dec.rsp_kind = DZ_SR_EVICT;
          s2_dec.rsp_wait = WaitBits'(s2_ev_idx_q);
        end else if (s2_hit) begin
          s2_dec.snp_keep = s2_snp_keep;
          s2_dec.tag_wr = (s2_snp_state != s2_hit_state);
          s2_dec.tag_mask = Ways'(1) << s2_hit_way;
          s2_dec.tag_state = s2_snp_state;
          s2_dec.data_rd = s2_snp_cr[CrDataTransfer];
          s2_dec.data_banks = '1;
          s2_dec.resv_clear = resv_valid_i && (resv_line_i == s2_op_i.line) &&
              !dz_state_unique(s2_snp_state);
          s2_dec.err_valid = dz_state_poisoned(s2_hit_state);
          s2_dec.err_class = DZ_EC_POISON;
          // An invalidated Shared copy under a pending upgrade must be fetched again
          if (s2_mshr_hit_q && (s2_snp_state == DZ_STATE_I)) begin
            s2_dec.mshr_cmd = 1'b1;
            s2_dec.mshr_op  = DZ_MSHR_CMD_MARK_LOST;
            s2_dec.mshr_idx = s2_mshr_idx_q;
          end
        end
      end

      DZ_MP_LOAD: begin
        if (s2_hit) begin
          s2_dec.rsp_kind = DZ_SR_DONE;
        end else begin
          // A load miss to a line with a buffered store fetches it Unique at once. A load that
          // meets a poisoned set is answered and logged by the load pipe. A load that waits for
          // an MSHR replays through the load pipe, because the install has written its line by
          // the time the MSHR is freed, and the main pipe stays free for the next miss.
          s2_dec = miss_path(s2_dec, s2_smb_hit_q, 1'b0);
          s2_dec.rsp_main  = (s2_dec.rsp_kind != DZ_SR_MSHR);
          s2_dec.err_valid = 1'b0;
        end
      end

      DZ_MP_DRAIN, DZ_MP_AMO_RD, DZ_MP_AMO_WR: begin
        // Stores wait while an older load of the line waits for replay, but a pending
        // ReadShared still learns that it must end Unique
        if (s2_rq_wait && !s2_locked && (s2_op_i.op == DZ_MP_DRAIN) && s2_mshr_hit_q) begin
          s2_dec.rsp_kind = DZ_SR_MSHR;
          s2_dec.rsp_wait = WaitBits'(s2_mshr_idx_q);
          s2_dec.mshr_cmd = 1'b1;
          s2_dec.mshr_idx = s2_mshr_idx_q;
          s2_dec.mshr_op  = (mshr_ent_op_i[s2_mshr_idx_q] == DZ_MSHR_READ_SHARED) ?
                            DZ_MSHR_CMD_SET_UPGRADE : DZ_MSHR_CMD_MERGE_STORE;
        end else if (((s2_locked || s2_rq_wait) && (s2_op_i.op == DZ_MP_DRAIN)) ||
                     (s2_rq_wait && (s2_op_i.op == DZ_MP_AMO_RD)) || s2_clean_pend) begin
          // The core port takes no load while an atomic runs, so a load of the line in the
          // replay queue is older, and the atomic must not write before it has read
          s2_dec.rsp_kind = DZ_SR_RETRY;
        end else if (s2_hit && s2_ev_hit_q) begin
          // A WriteClean of this line is in flight: writes wait for its B
          s2_dec.rsp_kind = DZ_SR_EVICT;
          s2_dec.rsp_wait = WaitBits'(s2_ev_idx_q);
        end else if ((s2_op_i.op == DZ_MP_AMO_WR) && (s2_op_i.at_kind == DZ_AT_SC) &&
                     !(resv_valid_i && (resv_line_i == s2_op_i.line) && s2_unique &&
                       (s2_hit_state != DZ_STATE_PD))) begin
          s2_dec.rsp_fail   = 1'b1;
          s2_dec.resv_clear = 1'b1;
        end else if ((s2_op_i.op != DZ_MP_DRAIN) && (s2_hit_state == DZ_STATE_PS)) begin
          // An atomic on a poisoned Shared line is answered without an upgrade
          s2_dec.rsp_kind  = DZ_SR_ERROR;
          s2_dec.err_valid = 1'b1;
          s2_dec.err_class = DZ_EC_POISON;
        end else if ((s2_op_i.op == DZ_MP_AMO_WR) && !s2_unique) begin
          // The line left between the halves of an AMO: start again from the read
          s2_dec.rsp_kind = DZ_SR_RETRY;
        end else if (s2_unique) begin
          s2_dec.plru_wr   = 1'b1;
          s2_dec.data_rd   = 1'b1;
          s2_dec.ue_cancel = (s2_hit_state != DZ_STATE_PD);
          s2_dec.err_valid = (s2_hit_state == DZ_STATE_PD);
          s2_dec.err_class = DZ_EC_POISON;
          if (s2_op_i.op == DZ_MP_DRAIN) begin
            // Whole words are written without a read
            s2_dec.data_rd    = (s2_store_banks & ~s2_whole_banks) != '0;
            s2_dec.data_banks = s2_store_banks;
            s2_dec.data_skip  = s2_whole_banks;
          end else begin
            s2_dec.data_banks = Banks'(1) << s2_op_i.bank;
          end
          if (s2_op_i.op != DZ_MP_AMO_RD) begin
            s2_dec.data_wr    = 1'b1;
            s2_dec.resv_clear = (s2_op_i.at_kind == DZ_AT_SC) && (s2_op_i.op == DZ_MP_AMO_WR);
            if (s2_hit_state == DZ_STATE_UC) begin
              s2_dec.tag_wr    = 1'b1;
              s2_dec.tag_mask  = Ways'(1) << s2_hit_way;
              s2_dec.tag_state = DZ_STATE_UD;
            end
          end
          if (s2_hit_state == DZ_STATE_PD && s2_op_i.op != DZ_MP_DRAIN) begin
            s2_dec.rsp_kind = DZ_SR_ERROR;
            s2_dec.data_wr  = 1'b0;
            s2_dec.tag_wr   = 1'b0;
          end
        end else begin
          // An entry that covers the whole line needs no data: MakeUnique. A poisoned Shared line
          // still takes CleanUnique, so that its drain logs the poison like any other store.
          s2_dec = miss_path(s2_dec, 1'b1, (s2_op_i.op == DZ_MP_DRAIN) && (&smb_rd_mask_i) &&
                                           !dz_state_poisoned(s2_hit_state));
        end
      end

      DZ_MP_CBO, DZ_MP_FLUSH, DZ_MP_SCRUB: begin
        s2_dec = s2_maint_dec;
        if (s2_maint_miss) begin
          s2_dec = miss_path(s2_dec, 1'b1, 1'b1);
        end
      end

      DZ_MP_INIT: begin
        s2_dec.tag_wr    = 1'b1;
        s2_dec.tag_mask  = '1;
        s2_dec.tag_value = '0;
        s2_dec.tag_state = DZ_STATE_I;
        s2_dec.plru_wr   = 1'b1;
        s2_dec.plru_bits = '0;
      end

      DZ_MP_TOUCH: begin
        s2_dec.plru_wr = 1'b1;
      end

      DZ_MP_PREFETCH: begin
        // Only an allocation is kept; every other outcome drops the prefetch. A line with a
        // buffered store is left to the store, which fetches it Unique. A set with an
        // uncorrectable tag may hold the line in that way, so nothing is fetched into it.
        if (!s2_hit && !s2_smb_hit_q && !s2_ue_any && s2_pf_mshr_ok) begin
          s2_dec = miss_path(s2_dec, 1'b0, 1'b0);
          if (!s2_dec.mshr_cmd || (s2_dec.mshr_op != DZ_MSHR_CMD_ALLOC)) begin
            s2_dec          = '0;
            s2_dec.rsp_kind = DZ_SR_DONE;
          end
        end
      end

      DZ_MP_CLEAN: begin
        if (s2_hit && ((s2_hit_state == DZ_STATE_UD) || (s2_hit_state == DZ_STATE_SD))) begin
          s2_dec.tag_wr    = 1'b1;
          s2_dec.tag_mask  = Ways'(1) << s2_hit_way;
          s2_dec.tag_state = (s2_hit_state == DZ_STATE_UD) ? DZ_STATE_UC : DZ_STATE_SC;
        end
      end

      default: begin
        s2_dec.rsp_kind = DZ_SR_DONE;
      end
    endcase

    // An operation that meets an uncorrectable tag in its set waits for the repair of that way,
    // because the way may hold its line. A correctable tag is used corrected and repaired.
    if (s2_ue_any && ((s2_op_i.op == DZ_MP_SNOOP) || (s2_op_i.op == DZ_MP_LOAD) ||
                      (s2_op_i.op == DZ_MP_DRAIN) || (s2_op_i.op == DZ_MP_AMO_RD) ||
                      (s2_op_i.op == DZ_MP_AMO_WR) || (s2_op_i.op == DZ_MP_CBO) ||
                      (s2_op_i.op == DZ_MP_FLUSH))) begin
      s2_dec            = '0;
      s2_dec.rsp_kind   = DZ_SR_RETRY;
      s2_dec.rsp_retry  = (s2_op_i.op == DZ_MP_SNOOP);
      s2_dec.rsp_main   = (s2_op_i.op == DZ_MP_LOAD);
      s2_dec.repair     = 1'b1;
      s2_dec.repair_way = s2_ue_way;
      s2_dec.err_source = op_source(s2_op_i.op);
    end else if (s2_ce_any && (s2_op_i.op != DZ_MP_SCRUB)) begin
      s2_dec.repair     = 1'b1;
      s2_dec.repair_way = s2_ce_way;
    end

    // A cancelled operation writes the tag of the way it read as it was
    s2_dec.tag_old = s2_states[s2_dec.data_way];

    // An operation whose tag depends on its data check writes it in stage 4. So that one write
    // port is enough, a tag write right behind a stage-4 write also goes to stage 4.
    s2_dec.tag_late = s2_dec.tag_wr &&
        (s2_dec.ue_cancel || s2_dec.scrub || s2_dec.snp_keep || s3_tag_late_i);
  end

  assign smb_rd_idx_o        = (s2_op_i.op == DZ_MP_INSTALL) ? smb_inst_idx_i : SmbBits'(s2_op_i.idx);

  // MAKEUNIQUE INSTALL OF A STORE ENTRY
  // Asked in stage 1, so that the store-merge buffer closes the entry to new stores before its
  // bytes are read in stage 2
  assign smb_inst_valid_o = s1_valid_i && (s1_op_i.op == DZ_MP_INSTALL) && !s1_op_i.inst_err &&
                            (mshr_ent_op_i[MshrBits'(s1_op_i.idx)] == DZ_MSHR_MAKE_UNIQUE);
  assign smb_inst_line_o  = s1_op_i.line;

  // OLDER LOADS OF THE LINE
  // A load entering the replay queue in the stage-1 cycle may be older than stores that merged
  // into the drained entry since. The replayed load reads the way again, so any drain that
  // writes the line waits for it, partial or whole.
  assign s2_rq_wait = s2_rq_hit_q || s2_rq_new_q;

  // STAGE-2 DATA READ
  // Stage 2 reads every way of the banks it claims, and stage 3 picks the way. The claim comes
  // from the operation and the lookups registered in stage 1, never from the tag compare, so no
  // data RAM pin waits for the tag RAM. A pass that can allocate with a valid victim claims
  // every bank, because the victim moves whole into the eviction buffer. A drain does so only
  // with its victim flag, and otherwise claims the banks of its partial words. The WriteClean
  // answer of this cycle is left out, because it arrives late and only turns a read into a retry.
  logic             s2_victim_read;
  logic             s2_snoop_data;
  logic [Banks-1:0] s2_claim;
  logic [ Ways-1:0] s2_read_ways;

  assign s2_victim_read = s2_mshr_free && !s2_mshr_hit_q && !s2_ev_hit_q;

  always_comb begin
    case (s2_op_i.snoop)
      AcSnoopReadOnce, AcSnoopReadClean, AcSnoopReadNotSharedDirty, AcSnoopReadShared,
      AcSnoopReadUnique, AcSnoopCleanShared, AcSnoopCleanInvalid: begin
        s2_snoop_data = 1'b1;
      end
      default: begin
        s2_snoop_data = 1'b0;
      end
    endcase
  end

  always_comb begin
    s2_claim     = '0;
    s2_read_ways = '1;
    case (s2_op_i.op)
      DZ_MP_SNOOP: begin
        s2_claim = {Banks{s2_snoop_data}};
      end
      DZ_MP_LOAD: begin
        s2_claim = {Banks{s2_victim_read && !s2_load_skip}};
      end
      DZ_MP_PREFETCH: begin
        s2_claim = {Banks{s2_victim_read && s2_pf_mshr_ok}};
      end
      DZ_MP_DRAIN: begin
        if (!s2_ev_hit_q && !s2_locked && !s2_rq_wait) begin
          s2_claim = (s2_store_banks & ~s2_whole_banks) |
                     {Banks{s2_victim_read && s2_drain_victim}};
        end
      end
      DZ_MP_AMO_RD: begin
        if (!s2_ev_hit_q && !s2_rq_wait) begin
          s2_claim = (Banks'(1) << s2_op_i.bank) | {Banks{s2_victim_read}};
        end
      end
      DZ_MP_AMO_WR: begin
        if (!s2_ev_hit_q) begin
          s2_claim = Banks'(1) << s2_op_i.bank;
        end
      end
      DZ_MP_CBO: begin
        if (s2_op_i.cbo == DZ_ST_CBO_ZERO) begin
          s2_claim = {Banks{s2_victim_read && !s2_zero_skip}};
        end else begin
          s2_claim = {Banks{!s2_mshr_hit_q && !s2_ev_hit_q}};
        end
      end
      DZ_MP_FLUSH, DZ_MP_SCRUB: begin
        s2_claim     = '1;
        s2_read_ways = Ways'(1) << s2_op_i.way;
      end
      default: begin
        s2_claim = '0;
      end
    endcase
  end

  assign data_rd_en_o        = s2_valid_i && (s2_claim != '0);
  assign data_rd_set_o       = s2_set;
  assign data_rd_way_mask_o  = s2_read_ways;
  assign data_rd_bank_mask_o = s2_claim;

  assign s2_dec_o        = s2_dec;
  assign s2_ev_idx_o     = s2_ev_idx_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_i && s2_dec.data_rd |-> data_rd_en_o &&
                   ((s2_dec.data_banks & ~s2_dec.data_skip & ~s2_claim) == '0) &&
                   s2_read_ways[s2_dec.data_way])
  else $error("dz_pipe_main_decide: data needed from a bank or way that was not read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_i && s2_dec.ev_alloc |-> (s2_claim == '1) && (s2_dec.data_skip == '0))
  else $error("dz_pipe_main_decide: victim moved from a pass that did not claim every bank");

  // A snoop acts on a line under a WriteClean as on its clean state, which holds only while no
  // write of the line lands before the clean state is written
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_i && s2_dec.data_wr && s2_hit |-> !s2_ev_hit_q && !s2_clean_pend)
  else $error("dz_pipe_main_decide: data written to a line whose WriteClean is not yet clean");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   smb_inst_hit_i |-> s2_valid_i && (s2_op_i.op == DZ_MP_INSTALL) &&
                                      s2_dec.smb_fill && (&smb_rd_mask_i))
  else $error("dz_pipe_main_decide: store entry held for an install that does not write it");
`endif

endmodule
