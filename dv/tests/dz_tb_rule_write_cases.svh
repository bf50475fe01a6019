    // ONE TRANSACTION PER LINE
    // A coherent transaction of one cache, from its AR handshake to its last R beat, or from its
    // first AWVALID cycle to its B
    typedef struct {
      addr_t      line;
      longint     from;
      longint     to;     // -1 while it has no last response
      bit         write;
      logic [3:0] snoop;
    } line_txn_t;

    line_txn_t line_txns[$];

    function longint r_last_of(int c, int id, longint after);
      foreach (rule_r_last[k]) begin
        if (rule_r_last[k].cache == c && rule_r_last[k].id == id && rule_r_last[k].cycle > after) begin
          return rule_r_last[k].cycle;
        end
      end
      return -1;
    endfunction

    function void collect_line_txns(int c, longint after);
      line_txns.delete();
      foreach (rule_ar[k]) begin
        line_txn_t t;
        if (rule_ar[k].cache != c || rule_ar[k].cycle < after ||
            !coherent_domain(rule_ar[k].domain) || rule_ar[k].snoop == ArSnoopDvmComplete) begin
          continue;
        end
        t.line = rule_ar[k].addr & ~addr_t'(LineBytes - 1);
        t.from = rule_ar[k].cycle;
        t.to = r_last_of(c, rule_ar[k].id, rule_ar[k].cycle);
        t.write = 0;
        t.snoop = rule_ar[k].snoop;
        line_txns.push_back(t);
      end
      foreach (rule_aw[k]) begin
        line_txn_t t;
        if (rule_aw[k].cache != c || rule_aw[k].cycle < after ||
            !coherent_domain(rule_aw[k].domain)) begin
          continue;
        end
        t.line = rule_aw[k].addr & ~addr_t'(LineBytes - 1);
        t.from = rule_aw[k].cycle;
        t.to = b_of(c, rule_aw[k].id, rule_aw[k].cycle);
        t.write = 1;
        t.snoop = rule_aw[k].snoop;
        line_txns.push_back(t);
      end
    endfunction

    function string line_txn_text(line_txn_t t);
      return $sformatf("%s %h (snoop %b) from cycle %0d to %0d", t.write ? "write" : "read",
                       t.line, t.snoop, t.from, t.to);
    endfunction

    // Every pair of transactions of one line that overlap is a failure: a later one must start
    // after the last response of the earlier one
    function int check_one_per_line(int c, longint after, string what);
      int bad;
      bad = 0;
      collect_line_txns(c, after);
      foreach (line_txns[i]) begin
        foreach (line_txns[j]) begin
          if (i == j || line_txns[i].line != line_txns[j].line) continue;
          if (line_txns[j].from < line_txns[i].from ||
              (line_txns[j].from == line_txns[i].from && j < i)) begin
            continue;
          end
          if (line_txns[i].to < 0 || line_txns[j].from <= line_txns[i].to) begin
            bad++;
            if (bad <= 4) begin
              fail($sformatf("%s: %s while %s is outstanding", what,
                             line_txn_text(line_txns[j]), line_txn_text(line_txns[i])));
            end
          end
        end
      end
      return bad;
    endfunction

    task wait_flush_done(int c, longint start, string what);
      logic [31:0] v;
      do begin
        apb_read(c, RegStatus, v);
        if (longint'(cycle) - start > 50 * Cfg.sets * Cfg.ways + 20000) begin
          fail($sformatf("%s: flush still busy after its bound", what));
          finish_test();
        end
      end while (v[1]);
    endtask

    // First CR of cache c for a line from a cycle on, with its index in rule_cr, or -1
    function int cr_index_of(int c, addr_t line, longint after);
      foreach (rule_cr[k]) begin
        if (rule_cr[k].cache == c && rule_cr[k].cycle >= after && same_line(rule_cr[k].addr, line)) begin
          return k;
        end
      end
      return -1;
    endfunction

    // CBO OF A LINE WHOSE DIRTY DATA WAITS IN CD
    // A CleanShared snoop takes the dirty data of a UniqueDirty line with PassDirty, and CDREADY
    // stays low, so the data has reached neither memory nor its snooper. A CBO_CLEAN or CBO_FLUSH
    // of the line follows at a swept distance. The interconnect writes the snooped data to memory
    // only when the CD beats are in, so the CBO must not be answered before that.
    task t_rule_cbo_cd_hold();
      int reached;
      int early;
      u_ic.set_mode_fast();
      set_ctrl_bits(0, CtrlEvictEn, 1'b1);
      rule_watch_start();
      reached = 0;
      early = 0;
      for (int round = 0; round < 16; round++) begin
        addr_t x;
        dz_tb_txn s;
        dz_tb_txn c;
        dz_tb_txn t;
        dz_st_op_e op;
        longint start;
        int cr;
        int gap;
        int hold;
        bit held_at_cbo;
        bit answered_held;
        logic [63:0] at_answer;
        string what;
        op = (round % 2 == 0) ? DZ_ST_CBO_CLEAN : DZ_ST_CBO_FLUSH;
        gap = (round / 2) % 4;
        hold = 40 + 10 * (round % 3);
        what = $sformatf("round %0d: %s %0d cycles after a CleanShared whose CD is held", round,
                         op.name(), gap);
        if (round == 8) begin
          set_ctrl_bits(0, CtrlEvictEn, 1'b0);
        end

        // UniqueDirty line
        x = fresh_line();
        s = st(0, DZ_ST_STORE, x + 8);
        fence(0);
        wait_all_idle();
        cycles(4);

        // CleanShared answered with PassDirty while CDREADY is low
        start = longint'(cycle);
        u_ic.cd_hold[0] = 1'b1;
        u_ic.phantom_snoop(x[Cfg.pa_bits-1:0], AcSnoopCleanShared);
        cr = -1;
        for (int n = 0; n < 200 && cr < 0; n++) begin
          @(posedge clk);
          cr = cr_index_of(0, x, start);
        end
        if (cr < 0) begin
          fail($sformatf("%s: no CR for the CleanShared while CD was held", what));
        end else if (rule_cr[cr].resp != 5'b11101) begin
          fail($sformatf("%s: CleanShared of a UniqueDirty line answered CR %b, expected W S P D",
                         what, rule_cr[cr].resp));
        end
        cycles(gap);

        // The CBO meets the snooped data still in CD
        c = st(0, op, x);
        for (int n = 0; n < hold && !c.done; n++) begin
          @(posedge clk);
        end
        held_at_cbo = cr >= 0 && rule_cr[cr].resp[CrPassDirty] && c.issued &&
                      c.issue_cycle > rule_cr[cr].cycle;
        if (held_at_cbo) begin
          reached++;
        end
        answered_held = c.done;
        if (answered_held) begin
          at_answer = mem_word(x + 8, 8);
          early++;
          fail($sformatf("%s: answered in cycle %0d while the CleanShared's dirty data was still held in CD, memory holds %h, expected %h",
                         what, c.rsp_cycle, at_answer, stored(s)));
        end
        u_ic.cd_hold[0] = 1'b0;
        while (!c.done && longint'(cycle) - start < 3000) begin
          @(posedge clk);
        end
        if (!c.done) begin
          fail($sformatf("%s: not answered within 3000 cycles", what));
          finish_test();
        end
        at_answer = mem_word(x + 8, 8);
        expect_err(c, DZ_ERR_NONE, what);
        if (!answered_held && at_answer != stored(s)) begin
          fail($sformatf("%s: memory holds %h at the answer (cycle %0d), expected %h", what,
                         at_answer, c.rsp_cycle, stored(s)));
        end
        fence(0);
        wait_all_idle();
        void'(check_one_per_line(0, start, what));
        t = ld(1, x + 8);
        wait_done(t);
        expect_value(t, stored(s), "load of the other cache after the CBO");
      end
      u_ic.cd_hold[0] = 1'b0;
      $display("CBO CD HOLD %0d of 16 CBOs met the snooped dirty data held in CD, %0d answered before it reached memory",
               reached, early);
      if (reached == 0) begin
        fail("no CBO met a PassDirty CleanShared whose CD was held, so the case was not reached");
      end
      final_check();
    endtask

    // WHOLE-CACHE CLEAN, A CANCELLED WRITE AND A REFETCH
    // Every way of one set is dirty and a flush with INVALIDATE 0 runs. A ReadUnique snoop of
    // one of the lines is swept over the cycles around that line's WriteClean, so it cancels the
    // write before AWVALID while the WriteClean of another way waits for its B (20 cycles after
    // its last W beat). A store then fetches the snooped line again. Over the whole round, no
    // line may have two transactions outstanding on ACE, so no line is written twice before
    // the B of its first write. A first round without a snoop times each line's WriteClean.
    task t_rule_flush_cancel_refetch();
      localparam addr_t Region = 64'h0020_0000;
      localparam int Lead = 12;
      localparam int Sweep = 16;
      longint aw_at[16];
      int ways;
      int hits;
      int late_hits;
      int cancels;
      int violations;
      u_ic.set_mode_fast();
      u_ic.set_b_latency(20);
      rule_watch_start();
      ways = int'(Cfg.ways);
      hits = 0;
      late_hits = 0;
      cancels = 0;
      violations = 0;
      for (int round = -1; round < ways * Sweep; round++) begin
        addr_t lines[$];
        dz_tb_txn stores[$];
        dz_tb_txn refetch;
        int target;
        int offset;
        int cr;
        longint start;
        longint flush_at;
        longint snoop_at;
        string what;
        target = (round < 0) ? -1 : round % ways;
        offset = (round < 0) ? 0 : round / ways;
        what = (round < 0) ? "timing round" :
               $sformatf("round %0d: ReadUnique of way line %0d at WriteClean %0d cycles", round,
                         target, offset - Lead);

        // Every way of set 3 dirty, every other line clean
        for (int j = 0; j < ways; j++) begin
          lines.push_back(same_set_line(Region + addr_t'(3 * LineBytes) +
                                        addr_t'((round + 1) * ways * int'(SetStride)), j));
        end
        start = longint'(cycle);
        foreach (lines[j]) begin
          stores.push_back(st(0, DZ_ST_STORE, lines[j] + 8));
          fence(0);
        end
        wait_all_idle();
        cycles(4);

        if (target >= 0) begin
          $display("[%0d] round %0d: flush, ReadUnique of %h %0d cycles from its timed WriteClean",
                   cycle, round, lines[target], offset - Lead);
        end
        apb_write(0, RegFlush, 32'h1);
        flush_at = longint'(cycle);
        snoop_at = -1;
        refetch = null;
        if (target >= 0) begin
          snoop_at = flush_at + aw_at[target] - Lead + offset;
          while (longint'(cycle) < snoop_at) begin
            @(posedge clk);
          end
          begin
            addr_t snooped;
            snooped = lines[target];
            u_ic.phantom_snoop(snooped[Cfg.pa_bits-1:0], AcSnoopReadUnique);
          end
          cr = -1;
          for (int n = 0; n < 500 && cr < 0; n++) begin
            @(posedge clk);
            cr = cr_index_of(0, lines[target], snoop_at);
          end
          if (cr < 0) begin
            fail($sformatf("%s: no CR for the ReadUnique snoop", what));
          end
          cycles(round % 3);
          refetch = st(0, DZ_ST_STORE, lines[target] + 16);
        end
        wait_flush_done(0, flush_at, what);
        fence(0);
        wait_all_idle();

        if (target < 0) begin
          foreach (lines[j]) begin
            longint aw;
            aw = first_aw_of(0, lines[j], flush_at);
            if (aw < 0) begin
              fail($sformatf("timing round: the flush wrote no line of way line %0d", j));
              aw_at[j] = Lead;
            end else begin
              aw_at[j] = aw - flush_at;
            end
          end
          foreach (lines[j]) begin
            $display("FLUSH CANCEL REFETCH WriteClean of way line %0d %0d cycles after the start",
                     j, aw_at[j]);
          end
        end else begin
          // Cancelled before AWVALID while another way's write waited for its B
          cr = cr_index_of(0, lines[target], snoop_at);
          if (cr >= 0 && rule_cr[cr].resp[CrPassDirty] &&
              !(first_aw_of(0, lines[target], flush_at) >= 0 &&
                first_aw_of(0, lines[target], flush_at) < rule_cr[cr].cycle)) begin
            bit in_flight;
            cancels++;
            in_flight = 0;
            foreach (lines[j]) begin
              int w;
              longint b;
              if (j == target) continue;
              w = aw_index_of(0, lines[j], flush_at);
              if (w < 0 || rule_aw[w].cycle >= rule_cr[cr].cycle) continue;
              b = b_of(0, rule_aw[w].id, rule_aw[w].cycle);
              if (b < 0 || b > rule_cr[cr].cycle) in_flight = 1;
            end
            if (in_flight) begin
              hits++;
              if (rule_cr[cr].cycle - flush_at > aw_at[target]) late_hits++;
              $display("round %0d: ReadUnique of %h answered %b in cycle %0d while another way's WriteClean waited for its B",
                       round, lines[target], rule_cr[cr].resp, rule_cr[cr].cycle);
            end
          end
          foreach (lines[j]) begin
            if (j != target && mem_word(lines[j] + 8, 8) != stored(stores[j])) begin
              fail($sformatf("%s: memory holds %h for %h after the flush, expected %h", what,
                             mem_word(lines[j] + 8, 8), lines[j] + 8, stored(stores[j])));
            end
          end
        end
        violations += check_one_per_line(0, start, what);
      end
      $display("FLUSH CANCEL REFETCH %0d snoops took a line before its WriteClean, %0d of them while another way's WriteClean waited for its B (%0d after the line's own timed WriteClean), %0d overlapping transactions",
               cancels, hits, late_hits, violations);
      if (hits == 0) begin
        fail("no snoop cancelled a WriteClean while another way's write was in flight, so the case was not reached");
      end
      final_check();
    endtask

    // VICTIM AND SNOOP OF A FLUSH-CLEANED LINE
    // A SharedDirty line is written with WriteClean by a flush with INVALIDATE 0 while stores
    // keep four other sets busy. After the WriteClean's B the line is clean. Victim rounds miss
    // in its set at a swept distance from the WriteClean's AW, so the line is chosen as victim
    // as soon as its B lets it: it must leave with Evict (EVICT_EN is set), never with
    // WriteBack. Snoop rounds
    // send a ReadUnique or CleanInvalid at a swept distance after the WriteClean's AW, so its AC
    // comes before, at or after the B. A snoop that meets the raised AW waits for the B and finds
    // the line clean, so no CR may pass dirtiness for data that memory already holds.
    bit background_stop;

    task background_stores(addr_t lines[$]);
      int k;
      k = 0;
      while (!background_stop) begin
        void'(st(0, DZ_ST_STORE, lines[k % lines.size()] + addr_t'(8 * ((k / lines.size()) %
                                                                      (LineBytes / 8)))));
        k++;
        while (ports[0].st_q.size() > 2) begin
          @(posedge clk);
        end
      end
    endtask

    task t_rule_flush_clean_victim();
      localparam int Rounds = 32;
      addr_t busy_lines[$];
      int victim_hits;
      int snoop_hits;
      int wrong;
      u_ic.set_mode_fast();
      u_ic.set_b_latency(16);
      set_ctrl_bits(0, CtrlEvictEn, 1'b1);
      rule_watch_start();
      victim_hits = 0;
      snoop_hits = 0;
      wrong = 0;
      for (int k = 0; k < 4; k++) begin
        busy_lines.push_back(fresh_line());
      end
      for (int round = 0; round < Rounds; round++) begin
        addr_t x;
        dz_tb_txn s;
        dz_tb_txn misses[$];
        int kind;
        int delay;
        int w;
        longint start;
        longint flush_at;
        longint b;
        string what;
        kind = round % 2;
        delay = 2 * ((round / 2) % 16);
        what = (kind == 0) ? $sformatf("round %0d: misses %0d cycles after a flush-cleaned line's WriteClean AW",
                                       round, delay) :
               $sformatf("round %0d: snoop %0d cycles after a flush-cleaned line's WriteClean AW",
                         round, delay);

        // SharedDirty line
        do begin
          x = fresh_line();
        end while (set_of(x) == set_of(busy_lines[0]) || set_of(x) == set_of(busy_lines[1]) ||
                   set_of(x) == set_of(busy_lines[2]) || set_of(x) == set_of(busy_lines[3]));
        s = st(0, DZ_ST_STORE, x + 8);
        fence(0);
        phantom(x, AcSnoopReadShared);
        wait_all_idle();
        cycles(4);
        start = longint'(cycle);

        background_stop = 0;
        fork
          background_stores(busy_lines);
        join_none
        cycles(8);
        apb_write(0, RegFlush, 32'h1);
        flush_at = longint'(cycle);
        w = -1;
        for (int n = 0; n < 20 * Cfg.sets * Cfg.ways + 2000 && w < 0; n++) begin
          @(posedge clk);
          w = aw_index_of(0, x, flush_at);
        end
        if (w < 0) begin
          fail($sformatf("%s: the flush issued no write of the SharedDirty line", what));
          finish_test();
        end
        if (rule_aw[w].snoop != 4'(AwSnoopWriteClean)) begin
          fail($sformatf("%s: the flush wrote the SharedDirty line with AWSNOOP %b, expected WriteClean",
                         what, rule_aw[w].snoop));
        end
        if (kind == 0) begin
          while (longint'(cycle) < rule_aw[w].cycle + longint'(delay)) begin
            @(posedge clk);
          end
          for (int j = 1; j <= Cfg.ways + 1; j++) begin
            misses.push_back(ld(0, same_set_line(x, j)));
          end
        end
        if (kind == 1) begin
          while (longint'(cycle) < rule_aw[w].cycle + longint'(delay)) begin
            @(posedge clk);
          end
          u_ic.phantom_snoop(x[Cfg.pa_bits-1:0],
                             (round % 4 == 1) ? AcSnoopReadUnique : AcSnoopCleanInvalid);
        end
        b = -1;
        for (int n = 0; n < 500 && b < 0; n++) begin
          @(posedge clk);
          b = b_of(0, rule_aw[w].id, rule_aw[w].cycle);
        end
        if (b < 0) begin
          fail($sformatf("%s: no B for the WriteClean", what));
          finish_test();
        end
        foreach (misses[j]) begin
          wait_limit(misses[j], 3000, what);
        end
        cycles(60);
        background_stop = 1;
        wait_flush_done(0, flush_at, what);
        fence(0);
        wait_all_idle();

        // After the B the line leaves clean and no snoop takes it dirty
        foreach (rule_aw[k]) begin
          if (rule_aw[k].cache != 0 || rule_aw[k].cycle <= b || !same_line(rule_aw[k].addr, x)) begin
            continue;
          end
          if (kind == 0 && rule_aw[k].cycle <= b + 40) begin
            victim_hits++;
          end
          if (rule_aw[k].snoop == 4'(AwSnoopWriteBack)) begin
            wrong++;
            fail($sformatf("%s: WriteBack of the line in cycle %0d, after its WriteClean's B in cycle %0d",
                           what, rule_aw[k].cycle, b));
          end
        end
        foreach (rule_cr[k]) begin
          if (rule_cr[k].cache != 0 || rule_cr[k].cycle < rule_aw[w].cycle ||
              !same_line(rule_cr[k].addr, x)) begin
            continue;
          end
          if (rule_cr[k].resp[CrPassDirty]) begin
            wrong++;
            fail($sformatf("%s: snoop %s answered %b in cycle %0d, passing dirtiness of a line whose WriteClean has its B in cycle %0d",
                           what, snoop_name(rule_cr[k].snoop), rule_cr[k].resp, rule_cr[k].cycle, b));
          end
        end
        if (kind == 1 && ac_cycle_of(0, x, b - 5) >= 0 && ac_cycle_of(0, x, b - 5) <= b + 12) begin
          snoop_hits++;
        end
        if (mem_word(x + 8, 8) != stored(s)) begin
          fail($sformatf("%s: memory holds %h after the flush, expected %h", what,
                         mem_word(x + 8, 8), stored(s)));
        end
        void'(check_one_per_line(0, start, what));
      end
      $display("FLUSH CLEAN VICTIM %0d victims of a cleaned line within 40 cycles of its B, %0d snoops from 4 cycles before to 12 cycles after it, %0d dirty exits or answers",
               victim_hits, snoop_hits, wrong);
      if (victim_hits == 0) begin
        fail("no cleaned line was chosen as victim soon after its B, so the case was not reached");
      end
      if (snoop_hits == 0) begin
        fail("no snoop met a cleaned line soon after its B, so the case was not reached");
      end
      final_check();
    endtask

    // BUSY CR LATENCY
    // Loads, stores, AMOs and LR/SC of one core at full rate over lines of four sets, with
    // misses and dirty victims. W is never stalled, and every B comes 19 cycles after the last
    // W beat, so a B that waits a cycle behind another still meets the 20 cycles that the
    // specification asks of the interconnect. Each WriteBack draws a ReadShared snoop of its line whose AC comes one to four
    // cycles after its AW, and each SC or AMO draws a ReadOnce snoop of its line zero to three
    // cycles after its request. Every CR must follow its AC handshake within 32 cycles.
    typedef struct {
      addr_t  line;
      int     tag;
      bit     sc;
      longint from;
      longint to;
    } atomic_window_t;

    atomic_window_t atomic_windows[$];
    bit             atomic_watch_on;

    task atomic_snooper();
      longint due[$];
      addr_t  due_line[$];
      int     count;
      count = 0;
      while (atomic_watch_on) begin
        @(posedge clk);
        if (core_rsp[0].st_rsp_valid) begin
          for (int k = atomic_windows.size() - 1; k >= 0; k--) begin
            if (atomic_windows[k].to < 0 && atomic_windows[k].tag == int'(core_rsp[0].st_rsp.tag)) begin
              atomic_windows[k].to = longint'(cycle);
              break;
            end
          end
        end
        if (core_req[0].st_valid && core_rsp[0].st_ready && core_req[0].st.mem == DZ_MEM_WB &&
            (core_req[0].st.op == DZ_ST_SC || dz_st_op_amo(core_req[0].st.op))) begin
          atomic_window_t a;
          a.line = addr_t'(core_req[0].st.addr) & ~addr_t'(LineBytes - 1);
          a.tag = int'(core_req[0].st.tag);
          a.sc = core_req[0].st.op == DZ_ST_SC;
          a.from = longint'(cycle);
          a.to = -1;
          atomic_windows.push_back(a);
          due.push_back(longint'(cycle) + longint'(count % 4));
          due_line.push_back(a.line);
          count++;
        end
        while (due.size() != 0 && due[0] <= longint'(cycle)) begin
          addr_t line;
          void'(due.pop_front());
          line = due_line.pop_front();
          u_ic.phantom_snoop(line[Cfg.pa_bits-1:0], AcSnoopReadOnce);
        end
      end
    endtask

    task t_rule_busy_cr();
      rule_event_t acs[$];
      int worst;
      int worst_wb;
      int worst_sc;
      int worst_amo;
      int wb_hits[5];
      int sc_hits;
      int amo_hits;
      int over;
      u_ic.set_mode_fast();
      u_ic.set_b_latency(19);
      active = 1;
      make_pool(24, 4);
      mix.load = 45;
      mix.store = 40;
      mix.amo = 6;
      mix.lrsc = 6;
      mix.cbo = 0;
      mix.zero = 0;
      mix.fence = 0;
      mix.nc = 0;
      mix.gap_pct = 0;
      rule_watch_start();
      atomic_watch_on = 1;
      fork
        atomic_snooper();
      join_none
      // One core, driven from this process: random_traffic's wait fork would wait for the watchers
      ports[0].valid_gap_pct = 0;
      for (int gap = 1; gap <= 4; gap++) begin
        u_ic.wb_snoop_gap = gap;
        u_ic.wb_snoop_pct = 100;
        random_core(0, (ops + 3) / 4);
      end
      u_ic.wb_snoop_pct = 0;
      atomic_watch_on = 0;
      fence(0);
      wait_all_idle();
      cycles(10);

      // CRs leave in AC order, so the k-th CR answers the k-th AC
      foreach (rule_ac[k]) begin
        if (rule_ac[k].cache == 0) acs.push_back(rule_ac[k]);
      end
      worst = -1;
      worst_wb = -1;
      worst_sc = -1;
      worst_amo = -1;
      wb_hits = '{default: 0};
      sc_hits = 0;
      amo_hits = 0;
      over = 0;
      begin
        int n;
        n = 0;
        foreach (rule_cr[k]) begin
          int latency;
          rule_event_t a;
          if (rule_cr[k].cache != 0) continue;
          if (n >= acs.size()) begin
            fail($sformatf("CR in cycle %0d with no AC left to answer", rule_cr[k].cycle));
            break;
          end
          a = acs[n];
          n++;
          latency = int'(rule_cr[k].cycle - a.cycle);
          if (latency > worst) worst = latency;
          if (latency > 32) begin
            over++;
            if (over <= 6) begin
              fail($sformatf("%s snoop of %h: AC handshake in cycle %0d, CR %b in cycle %0d, %0d cycles",
                             snoop_name(a.snoop), a.addr, a.cycle, rule_cr[k].resp,
                             rule_cr[k].cycle, latency));
            end
          end
          if (a.snoop == AcSnoopReadShared) begin
            foreach (rule_aw[j]) begin
              longint gap;
              if (rule_aw[j].cache != 0 || rule_aw[j].snoop != 4'(AwSnoopWriteBack) ||
                  !same_line(rule_aw[j].addr, a.addr)) begin
                continue;
              end
              gap = a.cycle - rule_aw[j].cycle;
              if (gap >= 1 && gap <= 4) begin
                wb_hits[gap]++;
                if (latency > worst_wb) worst_wb = latency;
              end
            end
          end
          if (a.snoop == AcSnoopReadOnce) begin
            foreach (atomic_windows[j]) begin
              if (atomic_windows[j].line == (a.addr & ~addr_t'(LineBytes - 1)) &&
                  a.cycle >= atomic_windows[j].from &&
                  (atomic_windows[j].to < 0 || a.cycle <= atomic_windows[j].to)) begin
                if (atomic_windows[j].sc) begin
                  sc_hits++;
                  if (latency > worst_sc) worst_sc = latency;
                end else begin
                  amo_hits++;
                  if (latency > worst_amo) worst_amo = latency;
                end
                break;
              end
            end
          end
        end
      end
      $display("BUSY CR %0d snoops, worst AC to CR %0d cycles, %0d over 32", acs.size(), worst,
               over);
      $display("BUSY CR ReadShared after the line's WriteBack AW by 1, 2, 3, 4 cycles: %0d %0d %0d %0d, worst %0d cycles",
               wb_hits[1], wb_hits[2], wb_hits[3], wb_hits[4], worst_wb);
      $display("BUSY CR ReadOnce during an SC: %0d, worst %0d cycles; during an AMO: %0d, worst %0d cycles",
               sc_hits, worst_sc, amo_hits, worst_amo);
      measure("snoop_cr_latency_busy_windows", real'(worst), 32.0, 1'b0);
      if (wb_hits[1] == 0) begin
        fail("no ReadShared met its line's WriteBack one cycle after the AW, so the case was not reached");
      end
      if (sc_hits == 0 || amo_hits == 0) begin
        fail("no ReadOnce met an SC or an AMO in progress, so the case was not reached");
      end
      final_check();
    endtask
