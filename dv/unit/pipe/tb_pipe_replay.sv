// Replay queue wake-up rules, directed cases and a random run that must drain.
module tb_pipe_replay;

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  localparam dz_cfg_t Cfg = DzCornerTiny;
  localparam int unsigned Entries = Cfg.replay_entries;
  localparam int unsigned IdxBits = dz_log2(Entries);
  localparam int unsigned WaitBits = dz_log2((Cfg.mshrs > Cfg.evict_entries) ?
                                             Cfg.mshrs : Cfg.evict_entries);
  localparam int unsigned TagBits = Cfg.core_tag_bits;
  localparam int unsigned PaBits = Cfg.pa_bits;
  localparam int unsigned CountBits = $clog2(Entries + 1);
  localparam logic [PaBits-1:0] SharedWord = PaBits'(30) << 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                 alloc_valid;
  logic [TagBits-1:0]   alloc_tag;
  logic [PaBits-1:0]    alloc_addr;
  logic [2:0]           alloc_cond;
  logic [WaitBits-1:0]  alloc_wait;
  logic                 alloc_main;
  logic                 alloc_lost;
  logic                 lp_upd_valid;
  logic [IdxBits-1:0]   lp_upd_idx;
  logic                 lp_upd_done;
  logic [2:0]           lp_upd_cond;
  logic [WaitBits-1:0]  lp_upd_wait;
  logic                 lp_upd_lost;
  logic                 lp_hold;
  logic                 lp_urgent;
  logic                 clear_req;
  logic                 clear_q = 1'b0;
  logic                 slot_block = 1'b0;
  logic                 mp_upd_valid;
  logic [IdxBits-1:0]   mp_upd_idx;
  logic [2:0]           mp_upd_cond;
  logic [WaitBits-1:0]  mp_upd_wait;
  logic                 mp_upd_main;
  logic                 lp_valid;
  logic                 lp_ready;
  logic [IdxBits-1:0]   lp_idx;
  logic [TagBits-1:0]   lp_tag;
  logic                 mp_valid;
  logic                 mp_ready;
  logic [IdxBits-1:0]   mp_idx;
  logic [TagBits-1:0]   mp_tag;
  logic                 free_valid;
  logic [WaitBits-1:0]  free_idx;
  logic                 wake_any;
  logic                 avail;
  logic                 ev_valid;
  logic [WaitBits-1:0]  ev_idx;
  logic                 alloc_gen;
  logic                 free_gen;
  logic [CountBits-1:0] free_count;
  logic                 empty;

  dz_pipe_replay #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .alloc_valid_i     (alloc_valid),
      .alloc_tag_i       (alloc_tag),
      .alloc_addr_i      (alloc_addr),
      .alloc_size_i      ('0),
      .alloc_cond_i      (alloc_cond),
      .alloc_wait_idx_i  (alloc_wait),
      .alloc_wait_gen_i  (alloc_gen),
      .alloc_main_i      (alloc_main),
      .alloc_fwd_mask_i  ('0),
      .alloc_fwd_data_i  ('0),
      .alloc_zero_i      (1'b0),
      .alloc_lost_i      (alloc_lost),
      .zero_pending_i    (1'b0),
      .lp_upd_valid_i    (lp_upd_valid),
      .lp_upd_idx_i      (lp_upd_idx),
      .lp_upd_done_i     (lp_upd_done),
      .lp_upd_cond_i     (lp_upd_cond),
      .lp_upd_wait_idx_i (lp_upd_wait),
      .lp_upd_wait_gen_i (1'b0),
      .lp_upd_main_i     (1'b0),
      .lp_upd_lost_i     (lp_upd_lost),
      .lp_upd_exempt_i   (lp_upd_lost),
      .mp_upd_valid_i    (mp_upd_valid),
      .mp_upd_idx_i      (mp_upd_idx),
      .mp_upd_done_i     (1'b0),
      .mp_upd_cond_i     (mp_upd_cond),
      .mp_upd_wait_idx_i (mp_upd_wait),
      .mp_upd_wait_gen_i (1'b0),
      .mp_upd_main_i     (mp_upd_main),
      .lp_issue_valid_o  (lp_valid),
      .lp_issue_ready_i  (lp_ready),
      .lp_issue_idx_o    (lp_idx),
      .lp_issue_tag_o    (lp_tag),
      .lp_issue_addr_o   (),
      .lp_issue_size_o   (),
      .lp_issue_err_o    (),
      .lp_issue_fwd_mask_o(),
      .lp_issue_fwd_data_o(),
      .lp_issue_urgent_o (lp_urgent),
      .mp_issue_valid_o  (mp_valid),
      .mp_issue_ready_i  (mp_ready),
      .mp_issue_idx_o    (mp_idx),
      .mp_issue_tag_o    (mp_tag),
      .mp_issue_line_o   (),
      .mp_issue_size_o   (),
      .lp_hold_o         (lp_hold),
      .clear_req_o       (clear_req),
      .clear_i           (clear_q),
      .atomic_turn_i     (1'b0),
      .repair_urgent_i   (1'b0),
      .mshr_free_valid_i (free_valid),
      .mshr_free_idx_i   (free_idx),
      .mshr_free_gen_i   (free_gen),
      .mshr_free_err_i   (1'b0),
      .mshr_wake_any_i   (wake_any),
      .mshr_avail_i      (avail),
      .evict_done_valid_i(ev_valid),
      .evict_done_idx_i  (ev_idx),
      .evict_done_gen_i  (1'b0),
      .lk_line_i         ('0),
      .lk_hit_o          (),
      .at_line_i         ('0),
      .at_hit_o          (),
      .lp_lk_word_i      ('0),
      .lp_lk_hit_o       (),
      .free_count_o      (free_count),
      .empty_o           (empty)
  );

  int unsigned errors = 0;

  task automatic fail(string what);
    errors++;
    $display("%0t FAIL: %s", $time, what);
  endtask

  task automatic idle_inputs();
    alloc_valid  = 1'b0;
    alloc_lost   = 1'b0;
    mp_upd_valid = 1'b0;
    mp_ready     = 1'b0;
    free_valid   = 1'b0;
    wake_any     = 1'b0;
    ev_valid     = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // One line a live tag, unless the address is given
  task automatic alloc(int tag, logic [2:0] cond, int wait_idx, logic main);
    alloc_at(tag, cond, wait_idx, main, PaBits'(tag) << 6);
  endtask

  task automatic alloc_at(int tag, logic [2:0] cond, int wait_idx, logic main,
                          logic [PaBits-1:0] addr);
    alloc_valid = 1'b1;
    alloc_tag   = TagBits'(tag);
    alloc_addr  = addr;
    alloc_cond  = cond;
    alloc_wait  = WaitBits'(wait_idx);
    alloc_main  = main;
  endtask

  // Offered to the main pipe within a few cycles, then taken; returns the entry
  task automatic expect_main(int tag, int limit, output int entry);
    entry = -1;
    for (int cycle = 0; cycle < limit; cycle++) begin
      if (mp_valid && (mp_tag == TagBits'(tag))) begin
        entry    = mp_idx;
        mp_ready = 1'b1;
        step();
        return;
      end
      step();
    end
    fail($sformatf("tag %0d not issued to the main pipe within %0d cycles", tag, limit));
  endtask

  task automatic expect_quiet(int cycles, string what);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (mp_valid) begin
        fail($sformatf("%s: tag %0d issued", what, mp_tag));
      end
      step();
    end
  endtask

  task automatic main_result(int entry, logic [2:0] cond, int wait_idx);
    mp_upd_valid = 1'b1;
    mp_upd_idx   = IdxBits'(entry);
    mp_upd_cond  = cond;
    mp_upd_wait  = WaitBits'(wait_idx);
    mp_upd_main  = 1'b1;
  endtask

  // Waits for the load pipe's result of a tag, lost or final
  task automatic wait_lost(int tag, int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      if (lp_upd_valid && lp_upd_lost && (lp_s2_tag == TagBits'(tag))) begin
        step();
        return;
      end
      step();
    end
    fail($sformatf("tag %0d did not lose a pass within %0d cycles", tag, limit));
  endtask

  task automatic wait_done(int tag, int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      if (lp_upd_valid && lp_upd_done && (lp_s2_tag == TagBits'(tag))) begin
        return;
      end
      step();
    end
    fail($sformatf("tag %0d not answered within %0d cycles", tag, limit));
  endtask

  initial begin
    int entry;
    int entries[4];
    idle_inputs();
    alloc_tag   = '0;
    alloc_addr  = '0;
    alloc_cond  = '0;
    alloc_wait  = '0;
    alloc_main  = 1'b0;
    lp_upd_cond = '0;
    lp_upd_wait = '0;
    mp_upd_idx  = '0;
    mp_upd_cond = '0;
    mp_upd_wait = '0;
    mp_upd_main = 1'b0;
    free_idx    = '0;
    ev_idx      = '0;
    alloc_gen   = 1'b0;
    free_gen    = 1'b0;
    avail       = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    step();

    // MSHR wait: woken by its own MSHR only
    alloc(1, DZ_RQ_MSHR, 1, 1'b1);
    step();
    free_valid = 1'b1;
    free_idx   = 0;
    step();
    expect_quiet(4, "waiter on MSHR 1 woken by MSHR 0");
    free_valid = 1'b1;
    free_idx   = 1;
    step();
    expect_main(1, 3, entry);
    main_result(entry, DZ_RQ_READY, 0);
    mp_upd_main = 1'b0;
    step();

    // A request that registers in the cycle its MSHR is freed is woken
    for (int wait_cycles = 1; wait_cycles < 4; wait_cycles++) begin
      repeat (2) begin
        step();
      end
      free_valid = 1'b1;
      free_idx   = 0;
      repeat (wait_cycles - 1) step();
      alloc(1 + wait_cycles, DZ_RQ_MSHR, 0, 1'b1);
      if (wait_cycles == 1) begin
        free_valid = 1'b1;
        free_idx   = 0;
      end
      step();
      expect_main(1 + wait_cycles, 4, entry);
      main_result(entry, DZ_RQ_READY, 0);
      mp_upd_main = 1'b0;
      step();
    end
    repeat (4) begin
      step();
    end
    if (!empty) begin
      fail("queue not empty after the registration cases");
    end

    // MSHR 0 is freed and taken again, and a load registers on the new MSHR 0 two cycles later:
    // the free of the old one, still in the window, must not wake it
    free_valid = 1'b1;
    free_idx   = 0;
    step();
    step();
    alloc_gen = 1'b1;
    alloc(4, DZ_RQ_MSHR, 0, 1'b1);
    step();
    alloc_gen = 1'b0;
    expect_quiet(4, "waiter on the new MSHR 0 woken by the free of the old one");
    free_valid = 1'b1;
    free_idx   = 0;
    free_gen   = 1'b1;
    step();
    free_gen = 1'b0;
    expect_main(4, 3, entry);
    main_result(entry, DZ_RQ_READY, 0);
    mp_upd_main = 1'b0;
    step();
    repeat (4) begin
      step();
    end
    if (!empty) begin
      fail("queue not empty after the generation case");
    end

    // Free-MSHR waiters: an install wakes exactly one, the oldest
    for (int k = 0; k < 3; k++) begin
      alloc(5 + k, DZ_RQ_ANY_MSHR, 0, 1'b1);
      step();
    end
    expect_quiet(4, "free-MSHR waiter woken with no MSHR free");
    wake_any = 1'b1;
    step();
    expect_main(5, 3, entries[0]);
    expect_quiet(3, "second free-MSHR waiter woken by one install");

    // The woken request merges instead of allocating: its wake-up passes on once an MSHR is free
    avail = 1'b1;
    main_result(entries[0], DZ_RQ_MSHR, 2);
    step();
    expect_main(6, 4, entries[1]);
    expect_quiet(3, "two waiters woken for one free MSHR");
    main_result(entries[1], DZ_RQ_MSHR, 2);
    step();
    expect_main(7, 4, entries[2]);
    avail = 1'b0;
    main_result(entries[2], DZ_RQ_MSHR, 2);
    step();
    free_valid = 1'b1;
    free_idx   = 2;
    step();
    for (int k = 0; k < 3; k++) begin
      expect_main(5 + k, 6, entry);
      main_result(entry, DZ_RQ_READY, 0);
      mp_upd_main = 1'b0;
      step();
    end
    repeat (6) begin
      step();
    end

    // Eviction wait and free-way wait
    alloc(8, DZ_RQ_EVICT, 1, 1'b1);
    step();
    alloc(9, DZ_RQ_WAY, 0, 1'b1);
    step();
    expect_quiet(3, "eviction or way waiter woken early");
    ev_valid = 1'b1;
    ev_idx   = 0;
    step();
    expect_main(9, 3, entry);
    main_result(entry, DZ_RQ_READY, 0);
    mp_upd_main = 1'b0;
    step();
    expect_quiet(2, "waiter on eviction entry 1 woken by entry 0");
    ev_valid = 1'b1;
    ev_idx   = 1;
    step();
    expect_main(8, 3, entry);
    main_result(entry, DZ_RQ_READY, 0);
    mp_upd_main = 1'b0;
    step();
    repeat (4) begin
      step();
    end

    // Loads of one core word leave in the order they arrived: two ready loads wait for an older
    // one that waits on an MSHR
    lp_log.delete();
    alloc_at(10, DZ_RQ_MSHR, 3, 1'b1, SharedWord);
    step();
    alloc_at(11, DZ_RQ_READY, 0, 1'b0, SharedWord + 2);
    step();
    alloc_at(12, DZ_RQ_READY, 0, 1'b1, SharedWord + 4);
    step();
    expect_quiet(6, "load issued to the main pipe past an older load of its word");
    if (lp_log.size() != 0) begin
      fail($sformatf("tag %0d issued to the load pipe past an older load of its word", lp_log[0]));
    end
    free_valid = 1'b1;
    free_idx   = 3;
    step();
    expect_main(10, 4, entry);
    main_result(entry, DZ_RQ_READY, 0);
    mp_upd_main = 1'b0;
    step();
    expect_main(12, 12, entry);
    if ((lp_log.size() != 2) || (lp_log[0] != 10) || (lp_log[1] != 11)) begin
      fail($sformatf("same-word loads left the load pipe as %p, expected tags 10 and 11 before 12",
                     lp_log));
    end
    main_result(entry, DZ_RQ_READY, 0);
    mp_upd_main = 1'b0;
    step();
    repeat (6) begin
      step();
    end
    if (!empty) begin
      fail("queue not empty after the same-word case");
    end

    // A load whose first pass (its allocation) and first replayed pass both lose their bank
    // becomes urgent. The main-pipe hold and the clear request rise two cycles after that result.
    // The load is offered only in the cycle after a clear slot, ahead of a waiting load whose
    // offer the load pipe keeps refusing. A refused urgent offer is not kept and waits for the
    // next slot. The hold falls two cycles after the result of a granted pass.
    lp_log.delete();
    lp_lose[13] = 2;
    alloc_at(13, DZ_RQ_READY, 0, 1'b0, PaBits'(13) << 6);
    alloc_lost = 1'b1;
    step();
    wait_lost(13, 6);
    if (lp_hold || clear_req) begin
      fail("main-pipe hold or clear request raised one cycle after the lost pass");
    end
    if (lp_valid) begin
      fail("urgent load offered one cycle after the lost pass");
    end
    alloc_at(14, DZ_RQ_READY, 0, 1'b0, PaBits'(14) << 6);
    lp_refuse  = 1'b1;
    slot_block = 1'b1;
    step();
    if (!lp_hold || !clear_req) begin
      fail("main-pipe hold or clear request not raised two cycles after the lost pass");
    end
    if (!lp_valid || (lp_tag != TagBits'(14)) || lp_urgent) begin
      fail("waiting load not offered while the urgent load waits for its clear slot");
    end
    step();
    if (!lp_valid || (lp_tag != TagBits'(14)) || lp_urgent || !clear_req) begin
      fail("urgent load offered, or its request dropped, before a clear slot");
    end
    slot_block = 1'b0;
    step();
    if (!lp_valid || (lp_tag != TagBits'(13)) || !lp_urgent) begin
      fail("urgent load not offered ahead of the waiting load after a clear slot");
    end
    step();
    if (!lp_valid || (lp_tag != TagBits'(14)) || lp_urgent || !clear_req) begin
      fail("refused urgent offer kept, or its next clear slot not asked for");
    end
    step();
    if (!lp_valid || (lp_tag != TagBits'(13)) || !lp_urgent) begin
      fail("urgent load not offered again after the next clear slot");
    end
    lp_refuse = 1'b0;

    // Its second urgent pass loses too. The hold stays up and the clear request rises in the
    // cycle after the result, so the load is offered, as urgent, one cycle later.
    wait_lost(13, 6);
    if (!lp_hold || !clear_req) begin
      fail("main-pipe hold or clear request dropped after a lost urgent pass");
    end
    if (lp_valid) begin
      fail("urgent load offered without a clear slot after its lost pass");
    end
    step();
    if (!lp_valid || (lp_tag != TagBits'(13)) || !lp_urgent) begin
      fail("urgent load not offered in the cycle after its clear slot");
    end

    // The third pass is granted and the hold ends two cycles after its result
    wait_done(13, 6);
    for (int cycle = 1; cycle <= 3; cycle++) begin
      step();
      if (lp_hold != (cycle < 2)) begin
        fail($sformatf("main-pipe hold %0d cycles after the granted pass is %0b", cycle, lp_hold));
      end
    end
    repeat (6) step();
    // The waiting load goes in the cycle after the urgent load's first urgent pass
    if ((lp_log.size() != 4) || (lp_log[0] != 13) || (lp_log[1] != 13) || (lp_log[2] != 14) ||
        (lp_log[3] != 13)) begin
      fail($sformatf("urgent case issued %p, expected tags 13, 13, 14, 13", lp_log));
    end
    if (!empty) begin
      fail("queue not empty after the urgent case");
    end

    // A load whose allocation kept its bank is not urgent after one lost pass, only after the
    // second in a row. A granted pass in between starts the count again.
    lp_log.delete();
    lp_lose[15] = 1;
    alloc_at(15, DZ_RQ_READY, 0, 1'b0, PaBits'(15) << 6);
    step();
    wait_lost(15, 6);
    for (int cycle = 0; cycle < 4; cycle++) begin
      if (lp_hold || lp_urgent) begin
        fail("load made urgent by its first lost pass");
      end
      step();
    end
    repeat (4) step();
    if (!empty) begin
      fail("queue not empty after the single lost pass");
    end
    lp_lose[9] = 2;
    alloc_at(9, DZ_RQ_READY, 0, 1'b0, PaBits'(9) << 6);
    step();
    wait_lost(9, 6);
    if (lp_hold || lp_urgent) begin
      fail("load made urgent by its first lost replayed pass");
    end
    wait_lost(9, 6);
    step();
    if (!lp_hold || !clear_req) begin
      fail("main-pipe hold or clear request not raised after the second lost pass in a row");
    end
    step();
    if (!lp_valid || (lp_tag != TagBits'(9)) || !lp_urgent) begin
      fail("load not offered as urgent after its second lost pass in a row and a clear slot");
    end
    wait_done(9, 6);
    repeat (6) step();
    if ((lp_log.size() != 5) || (lp_log[0] != 15) || (lp_log[1] != 15) || (lp_log[2] != 9) ||
        (lp_log[3] != 9) || (lp_log[4] != 9)) begin
      fail($sformatf("lost-pass case issued %p, expected tags 15, 15, 9, 9, 9", lp_log));
    end
    if (!empty) begin
      fail("queue not empty after the lost-pass case");
    end

    if (errors == 0) begin
      $display("PASS tb_pipe_replay");
    end else begin
      $display("FAIL tb_pipe_replay: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Loads reissued to the load pipe finish there two cycles later, or lose their bank while the
  // tag has losses left. A refused offer models a bubble of the core port.
  logic               lp_s1_valid = 1'b0;
  logic [IdxBits-1:0] lp_s1_idx;
  logic [TagBits-1:0] lp_s1_tag;
  logic               lp_s2_valid = 1'b0;
  logic [IdxBits-1:0] lp_s2_idx;
  logic [TagBits-1:0] lp_s2_tag;
  logic               lp_refuse = 1'b0;
  int                 lp_lose[int];

  always @(posedge clk) begin
    if (lp_upd_valid && lp_upd_lost) begin
      lp_lose[int'(lp_s2_tag)] = lp_lose[int'(lp_s2_tag)] - 1;
    end
    lp_s2_valid <= lp_s1_valid;
    lp_s2_idx   <= lp_s1_idx;
    lp_s2_tag   <= lp_s1_tag;
    lp_s1_valid <= lp_valid && lp_ready;
    lp_s1_idx   <= lp_idx;
    lp_s1_tag   <= lp_tag;
  end

  assign lp_ready = lp_valid && !lp_refuse;

  // Main-pipe stage 0: a clear slot for each request, never two in a row, unless held off
  always @(posedge clk) begin
    clear_q <= rst_n && clear_req && !clear_q && !slot_block;
  end

  // Tags taken by the load pipe, in order
  int lp_log[$];

  always @(posedge clk) begin
    if (lp_valid && lp_ready) begin
      lp_log.push_back(int'(lp_tag));
    end
  end

  always_comb begin
    lp_upd_valid = lp_s2_valid;
    lp_upd_idx   = lp_s2_idx;
    lp_upd_lost  = lp_s2_valid && lp_lose.exists(int'(lp_s2_tag)) && (lp_lose[int'(lp_s2_tag)] > 0);
    lp_upd_done  = !lp_upd_lost;
  end

endmodule
