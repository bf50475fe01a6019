    // SNOOP STREAMS
    // ACE lets the interconnect send a snoop in any cycle, and every request of the core must
    // still get its response (Core port). Six lines are held Unique, clean and dirty in turn,
    // and AC carries ReadOnce and ReadShared snoops in a fixed cadence: two of every three
    // cycles, five of every six, or every cycle. The snooped lines are 32 lines that the cache
    // does not hold, and in the hit form also the held lines. A line is snooped again only
    // after the CR of its last snoop. Every ready of the interconnect is high, reads are
    // answered 6 cycles after AR and B 3 cycles after the last W. Loads, a store and a fence, a
    // miss or an AMO are taken 30 cycles into the stream, and the stream runs until each has
    // been answered or for FloodLimit cycles. One snoop in two cycles and three in four are
    // run beside the cadences of the report.
    //
    // Load bounds. Let f be the cycle in which a load's first pass is in load stage 1, so that
    // without snoops it is answered in f+2. A lost pass is followed by the next pass 4 cycles
    // later, and each other load in flight can be offered ahead of it for at most 4 cycles, so
    // its second lost pass in a row is in stage 1 by y = f + 4 + 4(U-1). The urgent load then
    // passes stage 1 by y + 8 + 4B + 7L + 4(L+1)(U-1), and a hit is answered two cycles after
    // that pass. No NC, device or atomic load is in flight (B = 0), and no write reaches the
    // banks of the loads other than one fill or store per bank, which cannot bring a queue to
    // its fill mark (L = 0). A load is therefore answered at most 12 + 8(U-1) cycles after its
    // answer without snoops, with U the loads in flight with it. For a hit taken in cycle t
    // that is t + 15 + 8(U-1). For a miss the answer without snoops is r + D, with r its last
    // R beat. The specification gives no figure for D, so it is measured at the ports on a
    // miss without snoops at the start of each test. Installs go ahead of snoops, so the first
    // pass after the fill is no later under a stream than without one.
    // The specification gives no figure for a fence or an AMO under snoops. FloodOwnBound is
    // the testbench's own, well above the few cycles that one own operation in every four
    // admissions to the main pipe needs.
    localparam int unsigned FloodColdLines = 32;
    localparam addr_t FloodColdBase = 64'h0012_4a00;
    localparam addr_t FloodColdStep = 64'h148;
    localparam addr_t FloodHeldBase = 64'h0010_4500;
    localparam int unsigned FloodHeldLines = 6;
    localparam longint FloodCaseFirstAc = 445;  // first AC of the reported case
    localparam int unsigned FloodWorkAt = 30;   // first request, cycles after the first AC
    localparam int unsigned FloodStallAt = 35;  // store, fence and miss of the stall form
    localparam int unsigned FloodLimit = 600;
    localparam int unsigned FloodTail = 40;
    localparam int unsigned FloodRecover = 2000;
    localparam int unsigned FloodOwnBound = 64;
    localparam int unsigned FloodHitQuiet = 3;
    localparam int unsigned FloodStreamCost = 12;
    localparam int unsigned FloodPerLoad = 8;
    localparam int unsigned FloodCrBound = 32;

    // Cadences, and the request moved by up to two cycles against each, because an urgent
    // load comes back every three cycles
    localparam int unsigned FloodShifts = 3;
    localparam int unsigned FloodHitEvery = 6;
    localparam int unsigned FloodCadences = 5;
    localparam int unsigned FloodPeriods[FloodCadences] = '{2, 4, 3, 6, 1};
    localparam int unsigned FloodTakens[FloodCadences] = '{1, 3, 2, 5, 1};

    typedef enum int {
      FloodLoads,   // three hits in consecutive cycles
      FloodStall,   // the three hits, then a store, a fence and a miss
      FloodMiss,    // one miss alone
      FloodFence,   // a store and a fence
      FloodAmo      // an AMO of a held line
    } flood_work_e;

    typedef struct {
      dz_tb_txn t;
      string    what;
      int       kind;   // 0 hit, 1 miss, 2 fence or AMO
    } flood_req_t;

    addr_t       flood_held[$];
    addr_t       flood_cold[$];
    logic [7:0]  flood_held_bytes[addr_t];  // held lines as read back by loads
    bit          flood_on;
    int          flood_period;
    int          flood_taken;
    longint      flood_first;
    int          flood_hit_every;
    int          flood_sent;
    int          flood_next_cold;
    int          flood_next_held;
    flood_req_t  flood_reqs[$];
    int          flood_miss_quiet;  // last R beat to answer of a miss without snoops

    function addr_t flood_addr(int line, int offset);
      return flood_held[line] + addr_t'((offset % LineBytes) & ~(CoreBytes - 1));
    endfunction

    // Held lines, snooped lines, and the port record
    task flood_setup(bit read_back);
      u_ic.set_mode_fixed(6);
      u_ic.set_b_latency(3);
      ports[0].valid_gap_pct = 0;
      flood_held.delete();
      flood_cold.delete();
      for (int k = 0; k < FloodHeldLines; k++) begin
        flood_held.push_back(FloodHeldBase + addr_t'(3 * k * LineBytes));
        if (!model.known(flood_held[k])) init_line(flood_held[k], 1'b1);
      end
      for (int k = 0; k < FloodColdLines; k++) begin
        addr_t line;
        line = (FloodColdBase + addr_t'(k) * FloodColdStep) & ~addr_t'(LineBytes - 1);
        flood_cold.push_back(line);
        if (!model.known(line)) init_line(line, 1'b1);
      end
      // Clean lines by loads, dirty ones by stores, issued back to back to be done by the
      // first AC of the reported case
      rule_watch_start();
      begin
        dz_tb_txn fills[$];
        foreach (flood_held[k]) begin
          if (k % 2 == 0) begin
            fills.push_back(ld(0, flood_held[k]));
          end else begin
            void'(st(0, DZ_ST_STORE, flood_held[k] + 8));
          end
        end
        fills.push_back(st(0, DZ_ST_FENCE, '0));
        foreach (fills[k]) wait_limit(fills[k], 1000, "set-up of the held lines");
      end
      wait_all_idle();

      // A miss without snoops
      begin
        dz_tb_txn miss;
        longint r;
        miss = ld(0, fresh_line() + addr_t'((8'h28 % LineBytes) & ~(CoreBytes - 1)));
        wait_limit(miss, 1000, "miss without snoops");
        r = read_done(0, miss.addr, miss.issue_cycle);
        if (r < 0) begin
          fail($sformatf("miss without snoops %s issued no read", miss.name()));
          r = miss.issue_cycle;
        end
        flood_miss_quiet = int'(miss.rsp_cycle - r);
        $display("SNOOP STREAM miss without snoops: taken in cycle %0d, %s %0d, %s %0d",
                 miss.issue_cycle, "last R beat in cycle", r, "answered in cycle", miss.rsp_cycle);
      end

      // Snooped data is compared with what the loads read
      if (read_back) begin
        dz_tb_txn words[$];
        foreach (flood_held[k]) begin
          for (int w = 0; w < LineBytes; w += CoreBytes) begin
            words.push_back(ld(0, flood_held[k] + addr_t'(w), CoreSizeMax));
          end
        end
        foreach (words[k]) begin
          wait_limit(words[k], 1000, "read-back of a held line");
          for (int i = 0; i < CoreBytes; i++) begin
            flood_held_bytes[words[k].addr + addr_t'(i)] = words[k].rsp_data[i*8+:8];
          end
        end
        wait_all_idle();
      end
    endtask

    function bit flood_slot(longint at);
      longint slot;
      slot = at - flood_first;
      return slot >= 0 && int'(slot % flood_period) < flood_taken;
    endfunction

    function addr_t flood_pick(ref addr_t lines[$], ref int next);
      for (int n = 0; n < lines.size(); n++) begin
        addr_t line;
        line = lines[next % lines.size()];
        next++;
        if (!u_ic.snoop_of_line_open(0, line[Cfg.pa_bits-1:0])) return line;
      end
      return '1;
    endfunction

    // A snoop queued after the rising edge of cycle c has its AC handshake in cycle c+2 when
    // ACREADY is high. A snoop is queued only when none waits behind the one on AC.
    task flood_drive();
      while (flood_on) begin
        longint at;
        @(posedge clk);
        at = longint'(cycle) + 2;
        @(negedge clk);
        if (!flood_on) break;
        if (!flood_slot(at) || u_ic.ac_q[0].size() != 0) continue;
        begin
          addr_t line;
          bit hit;
          hit = flood_hit_every > 0 && flood_sent % flood_hit_every == flood_hit_every - 1;
          line = hit ? flood_pick(flood_held, flood_next_held) :
                 flood_pick(flood_cold, flood_next_cold);
          if (line == '1) continue;
          // The kind alternates and skips a turn every four snoops, so that the hits on every
          // sixth snoop get both kinds
          u_ic.raw_snoop(0, line[Cfg.pa_bits-1:0], ((flood_sent + flood_sent / 4) % 2 == 0) ?
                         AcSnoopReadOnce : AcSnoopReadShared);
          flood_sent++;
        end
      end
    endtask

    // Returns after the falling edge that follows the rising edge of cycle at-2, so that a
    // request queued then has its handshake in cycle at when the port is ready
    task flood_wait_for(longint at);
      while (longint'(cycle) < at - 2) begin
        @(posedge clk);
      end
      @(negedge clk);
    endtask

    function void flood_add(dz_tb_txn t, string what, int kind);
      flood_req_t r;
      r.t = t;
      r.what = what;
      r.kind = kind;
      flood_reqs.push_back(r);
    endfunction

    function bit flood_all_done();
      foreach (flood_reqs[k]) begin
        if (!flood_reqs[k].t.done) return 0;
      end
      return 1;
    endfunction

    // Loads in flight together with load k: itself and every other load whose handshake came
    // before k's answer and whose answer came after k's handshake
    function int flood_loads_with(int k);
      int u;
      u = 0;
      foreach (flood_reqs[j]) begin
        dz_tb_txn a;
        dz_tb_txn b;
        a = flood_reqs[k].t;
        b = flood_reqs[j].t;
        if (!b.is_ld || !b.issued) continue;
        if ((!a.done || b.issue_cycle <= a.rsp_cycle) && (!b.done || b.rsp_cycle >= a.issue_cycle))
        begin
          u++;
        end
      end
      return u;
    endfunction

    function string flood_outcome(dz_tb_txn t, longint stopped);
      if (!t.issued) return "never taken";
      if (!t.done) return $sformatf("taken in cycle %0d, not answered", t.issue_cycle);
      if (t.rsp_cycle > stopped) begin
        return $sformatf("taken in cycle %0d, answered in cycle %0d after the stream stopped",
                         t.issue_cycle, t.rsp_cycle);
      end
      return $sformatf("taken in cycle %0d, answered in cycle %0d", t.issue_cycle, t.rsp_cycle);
    endfunction

    // One stream with its requests. first_ac 0 starts the stream at once.
    task flood_round(string label, int period, int taken, longint first_ac, flood_work_e work,
                      int hit_every, int shift = 0);
      longint start;
      longint stopped;
      longint work_at;
      int acs;
      int worst_cr;
      int late;
      snoop_pair_t pairs[$];

      // Stream
      start = longint'(cycle);
      if (first_ac == 0) begin
        first_ac = start + 4;
      end else if (first_ac < start + 3) begin
        fail($sformatf("%s: set-up ended in cycle %0d, too late for the first AC in cycle %0d",
                       label, start, first_ac));
        first_ac = start + 4;
      end
      flood_period = period;
      flood_taken = taken;
      flood_first = first_ac;
      flood_hit_every = hit_every;
      flood_sent = 0;
      flood_next_cold = 0;
      flood_next_held = 0;
      flood_reqs.delete();
      flood_on = 1;
      fork
        flood_drive();
      join_none

      // Requests
      work_at = first_ac + FloodWorkAt + shift;
      flood_wait_for(work_at);
      case (work)
        FloodLoads, FloodStall: begin
          flood_add(ld(0, flood_addr(4, 'h10)), "load", 0);
          flood_add(ld(0, flood_addr(3, 'h20)), "load", 0);
          flood_add(ld(0, flood_addr(2, 'h08)), "load", 0);
          if (work == FloodStall) begin
            flood_wait_for(first_ac + FloodStallAt + shift);
            void'(st(0, DZ_ST_STORE, flood_addr(1, 'h18)));
            flood_add(st(0, DZ_ST_FENCE, '0), "fence after a store", 2);
            flood_add(ld(0, fresh_line() + addr_t'((8'h28 % LineBytes) & ~(CoreBytes - 1))),
                       "miss", 1);
          end
        end
        FloodMiss: begin
          flood_add(ld(0, fresh_line() + addr_t'((8'h28 % LineBytes) & ~(CoreBytes - 1))),
                     "miss", 1);
        end
        FloodFence: begin
          void'(st(0, DZ_ST_STORE, flood_addr(1, 'h18)));
          flood_add(st(0, DZ_ST_FENCE, '0), "fence after a store", 2);
        end
        default: begin
          flood_add(st(0, DZ_ST_AMO_ADD, flood_addr(5, 'h38), 3, 64'h0101), "AMO_ADD", 2);
        end
      endcase

      // The stream runs until every request is answered, and a little longer for the CRs
      while (!flood_all_done() && longint'(cycle) < work_at + FloodLimit) begin
        @(posedge clk);
      end
      if (flood_all_done()) cycles(FloodTail);
      flood_on = 0;
      stopped = longint'(cycle);
      for (int n = 0; n < FloodRecover && !flood_all_done(); n++) begin
        @(posedge clk);
      end
      if (!flood_all_done()) begin
        fail($sformatf("%s: requests not answered %0d cycles after the stream stopped in %s %0d",
                       label, FloodRecover, "cycle", stopped));
        foreach (flood_reqs[k]) begin
          $display("  %s %s: %s", flood_reqs[k].what, flood_reqs[k].t.name(),
                   flood_outcome(flood_reqs[k].t, stopped));
        end
        ports[0].show();
        finish_test();
      end
      wait_all_idle();
      cycles(4);

      // The reported case: the stream starts with its cadence
      if (first_ac == FloodCaseFirstAc) begin
        longint want[$];
        longint seen[$];
        for (longint c = first_ac; want.size() < 6; c++) begin
          if (flood_slot(c)) want.push_back(c);
        end
        foreach (rule_ac[k]) begin
          if (rule_ac[k].cache == 0 && rule_ac[k].cycle >= start && seen.size() < 6) begin
            seen.push_back(rule_ac[k].cycle);
          end
        end
        begin
          string seen_text;
          string want_text;
          bit same;
          same = seen.size() == want.size();
          seen_text = "";
          want_text = "";
          foreach (want[k]) begin
            want_text = {want_text, $sformatf(" %0d", want[k])};
            if (k < seen.size()) begin
              seen_text = {seen_text, $sformatf(" %0d", seen[k])};
              same &= seen[k] == want[k];
            end
          end
          if (!same) begin
            fail($sformatf("%s: first AC handshakes in cycles%s, the case needs%s", label,
                           seen_text, want_text));
          end
        end
      end

      // Answers and their bounds
      late = 0;
      foreach (flood_reqs[k]) begin
        dz_tb_txn t;
        longint bound;
        string rule;
        t = flood_reqs[k].t;
        expect_err(t, DZ_ERR_NONE, $sformatf("%s under a snoop stream", flood_reqs[k].what));
        case (flood_reqs[k].kind)
          0: begin
            int u;
            u = flood_loads_with(k);
            bound = t.issue_cycle + FloodHitQuiet + FloodStreamCost + FloodPerLoad * (u - 1);
            rule = $sformatf("t + %0d + %0d(U-1), U = %0d", FloodHitQuiet + FloodStreamCost,
                             FloodPerLoad, u);
          end
          1: begin
            int u;
            longint r;
            u = flood_loads_with(k);
            r = read_done(0, t.addr, t.issue_cycle);
            if (r < 0) begin
              fail($sformatf("%s: miss %s issued no read", label, t.name()));
              r = t.issue_cycle;
            end
            bound = r + flood_miss_quiet + FloodStreamCost + FloodPerLoad * (u - 1);
            rule = $sformatf("last R beat in cycle %0d + %0d + %0d + %0d(U-1), U = %0d", r,
                             flood_miss_quiet, FloodStreamCost, FloodPerLoad, u);
          end
          default: begin
            bound = t.issue_cycle + FloodOwnBound;
            rule = $sformatf("t + %0d", FloodOwnBound);
          end
        endcase
        if (t.rsp_cycle > stopped) begin
          late++;
          fail($sformatf("%s: %s %s not answered while the stream ran for %0d cycles, %s", label,
                         flood_reqs[k].what, t.name(), FloodLimit, flood_outcome(t, stopped)));
        end else if (t.rsp_cycle > bound) begin
          late++;
          fail($sformatf("%s: %s %s %s, bound cycle %0d (%s)", label, flood_reqs[k].what,
                         t.name(), flood_outcome(t, stopped), bound, rule));
        end
      end

      // Every snoop answered, in time and as the line's state requires
      collect_snoop_pairs(0);
      acs = 0;
      foreach (rule_ac[k]) begin
        if (rule_ac[k].cache == 0 && rule_ac[k].cycle >= start) acs++;
      end
      worst_cr = 0;
      foreach (snoop_pairs[k]) begin
        snoop_pair_t p;
        bit held;
        p = snoop_pairs[k];
        if (p.ac < start) continue;
        pairs.push_back(p);
        if (p.cr - p.ac > worst_cr) worst_cr = int'(p.cr - p.ac);
        if (p.cr - p.ac > FloodCrBound) begin
          fail($sformatf("%s: snoop %s of %h, AC in cycle %0d, CR in cycle %0d, over %0d cycles",
                         label, snoop_name(p.snoop), p.line, p.ac, p.cr, FloodCrBound));
        end
        held = 0;
        foreach (flood_held[j]) held |= same_line(flood_held[j], p.line);
        if (!held && p.resp != '0) begin
          fail($sformatf("%s: snoop %s of %h, a line not held, answered with CR %b", label,
                         snoop_name(p.snoop), p.line, p.resp));
        end
        if (held && (!p.resp[CrDataTransfer] || p.resp[CrPassDirty] || p.resp[CrError])) begin
          fail($sformatf("%s: snoop %s of the held line %h answered with CR %b", label,
                         snoop_name(p.snoop), p.line, p.resp));
        end
      end
      if (pairs.size() != acs) begin
        fail($sformatf("%s: %0d of %0d snoops answered on CR", label, pairs.size(), acs));
      end

      // Snooped data of the held lines
      if (hit_every > 0) begin
        int hits;
        hits = 0;
        foreach (u_ic.raw_log[k]) begin
          bit held;
          held = 0;
          foreach (flood_held[j]) held |= same_line(flood_held[j], u_ic.raw_log[k].line);
          if (!held || !u_ic.raw_log[k].cr[CrDataTransfer]) continue;
          hits++;
          for (int i = 0; i < LineBytes; i++) begin
            addr_t a;
            a = addr_t'(u_ic.raw_log[k].line) + addr_t'(i);
            if (u_ic.raw_log[k].data[i*8+:8] !== flood_held_bytes[a]) begin
              fail($sformatf("%s: snoop of %h returned byte %h at %h, the line holds %h", label,
                             u_ic.raw_log[k].line, u_ic.raw_log[k].data[i*8+:8], a,
                             flood_held_bytes[a]));
              break;
            end
          end
        end
        $display("SNOOP STREAM %s: %0d snoops of held lines returned their data", label, hits);
        if (hits == 0) fail($sformatf("%s: no snoop of a held line carried data", label));
        u_ic.raw_log.delete();
      end

      $display("SNOOP STREAM %s: %0d AC handshakes in cycles %0d to %0d, worst CR %0d cycles",
               label, acs, first_ac, stopped, worst_cr);
      foreach (flood_reqs[k]) begin
        string read;
        read = "";
        if (flood_reqs[k].kind == 1) begin
          foreach (rule_ar[j]) begin
            if (rule_ar[j].cache == 0 && rule_ar[j].cycle >= flood_reqs[k].t.issue_cycle &&
                same_line(rule_ar[j].addr, flood_reqs[k].t.addr) && read == "") begin
              read = $sformatf(", its AR in cycle %0d and last R beat in cycle %0d",
                               rule_ar[j].cycle,
                               read_done(0, flood_reqs[k].t.addr, flood_reqs[k].t.issue_cycle));
            end
          end
        end
        $display("SNOOP STREAM %s: %s of %h %s%s", label, flood_reqs[k].what,
                 flood_reqs[k].t.addr, flood_outcome(flood_reqs[k].t, stopped), read);
      end
      if (late == 0) begin
        $display("SNOOP STREAM %s: every request answered within its bound", label);
      end
    endtask

    // The reported case and the stall behind it, in the three cadences
    task flood_cadence(int period, int taken, string label);
      flood_setup(1'b0);
      flood_round($sformatf("%s, three loads", label), period, taken,
                   (period == 3 && taken == 2) ? FloodCaseFirstAc : 0, FloodStall, 0);
      cycles(20);
      flood_round($sformatf("%s, three loads alone", label), period, taken, 0, FloodLoads, 0);
      rule_watch_on = 0;
      final_check();
    endtask

    task t_rule_snoop_stream_two_of_three();
      flood_cadence(3, 2, "2 of 3 cycles");
    endtask

    task t_rule_snoop_stream_five_of_six();
      flood_cadence(6, 5, "5 of 6 cycles");
    endtask

    task t_rule_snoop_stream_every_cycle();
      flood_cadence(1, 1, "every cycle");
    endtask

    // Every sixth snoop takes data from a held line, which keeps CD below one beat a cycle at
    // the default line and bus widths
    task t_rule_snoop_stream_hits();
      flood_setup(1'b1);
      for (int k = 0; k < FloodCadences; k++) begin
        for (int shift = 0; shift < FloodShifts && shift < FloodPeriods[k]; shift++) begin
          flood_round($sformatf("three loads, %0d of %0d cycles with hits, shift %0d",
                                FloodTakens[k], FloodPeriods[k], shift), FloodPeriods[k],
                      FloodTakens[k], 0, FloodLoads, FloodHitEvery, shift);
          cycles(20);
        end
      end
      rule_watch_on = 0;
      final_check();
    endtask

    // One kind of request alone, in every cadence
    task flood_alone(flood_work_e work, string what);
      flood_setup(1'b0);
      for (int k = 0; k < FloodCadences; k++) begin
        for (int shift = 0; shift < FloodShifts && shift < FloodPeriods[k]; shift++) begin
          flood_round($sformatf("%s, %0d of %0d cycles, shift %0d", what, FloodTakens[k],
                                FloodPeriods[k], shift), FloodPeriods[k], FloodTakens[k], 0, work,
                      0, shift);
          cycles(20);
        end
      end
      rule_watch_on = 0;
      final_check();
    endtask

    task t_rule_snoop_stream_miss();
      flood_alone(FloodMiss, "miss");
    endtask

    task t_rule_snoop_stream_fence();
      flood_alone(FloodFence, "store and fence");
    endtask

    task t_rule_snoop_stream_amo();
      flood_alone(FloodAmo, "AMO");
    endtask
