// Formal harness of dz_pipe_replay with both pipes and the wake-up sources as free inputs.
module dz_pipe_replay_formal #(
    parameter int unsigned Entries = 4,
    parameter int unsigned Window  = 2   // cycles from a lookup to the registration of its result
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       alloc_valid_i,
    input logic [3:0] alloc_tag_i,
    input logic [1:0] alloc_word_i,        // one of four core words
    input logic [2:0] alloc_cond_i,
    input logic       alloc_wait_idx_i,
    input logic       alloc_main_i,
    input logic       alloc_lost_i,        // the new load's first pass lost its bank
    input logic       mark_i,              // this allocation is the tracked request
    input logic       mark_younger_i,      // a later load of the tracked request's word
    input logic       lp_issue_ready_i,
    input logic       mp_issue_ready_i,
    input logic       lp_result_i,         // the load pipe returns a result
    input logic       mp_result_i,         // the main pipe returns a result
    input logic       upd_done_i,
    input logic [2:0] upd_cond_i,
    input logic       upd_wait_idx_i,
    input logic       upd_main_i,
    input logic       upd_lost_i,          // the load pipe's pass lost its bank
    input logic       upd_exempt_i,        // only to a bank queue
    input logic       slot_i,              // the main pipe may make a clear slot
    input logic       mshr_free_valid_i,
    input logic       mshr_free_idx_i,
    input logic       mshr_free_err_i,
    input logic       mshr_wake_any_i,
    input logic       mshr_avail_i,
    input logic       evict_done_valid_i,
    input logic       evict_done_idx_i,
    input logic [3:0] tracked_tag_i
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  function automatic dz_cfg_t formal_cfg();
    dz_cfg_t cfg;
    cfg                = DzCornerTiny;
    cfg.replay_entries = Entries;
    return cfg;
  endfunction

  localparam dz_cfg_t Cfg = formal_cfg();
  localparam int unsigned IdxBits = dz_log2(Entries);
  localparam int unsigned CountBits = $clog2(Entries + 1);

  typedef logic [IdxBits-1:0] idx_t;

  function automatic logic [Cfg.pa_bits-1:0] word_addr(logic [1:0] word);
    return Cfg.pa_bits'(word) << $clog2(Cfg.core_data_bits / 8);
  endfunction

  // PIPE RESULTS
  // The load pipe answers in its stage 2 and the main pipe in its stage 3, so a result comes 2
  // or 3 cycles after the issue at the earliest. Both pipes may answer in one cycle, with the
  // same result fields.
  logic                      lp_issue_valid;
  idx_t                      lp_issue_idx;
  logic [          3:0]      lp_issue_tag;
  logic                      mp_issue_valid;
  idx_t                      mp_issue_idx;
  logic [          3:0]      mp_issue_tag;
  logic [CountBits-1:0]      free_count;
  logic                      lp_hold;
  logic                      lp_issue_urgent;
  logic                      clear_req;
  logic                      clear_q;

  logic                      lp_upd_valid;
  logic                      mp_upd_valid;
  idx_t                      lp_upd_idx;
  idx_t                      mp_upd_idx;
  logic [  Entries-1:0]      in_lp_q;
  logic [  Entries-1:0]      in_mp_q;
  logic [  Entries-1:0][1:0] age_q;

  dz_pipe_replay #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_tag_i        (alloc_tag_i),
      .alloc_addr_i       (word_addr(alloc_word_i)),
      .alloc_size_i       ('0),
      .alloc_cond_i       (alloc_cond_i),
      .alloc_wait_idx_i   (alloc_wait_idx_i),
      .alloc_wait_gen_i   (1'b0),
      .alloc_main_i       (alloc_main_i),
      .alloc_fwd_mask_i   ('0),
      .alloc_fwd_data_i   ('0),
      .alloc_zero_i       (1'b0),
      .alloc_lost_i       (alloc_lost_i),
      .zero_pending_i     (1'b0),
      .lp_upd_valid_i     (lp_upd_valid),
      .lp_upd_idx_i       (lp_upd_idx),
      .lp_upd_done_i      (upd_done_i),
      .lp_upd_cond_i      (upd_cond_i),
      .lp_upd_wait_idx_i  (upd_wait_idx_i),
      .lp_upd_wait_gen_i  (1'b0),
      .lp_upd_main_i      (upd_main_i),
      .lp_upd_lost_i      (upd_lost_i),
      .lp_upd_exempt_i    (upd_exempt_i),
      .mp_upd_valid_i     (mp_upd_valid),
      .mp_upd_idx_i       (mp_upd_idx),
      .mp_upd_done_i      (upd_done_i),
      .mp_upd_cond_i      (upd_cond_i),
      .mp_upd_wait_idx_i  (upd_wait_idx_i),
      .mp_upd_wait_gen_i  (1'b0),
      .mp_upd_main_i      (upd_main_i),
      .lp_issue_valid_o   (lp_issue_valid),
      .lp_issue_ready_i   (lp_issue_ready_i),
      .lp_issue_idx_o     (lp_issue_idx),
      .lp_issue_tag_o     (lp_issue_tag),
      .lp_issue_addr_o    (),
      .lp_issue_size_o    (),
      .lp_issue_err_o     (),
      .lp_issue_fwd_mask_o(),
      .lp_issue_fwd_data_o(),
      .lp_issue_urgent_o  (lp_issue_urgent),
      .mp_issue_valid_o   (mp_issue_valid),
      .mp_issue_ready_i   (mp_issue_ready_i),
      .mp_issue_idx_o     (mp_issue_idx),
      .mp_issue_tag_o     (mp_issue_tag),
      .mp_issue_line_o    (),
      .mp_issue_size_o    (),
      .lp_hold_o          (lp_hold),
      .clear_req_o        (clear_req),
      .clear_i            (clear_q),
      .atomic_turn_i      (1'b0),
      .repair_urgent_i    (1'b0),
      .mshr_free_valid_i  (mshr_free_valid_i),
      .mshr_free_idx_i    (mshr_free_idx_i),
      .mshr_free_gen_i    (1'b0),
      .mshr_free_err_i    (mshr_free_err_i),
      .mshr_wake_any_i    (mshr_wake_any_i),
      .mshr_avail_i       (mshr_avail_i),
      .evict_done_valid_i (evict_done_valid_i),
      .evict_done_idx_i   (evict_done_idx_i),
      .evict_done_gen_i   (1'b0),
      .lk_line_i          ('0),
      .lk_hit_o           (),
      .at_line_i          ('0),
      .at_hit_o           (),
      .lp_lk_word_i       ('0),
      .lp_lk_hit_o        (),
      .free_count_o       (free_count),
      .empty_o            ()
  );

  // The main pipe makes a clear slot when asked, never two in a row, at any time the solver picks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_req && !clear_q && slot_i;
    end
  end

  logic lp_fire;
  logic mp_fire;

  assign lp_fire = lp_issue_valid && lp_issue_ready_i;
  assign mp_fire = mp_issue_valid && mp_issue_ready_i;

  // RESET
  logic       init_q = 1'b1;
  logic [3:0] tracked_tag_q;

  always_ff @(posedge clk_i) begin
    init_q        <= 1'b0;
    tracked_tag_q <= tracked_tag_i;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (tracked_tag_i == tracked_tag_q);
    end
  end

  // A request in the pipe that answers, lowest entry first
  always_comb begin
    lp_upd_idx = '0;
    mp_upd_idx = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (in_lp_q[entry] && age_q[entry] >= 2'd2) begin
        lp_upd_idx = idx_t'(entry);
      end
      if (in_mp_q[entry] && age_q[entry] >= 2'd3) begin
        mp_upd_idx = idx_t'(entry);
      end
    end
  end

  assign lp_upd_valid = lp_result_i;
  assign mp_upd_valid = mp_result_i;

  logic lp_ready_result;
  logic mp_ready_result;

  always_comb begin
    lp_ready_result = 1'b0;
    mp_ready_result = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      lp_ready_result |= in_lp_q[entry] && age_q[entry] >= 2'd2;
      mp_ready_result |= in_mp_q[entry] && age_q[entry] >= 2'd3;
    end
  end

  always_comb begin
    if (lp_result_i) begin
      assume (lp_ready_result);
    end
    if (mp_result_i) begin
      assume (mp_ready_result);
    end
    assume (upd_cond_i <= DZ_RQ_WAY);
    // A pass that lost its bank goes back ready, as the load pipe sends it
    if (upd_lost_i) begin
      assume (!upd_done_i && !upd_main_i && upd_cond_i == DZ_RQ_READY);
    end
    if (upd_exempt_i) begin
      assume (upd_lost_i);
    end
    if (alloc_valid_i) begin
      assume (free_count != '0);
      assume (alloc_cond_i <= DZ_RQ_WAY);
    end
    if (alloc_lost_i) begin
      assume (!alloc_main_i && alloc_cond_i == DZ_RQ_READY);
    end
    if (lp_issue_ready_i) begin
      assume (lp_issue_valid);
    end
    if (mp_issue_ready_i) begin
      assume (mp_issue_valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_lp_q <= '0;
      in_mp_q <= '0;
      age_q   <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (age_q[entry] != 2'd3) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
        if (lp_upd_valid && lp_upd_idx == idx_t'(entry)) begin
          in_lp_q[entry] <= 1'b0;
        end
        if (mp_upd_valid && mp_upd_idx == idx_t'(entry)) begin
          in_mp_q[entry] <= 1'b0;
        end
        if (lp_fire && lp_issue_idx == idx_t'(entry)) begin
          in_lp_q[entry] <= 1'b1;
          age_q[entry]   <= '0;
        end
        if (mp_fire && mp_issue_idx == idx_t'(entry)) begin
          in_mp_q[entry] <= 1'b1;
          age_q[entry]   <= '0;
        end
      end
    end
  end

  // TRACKED REQUEST
  // Its tag is not used by another live request. Its entry is where the queue put it.
  logic trk_live_q;
  logic trk_in_pipe_q;
  idx_t trk_idx_q;
  idx_t alloc_slot;

  always_comb begin
    alloc_slot = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!u_dut.valid_q[entry]) begin
        alloc_slot = idx_t'(entry);
      end
    end
  end

  always_comb begin
    if (mark_i) begin
      assume (alloc_valid_i && !trk_live_q && alloc_tag_i == tracked_tag_i);
    end
    if (alloc_valid_i && !mark_i) begin
      assume (alloc_tag_i != tracked_tag_i);
    end
  end

  logic trk_upd;

  assign trk_upd = trk_live_q && ((lp_upd_valid && lp_upd_idx == trk_idx_q)
                                  || (mp_upd_valid && mp_upd_idx == trk_idx_q));

  // Events in the window before and in the cycle of a registration
  logic [Window:0][1:0] mshr_event_q;  // bit i: MSHR i freed, entry 0 is this cycle
  logic [Window:0][1:0] evict_event_q;
  logic [     1:0]      mshr_event;
  logic [     1:0]      evict_event;

  always_comb begin
    mshr_event  = '0;
    evict_event = '0;
    if (mshr_free_valid_i) begin
      mshr_event[mshr_free_idx_i] = 1'b1;
    end
    if (evict_done_valid_i) begin
      evict_event[evict_done_idx_i] = 1'b1;
    end
  end

  logic [1:0] mshr_window;
  logic [1:0] evict_window;

  always_comb begin
    mshr_window  = mshr_event;
    evict_window = evict_event;
    for (int depth = 1; depth <= Window; depth++) begin
      mshr_window |= mshr_event_q[depth];
      evict_window |= evict_event_q[depth];
    end
  end

  // Registration of the tracked request whose event already came: it must not sleep
  logic trk_reg;
  logic [2:0] trk_reg_cond;
  logic trk_reg_idx;
  logic trk_missed_q;  // registered asleep although its event came in the window

  assign trk_reg      = mark_i || trk_upd && !upd_done_i;
  assign trk_reg_cond = mark_i ? alloc_cond_i : upd_cond_i;
  assign trk_reg_idx  = mark_i ? alloc_wait_idx_i : upd_wait_idx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_live_q    <= 1'b0;
      trk_in_pipe_q <= 1'b0;
      trk_idx_q     <= '0;
      trk_missed_q  <= 1'b0;
      mshr_event_q  <= '0;
      evict_event_q <= '0;
    end else begin
      mshr_event_q  <= {mshr_event_q[Window-1:0], mshr_event};
      evict_event_q <= {evict_event_q[Window-1:0], evict_event};
      if (mark_i) begin
        trk_live_q    <= 1'b1;
        trk_in_pipe_q <= 1'b0;
        trk_idx_q     <= alloc_slot;
      end
      if ((lp_fire && lp_issue_idx == trk_idx_q) || (mp_fire && mp_issue_idx == trk_idx_q)) begin
        trk_in_pipe_q <= trk_live_q;
      end
      if (trk_upd) begin
        trk_in_pipe_q <= 1'b0;
        if (upd_done_i) begin
          trk_live_q <= 1'b0;
        end
      end
      trk_missed_q <= trk_reg
                      && ((trk_reg_cond == DZ_RQ_MSHR && mshr_window[trk_reg_idx])
                          || (trk_reg_cond == DZ_RQ_EVICT && evict_window[trk_reg_idx])
                          || (trk_reg_cond == DZ_RQ_WAY
                              && (mshr_window != '0 || evict_window != '0)));
    end
  end

  // YOUNGER LOAD OF THE SAME WORD
  // A second chosen load, allocated while the tracked request waits and for its core word. The
  // pair is picked by the solver, so the order holds for every two loads of one word.
  logic [1:0] trk_word_q;
  logic       yng_live_q;
  idx_t       yng_idx_q;
  logic       yng_upd;
  logic       yng_fire;

  always_comb begin
    if (mark_younger_i) begin
      assume (alloc_valid_i && !mark_i && trk_live_q && !yng_live_q && alloc_word_i == trk_word_q);
    end
  end

  assign yng_upd  = yng_live_q && ((lp_upd_valid && lp_upd_idx == yng_idx_q)
                                   || (mp_upd_valid && mp_upd_idx == yng_idx_q));
  assign yng_fire = yng_live_q && ((lp_fire && lp_issue_idx == yng_idx_q)
                                   || (mp_fire && mp_issue_idx == yng_idx_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_word_q <= '0;
      yng_live_q <= 1'b0;
      yng_idx_q  <= '0;
    end else begin
      if (mark_i) begin
        trk_word_q <= alloc_word_i;
      end
      if (mark_younger_i) begin
        yng_live_q <= 1'b1;
        yng_idx_q  <= alloc_slot;
      end
      // The pair ends when either load is answered
      if ((yng_upd || trk_upd) && upd_done_i) begin
        yng_live_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  logic [CountBits-1:0] free_entries;

  always_comb begin
    free_entries = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      free_entries += CountBits'(!u_dut.valid_q[entry]);
    end
  end

  always_comb begin
    if (!init_q) begin
      free_count_safe : assert (free_count <= free_entries);
      if (lp_issue_valid && mp_issue_valid) begin
        issues_differ : assert (lp_issue_idx != mp_issue_idx);
      end
      if (lp_fire) begin
        lp_issue_waiting :
        assert (u_dut.valid_q[lp_issue_idx] && !in_lp_q[lp_issue_idx] && !in_mp_q[lp_issue_idx]);
      end
      if (mp_fire) begin
        mp_issue_waiting :
        assert (u_dut.valid_q[mp_issue_idx] && !in_lp_q[mp_issue_idx] && !in_mp_q[mp_issue_idx]);
      end

      // Nothing lost: the tracked request keeps its entry until its final result
      if (trk_live_q) begin
        tracked_kept : assert (u_dut.valid_q[trk_idx_q] && u_dut.tag_q[trk_idx_q] == tracked_tag_i);
      end

      // Nothing duplicated: its tag is issued only from its entry, and not while in a pipe
      if (lp_fire && lp_issue_tag == tracked_tag_i) begin
        tracked_lp_once : assert (trk_live_q && !trk_in_pipe_q && lp_issue_idx == trk_idx_q);
      end
      if (mp_fire && mp_issue_tag == tracked_tag_i) begin
        tracked_mp_once : assert (trk_live_q && !trk_in_pipe_q && mp_issue_idx == trk_idx_q);
      end

      // Same-word order: the younger load is not issued while the tracked one waits
      if (yng_fire) begin
        younger_after_older : assert (!trk_live_q);
      end

      // A wake-up that came with or just before the registration is not lost
      if (trk_missed_q && trk_live_q) begin
        wake_not_lost : assert (u_dut.cond_q[trk_idx_q] == DZ_RQ_READY);
      end
    end
  end

  // INVARIANTS
  // Harness state agrees with the queue's registers, which makes the proof inductive
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    always_comb begin
      if (!init_q) begin
        in_pipe_busy :
        assert ((in_lp_q[entry] || in_mp_q[entry])
                               == (u_dut.valid_q[entry] && u_dut.cond_q[entry] == DZ_RQ_BUSY));
        one_pipe : assert (!(in_lp_q[entry] && in_mp_q[entry]));
        cond_legal : assert (u_dut.cond_q[entry] <= DZ_RQ_BUSY);
        if (u_dut.valid_q[entry] && u_dut.tag_q[entry] == tracked_tag_i) begin
          tag_only_tracked : assert (trk_live_q && trk_idx_q == idx_t'(entry));
        end
      end
    end
  end

  // The younger load keeps its entry, with the tracked one's entry in its mask of older loads
  always_comb begin
    if (!init_q && yng_live_q) begin
      younger_kept : assert (u_dut.valid_q[yng_idx_q] && trk_live_q);
      younger_word : assert (u_dut.addr_q[yng_idx_q] == word_addr(trk_word_q));
      younger_not_tracked : assert (yng_idx_q != trk_idx_q);
      younger_behind : assert (u_dut.older_q[yng_idx_q][trk_idx_q]);
    end
  end

  always_comb begin
    if (!init_q && trk_live_q) begin
      tracked_word : assert (u_dut.addr_q[trk_idx_q] == word_addr(trk_word_q));
    end
  end

  always_comb begin
    if (!init_q) begin
      tracked_in_pipe :
      assert (trk_in_pipe_q == (trk_live_q && (in_lp_q[trk_idx_q] || in_mp_q[trk_idx_q])));
    end
  end

  // BOUNDED WAIT
  // Issues of other entries of its kind (urgent or not) to a pipe while the tracked request is
  // ready for it and until it is offered, and wake-ups of other waiters while it waits for a free
  // MSHR, never reach Entries. A ready entry keeps its kind, because only a result changes it.
  logic                 trk_lp_ready;
  logic                 trk_mp_ready;
  logic                 trk_any_wait;
  logic                 trk_urgent;
  logic                 lp_fire_urgent;
  logic [CountBits-1:0] lp_passed_q;
  logic [CountBits-1:0] mp_passed_q;
  logic [CountBits-1:0] any_passed_q;

  assign trk_lp_ready   = trk_live_q && u_dut.lp_ready_vec[trk_idx_q];
  assign trk_mp_ready   = trk_live_q && u_dut.mp_ready_vec[trk_idx_q];
  assign trk_any_wait   = trk_live_q && u_dut.any_wait_vec[trk_idx_q];
  assign trk_urgent     = u_dut.urgent_q[trk_idx_q];
  assign lp_fire_urgent = u_dut.urgent_q[lp_issue_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_passed_q  <= '0;
      mp_passed_q  <= '0;
      any_passed_q <= '0;
    end else begin
      if (!trk_lp_ready || (lp_issue_valid && lp_issue_idx == trk_idx_q)) begin
        lp_passed_q <= '0;
      end else if (lp_fire && lp_issue_idx != trk_idx_q && lp_fire_urgent == trk_urgent) begin
        lp_passed_q <= lp_passed_q + 1'b1;
      end
      if (!trk_mp_ready) begin
        mp_passed_q <= '0;
      end else if (mp_fire && mp_issue_idx != trk_idx_q) begin
        mp_passed_q <= mp_passed_q + 1'b1;
      end
      if (!trk_any_wait) begin
        any_passed_q <= '0;
      end else if (u_dut.wake_any && !u_dut.any_pick[trk_idx_q]) begin
        any_passed_q <= any_passed_q + 1'b1;
      end
    end
  end

  // Entries served before the target in a round-robin arbiter's turn
  function automatic int unsigned turns_ahead(logic [Entries-1:0] above, idx_t target);
    int unsigned count;
    count = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (above[target] ? (above[entry] && entry < int'(target)) :
          (above[entry] || entry < int'(target))) begin
        count++;
      end
    end
    return count;
  endfunction

  // The load-pipe arbiter of the tracked request's kind
  logic [Entries-1:0] trk_lp_above;
  logic [Entries-1:0] trk_lp_last;
  logic               trk_lp_keep;

  assign trk_lp_above = trk_urgent ? u_dut.u_urgent_arb.above_last_q : u_dut.u_lp_arb.above_last_q;
  assign trk_lp_last  = trk_urgent ? u_dut.u_urgent_arb.last_gnt_q : u_dut.u_lp_arb.last_gnt_q;
  assign trk_lp_keep  = trk_urgent ? 1'b0 : u_dut.lp_keep_q;

  logic [CountBits:0] lp_budget;
  logic [CountBits:0] mp_budget;
  logic [CountBits:0] any_budget;

  assign lp_budget = (CountBits + 1)'(lp_passed_q) +
      (CountBits + 1)'(turns_ahead(trk_lp_above, trk_idx_q)) + (CountBits + 1)'(trk_lp_keep);
  assign mp_budget = (CountBits + 1)'(mp_passed_q) +
      (CountBits + 1)'(turns_ahead(u_dut.u_mp_arb.above_last_q, trk_idx_q)) +
      (CountBits + 1)'(u_dut.mp_keep_q);
  assign any_budget = (CountBits + 1)'(any_passed_q) +
      (CountBits + 1)'(turns_ahead(u_dut.u_any_arb.above_last_q, trk_idx_q));

  always_comb begin
    if (!init_q) begin
      lp_wait_bounded : assert (lp_passed_q < CountBits'(Entries));
      mp_wait_bounded : assert (mp_passed_q < CountBits'(Entries));
      any_wait_bounded : assert (any_passed_q < CountBits'(Entries));

      // Inductive strengthening: the count plus the turns still ahead stays within the bound.
      // While the tracked entry itself is kept, the next issue of its kind is its own.
      if (trk_lp_ready && !(trk_lp_keep && trk_lp_last[trk_idx_q])) begin
        lp_budget_kept : assert (lp_budget < (CountBits + 1)'(Entries));
      end
      if (trk_mp_ready && !(u_dut.mp_keep_q && u_dut.u_mp_arb.last_gnt_q[trk_idx_q])) begin
        mp_budget_kept : assert (mp_budget < (CountBits + 1)'(Entries));
      end
      if (trk_any_wait) begin
        any_budget_kept : assert (any_budget < (CountBits + 1)'(Entries));
      end
      if (u_dut.lp_keep_q) begin
        lp_held_ready : assert ((u_dut.u_lp_arb.last_gnt_q & u_dut.normal_ready_vec) != '0);
      end
      if (u_dut.mp_keep_q) begin
        mp_held_ready : assert ((u_dut.u_mp_arb.last_gnt_q & u_dut.mp_ready_vec) != '0);
      end
    end
  end

  // Arbiter turn state is one winner and the entries above it
  for (genvar arb = 0; arb < 4; arb++) begin : gen_turn
    logic [Entries-1:0] last;
    logic [Entries-1:0] above;

    if (arb == 0) begin : gen_lp
      assign last  = u_dut.u_lp_arb.last_gnt_q;
      assign above = u_dut.u_lp_arb.above_last_q;
    end else if (arb == 1) begin : gen_mp
      assign last  = u_dut.u_mp_arb.last_gnt_q;
      assign above = u_dut.u_mp_arb.above_last_q;
    end else if (arb == 2) begin : gen_any
      assign last  = u_dut.u_any_arb.last_gnt_q;
      assign above = u_dut.u_any_arb.above_last_q;
    end else begin : gen_urgent
      assign last  = u_dut.u_urgent_arb.last_gnt_q;
      assign above = u_dut.u_urgent_arb.above_last_q;
    end

    always_comb begin
      if (!init_q) begin
        turn_onehot : assert ((last & (last - Entries'(1))) == '0);
        turn_above : assert (above == ((last == '0) ? '0 : ~((last << 1) - Entries'(1))));
      end
    end
  end

  // URGENT LOADS
  // An urgent entry is offered only in the cycle after a clear slot, after two held cycles, and
  // then ahead of every other load, and every clear slot is used. The clear request is up exactly
  // while the hold is up and an urgent entry is ready. The hold stays up while an entry is
  // urgent, whether it waits or is in the load pipe. An entry turns urgent only at a load-pipe
  // result that reports a lost pass when its previous pass lost too.
  logic               lp_hold_past_q;
  logic [Entries-1:0] urgent_past_q;
  logic [Entries-1:0] second_loss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_hold_past_q <= 1'b0;
      urgent_past_q  <= '0;
      second_loss_q  <= '0;
    end else begin
      lp_hold_past_q <= lp_hold;
      urgent_past_q  <= u_dut.urgent_q;
      for (int entry = 0; entry < Entries; entry++) begin
        second_loss_q[entry] <= lp_upd_valid && lp_upd_idx == idx_t'(entry) && upd_lost_i &&
                                u_dut.lost_q[entry];
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      if (lp_issue_valid && u_dut.urgent_q[lp_issue_idx]) begin
        urgent_after_clear : assert (clear_q);
        urgent_held : assert (lp_hold && lp_hold_past_q);
      end
      if (clear_q) begin
        clear_used : assert (lp_issue_valid && u_dut.urgent_q[lp_issue_idx]);
      end
      clear_request : assert (clear_req == (lp_hold && u_dut.urgent_ready_vec != '0));
      urgent_marked : assert (lp_issue_urgent == (lp_issue_valid && u_dut.urgent_q[lp_issue_idx]));
    end
  end

  // Every urgent entry is waiting ready for the load pipe or is in it, and no older load of its
  // word waits, as for every entry in a pipe
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_urgent
    always_comb begin
      if (!init_q) begin
        older_wait_kept :
        assert (u_dut.older_wait_q[entry] == ((u_dut.older_q[entry] & u_dut.valid_q) != '0));
        if (in_lp_q[entry] || in_mp_q[entry]) begin
          issued_in_order : assert ((u_dut.older_q[entry] & u_dut.valid_q) == '0);
        end
        if (u_dut.urgent_q[entry] && !urgent_past_q[entry]) begin
          urgent_second_loss : assert (second_loss_q[entry]);
        end
        if (u_dut.lost_q[entry]) begin
          lost_cond :
          assert (u_dut.valid_q[entry] && !u_dut.main_q[entry] &&
                  (u_dut.cond_q[entry] == DZ_RQ_READY && !in_mp_q[entry]
                   || u_dut.cond_q[entry] == DZ_RQ_BUSY && in_lp_q[entry]));
        end
        if (u_dut.urgent_q[entry]) begin
          urgent_lost : assert (u_dut.lost_q[entry]);
          urgent_live : assert (u_dut.valid_q[entry] && !u_dut.main_q[entry]);
          urgent_cond :
          assert (u_dut.cond_q[entry] == DZ_RQ_READY && !in_mp_q[entry]
                  || u_dut.cond_q[entry] == DZ_RQ_BUSY && in_lp_q[entry]);
          urgent_in_order : assert ((u_dut.older_q[entry] & u_dut.valid_q) == '0);
        end
      end
    end
  end

  // COVER
  always_comb begin
    if (!init_q) begin
      wake_at_registration : cover (trk_missed_q && trk_live_q);
      tracked_replayed : cover (trk_live_q && trk_upd && !upd_done_i && free_count == '0);
      tracked_passed : cover (lp_passed_q == CountBits'(Entries - 1));
      urgent_passes : cover (trk_lp_ready && trk_urgent && !clear_q
                             && lp_issue_valid && !u_dut.urgent_q[lp_issue_idx]);
      urgent_ahead : cover (lp_fire && lp_fire_urgent && u_dut.normal_ready_vec != '0);
      younger_released : cover (yng_live_q && trk_upd && upd_done_i
                                && u_dut.cond_q[yng_idx_q] == DZ_RQ_READY);
      younger_held : cover (yng_live_q && trk_live_q && u_dut.cond_q[yng_idx_q] == DZ_RQ_READY
                            && u_dut.cond_q[trk_idx_q] != DZ_RQ_READY);
    end
  end

endmodule
