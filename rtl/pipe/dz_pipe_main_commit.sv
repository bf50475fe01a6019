// Main pipe stage 3: tag, PLRU and data writes, MSHR and eviction commands, and responses.
module dz_pipe_main_commit #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
    parameter type op_t = logic,
    parameter type decision_t = logic,
    localparam int unsigned Ways = Cfg.ways,
    localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned TreeBits = (1 << WayBits) - 1,
    localparam int unsigned SetBits = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned TagBits = dz_pkg::dz_tag_bits(Cfg),
    localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned PaBits = Cfg.pa_bits,
    localparam int unsigned LineBits = dz_pkg::dz_line_bits(Cfg),
    localparam int unsigned LineBytes = Cfg.line_bytes,
    localparam int unsigned LineWords = LineBits / 64,
    localparam int unsigned WordBits = Cfg.core_data_bits,
    localparam int unsigned WordBytes = WordBits / 8,
    localparam int unsigned EccWords = WordBits / 64,
    localparam int unsigned Banks = dz_pkg::dz_banks(Cfg),
    localparam int unsigned BankBits = dz_pkg::dz_bank_bits(Cfg),
    localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned SlotBits = dz_pkg::dz_log2(Cfg.snoop_entries),
    localparam int unsigned RqBits = dz_pkg::dz_log2(Cfg.replay_entries),
    localparam int unsigned SmbBits = dz_pkg::dz_log2(Cfg.smb_entries),
    localparam int unsigned WaitBits = dz_pkg::dz_log2(
        (Cfg.mshrs > Cfg.evict_entries) ? Cfg.mshrs : Cfg.evict_entries
    )
) (
    input logic clk_i,
    input logic rst_ni,
    // Decision of stage 2
    input logic s2_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t s2_op_i,  // operation kind only
    /* verilator lint_on UNUSEDSIGNAL */
    input decision_t s2_dec_i,
    input logic [EvictBits-1:0] s2_ev_idx_i,
    input logic s2_mshr_gen_i,  // generation of the MSHR found in stage 1
    input logic s2_ev_gen_i,  // generation of the eviction entry found in stage 1
    input logic [LineBits-1:0] smb_rd_data_i,
    input logic [LineBytes-1:0] smb_rd_mask_i,
    // Operation in stage 3; the rest of the record is left for synthesis to trim
    input logic s3_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t s3_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Stage-3 writes and resource changes seen by stage 2
    output logic s3_tag_wr_o,
    output logic [SetBits-1:0] s3_set_o,
    output logic [Ways-1:0] s3_tag_mask_o,
    output logic [TagBits-1:0] s3_tag_value_o,
    output dz_pkg::dz_state_e s3_tag_state_o,
    output logic s3_tag_late_o,
    output logic s4_tag_wr_o,
    output logic [SetBits-1:0] s4_set_o,
    output logic [Ways-1:0] s4_tag_mask_o,
    output logic [TagBits-1:0] s4_tag_value_o,
    output dz_pkg::dz_state_e s4_tag_state_o,
    output logic s3_plru_wr_o,
    output logic [TreeBits-1:0] s3_plru_bits_o,
    output logic s3_mshr_alloc_o,  // counted before the data check
    output logic s3_mshr_release_o,
    output logic s3_ev_alloc_o,  // counted before the data check
    // Tag and PLRU writes
    output logic tag_wr_en_o,
    output logic [SetBits-1:0] tag_wr_set_o,
    output logic [Ways-1:0] tag_wr_way_mask_o,
    output logic [TagBits-1:0] tag_wr_tag_o,
    output dz_pkg::dz_state_e tag_wr_state_o,
    output logic plru_wr_en_o,
    output logic [SetBits-1:0] plru_wr_set_o,
    output logic [TreeBits-1:0] plru_wr_bits_o,
    // Data array
    output logic [WayBits-1:0] data_rd_sel_way_o,
    input logic [Banks-1:0][WordBits-1:0] data_rd_data_i,
    input logic [Banks-1:0][EccWords-1:0] data_rd_poison_i,
    input logic [Banks-1:0][EccWords-1:0][7:0] data_rd_syndrome_i,
    input logic ecc_correct_i,
    output logic data_wr_valid_o,
    output logic [SetBits-1:0] data_wr_set_o,
    output logic [WayBits-1:0] data_wr_way_o,
    output logic [Banks-1:0] data_wr_bank_mask_o,
    output logic [Banks-1:0][WordBits-1:0] data_wr_data_o,
    output logic [Banks-1:0][EccWords-1:0] data_wr_poison_o,
    input logic data_wr_space_i,
    // MSHR file
    input logic mshr_free_valid_i,
    input logic [MshrBits-1:0] mshr_free_idx_i,
    output logic mshr_cmd_valid_o,
    output logic mshr_cmd_planned_o,  // before the data check, for the MSHR free count
    output dz_mshr_pkg::dz_mshr_cmd_e mshr_cmd_op_o,
    output logic [MshrBits-1:0] mshr_cmd_idx_o,
    output logic [LineAddr-1:0] mshr_cmd_line_o,
    output logic [WayBits-1:0] mshr_cmd_way_o,
    output dz_mshr_pkg::dz_mshr_op_e mshr_cmd_req_op_o,
    output logic mshr_cmd_store_o,
    output logic mshr_cmd_prefetch_o,
    output logic mshr_done_valid_o,
    output logic [MshrBits-1:0] mshr_done_idx_o,
    output logic mshr_done_err_o,
    output logic [LineAddr-1:0] mshr_done_line_o,
    output logic mshr_done_gen_o,
    output logic [Cfg.mshrs-1:0] mshr_gen_o,
    // Eviction buffer
    output logic ev_alloc_valid_o,
    output logic [LineAddr-1:0] ev_alloc_line_o,
    output dz_pkg::dz_state_e ev_alloc_state_o,
    output dz_evict_pkg::dz_evict_op_e ev_alloc_op_o,
    output logic [LineBits-1:0] ev_alloc_data_o,
    output logic [LineWords-1:0] ev_alloc_poison_o,
    output logic ev_alloc_keep_o,
    output logic ev_snp_valid_o,
    output logic [EvictBits-1:0] ev_snp_idx_o,
    output dz_evict_pkg::dz_evict_snp_e ev_snp_cmd_o,
    input logic [LineBits-1:0] ev_snp_data_i,
    input logic [EvictBits-1:0] ev_alloc_idx_i,
    input logic evict_notify_i,
    input logic ev_done_valid_i,
    input logic [EvictBits-1:0] ev_done_idx_i,
    output logic ev_done_gen_o,
    output logic [Cfg.evict_entries-1:0] ev_gen_o,
    // ACE master RACK
    output logic rack_push_o,
    output logic [LineAddr-1:0] rack_line_o,
    // Snoop response
    output logic snp_rsp_valid_o,
    output logic [SlotBits-1:0] snp_rsp_slot_o,
    output logic snp_rsp_retry_o,
    output logic [4:0] snp_rsp_cr_o,
    output logic [LineBits-1:0] snp_rsp_data_o,
    output logic snp_rsp_park_o,  // CR held until the B of an eviction entry
    output logic [EvictBits-1:0] snp_rsp_park_idx_o,
    output logic snp_rsp_park_gen_o,
    output logic snp_rsp_lock_o,  // retried until the atomic on the line is done
    output logic snp_rsp_window_o,  // retried until the LR window ends
    // Replayed load result
    output logic rq_upd_valid_o,
    output logic [RqBits-1:0] rq_upd_idx_o,
    output logic [2:0] rq_upd_cond_o,
    output logic [WaitBits-1:0] rq_upd_wait_idx_o,
    output logic rq_upd_wait_gen_o,
    output logic rq_upd_main_o,
    // Store-merge buffer result
    output logic smb_upd_valid_o,
    output logic [SmbBits-1:0] smb_upd_idx_o,
    output dz_pipe_pkg::dz_sr_kind_e smb_upd_kind_o,
    output logic [MshrBits-1:0] smb_upd_mshr_o,
    output logic smb_upd_gen_o,
    // Atomics result
    output logic at_rsp_valid_o,
    output dz_pipe_pkg::dz_sr_kind_e at_rsp_kind_o,
    output logic [MshrBits-1:0] at_rsp_mshr_o,
    output logic at_rsp_gen_o,
    output logic at_rsp_fail_o,
    output logic [WordBits-1:0] at_rsp_data_o,
    output logic at_rsp_poison_o,
    output logic resv_clear_o,
    output logic window_held_o,
    // Maintenance result
    output logic mt_rsp_valid_o,
    output logic mt_rsp_bcast_o,
    output dz_pipe_pkg::dz_sr_kind_e mt_rsp_kind_o,
    output logic [WaitBits-1:0] mt_rsp_wait_o,
    output logic mt_rsp_gen_o,
    // Repair of one way of this set, and error events
    output logic repair_valid_o,
    output logic [SetBits-1:0] repair_set_o,
    output logic [WayBits-1:0] repair_way_o,
    output logic [2:0] repair_source_o,
    output logic [1:0] err_valid_o,
    output logic [1:0][2:0] err_class_o,
    output logic [1:0][2:0] err_source_o,
    output logic [1:0][PaBits-1:0] err_addr_o,
    output logic [1:0][15:0] err_syndrome_o
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;
  import dz_mshr_pkg::*;
  import dz_evict_pkg::*;

  // STAGE 3: WRITES AND RESPONSES
  assign s3_set_o = s3_op_i.line[SetBits-1:0];

  decision_t                 s3_dec_q;
  logic      [EvictBits-1:0] s3_ev_idx_q;
  logic                      s3_mshr_gen_q;
  logic                      s3_ev_gen_q;
  logic      [ LineBits-1:0] s3_smb_data_q;
  logic      [LineBytes-1:0] s3_smb_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_dec_q      <= '0;
      s3_ev_idx_q   <= '0;
      s3_mshr_gen_q <= 1'b0;
      s3_ev_gen_q   <= 1'b0;
      s3_smb_data_q <= '0;
      s3_smb_mask_q <= '0;
    end else begin
      s3_dec_q <= s2_valid_i ? s2_dec_i : '0;
      if (s2_valid_i) begin
        s3_ev_idx_q   <= s2_ev_idx_i;
        s3_mshr_gen_q <= s2_mshr_gen_i;
        s3_ev_gen_q   <= s2_ev_gen_i;
      end
      // The entry is closed while it is in the pipe, so its bytes can be taken in stage 2
      if (s2_valid_i && ((s2_op_i.op == DZ_MP_DRAIN) || s2_dec_i.smb_fill)) begin
        s3_smb_data_q <= smb_rd_data_i;
        s3_smb_mask_q <= smb_rd_mask_i;
      end
    end
  end

  // The victim flag of a drain is kept in stage 2
  logic unused_victim_retry;
  assign unused_victim_retry = s3_dec_q.victim_retry;

  // DATA ERRORS OF THE STAGE-3 READ
  // Only the banks read in stage 2 are looked at. An operation marked ue_cancel that finds an
  // error in a line not yet poisoned has no effect and is retried after the repair it posts. A
  // correctable word cancels it only while corrections are written back, or it would never end.
  logic [LineWords-1:0] s3_word_ue;
  logic [LineWords-1:0] s3_word_ce;
  logic                 s3_ue;
  logic                 s3_ce;
  logic                 s3_cancel;
  logic                 s3_snp_restore;  // a kept dirty line goes back to its state
  logic                 s3_scrub_ue;
  logic                 s3_scrub_fix;
  logic                 s3_scrub_inval;
  dz_sr_kind_e          s3_kind;

  always_comb begin
    for (int unsigned word = 0; word < LineWords; word++) begin
      logic read;
      read = s3_dec_q.data_rd && s3_dec_q.data_banks[word/EccWords] &&
             !s3_dec_q.data_skip[word/EccWords];
      s3_word_ue[word] = read && data_rd_poison_i[word/EccWords][word%EccWords];
      s3_word_ce[word] = read && !data_rd_poison_i[word/EccWords][word%EccWords] &&
                         (data_rd_syndrome_i[word/EccWords][word%EccWords] != '0);
    end
  end

  assign s3_ue = (s3_word_ue != '0);
  assign s3_ce = (s3_word_ce != '0);
  assign s3_cancel = s3_valid_i && s3_dec_q.ue_cancel && (s3_ue || (s3_ce && ecc_correct_i));
  assign s3_snp_restore = s3_valid_i && s3_dec_q.snp_keep && s3_ue;
  assign s3_scrub_ue = s3_valid_i && s3_dec_q.scrub && s3_ue;
  assign s3_scrub_fix = s3_valid_i && s3_dec_q.scrub && !s3_ue && s3_ce && ecc_correct_i;
  assign s3_scrub_inval = s3_scrub_ue && !dz_state_dirty(s3_dec_q.tag_state);
  assign s3_kind = s3_cancel ? DZ_SR_RETRY : s3_dec_q.rsp_kind;

  // Nothing decoded from the data read reaches a RAM pin in this cycle. A cancelled operation
  // writes the way's old state back, and a scrub that reads its line always writes the tag,
  // which invalidates a clean line and poisons a dirty one when a word is uncorrectable. Poisoned
  // lines keep Shared or Unique. These states are registered and written in stage 4.
  assign s3_tag_wr_o = s3_valid_i && s3_dec_q.tag_wr;
  assign s3_tag_late_o = s3_tag_wr_o && s3_dec_q.tag_late;
  assign s3_tag_mask_o = s3_dec_q.tag_mask;
  assign s3_tag_value_o = s3_dec_q.tag_value;
  assign s3_tag_state_o = (s3_cancel || s3_snp_restore) ? s3_dec_q.tag_old :
                          !s3_scrub_ue ? s3_dec_q.tag_state :
                          s3_scrub_inval ? DZ_STATE_I :
                          dz_state_unique(s3_dec_q.tag_state) ? DZ_STATE_PD : DZ_STATE_PS;
  assign s3_plru_wr_o = s3_valid_i && s3_dec_q.plru_wr;
  assign s3_plru_bits_o = s3_dec_q.plru_bits;

  // Stage 2 counts this cycle's allocations as taken even when the data check cancels them, so its
  // victim read does not wait for the decode. A miss that then found no MSHR waits for any free
  // MSHR, and the replay queue wakes such a waiter while an MSHR is free. A miss that found no
  // eviction entry would wait for an event that the cancel never sends, so it retries instead.
  logic s3_ev_take;
  logic s3_ev_cancel_q;  // the operation ahead gave its eviction entry back

  assign s3_mshr_alloc_o = s3_valid_i && s3_dec_q.mshr_cmd && (s3_dec_q.mshr_op == DZ_MSHR_CMD_ALLOC);
  assign s3_mshr_release_o = s3_valid_i && s3_dec_q.mshr_cmd && (s3_dec_q.mshr_op == DZ_MSHR_CMD_FREE);
  assign s3_ev_alloc_o = s3_valid_i && s3_dec_q.ev_alloc;
  assign s3_ev_take = s3_ev_alloc_o && !s3_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_ev_cancel_q <= 1'b0;
    end else begin
      s3_ev_cancel_q <= s3_ev_alloc_o && s3_cancel;
    end
  end

  // The MSHR file allocates its registered free index of this cycle, which can differ from the
  // one seen in stage 2 when another entry was freed in between
  logic [MshrBits-1:0] s3_mshr_idx;
  logic [WaitBits-1:0] s3_wait;

  assign s3_mshr_idx = (s3_dec_q.mshr_op == DZ_MSHR_CMD_ALLOC) ? mshr_free_idx_i : s3_dec_q.mshr_idx;
  assign s3_wait     = (s3_dec_q.mshr_cmd && (s3_dec_q.mshr_op == DZ_MSHR_CMD_ALLOC)) ?
                       WaitBits'(mshr_free_idx_i) : s3_dec_q.rsp_wait;

  // WAKE-UP GENERATIONS
  // Each MSHR and eviction entry has a generation bit that flips when the entry completes. A
  // waiter is told the index and generation it waits for, and the completion carries both, so a
  // freed index that is taken again within a waiter's lookup window never wakes it.
  logic [        Cfg.mshrs-1:0] mshr_gen_q;
  logic [Cfg.evict_entries-1:0] ev_gen_q;
  logic                         s3_alloc_gen;
  logic                         s3_ev_alloc_gen;
  logic                         s3_wait_gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_gen_q <= '0;
      ev_gen_q   <= '0;
    end else begin
      if (mshr_done_valid_o) begin
        mshr_gen_q[mshr_done_idx_o] <= !mshr_gen_q[mshr_done_idx_o];
      end
      if (ev_done_valid_i) begin
        ev_gen_q[ev_done_idx_i] <= !ev_gen_q[ev_done_idx_i];
      end
    end
  end

  // An eviction entry can be taken again in the cycle its completion is reported
  assign s3_alloc_gen    = mshr_gen_q[mshr_free_idx_i];
  assign s3_ev_alloc_gen = ev_gen_q[ev_alloc_idx_i] ^
                           (ev_done_valid_i && (ev_done_idx_i == ev_alloc_idx_i));
  assign s3_wait_gen     = (s3_dec_q.mshr_cmd && (s3_dec_q.mshr_op == DZ_MSHR_CMD_ALLOC)) ?
                           s3_alloc_gen : (s3_kind == DZ_SR_EVICT) ? s3_ev_gen_q : s3_mshr_gen_q;

  assign mshr_gen_o      = mshr_gen_q;
  assign ev_gen_o        = ev_gen_q;
  assign mshr_done_gen_o = mshr_gen_q[mshr_done_idx_o];
  assign ev_done_gen_o   = ev_gen_q[ev_done_idx_i];

  // STAGE 4: LATE TAG WRITES
  logic                s4_tag_wr_q;
  logic [SetBits-1:0]  s4_set_q;
  logic [   Ways-1:0]  s4_tag_mask_q;
  logic [TagBits-1:0]  s4_tag_value_q;
  dz_state_e           s4_tag_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_tag_wr_q    <= 1'b0;
      s4_set_q       <= '0;
      s4_tag_mask_q  <= '0;
      s4_tag_value_q <= '0;
      s4_tag_state_q <= DZ_STATE_I;
    end else begin
      s4_tag_wr_q <= s3_tag_late_o;
      if (s3_tag_late_o) begin
        s4_set_q       <= s3_set_o;
        s4_tag_mask_q  <= s3_tag_mask_o;
        s4_tag_value_q <= s3_tag_value_o;
        s4_tag_state_q <= s3_tag_state_o;
      end
    end
  end

  assign s4_tag_wr_o    = s4_tag_wr_q;
  assign s4_set_o       = s4_set_q;
  assign s4_tag_mask_o  = s4_tag_mask_q;
  assign s4_tag_value_o = s4_tag_value_q;
  assign s4_tag_state_o = s4_tag_state_q;

  // Both tag copies take either the stage-3 write, whose state is never changed by the data
  // check, or the stage-4 write. Stage 2 moves a write behind a stage-4 one to stage 4 too.
  assign tag_wr_en_o = (s3_tag_wr_o && !s3_dec_q.tag_late) || s4_tag_wr_q;
  assign tag_wr_set_o = s4_tag_wr_q ? s4_set_q : s3_set_o;
  assign tag_wr_way_mask_o = s4_tag_wr_q ? s4_tag_mask_q : s3_tag_mask_o;
  assign tag_wr_tag_o = s4_tag_wr_q ? s4_tag_value_q : s3_tag_value_o;
  assign tag_wr_state_o = s4_tag_wr_q ? s4_tag_state_q : s3_dec_q.tag_state;
  assign plru_wr_en_o = s3_plru_wr_o;
  assign plru_wr_set_o = s3_set_o;
  assign plru_wr_bits_o = s3_plru_bits_o;

  // Store bytes over the corrected line; a partly written poisoned word stays poisoned
  logic [ LineBits-1:0] s3_wr_bytes;
  logic [LineBytes-1:0] s3_wr_mask;
  logic [ LineBits-1:0] s3_rd_line;
  logic [LineWords-1:0] s3_rd_poison;

  always_comb begin
    s3_rd_line   = data_rd_data_i;
    s3_rd_poison = data_rd_poison_i;
    if ((s3_op_i.op == DZ_MP_DRAIN) || s3_dec_q.smb_fill) begin
      s3_wr_bytes = s3_smb_data_q;
      s3_wr_mask  = s3_smb_mask_q;
    end else if (s3_dec_q.zero) begin
      s3_wr_bytes = '0;
      s3_wr_mask  = '1;
    end else if (s3_op_i.op == DZ_MP_SCRUB) begin
      s3_wr_bytes = '0;
      s3_wr_mask  = '0;
    end else begin
      s3_wr_bytes = '0;
      s3_wr_mask  = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        s3_wr_bytes[bank*WordBits+:WordBits] = s3_op_i.wdata;
        if (BankBits'(bank) == s3_op_i.bank) begin
          s3_wr_mask[bank*WordBytes+:WordBytes] = s3_op_i.wmask;
        end
      end
    end
  end

  always_comb begin
    logic [ LineBits-1:0] merged;
    logic [LineWords-1:0] poison;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      merged[byte_index*8+:8] = s3_wr_mask[byte_index] ? s3_wr_bytes[byte_index*8+:8] :
                                s3_rd_line[byte_index*8+:8];
    end
    for (int unsigned word = 0; word < LineWords; word++) begin
      poison[word] = s3_rd_poison[word] && !(&s3_wr_mask[word*8+:8]);
    end
    data_wr_data_o   = merged;
    data_wr_poison_o = poison;
  end

  // Stage 2 read every way of its banks, and the registered way picks the word
  assign data_rd_sel_way_o = s3_dec_q.data_way;

  assign data_wr_valid_o = s3_valid_i && ((s3_dec_q.data_wr && !s3_cancel) || s3_scrub_fix);
  assign data_wr_set_o = s3_set_o;
  assign data_wr_way_o = s3_dec_q.data_way;
  assign data_wr_bank_mask_o = s3_dec_q.data_banks;

  // MSHR commands
  assign mshr_cmd_valid_o = s3_valid_i && s3_dec_q.mshr_cmd && !s3_cancel;
  assign mshr_cmd_planned_o = s3_valid_i && s3_dec_q.mshr_cmd;
  assign mshr_cmd_op_o = s3_dec_q.mshr_op;
  assign mshr_cmd_idx_o = s3_mshr_idx;
  assign mshr_cmd_line_o = s3_op_i.line;
  assign mshr_cmd_way_o = s3_dec_q.mshr_way;
  assign mshr_cmd_req_op_o = s3_dec_q.mshr_req;
  assign mshr_cmd_store_o = (s3_op_i.op != DZ_MP_LOAD) && (s3_op_i.op != DZ_MP_PREFETCH);
  assign mshr_cmd_prefetch_o = (s3_op_i.op == DZ_MP_PREFETCH);
  assign mshr_done_valid_o = s3_valid_i && s3_dec_q.mshr_done;
  assign mshr_done_idx_o = s3_dec_q.mshr_idx;
  assign mshr_done_err_o = s3_op_i.inst_err;
  assign mshr_done_line_o = s3_op_i.line;
  assign rack_push_o = s3_valid_i && s3_dec_q.rack;
  assign rack_line_o = s3_op_i.line;

  // Victim to the eviction buffer; a clean victim is dropped when Evict messages are off
  assign ev_alloc_valid_o = s3_ev_take && (dz_state_dirty(s3_dec_q.ev_state) || evict_notify_i);
  assign ev_alloc_line_o = {s3_dec_q.tag_value, s3_set_o};
  assign ev_alloc_state_o = s3_dec_q.ev_state;
  assign ev_alloc_op_o = s3_dec_q.ev_keep ? DZ_EVICT_WRITE_CLEAN : dz_state_dirty(
      s3_dec_q.ev_state
  ) ? DZ_EVICT_WRITE_BACK : DZ_EVICT_EVICT;
  assign ev_alloc_data_o = s3_rd_line;
  assign ev_alloc_poison_o = s3_rd_poison;
  assign ev_alloc_keep_o = s3_dec_q.ev_keep;
  assign ev_snp_valid_o = s3_valid_i && s3_dec_q.ev_snp;
  assign ev_snp_idx_o = s3_ev_idx_q;
  assign ev_snp_cmd_o = s3_dec_q.ev_snp_cmd;

  // Snoop response; a poisoned word in the transferred line sets Error, and a kept line keeps
  // its dirtiness
  logic s3_snp;

  assign s3_snp          = s3_valid_i && (s3_op_i.op == DZ_MP_SNOOP);
  assign snp_rsp_valid_o = s3_snp;
  assign snp_rsp_slot_o  = SlotBits'(s3_op_i.idx);
  assign snp_rsp_retry_o = s3_dec_q.rsp_retry;
  assign snp_rsp_data_o  = s3_dec_q.snp_from_evict ? ev_snp_data_i : s3_rd_line;
  assign snp_rsp_park_o     = s3_snp && (s3_kind == DZ_SR_EVICT);
  assign snp_rsp_park_idx_o = EvictBits'(s3_wait);
  assign snp_rsp_park_gen_o = s3_wait_gen;
  assign snp_rsp_lock_o     = s3_dec_q.snp_lock;
  assign snp_rsp_window_o   = s3_dec_q.window_held;

  always_comb begin
    snp_rsp_cr_o = s3_dec_q.snp_cr;
    if (s3_dec_q.data_rd && (s3_rd_poison != '0)) begin
      snp_rsp_cr_o[CrError] = 1'b1;
    end
    if (s3_snp_restore) begin
      snp_rsp_cr_o[CrPassDirty] = 1'b0;
    end
  end

  // Replayed load result
  always_comb begin
    rq_upd_valid_o    = s3_valid_i && (s3_op_i.op == DZ_MP_LOAD);
    rq_upd_idx_o      = RqBits'(s3_op_i.idx);
    rq_upd_main_o     = s3_dec_q.rsp_main;
    rq_upd_wait_idx_o = s3_wait;
    rq_upd_wait_gen_o = s3_wait_gen;
    case (s3_kind)
      DZ_SR_MSHR:  rq_upd_cond_o = DZ_RQ_MSHR;
      DZ_SR_EVICT: rq_upd_cond_o = DZ_RQ_EVICT;
      DZ_SR_RETRY: begin
        rq_upd_cond_o = s3_dec_q.wait_any ? DZ_RQ_ANY_MSHR :
                        (s3_dec_q.wait_way && !s3_ev_cancel_q) ? DZ_RQ_WAY : DZ_RQ_READY;
      end
      default: begin
        rq_upd_cond_o = DZ_RQ_READY;
        rq_upd_main_o = 1'b0;
      end
    endcase
  end

  // Store-side results
  assign smb_upd_valid_o = s3_valid_i && ((s3_op_i.op == DZ_MP_DRAIN) || s3_dec_q.smb_fill);
  assign smb_upd_idx_o   = s3_dec_q.smb_fill ? s3_dec_q.smb_idx : SmbBits'(s3_op_i.idx);
  assign smb_upd_kind_o  = s3_kind;
  assign smb_upd_mshr_o  = MshrBits'(s3_wait);
  assign smb_upd_gen_o   = s3_wait_gen;

  logic [WordBits-1:0] s3_at_word;
  logic [EccWords-1:0] s3_at_poison;

  assign s3_at_word = data_rd_data_i[s3_op_i.bank];
  assign s3_at_poison = data_rd_poison_i[s3_op_i.bank];

  assign at_rsp_valid_o  = s3_valid_i && ((s3_op_i.op == DZ_MP_AMO_RD) ||
                                          (s3_op_i.op == DZ_MP_AMO_WR));
  assign at_rsp_kind_o = s3_kind;
  assign at_rsp_mshr_o = MshrBits'(s3_wait);
  assign at_rsp_gen_o = s3_wait_gen;
  assign at_rsp_fail_o = s3_dec_q.rsp_fail;
  assign at_rsp_data_o = s3_at_word;
  assign at_rsp_poison_o = |s3_at_poison;
  assign resv_clear_o = s3_valid_i && s3_dec_q.resv_clear && !s3_cancel &&
                        (!s3_dec_q.scrub || s3_scrub_inval);
  assign window_held_o = s3_valid_i && s3_dec_q.window_held;

  assign mt_rsp_valid_o = s3_valid_i && ((s3_op_i.op == DZ_MP_INIT) || (s3_op_i.op == DZ_MP_CBO) ||
                                         (s3_op_i.op == DZ_MP_FLUSH));
  // A flush that wrote a line back tells the engine which entry to wait for. A clean line
  // dropped with Evict notifications off has no entry to wait for.
  always_comb begin
    if ((s3_op_i.op == DZ_MP_FLUSH) && s3_ev_take) begin
      mt_rsp_kind_o = DZ_SR_EVICT;
    end else if ((s3_kind == DZ_SR_EVICT) && s3_ev_take && !ev_alloc_valid_o) begin
      mt_rsp_kind_o = DZ_SR_DONE;
    end else begin
      mt_rsp_kind_o = s3_kind;
    end
  end
  // A CBO_ZERO miss that moves a victim out waits for its MSHR, not for the victim's entry
  logic mt_ev_wait;

  assign mt_ev_wait = s3_dec_q.ev_alloc && (mt_rsp_kind_o == DZ_SR_EVICT);
  assign mt_rsp_wait_o = mt_ev_wait ? WaitBits'(ev_alloc_idx_i) : s3_wait;
  assign mt_rsp_gen_o = mt_ev_wait ? s3_ev_alloc_gen : s3_wait_gen;
  assign mt_rsp_bcast_o = s3_dec_q.bcast;

  // REPAIRS AND ERROR EVENTS
  localparam int unsigned WordIndexBits = (LineWords > 1) ? $clog2(LineWords) : 1;

  // An access posts a repair of the way whose tag or data had an error, and the repair, which
  // reads both tag copies and the whole line, is the one that logs it
  assign repair_valid_o = s3_valid_i && (s3_dec_q.repair ||
                                         (!s3_dec_q.scrub && (s3_ue || s3_ce)));
  assign repair_set_o = s3_set_o;
  assign repair_way_o = s3_dec_q.repair ? s3_dec_q.repair_way : s3_dec_q.data_way;
  assign repair_source_o = s3_dec_q.err_source;

  logic [ LineWords-1:0][7:0] s3_syndromes;
  logic [ LineWords-1:0] s3_err_word_vec;
  logic [ WordIndexBits-1:0] s3_err_word;
  logic [  PaBits-1:0] s3_line_addr;

  // The first uncorrectable word is logged, else the first correctable one
  assign s3_syndromes = data_rd_syndrome_i;
  assign s3_err_word_vec = s3_ue ? s3_word_ue : s3_word_ce;

  always_comb begin
    s3_err_word = '0;
    for (int word = LineWords - 1; word >= 0; word--) begin
      if (s3_err_word_vec[word]) begin
        s3_err_word = WordIndexBits'(word);
      end
    end
  end

  assign s3_line_addr = PaBits'({s3_dec_q.tag_value, s3_set_o}) << $clog2(LineBytes);

  always_comb begin
    err_valid_o[0]    = s3_valid_i && s3_dec_q.err_valid && !s3_cancel;
    err_class_o[0]    = s3_dec_q.err_class;
    err_source_o[0]   = s3_dec_q.err_source;
    err_addr_o[0]     = s3_line_addr;
    err_syndrome_o[0] = 16'(s3_dec_q.err_syndrome);
    err_valid_o[1]    = s3_valid_i && s3_dec_q.scrub && (s3_ue || s3_ce);
    err_class_o[1]    = s3_ue ? DZ_EC_UE_DATA : DZ_EC_CE_DATA;
    err_source_o[1]   = s3_dec_q.err_source;
    err_addr_o[1]     = s3_line_addr | (PaBits'(s3_err_word) << 3);
    err_syndrome_o[1] = 16'(s3_syndromes[s3_err_word]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_cmd_planned_o && (mshr_cmd_op_o == DZ_MSHR_CMD_ALLOC) |-> mshr_free_valid_i)
  else $error("dz_pipe_main_commit: MSHR allocation without a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(s4_tag_wr_q && s3_tag_wr_o && !s3_dec_q.tag_late))
  else $error("dz_pipe_main_commit: stage-3 and stage-4 tag writes in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_tag_wr_o && !s3_dec_q.tag_late |-> (s3_tag_state_o == s3_dec_q.tag_state))
  else $error("dz_pipe_main_commit: the data check changed a tag written in stage 3");

  // Dirty data that leaves with Error is written nowhere, so the line must leave with it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_rsp_valid_o && !snp_rsp_retry_o && !s3_dec_q.snp_from_evict &&
                   snp_rsp_cr_o[CrPassDirty] && snp_rsp_cr_o[CrError] |->
                   s3_dec_q.tag_wr && (s3_tag_state_o == DZ_STATE_I))
  else $error("dz_pipe_main_commit: snoop passed dirty data with Error and kept the line");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ev_alloc_valid_o |-> (ev_alloc_poison_o == '0))
  else $error("dz_pipe_main_commit: poisoned victim sent to the eviction buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) data_wr_valid_o |-> $past(
      data_wr_space_i, 3
  ))
  else $error("dz_pipe_main_commit: data write issued without queue space");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_cmd_valid_o && mshr_cmd_prefetch_o |->
                   (mshr_cmd_op_o == DZ_MSHR_CMD_ALLOC) && (mshr_cmd_req_op_o == DZ_MSHR_READ_SHARED))
  else $error("dz_pipe_main_commit: prefetch with a command other than a ReadShared allocation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_valid_i && (s3_op_i.op == DZ_MP_PREFETCH) |->
                   !s3_dec_q.tag_wr && !s3_dec_q.data_wr && !s3_dec_q.ev_snp && !s3_dec_q.resv_clear ||
                   s3_dec_q.mshr_cmd)
  else $error("dz_pipe_main_commit: dropped prefetch with a side effect");

  // Generations flip on completions, so every freed MSHR must report one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_cmd_valid_o && (mshr_cmd_op_o == DZ_MSHR_CMD_FREE) |->
                   mshr_done_valid_o && (mshr_done_idx_o == mshr_cmd_idx_o))
  else $error("dz_pipe_main_commit: MSHR freed without its completion");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_done_valid_o |-> mshr_cmd_valid_o && (mshr_cmd_op_o == DZ_MSHR_CMD_FREE))
  else $error("dz_pipe_main_commit: MSHR completion without its free");

  // The maintenance engine waits for the MSHR its operation allocated or found
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mt_rsp_valid_o && (mt_rsp_kind_o == DZ_SR_MSHR) |->
                   (mt_rsp_wait_o == s3_wait) && (mt_rsp_gen_o == s3_wait_gen))
  else $error("dz_pipe_main_commit: CBO told to wait for MSHR %0d, its operation has MSHR %0d (eviction entry %0d allocated: %0b)",
              mt_rsp_wait_o, s3_wait, ev_alloc_idx_i, s3_dec_q.ev_alloc);
`endif

endmodule
