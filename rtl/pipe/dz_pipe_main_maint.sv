// Main pipe stage 2: the decision of CBOs, whole-cache flush steps and repairs or scrubs.
module dz_pipe_main_maint #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
    parameter type op_t = logic,
    parameter type decision_t = logic,
    localparam int unsigned Ways = Cfg.ways,
    localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned SetBits = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned TagBits = dz_pkg::dz_tag_bits(Cfg),
    localparam int unsigned TagSyndromeBits = dz_pkg::dz_tag_word_bits(Cfg) -
        dz_pkg::dz_tag_entry_bits(Cfg),
    localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned WaitBits = dz_pkg::dz_log2(
        (Cfg.mshrs > Cfg.evict_entries) ? Cfg.mshrs : Cfg.evict_entries
    )
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s2_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t s2_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input decision_t base_i,  // the defaults of every operation
    // Tags and states of both copies, corrected
    input logic [Ways-1:0][TagBits-1:0] s2_tags_i,
    input dz_pkg::dz_state_e [Ways-1:0] s2_states_i,
    input logic [Ways-1:0] s2_ue_i,
    input logic [Ways-1:0] s2_ce_i,
    input logic [Ways-1:0][TagSyndromeBits-1:0] tag_rd_syndrome_i,
    input logic [Ways-1:0][TagBits-1:0] s2_alt_tags_i,
    input dz_pkg::dz_state_e [Ways-1:0] s2_alt_states_i,
    input logic [Ways-1:0] s2_alt_ue_i,
    input logic [Ways-1:0] s2_alt_ce_i,
    input logic [Ways-1:0][TagSyndromeBits-1:0] alt_rd_syndrome_i,
    input logic [Ways-1:0] s2_rsv_i,  // ways reserved for fills
    // Tag compare
    input logic s2_hit_i,
    input logic [WayBits-1:0] s2_hit_way_i,
    input dz_pkg::dz_state_e s2_hit_state_i,
    input logic s2_unique_i,
    // Registered lookups
    input logic s2_rq_hit_i,
    input logic s2_mshr_hit_i,
    input logic [MshrBits-1:0] s2_mshr_idx_i,
    input logic s2_ev_hit_i,
    input logic [EvictBits-1:0] s2_ev_idx_i,
    input logic s2_ev_free_i,
    input logic [Ways-1:0] s2_write_way_i,  // the way's line is under a WriteClean not yet clean
    input logic resv_valid_i,
    input logic [LineAddr-1:0] resv_line_i,
    // Decision
    output decision_t dec_o,
    output logic miss_o  // a CBO_ZERO that fetches its line with MakeUnique
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  logic [SetBits-1:0] s2_set;

  assign s2_set = s2_op_i.line[SetBits-1:0];

  // REPAIR AND SCRUB
  // Both tag copies of the way are read. A good copy, corrected if need be, is written back to
  // both when either copy had an error. With both copies lost the way is poisoned. The line's
  // data outcome is decided in stage 3 from its read. A way reserved for a fill is left alone.
  function automatic decision_t scrub_decision(decision_t base);
    decision_t               dec;
    logic      [WayBits-1:0] way;
    logic      [TagBits-1:0] tag;
    dz_state_e               state;
    dec            = base;
    way            = s2_op_i.way;
    dec.data_way   = way;
    dec.tag_mask   = Ways'(1) << way;
    dec.err_source = s2_op_i.source;
    if (!s2_ue_i[way]) begin
      tag   = s2_tags_i[way];
      state = s2_states_i[way];
    end else begin
      tag   = s2_alt_tags_i[way];
      state = s2_alt_states_i[way];
    end
    if (s2_rsv_i[way]) begin
      dec.rsp_kind = DZ_SR_DONE;
    end else if (s2_ue_i[way] && s2_alt_ue_i[way]) begin
      dec.tag_wr       = 1'b1;
      dec.tag_value    = '0;
      dec.tag_state    = DZ_STATE_PT;
      dec.err_valid    = 1'b1;
      dec.err_class    = DZ_EC_UE_TAG;
      dec.err_syndrome = 8'(tag_rd_syndrome_i[way]);
    end else begin
      dec.tag_value = tag;
      dec.tag_state = state;
      dec.tag_wr    = s2_ue_i[way] || s2_alt_ue_i[way] || s2_ce_i[way] || s2_alt_ce_i[way];
      dec.err_valid = dec.tag_wr;
      if (s2_ue_i[way] || s2_alt_ue_i[way]) begin
        dec.err_class    = DZ_EC_UE_TAG;
        dec.err_syndrome = s2_ue_i[way] ? 8'(tag_rd_syndrome_i[way]) : 8'(alt_rd_syndrome_i[way]);
      end else begin
        dec.err_class    = DZ_EC_CE_TAG;
        dec.err_syndrome = s2_ce_i[way] ? 8'(tag_rd_syndrome_i[way]) : 8'(alt_rd_syndrome_i[way]);
      end
      if ((state != DZ_STATE_I) && !dz_state_poisoned(state) && (state != DZ_STATE_PT)) begin
        dec.scrub      = 1'b1;
        dec.tag_wr     = 1'b1;
        dec.data_rd    = 1'b1;
        dec.data_banks = '1;
        dec.resv_clear = resv_valid_i && ({tag, s2_set} == resv_line_i);
      end
    end
    return dec;
  endfunction

  decision_t dec;

  always_comb begin
    dec    = base_i;
    miss_o = 1'b0;
    case (s2_op_i.op)
      DZ_MP_CBO: begin
        // A line held UniqueClean gets the broadcast too, because a CleanShared snoop may just
        // have taken its dirty data, which reaches memory only with that snoop's transaction
        dec.bcast = !s2_unique_i || !dz_state_dirty(s2_hit_state_i);
        if (s2_op_i.cbo == DZ_ST_CBO_ZERO) begin
          // An older load of the line that waits for replay must not see the zeros
          if (s2_rq_hit_i) begin
            dec.rsp_kind = DZ_SR_RETRY;
          end else if (s2_hit_i && s2_ev_hit_i) begin
            dec.rsp_kind = DZ_SR_EVICT;
            dec.rsp_wait = WaitBits'(s2_ev_idx_i);
          end else if (s2_hit_i && s2_write_way_i[s2_hit_way_i]) begin
            dec.rsp_kind = DZ_SR_RETRY;
          end else if (s2_unique_i) begin
            dec.zero       = 1'b1;
            dec.data_wr    = 1'b1;
            dec.data_banks = '1;
            dec.plru_wr    = 1'b1;
            dec.tag_wr     = 1'b1;
            dec.tag_mask   = Ways'(1) << s2_hit_way_i;
            dec.tag_state  = DZ_STATE_UD;
          end else begin
            miss_o = 1'b1;
          end
        end else if (s2_ev_hit_i) begin
          dec.rsp_kind = DZ_SR_EVICT;
          dec.rsp_wait = WaitBits'(s2_ev_idx_i);
        end else if (s2_mshr_hit_i) begin
          dec.rsp_kind = DZ_SR_MSHR;
          dec.rsp_wait = WaitBits'(s2_mshr_idx_i);
        end else if (s2_hit_i && s2_write_way_i[s2_hit_way_i]) begin
          // The line's WriteClean has its B, and its clean state is written in a few cycles
          dec.rsp_kind = DZ_SR_RETRY;
        end else if (s2_hit_i && dz_state_poisoned(s2_hit_state_i)) begin
          // A poisoned line is never written back as good data; it stays and reports
          dec.rsp_kind  = DZ_SR_ERROR;
          dec.err_valid = 1'b1;
          dec.err_class = DZ_EC_POISON;
        end else if (s2_hit_i && dz_state_dirty(s2_hit_state_i)) begin
          if (!s2_ev_free_i) begin
            dec.rsp_kind = DZ_SR_RETRY;
          end else begin
            dec.ue_cancel  = 1'b1;
            dec.ev_alloc   = 1'b1;
            dec.ev_state   = s2_hit_state_i;
            dec.ev_keep    = (s2_op_i.cbo == DZ_ST_CBO_CLEAN);
            dec.data_rd    = 1'b1;
            dec.data_banks = '1;
            dec.rsp_kind   = DZ_SR_EVICT;
            if (s2_op_i.cbo != DZ_ST_CBO_CLEAN) begin
              dec.tag_wr     = 1'b1;
              dec.tag_mask   = Ways'(1) << s2_hit_way_i;
              dec.tag_state  = DZ_STATE_I;
              dec.resv_clear = resv_valid_i && (resv_line_i == s2_op_i.line);
            end
          end
        end else if (s2_hit_i && (s2_op_i.cbo != DZ_ST_CBO_CLEAN) && s2_unique_i && !s2_ev_free_i) begin
          dec.rsp_kind = DZ_SR_RETRY;
        end else if (s2_hit_i && (s2_op_i.cbo != DZ_ST_CBO_CLEAN)) begin
          // A clean Unique line leaves with an Evict, which stage 3 drops when notifications
          // are off. The entry holds the line, because a snoop before its AW is answered from
          // it. A Shared copy is dropped here and its CleanInvalid follows.
          dec.tag_wr     = 1'b1;
          dec.tag_mask   = Ways'(1) << s2_hit_way_i;
          dec.tag_state  = DZ_STATE_I;
          dec.resv_clear = resv_valid_i && (resv_line_i == s2_op_i.line);
          if (s2_unique_i) begin
            dec.ue_cancel  = 1'b1;
            dec.ev_alloc   = 1'b1;
            dec.ev_state   = s2_hit_state_i;
            dec.data_rd    = 1'b1;
            dec.data_banks = '1;
            dec.rsp_kind   = DZ_SR_EVICT;
          end
        end
      end

      DZ_MP_FLUSH: begin
        dec.data_way  = s2_op_i.way;
        dec.tag_value = s2_tags_i[s2_op_i.way];
        if (s2_rsv_i[s2_op_i.way] && (s2_states_i[s2_op_i.way] != DZ_STATE_I)) begin
          // The line's upgrade is on the bus: one transaction a line, so the flush waits
          dec.rsp_kind = DZ_SR_RETRY;
        end else if (dz_state_poisoned(s2_states_i[s2_op_i.way])) begin
          dec.rsp_kind  = DZ_SR_ERROR;
          dec.err_valid = 1'b1;
          dec.err_class = DZ_EC_POISON;
        end else if (s2_states_i[s2_op_i.way] == DZ_STATE_PT) begin
          // Either form of the flush frees a way whose tag was lost
          dec.tag_wr    = 1'b1;
          dec.tag_mask  = Ways'(1) << s2_op_i.way;
          dec.tag_value = '0;
          dec.tag_state = DZ_STATE_I;
          dec.err_valid = 1'b1;
          dec.err_class = DZ_EC_POISON;
        end else if (dz_state_dirty(s2_states_i[s2_op_i.way])) begin
          // One write a line: a line whose WriteClean has no B yet, or whose clean state is not
          // yet written, is visited again
          if (!s2_ev_free_i || s2_write_way_i[s2_op_i.way]) begin
            dec.rsp_kind = DZ_SR_RETRY;
          end else begin
            dec.ue_cancel  = 1'b1;
            dec.ev_alloc   = 1'b1;
            dec.ev_state   = s2_states_i[s2_op_i.way];
            dec.ev_keep    = !s2_op_i.invalidate;
            dec.data_rd    = 1'b1;
            dec.data_banks = '1;
            dec.tag_wr     = s2_op_i.invalidate;
            dec.tag_mask   = Ways'(1) << s2_op_i.way;
            dec.tag_state  = DZ_STATE_I;
          end
        end else if (s2_states_i[s2_op_i.way] != DZ_STATE_I) begin
          dec.tag_wr    = s2_op_i.invalidate;
          dec.tag_mask  = Ways'(1) << s2_op_i.way;
          dec.tag_state = DZ_STATE_I;
        end
        if (dec.tag_wr && resv_valid_i && ({s2_tags_i[s2_op_i.way], s2_set} == resv_line_i)) begin
          dec.resv_clear = 1'b1;
        end
      end

      DZ_MP_SCRUB: begin
        dec = scrub_decision(dec);
      end

      default: begin
      end
    endcase
  end

  assign dec_o = dec;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_i && miss_o |-> (s2_op_i.op == DZ_MP_CBO) && (s2_op_i.cbo == DZ_ST_CBO_ZERO))
  else $error("dz_pipe_main_maint: miss path for an operation other than CBO_ZERO");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s2_valid_i && ((s2_op_i.op == DZ_MP_FLUSH) || (s2_op_i.op == DZ_MP_SCRUB)) &&
                   (dec.data_rd || dec.tag_wr) |-> (dec.data_way == s2_op_i.way) &&
                   (dec.tag_mask == (Ways'(1) << s2_op_i.way)))
  else $error("dz_pipe_main_maint: flush or scrub step touches a way it does not name");
`endif

endmodule
