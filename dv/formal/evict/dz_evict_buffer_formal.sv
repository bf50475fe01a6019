// Formal harness of dz_evict_buffer with the main pipe and the ACE master as free inputs.
module dz_evict_buffer_formal #(
    parameter int unsigned Entries = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic evict_notify_i,
    input logic alloc_valid_i,
    input logic [26:0] alloc_line_i,
    input dz_pkg::dz_state_e alloc_state_i,
    input dz_evict_pkg::dz_evict_op_e alloc_op_i,
    input logic alloc_keep_i,
    input logic snoop_valid_i,  // a snoop enters stage 1
    input logic [26:0] snoop_line_i,
    input logic [dz_pkg::DzCornerTiny.snoop_entries:0] queue_valid_i,  // snoops before CR
    input logic [dz_pkg::DzCornerTiny.snoop_entries:0][26:0] queue_line_i,
    input logic [dz_pkg::DzCornerTiny.snoop_entries:0] queue_decided_i,
    input logic snp_valid_i,  // stage-3 snoop updates its entry
    input dz_evict_pkg::dz_evict_snp_e snp_cmd_i,
    input logic aw_ready_i,
    input logic w_ready_i,
    input logic b_valid_i,
    input logic [dz_pkg::dz_log2(Entries)-1:0] b_idx_i,
    input logic [1:0] b_resp_i
);

  import dz_pkg::*;
  import dz_evict_pkg::*;

  function automatic dz_cfg_t formal_cfg();
    dz_cfg_t cfg;
    cfg               = DzCornerTiny;
    cfg.evict_entries = Entries;
    return cfg;
  endfunction

  localparam dz_cfg_t Cfg = formal_cfg();
  localparam int unsigned IdxBits = dz_log2(Entries);
  localparam int unsigned CountBits = $clog2(Entries + 1);
  localparam int unsigned LineBits = dz_line_addr_bits(Cfg);
  localparam int unsigned DataBits = dz_line_bits(Cfg);
  localparam int unsigned Beats = dz_beats(Cfg);
  localparam int unsigned BeatBits = $clog2(Beats + 1);
  localparam int unsigned Stages = 3;

  typedef logic [IdxBits-1:0] idx_t;
  typedef logic [LineBits-1:0] line_t;

  line_t [Cfg.snoop_entries:0] queue_lines;

  for (genvar slot = 0; slot <= Cfg.snoop_entries; slot++) begin : gen_queue
    assign queue_lines[slot] = queue_line_i[slot][LineBits-1:0];
  end

  // MAIN-PIPE SNOOP STAGES 1 TO 3
  logic         [   Stages-1:0] stage_valid_q;
  line_t        [   Stages-1:0] stage_line_q;
  logic         [   Stages-1:0] stage_hit_q;  // stage-1 lookup found a live entry not committed
  idx_t         [   Stages-1:0] stage_idx_q;

  // DUT
  idx_t                         alloc_idx;
  logic         [CountBits-1:0] free_count;
  logic                         lk_hit;
  idx_t                         lk_idx;
  logic                         lk_committed;
  logic         [  Entries-1:0] ent_valid;
  line_t        [  Entries-1:0] ent_line;
  logic                         aw_valid;
  idx_t                         aw_idx;
  line_t                        aw_line;
  dz_evict_op_e                 aw_op;
  logic                         aw_unique;
  logic                         w_valid;
  logic                         w_last;
  logic                         done_valid;
  idx_t                         done_idx;
  line_t                        done_line;
  dz_evict_op_e                 done_op;
  logic                         done_cancel;
  idx_t                         snp_idx;

  dz_evict_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .evict_notify_i    (evict_notify_i),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_line_i      (alloc_line_i[LineBits-1:0]),
      .alloc_state_i     (alloc_state_i),
      .alloc_op_i        (alloc_op_i),
      .alloc_data_i      ('0),
      .alloc_poison_i    ('0),
      .alloc_keep_i      (alloc_keep_i),
      .alloc_idx_o       (alloc_idx),
      .free_count_o      (free_count),
      .lk_line_i         (stage_line_q[0]),
      .lk_hit_o          (lk_hit),
      .lk_idx_o          (lk_idx),
      .lk_state_o        (),
      .lk_committed_o    (lk_committed),
      .ent_valid_o       (ent_valid),
      .ent_line_o        (ent_line),
      .ent_keep_o        (),
      .snp_valid_i       (snp_valid_i),
      .snp_idx_i         (snp_idx),
      .snp_cmd_i         (snp_cmd_i),
      .snp_data_o        (),
      .snp_poison_o      (),
      .pipe_snoop_valid_i(stage_valid_q),
      .pipe_snoop_line_i (stage_line_q),
      .queue_snoop_valid_i(queue_valid_i),
      .queue_snoop_line_i (queue_lines),
      .queue_snoop_decided_i(queue_decided_i),
      .ac_stall_o        (),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready_i),
      .aw_idx_o          (aw_idx),
      .aw_line_o         (aw_line),
      .aw_op_o           (aw_op),
      .aw_unique_o       (aw_unique),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready_i),
      .w_data_o          (),
      .w_strb_o          (),
      .w_last_o          (w_last),
      .b_valid_i         (b_valid_i),
      .b_idx_i           (b_idx_i),
      .b_resp_i          (b_resp_i),
      .done_valid_o      (done_valid),
      .done_idx_o        (done_idx),
      .done_line_o       (done_line),
      .done_op_o         (done_op),
      .done_err_o        (),
      .done_cancel_o     (done_cancel)
  );

  assign snp_idx = stage_idx_q[2];

  logic alloc;
  logic aw_fire;
  logic w_fire;

  assign alloc   = alloc_valid_i && (evict_notify_i || alloc_op_i != DZ_EVICT_EVICT);
  assign aw_fire = aw_valid && aw_ready_i;
  assign w_fire  = w_valid && w_ready_i;

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // SNOOP STAGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_hit_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], snoop_valid_i};
      stage_line_q <= {stage_line_q[1:0], snoop_line_i[LineBits-1:0]};
      stage_hit_q <= {stage_hit_q[1:0], 1'b0};
      stage_idx_q <= {stage_idx_q[1:0], idx_t'(0)};
      stage_hit_q[1] <= stage_valid_q[0] && lk_hit && !lk_committed;
      stage_idx_q[1] <= lk_idx;
    end
  end

  // REFERENCE PER ENTRY
  logic [Entries-1:0] occupied_q;  // allocated and not yet reported done
  logic [Entries-1:0] raised_q;  // AW taken
  logic [Entries-1:0] aw_taken_q;
  logic [Entries-1:0] w_taken_q;  // every W beat taken
  logic [Entries-1:0] b_taken_q;
  dz_evict_op_e [Entries-1:0] aw_op_q;
  line_t [Entries-1:0] line_q;
  logic [BeatBits-1:0] w_beat_q;
  logic [CountBits:0] w_owed_q;  // AWs with data whose W beats are not all taken

  // W bursts leave in AW order, so the burst that ends belongs to the oldest AW still owed
  logic [Entries-1:0][CountBits:0] aw_seq_q;
  logic [CountBits:0] aw_count_q;
  logic [CountBits:0] w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      raised_q   <= '0;
      aw_taken_q <= '0;
      w_taken_q  <= '0;
      b_taken_q  <= '0;
      w_beat_q   <= '0;
      w_owed_q   <= '0;
      aw_count_q <= '0;
      w_count_q  <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (aw_fire && aw_idx == idx_t'(entry)) begin
          raised_q[entry]   <= 1'b1;
          aw_taken_q[entry] <= 1'b1;
          aw_op_q[entry]    <= aw_op;
        end
        if (b_valid_i && b_idx_i == idx_t'(entry)) begin
          b_taken_q[entry] <= 1'b1;
        end
        if (done_valid && done_idx == idx_t'(entry)) begin
          occupied_q[entry] <= 1'b0;
        end
        if (alloc && alloc_idx == idx_t'(entry)) begin
          occupied_q[entry] <= 1'b1;
          raised_q[entry]   <= 1'b0;
          aw_taken_q[entry] <= 1'b0;
          w_taken_q[entry]  <= 1'b0;
          b_taken_q[entry]  <= 1'b0;
          line_q[entry]     <= alloc_line_i[LineBits-1:0];
        end
      end
      w_owed_q <= w_owed_q + (CountBits + 1)'(aw_fire && dz_evict_op_has_data(
          aw_op
      )) - (CountBits + 1)'(w_fire && w_last);
      if (w_fire) begin
        w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
      end
      if (aw_fire && dz_evict_op_has_data(aw_op)) begin
        aw_seq_q[aw_idx] <= aw_count_q;
        aw_count_q       <= aw_count_q + 1'b1;
      end
      if (w_fire && w_last) begin
        w_count_q <= w_count_q + 1'b1;
        for (int entry = 0; entry < Entries; entry++) begin
          if (occupied_q[entry] && aw_taken_q[entry] && !w_taken_q[entry] && dz_evict_op_has_data(
                  aw_op_q[entry]
              ) && aw_seq_q[entry] == w_count_q) begin
            w_taken_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // MAIN PIPE
  // The same-set interlock keeps two snoops, or a snoop and an allocation, to one line apart.
  always_comb begin
    if (snoop_valid_i) begin
      for (int stage = 0; stage < 2; stage++) begin
        if (stage_valid_q[stage]) begin
          assume (snoop_line_i[LineBits-1:0] != stage_line_q[stage]);
        end
      end
    end
    if (alloc_valid_i) begin
      assume (free_count != '0);
      assume (!snp_valid_i && !stage_valid_q[2]);
      assume ((alloc_op_i == DZ_EVICT_EVICT) != dz_state_dirty(alloc_state_i));
      assume (!dz_state_poisoned(alloc_state_i));
      assume (alloc_op_i <= DZ_EVICT_EVICT);
      assume (alloc_keep_i == (alloc_op_i == DZ_EVICT_WRITE_CLEAN));
      for (int entry = 0; entry < Entries; entry++) begin
        if (ent_valid[entry]) begin
          assume (ent_line[entry] != alloc_line_i[LineBits-1:0]);
        end
      end
      for (int stage = 0; stage < 2; stage++) begin
        if (stage_valid_q[stage]) begin
          assume (alloc_line_i[LineBits-1:0] != stage_line_q[stage]);
        end
      end
    end
    // Only a stage-3 snoop whose lookup found the entry open updates it
    if (snp_valid_i) begin
      assume (stage_valid_q[2] && stage_hit_q[2]);
    end
  end

  // INTERCONNECT
  // B once per write, after its AW and, with data, after its last W beat
  always_comb begin
    if (b_valid_i) begin
      assume (int'(b_idx_i) < Entries && occupied_q[b_idx_i] && aw_taken_q[b_idx_i]
              && !b_taken_q[b_idx_i]
              && (w_taken_q[b_idx_i] || !dz_evict_op_has_data(
          aw_op_q[b_idx_i]
      )));
      assume (b_resp_i != RespExOkay);
    end
  end

  // PREVIOUS CYCLE
  logic                      aw_valid_prev_q;
  logic                      aw_ready_prev_q;
  logic                      b_prev_q;
  idx_t                      b_idx_prev_q;
  logic         [Stages-1:0] stage_valid_prev_q;
  line_t        [Stages-1:0] stage_line_prev_q;

  always_ff @(posedge clk_i) begin
    aw_valid_prev_q    <= rst_ni && aw_valid;
    aw_ready_prev_q    <= aw_ready_i;
    b_prev_q           <= rst_ni && b_valid_i;
    b_idx_prev_q       <= b_idx_i;
    stage_valid_prev_q <= stage_valid_q;
    stage_line_prev_q  <= stage_line_q;
  end

  // PROPERTIES
  logic [CountBits-1:0] occupied_count;
  logic                 stage_match_prev;
  logic                 stage_match_now;

  always_comb begin
    occupied_count = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      occupied_count += CountBits'(occupied_q[entry]);
    end
    stage_match_prev = 1'b0;
    stage_match_now  = 1'b0;
    for (int stage = 0; stage < Stages; stage++) begin
      if (stage_valid_prev_q[stage] && stage_line_prev_q[stage] == aw_line) begin
        stage_match_prev = 1'b1;
      end
      if (stage_valid_q[stage] && stage_line_q[stage] == aw_line) begin
        stage_match_now = 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      // An offer that is not taken is withdrawn for a cycle, in which AC is open again
      if (aw_valid_prev_q && !aw_ready_prev_q) begin
        aw_offer_gap : assert (!aw_valid);
      end

      // An AW is offered with no snoop to its line in stages 1 to 3, in this cycle or the last
      if (aw_valid) begin
        aw_not_under_snoop : assert (!stage_match_prev && !stage_match_now);
        aw_of_entry :
        assert (int'(aw_idx) < Entries && occupied_q[aw_idx] && !raised_q[aw_idx]
                              && aw_line == line_q[aw_idx]);
      end

      // A snoop that found its entry open updates it before the entry raises AWVALID
      if (snp_valid_i) begin
        snoop_update_before_aw :
        assert (occupied_q[snp_idx] && !raised_q[snp_idx] && line_q[snp_idx] == stage_line_q[2]);
      end

      // W bursts are one line each, behind an AW with data
      if (w_fire) begin
        w_behind_aw : assert (w_owed_q != '0);
        w_last_beat : assert (w_last == (int'(w_beat_q) == Beats - 1));
      end

      // Every B frees exactly its own entry, in the next cycle
      if (b_prev_q) begin
        b_reported :
        assert (done_valid && done_idx == b_idx_prev_q && !done_cancel
                             && done_line == line_q[b_idx_prev_q]);
      end
      if (done_valid) begin
        done_of_occupied : assert (int'(done_idx) < Entries && occupied_q[done_idx]);
        if (!done_cancel) begin
          done_after_b : assert (b_taken_q[done_idx]);
        end
      end
      free_count_matches :
      assert (int'(free_count) == Entries - int'(occupied_count)
                                   || (done_valid && int'(free_count) == Entries - int'(occupied_count) + 1));
      live_is_occupied : assert ((ent_valid & ~occupied_q) == '0);
    end
  end

  // INVARIANTS
  // Reference state agrees with the buffer's own registers. These hold in every reachable
  // state and make the proof inductive.
  localparam int unsigned OrderDepth = Entries;

  logic [Entries-1:0] reported;
  logic [Entries-1:0] committed;

  assign committed = u_dut.committed_q;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      reported[entry] = done_valid && done_idx == idx_t'(entry);
    end
  end

  always_comb begin
    if (!init_q) begin
      w_beat_matches : assert (int'(u_dut.w_beat_q) == int'(w_beat_q));
      w_order_count : assert (int'(u_dut.u_w_order.count_q) == int'(w_owed_q));
      w_order_pointers :
      assert (int'(u_dut.u_w_order.read_ptr_q) < OrderDepth
                                 && int'(u_dut.u_w_order.write_ptr_q)
                                 == (int'(u_dut.u_w_order.read_ptr_q) + int'(u_dut.u_w_order.count_q))
                                    % OrderDepth
                                 && int'(u_dut.u_w_order.count_q) <= OrderDepth
                                 && u_dut.u_w_order.full_q == (int'(u_dut.u_w_order.count_q) == OrderDepth)
                                 && u_dut.u_w_order.empty_q == (u_dut.u_w_order.count_q == '0));
      w_order_seq : assert (aw_count_q - w_count_q == w_owed_q);
      valid_matches : assert (u_dut.valid_q == (occupied_q & ~reported));
      indices_in_range : assert (int'(aw_idx) < Entries && int'(alloc_idx) < Entries);
      aw_register_open :
      assert (!u_dut.aw_valid_q || (!committed[aw_idx] && !aw_taken_q[aw_idx]
                                    && occupied_q[aw_idx] && u_dut.valid_q[aw_idx]
                                    && !u_dut.retire_q[aw_idx]));
      go_with_aw : assert (!u_dut.aw_go_q || u_dut.aw_valid_q);
    end
  end

  for (genvar position = 0; position < OrderDepth; position++) begin : gen_order
    int   slot;
    idx_t order_idx;

    assign slot      = (int'(u_dut.u_w_order.read_ptr_q) + position) % OrderDepth;
    assign order_idx = u_dut.u_w_order.storage[slot];

    always_comb begin
      if (!init_q && int'(u_dut.u_w_order.count_q) > position) begin
        w_order_entry :
        assert (int'(order_idx) < Entries && occupied_q[order_idx]
                                && aw_taken_q[order_idx] && !w_taken_q[order_idx]
                                && dz_evict_op_has_data(
            aw_op_q[order_idx]
        ) && aw_seq_q[order_idx] == w_count_q + (CountBits + 1)'(position));
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_state
    always_comb begin
      if (!init_q && occupied_q[entry]) begin
        line_matches : assert (ent_line[entry] == line_q[entry]);
        w_done_matches : assert (u_dut.w_done_q[entry] == w_taken_q[entry]);
        committed_matches : assert (committed[entry] == aw_taken_q[entry]);
        raised_matches : assert (raised_q[entry] == aw_taken_q[entry]);
        if (aw_taken_q[entry]) begin
          aw_op_kept : assert (u_dut.op_q[entry] == aw_op_q[entry] && raised_q[entry]);
          if (dz_evict_op_has_data(aw_op_q[entry]) && !w_taken_q[entry]) begin
            w_owed_entry :
            assert ((CountBits + 1)'(aw_seq_q[entry] - w_count_q) < w_owed_q
                                   && u_dut.u_w_order.storage[(int'(u_dut.u_w_order.read_ptr_q)
                                        + int'((CountBits + 1)'(aw_seq_q[entry] - w_count_q)))
                                        % OrderDepth] == idx_t'(entry));
          end
        end
        taken_in_order :
        assert ((!w_taken_q[entry] || (aw_taken_q[entry] && dz_evict_op_has_data(
            aw_op_q[entry]
        ))) && (!b_taken_q[entry] || aw_taken_q[entry]));
        if (!raised_q[entry]) begin
          unraised_quiet : assert (!aw_taken_q[entry] && !w_taken_q[entry] && !b_taken_q[entry]);
        end
        if (b_taken_q[entry]) begin
          b_then_report : assert (reported[entry] && !u_dut.valid_q[entry]);
        end
        if (u_dut.retire_q[entry]) begin
          retire_uncommitted : assert (!committed[entry] && u_dut.valid_q[entry]);
        end
      end
      if (!init_q && !occupied_q[entry]) begin
        free_quiet : assert (!u_dut.valid_q[entry] && !u_dut.retire_q[entry]);
      end
    end
  end

  // One live entry per line
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_unique
    for (genvar other = entry + 1; other < Entries; other++) begin : gen_other
      always_comb begin
        if (!init_q && ent_valid[entry] && ent_valid[other]) begin
          one_entry_per_line : assert (ent_line[entry] != ent_line[other]);
        end
      end
    end
  end

  for (genvar stage = 1; stage < Stages; stage++) begin : gen_stage_hit
    always_comb begin
      if (!init_q && stage_valid_q[stage] && stage_hit_q[stage]) begin
        snoop_holds_entry :
        assert (int'(stage_idx_q[stage]) < Entries
                                    && occupied_q[stage_idx_q[stage]]
                                    && u_dut.valid_q[stage_idx_q[stage]]
                                    && !committed[stage_idx_q[stage]]
                                    && line_q[stage_idx_q[stage]] == stage_line_q[stage]
                                    && !(u_dut.aw_valid_q && aw_idx == stage_idx_q[stage]));
      end
    end
  end

  // COVER
  always_comb begin
    if (!init_q) begin
      writeback_done : cover (done_valid && !done_cancel && done_op == DZ_EVICT_WRITE_BACK);
      cancelled : cover (done_valid && done_cancel);
      aw_stalled_full : cover (aw_valid && !aw_ready_i && free_count == '0);
    end
  end

endmodule
