// Replay queue: loads that wait for an MSHR, an eviction entry, a free way or a retry.
module dz_pipe_replay #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
    localparam int unsigned Entries = Cfg.replay_entries,
    localparam int unsigned IdxBits = dz_pkg::dz_log2(Entries),
    localparam int unsigned WaitBits = dz_pkg::dz_log2(
        (Cfg.mshrs > Cfg.evict_entries) ? Cfg.mshrs : Cfg.evict_entries
    ),
    localparam int unsigned TagBits = Cfg.core_tag_bits,
    localparam int unsigned PaBits = Cfg.pa_bits,
    localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned WordBits = Cfg.core_data_bits,
    localparam int unsigned WordBytes = WordBits / 8,
    localparam int unsigned WordAddr = PaBits - $clog2(WordBytes),
    localparam int unsigned CountBits = $clog2(Entries + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // New waiting load from load pipe stage 2
    input  logic                 alloc_valid_i,
    input  logic [  TagBits-1:0] alloc_tag_i,
    input  logic [   PaBits-1:0] alloc_addr_i,
    input  logic [          2:0] alloc_size_i,
    input  logic [          2:0] alloc_cond_i,
    input  logic [ WaitBits-1:0] alloc_wait_idx_i,
    input  logic                 alloc_wait_gen_i,
    input  logic                 alloc_main_i,
    input  logic [WordBytes-1:0] alloc_fwd_mask_i,     // store bytes seen at the first lookup
    input  logic [ WordBits-1:0] alloc_fwd_data_i,
    input  logic                 alloc_zero_i,         // younger than a pending CBO_ZERO
    input  logic                 alloc_lost_i,         // its first pass lost its bank or tag port
    input  logic                 zero_pending_i,       // a CBO_ZERO is taken and not answered
    // Result of a replayed load in load pipe stage 2
    input  logic                 lp_upd_valid_i,
    input  logic [  IdxBits-1:0] lp_upd_idx_i,
    input  logic                 lp_upd_done_i,
    input  logic [          2:0] lp_upd_cond_i,
    input  logic [ WaitBits-1:0] lp_upd_wait_idx_i,
    input  logic                 lp_upd_wait_gen_i,
    input  logic                 lp_upd_main_i,
    input  logic                 lp_upd_lost_i,        // the pass lost its bank or tag port
    input  logic                 lp_upd_exempt_i,      // only to a bank queue
    // Result of a replayed load in main pipe stage 3
    input  logic                 mp_upd_valid_i,
    input  logic [  IdxBits-1:0] mp_upd_idx_i,
    input  logic                 mp_upd_done_i,
    input  logic [          2:0] mp_upd_cond_i,
    input  logic [ WaitBits-1:0] mp_upd_wait_idx_i,
    input  logic                 mp_upd_wait_gen_i,
    input  logic                 mp_upd_main_i,
    // Issue to the load pipe
    output logic                 lp_issue_valid_o,
    input  logic                 lp_issue_ready_i,
    output logic [  IdxBits-1:0] lp_issue_idx_o,
    output logic [  TagBits-1:0] lp_issue_tag_o,
    output logic [   PaBits-1:0] lp_issue_addr_o,
    output logic [          2:0] lp_issue_size_o,
    output logic                 lp_issue_err_o,       // its line's read failed
    output logic [WordBytes-1:0] lp_issue_fwd_mask_o,
    output logic [ WordBits-1:0] lp_issue_fwd_data_o,
    output logic                 lp_issue_zero_o,
    output logic                 lp_issue_urgent_o,
    // Issue to the main pipe
    output logic                 mp_issue_valid_o,
    input  logic                 mp_issue_ready_i,
    output logic [  IdxBits-1:0] mp_issue_idx_o,
    output logic [  TagBits-1:0] mp_issue_tag_o,
    output logic [ LineAddr-1:0] mp_issue_line_o,
    output logic [          2:0] mp_issue_size_o,
    // Main-pipe hold for a load that lost its bank twice in a row
    output logic                 lp_hold_o,
    output logic                 clear_req_o,          // registered: an urgent load is ready
    input  logic                 clear_i,              // registered: the last cycle was a clear slot
    input  logic                 atomic_turn_i,        // the atomic port takes a snoop turn
    input  logic                 repair_urgent_i,      // an urgent repair enters the main pipe
    // Wake-up events
    input  logic                 mshr_free_valid_i,    // main pipe freed an MSHR
    input  logic [ WaitBits-1:0] mshr_free_idx_i,
    input  logic                 mshr_free_gen_i,
    input  logic                 mshr_free_err_i,
    input  logic                 mshr_wake_any_i,      // fill install entered stage 0
    input  logic                 mshr_avail_i,         // MSHR file has a free entry
    input  logic                 evict_done_valid_i,
    input  logic [ WaitBits-1:0] evict_done_idx_i,
    input  logic                 evict_done_gen_i,
    // Waiting loads of one line, for stores that must not pass them
    input  logic [ LineAddr-1:0] lk_line_i,
    output logic                 lk_hit_o,
    // Waiting loads of the line of an atomic, which is performed after them
    input  logic [ LineAddr-1:0] at_line_i,
    output logic                 at_hit_o,
    // Waiting loads of one core word, for new loads that must not pass them
    input  logic [ WordAddr-1:0] lp_lk_word_i,
    output logic                 lp_lk_hit_o,
    // Status
    output logic [CountBits-1:0] free_count_o,
    output logic                 empty_o
);

  import dz_pkg::*;

  // WAIT CONDITIONS
  localparam logic [2:0] CondReady = dz_pipe_pkg::DZ_RQ_READY;
  localparam logic [2:0] CondMshr = dz_pipe_pkg::DZ_RQ_MSHR;
  localparam logic [2:0] CondAnyMshr = dz_pipe_pkg::DZ_RQ_ANY_MSHR;
  localparam logic [2:0] CondEvict = dz_pipe_pkg::DZ_RQ_EVICT;
  localparam logic [2:0] CondWay = dz_pipe_pkg::DZ_RQ_WAY;
  localparam logic [2:0] CondBusy = dz_pipe_pkg::DZ_RQ_BUSY;

  // Events are kept for this many cycles so a request that looked up its MSHR a few cycles before
  // it registers still sees the free. Each event carries the generation of its entry, and a waiter
  // matches index and generation, so an index freed and taken again never wakes it early.
  localparam int unsigned HistoryDepth = 3;
  localparam int unsigned MshrCount = Cfg.mshrs;
  localparam int unsigned EvictCount = Cfg.evict_entries;

  typedef struct packed {
    logic                valid;
    logic [WaitBits-1:0] idx;
    logic                gen;
  } event_t;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][2:0] cond_q;
  logic [Entries-1:0][WaitBits-1:0] wait_idx_q;
  logic [Entries-1:0] wait_gen_q;
  logic [Entries-1:0] main_q;
  logic [Entries-1:0] token_q;  // woken for a free MSHR and not yet resolved
  logic [Entries-1:0] err_q;
  logic [Entries-1:0][TagBits-1:0] tag_q;
  logic [Entries-1:0][PaBits-1:0] addr_q;
  logic [Entries-1:0][2:0] size_q;
  logic [Entries-1:0][WordBytes-1:0] fwd_mask_q;
  logic [Entries-1:0][WordBits-1:0] fwd_data_q;
  logic [Entries-1:0] zero_q;
  logic [Entries-1:0] lost_q;  // its last pass lost its bank or tag port
  logic [Entries-1:0] urgent_q;  // and so did the pass before
  logic [Entries-1:0][Entries-1:0] older_q;  // loads of the same core word that came first
  logic [Entries-1:0] older_wait_q;  // an older load of its core word is still queued
  logic [Entries-1:0] alloc_older;

  event_t mshr_event;
  event_t evict_event;
  event_t mshr_history_q[HistoryDepth];
  event_t evict_history_q[HistoryDepth];
  logic any_free_recent_q[HistoryDepth];
  logic any_free_recent;

  // EVENT HISTORY
  assign mshr_event  = '{valid: mshr_free_valid_i, idx: mshr_free_idx_i, gen: mshr_free_gen_i};
  assign evict_event = '{valid: evict_done_valid_i, idx: evict_done_idx_i, gen: evict_done_gen_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned depth = 0; depth < HistoryDepth; depth++) begin
        mshr_history_q[depth]    <= '0;
        evict_history_q[depth]   <= '0;
        any_free_recent_q[depth] <= 1'b0;
      end
    end else begin
      mshr_history_q[0]    <= mshr_event;
      evict_history_q[0]   <= evict_event;
      any_free_recent_q[0] <= mshr_free_valid_i || evict_done_valid_i;
      for (int unsigned depth = 1; depth < HistoryDepth; depth++) begin
        mshr_history_q[depth]    <= mshr_history_q[depth-1];
        evict_history_q[depth]   <= evict_history_q[depth-1];
        any_free_recent_q[depth] <= any_free_recent_q[depth-1];
      end
    end
  end

  always_comb begin
    any_free_recent = mshr_free_valid_i || evict_done_valid_i;
    for (int unsigned depth = 0; depth < HistoryDepth; depth++) begin
      any_free_recent |= any_free_recent_q[depth];
    end
  end

  function automatic logic event_match(event_t event_in, logic [WaitBits-1:0] wait_idx,
                                       logic wait_gen);
    return event_in.valid && (event_in.idx == wait_idx) && (event_in.gen == wait_gen);
  endfunction

  function automatic logic mshr_seen(logic [WaitBits-1:0] wait_idx, logic wait_gen);
    logic seen;
    seen = event_match(mshr_event, wait_idx, wait_gen);
    for (int unsigned depth = 0; depth < HistoryDepth; depth++) begin
      seen |= event_match(mshr_history_q[depth], wait_idx, wait_gen);
    end
    return seen;
  endfunction

  function automatic logic evict_seen(logic [WaitBits-1:0] wait_idx, logic wait_gen);
    logic seen;
    seen = event_match(evict_event, wait_idx, wait_gen);
    for (int unsigned depth = 0; depth < HistoryDepth; depth++) begin
      seen |= event_match(evict_history_q[depth], wait_idx, wait_gen);
    end
    return seen;
  endfunction

  // Condition on registration, woken at once when its event fired in the recent window
  function automatic logic [2:0] register_cond(logic [2:0] cond, logic [WaitBits-1:0] wait_idx,
                                               logic wait_gen);
    logic [2:0] result;
    result = cond;
    case (cond)
      CondMshr: begin
        if (32'(wait_idx) >= MshrCount || mshr_seen(wait_idx, wait_gen)) begin
          result = CondReady;
        end
      end
      CondEvict: begin
        if (32'(wait_idx) >= EvictCount || evict_seen(wait_idx, wait_gen)) begin
          result = CondReady;
        end
      end
      CondWay: begin
        if (any_free_recent) begin
          result = CondReady;
        end
      end
      default: ;
    endcase
    return result;
  endfunction

  // ALLOCATION SLOT
  logic [Entries-1:0] free_onehot;
  logic               free_any;

  dz_find_first #(
      .N(Entries)
  ) u_free_first (
      .in_i    (~valid_q),
      .onehot_o(free_onehot),
      .index_o (),
      .valid_o (free_any)
  );

  // ISSUE SELECTION
  // Round robin over the ready entries of each pipe. An offer the pipe refuses is kept until it is
  // taken, so the turn moves only with an issue and a ready entry waits for at most Entries - 1
  // issues of other entries of its kind to its pipe. Urgent offers are the exception below.
  logic [Entries-1:0] lp_ready_vec;
  logic [Entries-1:0] mp_ready_vec;
  logic [Entries-1:0] lp_pick;
  logic [Entries-1:0] mp_pick;
  logic               lp_keep_q;
  logic               mp_keep_q;

  // Loads of one core word issue in the order they arrived, so a later one never returns an older
  // value than an earlier one
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_ready
    assign alloc_older[entry] = valid_q[entry] &&
                                (addr_q[entry][PaBits-1:PaBits-WordAddr] ==
                                 alloc_addr_i[PaBits-1:PaBits-WordAddr]);
    assign lp_ready_vec[entry] = valid_q[entry] && (cond_q[entry] == CondReady) &&
                                 !main_q[entry] && !older_wait_q[entry];
    assign mp_ready_vec[entry] = valid_q[entry] && (cond_q[entry] == CondReady) &&
                                 main_q[entry] && !older_wait_q[entry];
  end

  // URGENT LOADS
  // While an entry is urgent the main pipe admits none of the cache's own work that reads the
  // data array. An urgent entry is offered only in the cycle after a clear slot, in which no
  // main-pipe operation can take its bank or its tag port, and one per slot. Urgent entries go
  // ahead of every other load, in turn among themselves. An offer refused for a bubble is not
  // kept, and the entry waits for the next slot. The hold stays up while the load is in the pipe,
  // so a store drain or other work cannot fill its bank queue to the fill mark between passes.
  logic [Entries-1:0] urgent_ready_vec;
  logic [Entries-1:0] normal_ready_vec;
  logic [Entries-1:0] urgent_taken;
  logic [Entries-1:0] urgent_back;  // returns ready and urgent from a lost pass
  logic               lp_hold_q;
  logic               clear_req_q;
  logic               urgent_offer;
  logic [Entries-1:0] urgent_pick;
  logic [IdxBits-1:0] urgent_idx;
  logic [Entries-1:0] normal_pick;
  logic [IdxBits-1:0] normal_idx;
  logic               normal_valid;

  assign urgent_ready_vec = lp_ready_vec & urgent_q;
  assign normal_ready_vec = lp_ready_vec & ~urgent_q;
  assign urgent_offer     = clear_i && (urgent_ready_vec != '0);
  assign urgent_taken     = (urgent_offer && lp_issue_ready_i) ? urgent_pick : '0;

  // The request of the next cycle is built here from this cycle's entries and results, so the
  // main pipe gets it from a register: the hold is up and an urgent entry is ready.
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_urgent_back
    assign urgent_back[entry] = lp_upd_valid_i && (32'(lp_upd_idx_i) == entry) &&
                                lp_upd_lost_i && lost_q[entry];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_hold_q   <= 1'b0;
      clear_req_q <= 1'b0;
    end else begin
      lp_hold_q   <= (urgent_q != '0);
      clear_req_q <= (urgent_q != '0) && (((urgent_ready_vec & ~urgent_taken) | urgent_back) != '0);
    end
  end

  assign lp_hold_o   = lp_hold_q;
  assign clear_req_o = clear_req_q;

  // Both picks are made without clear_i, which arrives late from the main pipe. It only selects
  // the issue and moves the turn of the arbiter whose pick is used. The other loads' turn stands
  // still while urgent ones are offered.
  dz_rr_arb #(
      .N(Entries)
  ) u_urgent_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (urgent_ready_vec),
      .hold_i     (1'b0),
      .advance_i  (clear_i),
      .gnt_o      (urgent_pick),
      .gnt_index_o(urgent_idx),
      .gnt_valid_o()
  );

  dz_rr_arb #(
      .N(Entries)
  ) u_lp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (normal_ready_vec),
      .hold_i     (lp_keep_q),
      .advance_i  (!urgent_offer),
      .gnt_o      (normal_pick),
      .gnt_index_o(normal_idx),
      .gnt_valid_o(normal_valid)
  );

  assign lp_pick          = urgent_offer ? urgent_pick : normal_pick;
  assign lp_issue_idx_o   = urgent_offer ? urgent_idx : normal_idx;
  assign lp_issue_valid_o = urgent_offer || normal_valid;

  dz_rr_arb #(
      .N(Entries)
  ) u_mp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (mp_ready_vec),
      .hold_i     (mp_keep_q),
      .advance_i  (1'b1),
      .gnt_o      (mp_pick),
      .gnt_index_o(mp_issue_idx_o),
      .gnt_valid_o(mp_issue_valid_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_keep_q <= 1'b0;
      mp_keep_q <= 1'b0;
    end else begin
      lp_keep_q <= urgent_offer ? lp_keep_q : (normal_valid && !lp_issue_ready_i);
      mp_keep_q <= mp_issue_valid_o && !mp_issue_ready_i;
    end
  end

  // LOAD PIPE PAYLOAD
  typedef struct packed {
    logic [TagBits-1:0]   tag;
    logic [PaBits-1:0]    addr;
    logic [2:0]           size;
    logic                 err;
    logic [WordBytes-1:0] fwd_mask;
    logic [WordBits-1:0]  fwd_data;
    logic                 zero;
  } lp_payload_t;

  lp_payload_t [Entries-1:0] entry_payload;
  lp_payload_t               issue_payload;
  lp_payload_t               mp_payload;
  logic        [Entries-1:0] lp_read;
  logic        [Entries-1:0] mp_read;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_payload
    assign entry_payload[entry] = '{
            tag: tag_q[entry],
            addr: addr_q[entry],
            size: size_q[entry],
            err: err_q[entry],
            fwd_mask: fwd_mask_q[entry],
            fwd_data: fwd_data_q[entry],
            zero: zero_q[entry]
        };
  end

  // The payloads are read with the one-hot picks, so no index decode lies on the path. With no
  // pick they show entry 0, as an index read did.
  assign lp_read = lp_pick | Entries'(!lp_issue_valid_o);
  assign mp_read = mp_pick | Entries'(!mp_issue_valid_o);

  always_comb begin
    issue_payload = '0;
    mp_payload    = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      issue_payload |= entry_payload[entry] & {$bits(lp_payload_t) {lp_read[entry]}};
      mp_payload |= entry_payload[entry] & {$bits(lp_payload_t) {mp_read[entry]}};
    end
  end

  assign lp_issue_tag_o      = issue_payload.tag;
  assign lp_issue_addr_o     = issue_payload.addr;
  assign lp_issue_size_o     = issue_payload.size;
  assign lp_issue_err_o      = issue_payload.err;
  assign lp_issue_fwd_mask_o = issue_payload.fwd_mask;
  assign lp_issue_fwd_data_o = issue_payload.fwd_data;
  assign lp_issue_zero_o     = issue_payload.zero;
  assign lp_issue_urgent_o   = urgent_offer;

  // A load held for a CBO_ZERO is younger than every buffered store, which drains ahead of that
  // CBO. Stores therefore pass it, or the CBO would wait for the load that waits for the CBO.
  always_comb begin
    lk_hit_o = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      lk_hit_o |= valid_q[entry] && !zero_q[entry] &&
                  (addr_q[entry][PaBits-1:dz_offset_bits(Cfg)] == lk_line_i);
    end
  end

  always_comb begin
    lp_lk_hit_o = 1'b0;
    at_hit_o    = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      lp_lk_hit_o |= valid_q[entry] && (addr_q[entry][PaBits-1:PaBits-WordAddr] == lp_lk_word_i);
      at_hit_o |= valid_q[entry] && (addr_q[entry][PaBits-1:dz_offset_bits(Cfg)] == at_line_i);
    end
  end

  assign mp_issue_tag_o  = mp_payload.tag;
  assign mp_issue_line_o = mp_payload.addr[PaBits-1:dz_offset_bits(Cfg)];
  assign mp_issue_size_o = mp_payload.size;

  // FREE-MSHR WAKE-UPS
  // The install wakes one waiter for a free MSHR. Besides, while an MSHR is free and no woken
  // waiter is still unresolved, the next waiter in turn is woken, so a wake-up taken by a request
  // that did not allocate passes on. Waiters are woken round robin and the turn moves only with a
  // wake-up, so a waiter sees at most Entries - 1 wake-ups of others before its own.
  logic [Entries-1:0] any_wait_vec;
  logic [Entries-1:0] any_pick;
  logic               token_out;
  logic               wake_event;
  logic               wake_any;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_any_wait
    // A load behind an older one of its word is not woken, or it would hold the wake-up
    assign any_wait_vec[entry] = valid_q[entry] && (cond_q[entry] == CondAnyMshr) &&
                                 !older_wait_q[entry];
  end

  assign token_out  = |(token_q & valid_q);
  assign wake_event = mshr_wake_any_i || (mshr_avail_i && !token_out);

  dz_rr_arb #(
      .N(Entries)
  ) u_any_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wake_event ? any_wait_vec : '0),
      .hold_i     (1'b0),
      .advance_i  (1'b1),
      .gnt_o      (any_pick),
      .gnt_index_o(),
      .gnt_valid_o(wake_any)
  );

  // OCCUPANCY AND SAME-WORD ORDER
  // The wait behind an older load of the same word is registered, which keeps the reduction over
  // every entry off the issue paths. It is built from the next masks and occupancy.
  logic [Entries-1:0]              valid_d;
  logic [Entries-1:0][Entries-1:0] older_d;
  logic [Entries-1:0]              older_wait_d;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      valid_d[entry] = valid_q[entry];
      // A freed entry is dropped from every mask before its slot can be taken again
      older_d[entry] = older_q[entry] & valid_q;
      if (lp_upd_valid_i && (32'(lp_upd_idx_i) == entry)) begin
        valid_d[entry] = !lp_upd_done_i;
      end
      if (mp_upd_valid_i && (32'(mp_upd_idx_i) == entry)) begin
        valid_d[entry] = !mp_upd_done_i;
      end
      if (alloc_valid_i && free_onehot[entry]) begin
        valid_d[entry] = 1'b1;
        older_d[entry] = alloc_older;
      end
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      older_wait_d[entry] = (older_d[entry] & valid_d) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      older_q      <= '0;
      older_wait_q <= '0;
    end else begin
      valid_q      <= valid_d;
      older_q      <= older_d;
      older_wait_q <= older_wait_d;
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_q     <= '0;
      wait_idx_q <= '0;
      wait_gen_q <= '0;
      main_q     <= '0;
      token_q    <= '0;
      err_q      <= '0;
      tag_q      <= '0;
      addr_q     <= '0;
      size_q     <= '0;
      fwd_mask_q <= '0;
      fwd_data_q <= '0;
      zero_q     <= '0;
      lost_q     <= '0;
      urgent_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        // Events on sleeping entries
        case (cond_q[entry])
          CondMshr: begin
            if (event_match(mshr_event, wait_idx_q[entry], wait_gen_q[entry])) begin
              cond_q[entry] <= CondReady;
              // A failed fill answers its waiting loads with a bus error
              if (mshr_free_err_i) begin
                err_q[entry]  <= 1'b1;
                main_q[entry] <= 1'b0;
              end
            end
          end
          CondEvict: begin
            if (event_match(evict_event, wait_idx_q[entry], wait_gen_q[entry])) begin
              cond_q[entry] <= CondReady;
            end
          end
          CondWay: begin
            if (mshr_free_valid_i || evict_done_valid_i) begin
              cond_q[entry] <= CondReady;
            end
          end
          CondAnyMshr: begin
            if (wake_any && any_pick[entry]) begin
              cond_q[entry]  <= CondReady;
              token_q[entry] <= 1'b1;
            end
          end
          default: ;
        endcase

        // Issue
        if ((lp_issue_ready_i && lp_pick[entry]) || (mp_issue_ready_i && mp_pick[entry])) begin
          cond_q[entry] <= CondBusy;
        end

        // Results from the pipes
        if (lp_upd_valid_i && (32'(lp_upd_idx_i) == entry)) begin
          token_q[entry]    <= 1'b0;
          cond_q[entry]     <= register_cond(lp_upd_cond_i, lp_upd_wait_idx_i, lp_upd_wait_gen_i);
          wait_idx_q[entry] <= lp_upd_wait_idx_i;
          wait_gen_q[entry] <= lp_upd_wait_gen_i;
          main_q[entry]     <= lp_upd_main_i;
          lost_q[entry]     <= lp_upd_lost_i;
          urgent_q[entry]   <= lp_upd_lost_i && lost_q[entry];
        end
        if (mp_upd_valid_i && (32'(mp_upd_idx_i) == entry)) begin
          token_q[entry]    <= 1'b0;
          cond_q[entry]     <= register_cond(mp_upd_cond_i, mp_upd_wait_idx_i, mp_upd_wait_gen_i);
          wait_idx_q[entry] <= mp_upd_wait_idx_i;
          wait_gen_q[entry] <= mp_upd_wait_gen_i;
          main_q[entry]     <= mp_upd_main_i;
          lost_q[entry]     <= 1'b0;
          urgent_q[entry]   <= 1'b0;
        end

        // Loads held for a CBO_ZERO that has been performed are older than any later one, which
        // must then wait for them
        if (!zero_pending_i) begin
          zero_q[entry] <= 1'b0;
        end

        // New request
        if (alloc_valid_i && free_onehot[entry]) begin
          token_q[entry]    <= 1'b0;
          err_q[entry]      <= 1'b0;
          cond_q[entry]     <= register_cond(alloc_cond_i, alloc_wait_idx_i, alloc_wait_gen_i);
          wait_idx_q[entry] <= alloc_wait_idx_i;
          wait_gen_q[entry] <= alloc_wait_gen_i;
          main_q[entry]     <= alloc_main_i;
          tag_q[entry]      <= alloc_tag_i;
          addr_q[entry]     <= alloc_addr_i;
          size_q[entry]     <= alloc_size_i;
          fwd_mask_q[entry] <= alloc_fwd_mask_i;
          fwd_data_q[entry] <= alloc_fwd_data_i;
          zero_q[entry]     <= alloc_zero_i && zero_pending_i;
          lost_q[entry]     <= alloc_lost_i;
          urgent_q[entry]   <= 1'b0;
        end
      end
    end
  end

  // FREE COUNT
  logic [CountBits-1:0] free_count_q;
  logic [CountBits-1:0] free_count_d;

  always_comb begin
    free_count_d = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_count_d += CountBits'(!valid_q[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= CountBits'(Entries);
    end else begin
      free_count_q <= free_count_d;
    end
  end

  // The count lags the entries by a cycle, so it never overstates the space
  assign free_count_o = (free_count_q < free_count_d) ? free_count_q : free_count_d;
  assign empty_o      = (valid_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_any)
  else $error("dz_pipe_replay: allocation into a full queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_upd_valid_i |-> valid_q[lp_upd_idx_i] && (cond_q[lp_upd_idx_i] == CondBusy))
  else $error("dz_pipe_replay: load pipe result for an entry that is not in a pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mp_upd_valid_i |-> valid_q[mp_upd_idx_i] && (cond_q[mp_upd_idx_i] == CondBusy))
  else $error("dz_pipe_replay: main pipe result for an entry that is not in a pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_upd_valid_i && mp_upd_valid_i |-> lp_upd_idx_i != mp_upd_idx_i)
  else $error("dz_pipe_replay: two results for one entry");

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_older_wait
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     older_wait_q[entry] == ((older_q[entry] & valid_q) != '0))
    else $error("dz_pipe_replay: wait flag of entry %0d out of step with its older loads", entry);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) lp_issue_ready_i |-> lp_issue_valid_o)
  else $error("dz_pipe_replay: load pipe took an issue that was not offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mp_issue_ready_i |-> mp_issue_valid_o)
  else $error("dz_pipe_replay: main pipe took an issue that was not offered");

  // Same-word order: an entry is issued to either pipe only when no entry of its core word that
  // was allocated before it is still in the queue. The allocation stamps exist for this check.
  logic [31:0] alloc_count_q;
  logic [Entries-1:0][31:0] alloc_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q <= '0;
      alloc_stamp_q <= '0;
    end else if (alloc_valid_i) begin
      alloc_count_q <= alloc_count_q + 1;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (free_onehot[entry]) begin
          alloc_stamp_q[entry] <= alloc_count_q;
        end
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_word_order
    logic older_same_word;

    always_comb begin
      older_same_word = 1'b0;
      for (int unsigned other = 0; other < Entries; other++) begin
        if ((other != entry) && valid_q[other] &&
            (addr_q[other][PaBits-1:PaBits-WordAddr] == addr_q[entry][PaBits-1:PaBits-WordAddr]) &&
            (alloc_stamp_q[other] < alloc_stamp_q[entry])) begin
          older_same_word = 1'b1;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (lp_issue_valid_o && lp_issue_ready_i && lp_pick[entry]) ||
                     (mp_issue_valid_o && mp_issue_ready_i && mp_pick[entry]) |-> !older_same_word)
    else $error("dz_pipe_replay: entry %0d issued before an older load of its core word", entry);
  end

  // Bounded wait: issues or wake-ups of other entries while an entry is ready or waiting, until it
  // is offered. Urgent loads pass the others, so a load is counted only against loads of its own
  // kind.
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_fair
    logic [CountBits-1:0] lp_passed_q;
    logic [CountBits-1:0] mp_passed_q;
    logic [CountBits-1:0] any_passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lp_passed_q  <= '0;
        mp_passed_q  <= '0;
        any_passed_q <= '0;
      end else begin
        if (!lp_ready_vec[entry] || (lp_issue_valid_o && lp_pick[entry])) begin
          lp_passed_q <= '0;
        end else if (lp_issue_valid_o && lp_issue_ready_i && !lp_pick[entry] &&
                     (urgent_offer == urgent_q[entry])) begin
          lp_passed_q <= lp_passed_q + 1'b1;
        end
        if (!mp_ready_vec[entry]) begin
          mp_passed_q <= '0;
        end else if (mp_issue_valid_o && mp_issue_ready_i && !mp_pick[entry]) begin
          mp_passed_q <= mp_passed_q + 1'b1;
        end
        if (!any_wait_vec[entry]) begin
          any_passed_q <= '0;
        end else if (wake_any && !any_pick[entry]) begin
          any_passed_q <= any_passed_q + 1'b1;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lp_passed_q < CountBits'(Entries) && mp_passed_q < CountBits'(Entries))
    else $error("dz_pipe_replay: ready entry %0d passed over by %0d issues", entry, Entries);

    assert property (@(posedge clk_i) disable iff (!rst_ni) any_passed_q < CountBits'(Entries))
    else $error("dz_pipe_replay: entry %0d passed over by %0d free-MSHR wake-ups", entry, Entries);
  end

  // Urgent loads
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (urgent_q & ~(valid_q & ~main_q)) == '0)
  else $error("dz_pipe_replay: urgent entry that is free or bound for the main pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (urgent_q & ~lost_q) == '0)
  else $error("dz_pipe_replay: urgent entry whose last pass kept its bank");

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_urgent_cond
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lost_q[entry] |-> (cond_q[entry] == CondReady) || (cond_q[entry] == CondBusy))
    else $error("dz_pipe_replay: entry %0d sleeps on an event after a lost pass", entry);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_upd_valid_i && lp_upd_lost_i |-> !lp_upd_done_i && !lp_upd_main_i &&
                   (lp_upd_cond_i == CondReady))
  else $error("dz_pipe_replay: a pass that lost its bank was not sent back ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i && alloc_lost_i |-> !alloc_main_i && (alloc_cond_i == CondReady))
  else $error("dz_pipe_replay: a new load that lost its bank was not queued ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_issue_valid_o && urgent_q[lp_issue_idx_o] |-> clear_i)
  else $error("dz_pipe_replay: urgent entry offered outside the cycle after a clear slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_i |-> lp_issue_valid_o && urgent_q[lp_issue_idx_o])
  else $error("dz_pipe_replay: clear slot not used by an urgent entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_issue_urgent_o |-> lp_hold_q && $past(lp_hold_q))
  else $error("dz_pipe_replay: urgent entry offered without two held cycles before it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_req_o == (lp_hold_q && (urgent_ready_vec != '0)))
  else $error("dz_pipe_replay: clear request out of step with the ready urgent entries");

  // Urgency bound. An urgent entry asks for a clear slot one cycle after it turns urgent, gets
  // it within three more cycles (SnoopRun snoops of the main pipe), is offered in the next cycle
  // and returns its result two cycles later. Each pass lost to a bank queue at its fill mark
  // costs LostCost cycles more (result, request, three cycles of waiting, offer, stage 1). A
  // refused offer, or an offer to another urgent entry while this one is ready, costs OfferCost
  // cycles (no slot in the offer cycle, then up to SnoopRun snoops, the slot and the offer).
  //
  // Stage 0 makes no slot from the cycle a posted repair has waited 7 cycles until it enters,
  // which is at most 18 cycles after it was offered, and the snoops may then run SnoopRun cycles
  // again, so an urgent repair costs RepairCost. A turn of the atomic port takes the cycle of a
  // slot and restarts the snoop count, so it costs AtomicCost. Anything else that takes an
  // urgent pass shows at once.
  localparam int unsigned UrgentLimit = 8;
  localparam int unsigned LostCost = 7;
  localparam int unsigned OfferCost = 5;
  localparam int unsigned RepairCost = 18 - 7 + 1 + 3;
  localparam int unsigned AtomicCost = 1 + 3;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_urgent_bound
    logic [15:0] urgent_cycles_q;
    logic [15:0] allowed_q;
    logic        offer_lost;
    logic        pass_excused;

    assign offer_lost = urgent_q[entry] && lp_ready_vec[entry] && urgent_offer &&
                        !(lp_pick[entry] && lp_issue_ready_i);
    assign pass_excused = lp_upd_valid_i && (32'(lp_upd_idx_i) == entry) && lp_upd_exempt_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        urgent_cycles_q <= '0;
        allowed_q       <= 16'(UrgentLimit);
      end else if (!urgent_q[entry]) begin
        urgent_cycles_q <= '0;
        allowed_q       <= 16'(UrgentLimit);
      end else begin
        if (urgent_cycles_q != '1) begin
          urgent_cycles_q <= urgent_cycles_q + 1'b1;
        end
        allowed_q <= allowed_q + (offer_lost ? 16'(OfferCost) : '0) +
                     (pass_excused ? 16'(LostCost) : '0) +
                     (repair_urgent_i ? 16'(RepairCost) : '0) +
                     (atomic_turn_i ? 16'(AtomicCost) : '0);
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     urgent_q[entry] |-> urgent_cycles_q < allowed_q)
    else $error("dz_pipe_replay: entry %0d urgent for %0d cycles, %0d allowed",
                entry, urgent_cycles_q, allowed_q);
  end
`endif

endmodule
