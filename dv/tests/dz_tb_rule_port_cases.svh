    // NC AND DEVICE LOAD RESPONSES ON A BUSY LOAD CHANNEL
    // The load response has no ready, so responses that meet in one cycle must all reach the
    // core in later cycles. Five NC and device loads on ordering IDs 0, 0, 1, 1 and 2 are taken
    // in five consecutive cycles, their R beats come back in five consecutive cycles, and in
    // those cycles the load channel is kept busy by other answers: by hits taken every cycle,
    // or by replayed loads woken by fills. Every load must be answered once, with its data.
    localparam int unsigned BurstLatency = 20;
    localparam int unsigned BurstLoads = 5;
    localparam int unsigned BurstOrder[BurstLoads] = '{0, 0, 1, 1, 2};

    function addr_t burst_addr(int k);
      if (k < 3) return NcBase + addr_t'(12'h800 + 12'h010 * k);
      return DevBase + addr_t'(12'h808 + 12'h010 * (k - 3));
    endfunction

    function void burst_init();
      for (int k = 0; k < BurstLoads; k++) begin
        addr_t line;
        line = burst_addr(k) & ~addr_t'(LineBytes - 1);
        if (!model.known(line)) begin
          init_line(line, 1'b1);
        end
      end
    endfunction

    // The five loads, queued back to back behind whatever the port already holds
    function void burst_queue(ref dz_tb_txn burst[$], input int delay);
      burst.delete();
      for (int k = 0; k < BurstLoads; k++) begin
        dz_tb_txn t;
        t = ld(0, burst_addr(k), 3, DZ_LD_LOAD, (k == 0) ? delay : 0);
        t.order = int'(BurstOrder[k] % OrderIds);
        burst.push_back(t);
      end
    endfunction

    // Every load is waited for without a limit, so a lost response ends the run by the watchdog
    task burst_check(dz_tb_txn loads[$], string what);
      foreach (loads[k]) begin
        wait_done(loads[k]);
      end
      foreach (loads[k]) begin
        expect_err(loads[k], DZ_ERR_NONE, what);
        expect_value(loads[k], mem_word(loads[k].addr, 8), what);
      end
    endtask

    function bit nc_id(int id);
      int top;
      top = 1 << (Cfg.ace_id_bits - 1);
      return id >= top && id < top + int'(OrderIds);
    endfunction

    // Cycles of the last R beats of NC and device reads from a cycle on
    function void burst_r_cycles(longint after, ref longint beats[$]);
      beats.delete();
      foreach (rule_r_last[k]) begin
        if (rule_r_last[k].cache == 0 && rule_r_last[k].cycle >= after &&
            nc_id(rule_r_last[k].id)) begin
          beats.push_back(rule_r_last[k].cycle);
        end
      end
    endfunction

    function int answers_between(dz_tb_txn loads[$], longint from, longint to);
      int n;
      n = 0;
      foreach (loads[k]) begin
        if (loads[k].done && loads[k].rsp_cycle >= from && loads[k].rsp_cycle <= to) n++;
      end
      return n;
    endfunction

    function void burst_show(dz_tb_txn burst[$], longint after, string what);
      string line;
      line = "";
      foreach (burst[k]) begin
        line = {line, $sformatf(" %h order %0d taken %0d answered %0d;", burst[k].addr,
                                burst[k].order, burst[k].issue_cycle, burst[k].rsp_cycle)};
      end
      $display("%s:%s", what, line);
      line = "";
      foreach (rule_ar[k]) begin
        if (rule_ar[k].cache == 0 && rule_ar[k].cycle >= after && nc_id(rule_ar[k].id)) begin
          line = {line, $sformatf(" %0d id %0d %h;", rule_ar[k].cycle, rule_ar[k].id,
                                  rule_ar[k].addr)};
        end
      end
      $display("%s: NC and device ARs:%s", what, line);
      line = "";
      foreach (rule_r_last[k]) begin
        if (rule_r_last[k].cache == 0 && rule_r_last[k].cycle >= after &&
            nc_id(rule_r_last[k].id)) begin
          line = {line, $sformatf(" %0d id %0d;", rule_r_last[k].cycle, rule_r_last[k].id)};
        end
      end
      $display("%s: NC and device R beats:%s", what, line);
    endfunction

    // Port events of cache 0, one line per cycle, so that a run stopped by an RTL assertion
    // still shows the case
    task burst_trace(int length);
      repeat (length) begin
        string line;
        @(posedge clk);
        line = "";
        if (core_req[0].ld_valid && core_rsp[0].ld_ready) begin
          dz_mem_e mem;
          mem = dz_mem_e'(core_req[0].ld.mem);
          line = {line, $sformatf(" take %s %h tag %0d;", mem.name(), core_req[0].ld.addr,
                                  core_req[0].ld.tag)};
        end
        if (ace_req[0].ar_valid && ace_rsp[0].ar_ready && nc_id(int'(ace_req[0].ar.id))) begin
          line = {line, $sformatf(" AR id %0d %h;", ace_req[0].ar.id, ace_req[0].ar.addr)};
        end
        if (ace_rsp[0].r_valid && ace_req[0].r_ready) begin
          line = {line, $sformatf(" R id %0d", ace_rsp[0].r.id)};
          if (ace_rsp[0].r.last) line = {line, " last"};
          line = {line, ";"};
        end
        if (core_rsp[0].ld_rsp_valid) begin
          line = {line, $sformatf(" answer tag %0d;", core_rsp[0].ld_rsp.tag)};
        end
        if (line != "") $display("[%0d]%s", cycle, line);
      end
    endtask

    // HITS DURING THE R BURST
    // Four lines are held UniqueClean and a hit to one of them is taken in every cycle from the
    // cycle after the fifth NC load (round 0) or a few cycles later, until well after the R
    // beats, so every cycle of the burst already carries a hit answer.
    task t_rule_nc_rsp_burst();
      localparam int unsigned Rounds = 8;
      localparam int unsigned HitCycles = 2 * BurstLatency + 24;
      addr_t lines[4];
      dz_tb_txn t;

      u_ic.set_mode_fixed(BurstLatency);
      rule_watch_start();
      burst_init();

      // HELD LINES
      foreach (lines[k]) begin
        lines[k] = fresh_line();
        t = ld(0, lines[k]);
        wait_done(t);
      end
      wait_all_idle();
      cycles(20);
      foreach (lines[k]) begin
        t = ld(0, lines[k] + addr_t'(8 % LineBytes));
        wait_done(t);
        if (latency(t) != 3) begin
          fail($sformatf("set-up: load of held line %h answered in %0d cycles, not 3", lines[k],
                         latency(t)));
        end
      end

      for (int round = 0; round < Rounds; round++) begin
        dz_tb_txn burst[$];
        dz_tb_txn hits[$];
        longint start;
        longint beats[$];
        int gap;
        string what;
        gap = 3 * round;
        what = $sformatf("round %0d, hits from %0d cycles after the fifth NC load", round, gap + 1);
        start = longint'(cycle);
        if (round == 0 || verbose != 0) begin
          fork
            burst_trace(2 * BurstLatency);
          join_none
        end
        burst_queue(burst, 0);
        for (int k = 0; k < int'(HitCycles); k++) begin
          hits.push_back(ld(0, lines[k % 4] + addr_t'((8 * (k / 4)) % LineBytes), 3, DZ_LD_LOAD,
                            (k == 0) ? gap : 0));
        end
        burst_check(burst, {what, ": NC or device load"});
        burst_check(hits, {what, ": hit"});
        burst_r_cycles(start, beats);
        if (round == 0 || verbose != 0) begin
          burst_show(burst, start, what);
          if (beats.size() != 0) begin
            $display("%s: %0d hits answered from the first to the last NC R beat", what,
                     answers_between(hits, beats[0], beats[beats.size()-1]));
          end
        end
        wait_all_idle();
        cycles(10);
      end
      final_check();
    endtask

    // REPLAYED LOADS DURING THE R BURST
    // Loads that wait for a pending line are answered when its fill has been installed, and the
    // NC loads are placed at a swept distance from that fill, so in some rounds the woken loads
    // are answered in the cycles in which the NC R beats arrive. Two ways to make them wait:
    // - misses to two lines, with more loads merged behind them and no more than the replay
    //   queue holds, followed by the NC loads,
    // - a store miss to a line, the NC loads, and then loads of the other words of that line,
    //   which keeps the load channel free of misses while the NC loads are taken.
    // The sweep must reach the case at least once.
    task t_rule_nc_rsp_replay();
      localparam int unsigned MaxOffset = 40;
      localparam int unsigned Met = 3;
      int miss_loads;
      int line_words;
      int best;
      string best_round;
      int rounds_met;

      u_ic.set_mode_fixed(BurstLatency);
      rule_watch_start();
      burst_init();
      miss_loads = (Cfg.replay_entries < 8) ? int'(Cfg.replay_entries) : 8;
      line_words = int'(LineBytes / 8);
      best = -1;
      best_round = "";
      rounds_met = 0;

      for (int phase = 0; phase < 2; phase++) begin
        for (int offset = 0; offset <= int'(MaxOffset); offset++) begin
          dz_tb_txn burst[$];
          dz_tb_txn waiting[$];
          dz_tb_txn replayed[$];
          addr_t lines[2];
          longint start;
          longint beats[$];
          int overlap;
          string what;
          if (phase == 0) begin
            what = $sformatf("NC loads %0d cycles behind the load misses", offset);
          end else begin
            what = $sformatf("NC loads %0d cycles behind the store miss", offset);
          end
          start = longint'(cycle);
          foreach (lines[j]) begin
            lines[j] = fresh_line();
          end
          if (verbose != 0) begin
            fork
              burst_trace(offset + 3 * BurstLatency);
            join_none
          end
          if (phase == 0) begin
            for (int k = 0; k < miss_loads; k++) begin
              waiting.push_back(ld(0, lines[k % 2] + addr_t'((8 * (k / 2)) % LineBytes)));
            end
            burst_queue(burst, offset);
          end else begin
            void'(st(0, DZ_ST_STORE, lines[0]));
            burst_queue(burst, offset);
            for (int k = 1; k < line_words; k++) begin
              waiting.push_back(ld(0, lines[0] + addr_t'(8 * k)));
            end
          end
          burst_check(burst, {what, ": NC or device load"});
          burst_check(waiting, {what, ": cacheable load"});
          foreach (waiting[k]) begin
            if (latency(waiting[k]) > 3) replayed.push_back(waiting[k]);
          end
          burst_r_cycles(start, beats);
          overlap = 0;
          if (beats.size() != 0) begin
            overlap = answers_between(replayed, beats[0], beats[beats.size()-1] + 2);
          end
          if (overlap > best) begin
            best = overlap;
            best_round = what;
          end
          if (overlap >= int'(Met)) rounds_met++;
          if (verbose != 0) begin
            burst_show(burst, start, what);
            $display("%s: %0d replayed loads answered during the NC R beats", what, overlap);
          end
          wait_all_idle();
          cycles(10);
        end
      end
      $display("replayed loads answered during the NC R beats: at most %0d (%s), %0d rounds with %0d or more",
               best, best_round, rounds_met, Met);
      if (rounds_met == 0) begin
        fail($sformatf("no round answered %0d replayed loads during the NC R beats, so the case was not reached",
                       Met));
      end
      final_check();
    endtask
