    // SNOOPS AT LOCKED LINES
    // CR bounds of the specification (Latencies and bounds): a snoop that meets an AMO or SC in
    // progress, and any snoop under core traffic. A snoop held by an LR window gets LR_WINDOW + 15.
    localparam int unsigned AtomicCrBound = 24;
    localparam int unsigned BusyCrBound = 32;
    localparam int unsigned IdleCrBound = 8;

    typedef struct {
      addr_t      line;
      logic [3:0] snoop;
      longint     ac;
      longint     cr;
      logic [4:0] resp;
    } snoop_pair_t;

    snoop_pair_t snoop_pairs[$];

    // Snoops of cache c in AC order, each with its CR, which leave in the same order
    function void collect_snoop_pairs(int c);
      rule_event_t acs[$];
      int n;
      snoop_pairs.delete();
      foreach (rule_ac[k]) begin
        if (rule_ac[k].cache == c) acs.push_back(rule_ac[k]);
      end
      n = 0;
      foreach (rule_cr[k]) begin
        snoop_pair_t p;
        if (rule_cr[k].cache != c || n >= acs.size()) continue;
        p.line = acs[n].addr & ~addr_t'(LineBytes - 1);
        p.snoop = acs[n].snoop;
        p.ac = acs[n].cycle;
        p.cr = rule_cr[k].cycle;
        p.resp = rule_cr[k].resp;
        snoop_pairs.push_back(p);
        n++;
      end
    endfunction

    function logic [63:0] word_of_line(logic [LineBytes*8-1:0] data, addr_t a);
      return data[int'(a % LineBytes)*8+:64];
    endfunction

    // Whether a cycle falls between the request handshake and the response of an atomic
    function bit inside_atomic(dz_tb_txn atomics[$], longint at);
      foreach (atomics[k]) begin
        if (atomics[k].issued && atomics[k].issue_cycle <= at &&
            (!atomics[k].done || at <= atomics[k].rsp_cycle)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Raw snoop that keeps the interconnect requirement that no snoop of a line reaches a cache
    // between the first R beat of its read of that line and the RACK. The check and the call
    // run in one time step, so the interconnect cannot start such an R in between.
    task raw_snoop_outside_read(int c, addr_t line, logic [3:0] snoop);
      forever begin
        bit open;
        open = u_ic.r_cur[c] != null && u_ic.r_cur[c].coherent && same_line(addr_t'(u_ic.r_cur[c].line), line);
        foreach (u_ic.rack_q[c][k]) begin
          open |= u_ic.rack_q[c][k].coherent && same_line(addr_t'(u_ic.rack_q[c][k].line), line);
        end
        if (!open) break;
        @(posedge clk);
      end
      u_ic.raw_snoop(c, line[Cfg.pa_bits-1:0], snoop);
    endtask

    task wait_phantoms(int target, string what);
      int n;
      n = 0;
      while (u_ic.phantom_log.size() < target && n < 3000) begin
        @(posedge clk);
        n++;
      end
      if (u_ic.phantom_log.size() < target) begin
        fail($sformatf("%s: snoop rounds not finished within 3000 cycles", what));
        finish_test();
      end
    endtask

    // STREAM OF ATOMICS OF ONE LINE WITH SNOOPS
    // Core 0 keeps AMOs of one line queued, most of them AMO_ADD 1 on one counter word, and two
    // phantom snoops of the line follow the handshake of the second AMO at a swept distance. A
    // snoop that waits for an atomic holds back the next one, so its CR comes within the AMO
    // bound however many atomics are queued. Every counter AMO must return the counter in
    // program order, and the counter in each snoop's data must count the AMOs answered before
    // the AC and no more than those taken before the CR. The second phase sends snoops that
    // would take the line into the window of an LR whose SC and further AMOs are queued behind
    // it, so the SC must succeed and end the window.
    task t_rule_amo_stream_snoop();
      localparam logic [3:0] Kinds[4] = '{
        AcSnoopReadOnce, AcSnoopCleanShared, AcSnoopReadShared, AcSnoopReadUnique
      };
      localparam logic [3:0] TakingKinds[3] = '{
        AcSnoopReadShared, AcSnoopReadUnique, AcSnoopCleanInvalid
      };
      localparam int unsigned StreamLength = 6;
      localparam int unsigned StreamRounds = 48;
      localparam int unsigned WindowRounds = 24;
      addr_t x;
      addr_t counter;
      addr_t other;
      logic [63:0] value;
      logic [63:0] start_value;
      logic [31:0] window;
      int window_bound;
      int first_phantom;
      longint stream_start;
      longint window_start;
      dz_tb_txn counted[$];    // counter AMOs of the stream phase, in program order
      dz_tb_txn atomics[$];    // every AMO, LR and SC of the test
      dz_tb_txn lrs[$];
      dz_tb_txn scs[$];
      int met;
      int waited;
      int worst_met;
      int worst_all;
      int held;
      int worst_held;
      int sc_ok;
      int checked_data;

      sc_ok = 0;
      u_ic.set_mode_fast();
      rule_watch_start();
      apb_read(0, RegLrWindow, window);
      window_bound = int'(window[7:0]) + 15;
      if (window_bound < int'(AtomicCrBound)) window_bound = AtomicCrBound;
      x = fresh_line();
      counter = x + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
      other = x + addr_t'((counter - x + 8) % LineBytes);
      value = mem_word(counter, 8);
      start_value = value;
      first_phantom = u_ic.phantom_log.size();
      stream_start = longint'(cycle);

      // STREAM PHASE
      for (int round = 0; round < StreamRounds; round++) begin
        dz_tb_txn stream[$];
        int target;
        string what;
        what = $sformatf("stream round %0d", round);
        target = u_ic.phantom_log.size() + 2;
        for (int k = 0; k < StreamLength; k++) begin
          dz_tb_txn t;
          if (k == 2) begin
            int size;
            size = 2 + $urandom_range(1);
            t = st(0, random_amo(), other + ((size == 2) ? addr_t'(4 * $urandom_range(1)) : '0),
                   size, {$urandom(), $urandom()});
          end else begin
            t = st(0, DZ_ST_AMO_ADD, counter, 3, 64'd1);
            counted.push_back(t);
          end
          stream.push_back(t);
          atomics.push_back(t);
        end
        while (!stream[1].issued) begin
          @(posedge clk);
        end
        cycles(round / 4);
        u_ic.phantom_snoop(x[Cfg.pa_bits-1:0], Kinds[round % 4]);
        u_ic.phantom_snoop(x[Cfg.pa_bits-1:0], Kinds[(round + 1) % 4]);
        foreach (stream[k]) begin
          wait_limit(stream[k], 3000, what);
          expect_err(stream[k], DZ_ERR_NONE, what);
        end
        wait_phantoms(target, what);
        foreach (stream[k]) begin
          if (k != 2) begin
            expect_value(stream[k], value, $sformatf("%s: AMO_ADD %0d of the counter", what, k));
            value++;
          end
        end
      end

      // LR WINDOW PHASE
      window_start = longint'(cycle);
      for (int round = 0; round < WindowRounds; round++) begin
        dz_tb_txn lr;
        dz_tb_txn sc;
        dz_tb_txn stream[$];
        int target;
        string what;
        what = $sformatf("window round %0d", round);
        target = u_ic.phantom_log.size() + 1;
        lr = ld(0, counter, 3, DZ_LD_LR);
        atomics.push_back(lr);
        wait_limit(lr, 3000, what);
        expect_err(lr, DZ_ERR_NONE, what);
        expect_value(lr, value, $sformatf("%s: LR of the counter", what));
        sc = st(0, DZ_ST_SC, counter, 3);
        atomics.push_back(sc);
        for (int k = 0; k < 3; k++) begin
          stream.push_back(st(0, DZ_ST_AMO_ADD, counter, 3, 64'd1));
          atomics.push_back(stream[k]);
        end
        lrs.push_back(lr);
        scs.push_back(sc);
        cycles(round % 8);
        u_ic.phantom_snoop(x[Cfg.pa_bits-1:0], TakingKinds[round % 3]);
        wait_limit(sc, 3000, what);
        expect_err(sc, DZ_ERR_NONE, what);
        foreach (stream[k]) begin
          wait_limit(stream[k], 3000, what);
          expect_err(stream[k], DZ_ERR_NONE, what);
        end
        wait_phantoms(target, what);
        if (sc.rsp_data[0] == 1'b0) begin
          value = stored(sc);
          sc_ok++;
        end else if (sc.issue_cycle <= lr.rsp_cycle + 4) begin
          fail($sformatf("%s: SC taken %0d cycles after its LR's answer failed, although a snoop that would take the line is held for the LR window (%0d cycles)",
                         what, sc.issue_cycle - lr.rsp_cycle, window[7:0]));
        end
        foreach (stream[k]) begin
          expect_value(stream[k], value, $sformatf("%s: AMO_ADD %0d behind the SC", what, k));
          value++;
        end
      end
      fence(0);
      wait_all_idle();
      cycles(10);

      // CR BOUNDS AND SNOOPED DATA
      collect_snoop_pairs(0);
      met = 0;
      waited = 0;
      worst_met = -1;
      worst_all = -1;
      held = 0;
      worst_held = -1;
      checked_data = 0;
      begin
        int n;
        n = 0;
        foreach (snoop_pairs[i]) begin
          int cr_cycles;
          snoop_pair_t p;
          p = snoop_pairs[i];
          if (p.line != x || p.ac < stream_start) continue;
          cr_cycles = int'(p.cr - p.ac);
          if (cr_cycles > worst_all) worst_all = cr_cycles;
          if (cr_cycles > int'(BusyCrBound)) begin
            fail($sformatf("%s snoop of %h: AC handshake in cycle %0d, CR %b in cycle %0d, %0d cycles, over %0d",
                           snoop_name(p.snoop), p.line, p.ac, p.resp, p.cr, cr_cycles, BusyCrBound));
          end
          if (p.ac < window_start) begin
            if (inside_atomic(atomics, p.ac)) begin
              met++;
              if (cr_cycles > worst_met) worst_met = cr_cycles;
              if (cr_cycles > int'(IdleCrBound)) waited++;
              if (cr_cycles > int'(AtomicCrBound)) begin
                fail($sformatf("%s snoop of %h during a queued stream of AMOs: AC handshake in cycle %0d, CR %b in cycle %0d, %0d cycles, over %0d",
                               snoop_name(p.snoop), p.line, p.ac, p.resp, p.cr, cr_cycles,
                               AtomicCrBound));
              end
            end

            // The rounds of one line are serialized, so the n-th snoop is the n-th round
            if (first_phantom + n >= u_ic.phantom_log.size()) begin
              fail("more snoops of the line than phantom rounds");
            end else if (p.resp[CrDataTransfer]) begin
              logic [63:0] seen;
              longint performed;
              longint answered;
              longint taken;
              seen = word_of_line(u_ic.phantom_log[first_phantom + n].data, counter);
              performed = longint'(seen - start_value);
              answered = 0;
              taken = 0;
              foreach (counted[k]) begin
                if (counted[k].rsp_cycle < p.ac) answered++;
                if (counted[k].issue_cycle <= p.cr) taken++;
              end
              checked_data++;
              if (seen - start_value > 64'(counted.size()) || performed < answered ||
                  performed > taken) begin
                fail($sformatf("%s snoop of %h (AC %0d, CR %0d): counter %h in its data is %0d AMOs on, but %0d AMOs were answered before the AC and %0d taken before the CR",
                               snoop_name(p.snoop), p.line, p.ac, p.cr, seen, performed,
                               answered, taken));
              end
            end
            n++;
          end else begin
            foreach (lrs[k]) begin
              if (p.ac >= lrs[k].rsp_cycle && p.ac <= scs[k].rsp_cycle) begin
                held++;
                if (cr_cycles > worst_held) worst_held = cr_cycles;
                break;
              end
            end
            if (cr_cycles > window_bound) begin
              fail($sformatf("%s snoop of %h behind an LR: AC handshake in cycle %0d, CR %b in cycle %0d, %0d cycles, over %0d",
                             snoop_name(p.snoop), p.line, p.ac, p.resp, p.cr, cr_cycles,
                             window_bound));
            end
          end
        end
      end
      $display("AMO STREAM SNOOP %0d snoops during a queued AMO stream, %0d waited past %0d cycles, worst %0d cycles (bound %0d); %0d snoops' data checked",
               met, waited, IdleCrBound, worst_met, AtomicCrBound, checked_data);
      $display("AMO STREAM SNOOP %0d snoops between an LR's answer and its SC's, worst %0d cycles (bound %0d); %0d of %0d SCs succeeded; worst of all snoops %0d cycles",
               held, worst_held, window_bound, sc_ok, WindowRounds, worst_all);
      if (waited == 0) begin
        fail("no snoop waited for an AMO of the stream, so the case was not reached");
      end
      if (held == 0) begin
        fail("no snoop came between an LR and its SC, so the case was not reached");
      end
      final_check();
    endtask

    // TWO SNOOPS OF ONE LINE AROUND A LOCK
    // Core 0 holds line x UniqueDirty and keeps AMOs of its counter queued, in the second half
    // behind an LR and SC. An older raw snoop of x comes in during an atomic, and a younger snoop
    // of x a swept number of cycles after it. A CleanShared of a UniqueClean line y comes between
    // them, or in every other block of rounds just after the younger one, because builds with
    // two snoop entries take no third snoop while two wait. Snoops of one line are decided in AC order, so the older one answers from
    // UniqueDirty, and the younger from the state the older left: SharedDirty after a ReadShared,
    // unless the line's upgrade had its R before the younger AC. The counter in the younger
    // snoop's data can never be older than in the older one's. The snoop types pass no dirtiness,
    // so the raw snoops lose no data.
    task t_rule_snoop_order_lock();
      localparam logic [3:0] Older[4] = '{
        AcSnoopReadOnce, AcSnoopReadShared, AcSnoopReadShared, AcSnoopReadOnce
      };
      localparam logic [3:0] Younger[4] = '{
        AcSnoopReadShared, AcSnoopReadOnce, AcSnoopReadShared, AcSnoopReadOnce
      };
      localparam int unsigned Gaps = 12;
      localparam logic [4:0] UniqueDirtyRead = 5'b11001;
      localparam logic [4:0] SharedDirtyRead = 5'b01001;
      localparam logic [4:0] UniqueCleanClean = 5'b11000;
      addr_t x;
      addr_t y;
      addr_t counter;
      logic [63:0] value;
      logic [31:0] window;
      int window_bound;
      int reached;
      int locked;
      int shared_seen;
      int worst;
      dz_tb_txn t;

      u_ic.set_mode_fast();
      rule_watch_start();
      apb_read(0, RegLrWindow, window);
      window_bound = int'(window[7:0]) + 15;
      if (window_bound < int'(AtomicCrBound)) window_bound = AtomicCrBound;
      x = fresh_line();
      y = fresh_line();
      counter = x + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
      value = mem_word(counter, 8);
      // no other cache holds y, so the fill makes it UniqueClean
      t = ld(0, y + 8);
      wait_done(t);
      reached = 0;
      locked = 0;
      shared_seen = 0;
      worst = -1;

      for (int round = 0; round < 4 * 4 * Gaps; round++) begin
        int combo;
        int gap;
        bit use_sc;
        bit other_last;
        int younger;
        int other;
        int first_raw;
        longint start;
        logic [63:0] values[$];
        logic [4:0] expected[3];
        logic [63:0] seen[2];
        int index[2];
        snoop_pair_t pairs[$];
        dz_tb_txn trigger;
        dz_tb_txn lr;
        dz_tb_txn sc;
        dz_tb_txn stream[$];
        dz_tb_txn lock_txns[$];
        string what;
        combo = round % 4;
        gap = 2 + (round / 4) % Gaps;
        use_sc = round >= 8 * Gaps;
        other_last = (round / (4 * Gaps)) % 2 == 1;
        younger = other_last ? 1 : 2;
        other = other_last ? 2 : 1;
        what = $sformatf("round %0d (%s, then %s %0d cycles later, %s, the other line %s)", round,
                         snoop_name(Older[combo]), snoop_name(Younger[combo]), gap,
                         use_sc ? "SC" : "AMO", other_last ? "last" : "between");

        // x UniqueDirty before the snoops
        t = st(0, DZ_ST_AMO_ADD, counter, 3, 64'd1);
        wait_limit(t, 3000, what);
        expect_value(t, value, $sformatf("%s: AMO_ADD that makes the line Unique", what));
        value++;
        values.push_back(value);
        start = longint'(cycle);
        lr = null;
        sc = null;
        if (use_sc) begin
          lr = ld(0, counter, 3, DZ_LD_LR);
          wait_limit(lr, 3000, what);
          expect_value(lr, value, $sformatf("%s: LR of the counter", what));
          sc = st(0, DZ_ST_SC, counter, 3);
          lock_txns.push_back(sc);
        end
        for (int k = 0; k < 4; k++) begin
          stream.push_back(st(0, DZ_ST_AMO_ADD, counter, 3, 64'd1));
          lock_txns.push_back(stream[k]);
        end
        trigger = use_sc ? sc : stream[1];
        while (!trigger.issued) begin
          @(posedge clk);
        end
        cycles(round % 3);
        first_raw = int'(u_ic.raw_count);
        raw_snoop_outside_read(0, x, Older[combo]);
        if (other_last) begin
          cycles(gap);
          raw_snoop_outside_read(0, x, Younger[combo]);
          cycles(1);
          raw_snoop_outside_read(0, y, AcSnoopCleanShared);
        end else begin
          cycles(gap / 2);
          raw_snoop_outside_read(0, y, AcSnoopCleanShared);
          cycles(gap - gap / 2);
          raw_snoop_outside_read(0, x, Younger[combo]);
        end

        foreach (lock_txns[k]) begin
          wait_limit(lock_txns[k], 3000, what);
          expect_err(lock_txns[k], DZ_ERR_NONE, what);
        end
        begin
          int n;
          n = 0;
          while (u_ic.raw_log.size() < first_raw + 3 && n < 3000) begin
            @(posedge clk);
            n++;
          end
          if (u_ic.raw_log.size() < first_raw + 3) begin
            fail($sformatf("%s: snoops not answered within 3000 cycles", what));
            finish_test();
          end
        end
        cycles(4);

        // the counter's values of this round, in order
        if (use_sc && sc.rsp_data[0] == 1'b0) begin
          value = stored(sc);
          values.push_back(value);
        end
        foreach (stream[k]) begin
          expect_value(stream[k], value, $sformatf("%s: AMO_ADD %0d of the counter", what, k));
          value++;
          values.push_back(value);
        end

        // the three snoops of this round at the port, in AC order
        collect_snoop_pairs(0);
        foreach (snoop_pairs[i]) begin
          if (snoop_pairs[i].ac >= start) pairs.push_back(snoop_pairs[i]);
        end
        if (pairs.size() != 3 || pairs[0].line != (x & ~addr_t'(LineBytes - 1)) ||
            pairs[other].line != (y & ~addr_t'(LineBytes - 1)) ||
            pairs[younger].line != (x & ~addr_t'(LineBytes - 1))) begin
          fail($sformatf("%s: %0d snoops seen at the port, not in the order sent", what,
                         pairs.size()));
          continue;
        end

        // answers that fit the line at each snoop's turn
        expected[0] = UniqueDirtyRead;
        expected[other] = UniqueCleanClean;
        expected[younger] = UniqueDirtyRead;
        if (Older[combo] == AcSnoopReadShared) begin
          longint upgrade_ar;
          longint upgrade_r;
          int upgrade_id;
          upgrade_ar = -1;
          upgrade_r = -1;
          foreach (rule_ar[k]) begin
            if (upgrade_ar < 0 && rule_ar[k].cache == 0 && rule_ar[k].cycle >= pairs[0].ac &&
                same_line(rule_ar[k].addr, x) && coherent_domain(rule_ar[k].domain)) begin
              upgrade_ar = rule_ar[k].cycle;
              upgrade_id = rule_ar[k].id;
            end
          end
          if (upgrade_ar >= 0) upgrade_r = r_last_of(0, upgrade_id, upgrade_ar);
          if (upgrade_r >= 0 && upgrade_r < pairs[younger].ac) begin
            expected[younger] = UniqueDirtyRead;
          end else if (upgrade_r < 0 || upgrade_r > pairs[younger].cr) begin
            expected[younger] = SharedDirtyRead;
          end else begin
            fail($sformatf("%s: R of the line's upgrade in cycle %0d, between the younger snoop's AC (%0d) and CR (%0d)",
                           what, upgrade_r, pairs[younger].ac, pairs[younger].cr));
          end
        end
        for (int k = 0; k < 3; k++) begin
          if (pairs[k].resp != expected[k]) begin
            fail($sformatf("%s: %s snoop %0d of %h (AC %0d) answered CR %b in cycle %0d, expected %b (WSPED)",
                           what, snoop_name(pairs[k].snoop), k, pairs[k].line, pairs[k].ac,
                           pairs[k].resp, pairs[k].cr, expected[k]));
          end
        end
        if (expected[younger] == SharedDirtyRead) shared_seen++;

        // the counter seen by the two snoops of x
        for (int k = 0; k < 2; k++) begin
          foreach (u_ic.raw_log[j]) begin
            if (u_ic.raw_log[j].id == first_raw + ((k == 0) ? 0 : younger)) begin
              seen[k] = word_of_line(u_ic.raw_log[j].data, counter);
              break;
            end
          end
          index[k] = -1;
          foreach (values[j]) begin
            if (values[j] == seen[k]) index[k] = j;
          end
        end
        if (index[0] < 0 || index[1] < 0 || index[1] < index[0]) begin
          fail($sformatf("%s: counter %h in the older snoop's data and %h in the younger's, not in the order of the line's values (%p)",
                         what, seen[0], seen[1], values));
        end
        if (expected[younger] == SharedDirtyRead && seen[1] != seen[0]) begin
          fail($sformatf("%s: counter %h in the younger snoop's data of a SharedDirty line, %h in the older's",
                         what, seen[1], seen[0]));
        end

        // CR bounds
        foreach (pairs[k]) begin
          int cr_cycles;
          cr_cycles = int'(pairs[k].cr - pairs[k].ac);
          if (cr_cycles > worst) worst = cr_cycles;
          if (cr_cycles > int'(BusyCrBound)) begin
            fail($sformatf("%s: snoop %0d of %h, AC in cycle %0d, CR in cycle %0d, %0d cycles, over %0d",
                           what, k, pairs[k].line, pairs[k].ac, pairs[k].cr, cr_cycles,
                           BusyCrBound));
          end
        end
        if (inside_atomic(lock_txns, pairs[0].ac)) begin
          int cr_cycles;
          int bound;
          cr_cycles = int'(pairs[0].cr - pairs[0].ac);
          bound = use_sc ? window_bound : AtomicCrBound;
          if (cr_cycles > bound) begin
            fail($sformatf("%s: older snoop during an atomic, AC in cycle %0d, CR in cycle %0d, %0d cycles, over %0d",
                           what, pairs[0].ac, pairs[0].cr, cr_cycles, bound));
          end
          if (pairs[younger].ac < pairs[0].cr) locked++;
        end
        if (pairs[younger].ac < pairs[0].cr) reached++;
      end
      $display("SNOOP ORDER LOCK %0d of %0d rounds had the younger AC before the older CR, %0d of them with the older AC during an atomic; %0d younger snoops found the line SharedDirty; worst CR %0d cycles",
               reached, 4 * 4 * Gaps, locked, shared_seen, worst);
      if (locked == 0) begin
        fail("no younger snoop came while an older one of its line waited at an atomic, so the case was not reached");
      end
      if (shared_seen == 0) begin
        fail("no younger snoop found the line left SharedDirty by the older one, so the case was not reached");
      end
      final_check();
    endtask

    // CLEANSHARED OF A LINE WHOSE WRITECLEAN WAITS, WITH AN UNCORRECTABLE WORD
    // A dirty victim's WriteBack has AW taken and its W beats held, so the WriteClean of a
    // CBO_CLEAN waits before AWVALID. A double-bit error is then put into the line's dirty word
    // in the array, and a CleanShared comes in. It cancels the WriteClean and reads the array
    // copy, so it answers from the poisoned column without PassDirty and the line stays dirty
    // here until its repair poisons it. No write of the line follows, memory keeps its older
    // contents, the CBO and later loads answer DZ_ERR_ECC, and a CleanInvalid finally takes the
    // poisoned line with PassDirty and Error.
    task t_rule_clean_snoop_ue();
      model.allow_ecc_err = 1;
      model.allow_bus_err = 1;
      silent_poison = 1;
      u_ic.set_mode_fast();
      rule_watch_start();
      for (int round = 0; round < 4; round++) begin
        bit shared;
        addr_t x;
        addr_t y;
        int way;
        int earlier;
        flip_t f;
        dz_tb_txn c;
        dz_tb_txn t;
        longint start;
        string what;
        shared = (round % 2) == 1;
        what = $sformatf("round %0d: CleanShared of a %s line whose WriteClean waits, with an uncorrectable word",
                         round, shared ? "SharedDirty" : "UniqueDirty");
        x = fresh_line();
        void'(st(0, DZ_ST_STORE, x + 8));
        fence(0);
        if (shared) begin
          phantom(x, AcSnoopReadShared);
        end

        // A dirty victim's WriteBack takes AW and keeps its W beats
        y = fresh_line();
        for (int j = 0; j < Cfg.ways; j++) begin
          void'(st(0, DZ_ST_STORE, same_set_line(y, j) + 16));
        end
        fence(0);
        wait_all_idle();
        u_ic.w_hold = 1'b1;
        start = longint'(cycle);
        void'(st(0, DZ_ST_STORE, same_set_line(y, Cfg.ways) + 16));
        while (!aw_after(0, start) && longint'(cycle) - start < 500) begin
          @(posedge clk);
        end
        if (!aw_after(0, start)) begin
          fail($sformatf("%s: no dirty victim raised AW", what));
        end
        cycles(30);
        start = longint'(cycle);

        // The WriteClean waits behind it
        c = st(0, DZ_ST_CBO_CLEAN, x);
        cycles(20);
        if (first_aw_of(0, x, start) >= 0) begin
          fail($sformatf("%s: WriteClean raised AW while an earlier write held its W beats", what));
        end
        if (c.done) begin
          fail($sformatf("%s: CBO_CLEAN answered while its WriteClean waited", what));
        end
        locate(0, x + 8, way);
        if (way < 0) begin
          u_ic.w_hold = 1'b0;
          continue;
        end
        inject_data(0, x + 8, way, 2, 1'b1, f);
        final_skip[x] = 1;

        // Error without PassDirty, and the dirty line is kept
        earlier = u_ic.phantom_log.size();
        snoop_expect(x, AcSnoopCleanShared, shared ? 5'b01011 : 5'b11011, what);
        if (u_ic.phantom_log[earlier].took_dirty || !u_ic.phantom_log[earlier].error) begin
          fail($sformatf("%s: took_dirty %0b error %0b, expected 0 and 1", what,
                         u_ic.phantom_log[earlier].took_dirty, u_ic.phantom_log[earlier].error));
        end
        if (first_aw_of(0, x, start) >= 0) begin
          fail($sformatf("%s: WriteClean raised AW while an earlier write held its W beats", what));
        end
        u_ic.w_hold = 1'b0;
        wait_limit(c, 3000, what);
        expect_err(c, DZ_ERR_ECC, $sformatf("%s: CBO_CLEAN of the line", what));
        fence(0);
        wait_all_idle();
        cycles(200);
        if (first_aw_of(0, x, start) >= 0) begin
          fail($sformatf("%s: the line was written on AW in cycle %0d after the snoop had cancelled its WriteClean",
                         what, first_aw_of(0, x, start)));
        end
        if (!memory_untouched(x)) begin
          fail($sformatf("%s: line %h reached memory", what, x));
        end

        // The dirty line is still here, poisoned
        t = ld(0, x + 8);
        wait_limit(t, 3000, what);
        expect_err(t, DZ_ERR_ECC, $sformatf("%s: load of the dirty word", what));
        t = ld(0, x + addr_t'(8 * $urandom_range(LineBytes / 8 - 1)));
        wait_limit(t, 3000, what);
        expect_err(t, DZ_ERR_ECC, $sformatf("%s: load of the line", what));
        cycles(4);
        expect_ecc_log(0, (8'h1 << ErrUeData) | (8'h1 << ErrPoison), -1, x, 1'b1, what);
        clear_log(0);

        // CleanInvalid takes the poisoned line with PassDirty and Error
        earlier = u_ic.phantom_log.size();
        snoop_expect(x, AcSnoopCleanInvalid, shared ? 5'b00111 : 5'b10111,
                     $sformatf("%s: CleanInvalid of the poisoned line", what));
        if (!u_ic.phantom_log[earlier].took_dirty || !u_ic.phantom_log[earlier].error) begin
          fail($sformatf("%s: CleanInvalid of the poisoned line: took_dirty %0b error %0b, expected 1 and 1",
                         what, u_ic.phantom_log[earlier].took_dirty,
                         u_ic.phantom_log[earlier].error));
        end
        clear_log(0);
        if (!memory_untouched(x)) begin
          fail($sformatf("%s: poisoned line %h reached memory through CleanInvalid", what, x));
        end
        t = ld(0, x + 8);
        t.no_check = 1;
        wait_limit(t, 3000, what);
        expect_err(t, DZ_ERR_NONE, $sformatf("%s: load after the poisoned line was taken", what));
        expect_value(t, mem_word(x + 8, 8), $sformatf("%s: load after the poisoned line was taken",
                                                      what));
      end
      model.allow_ecc_err = 0;
      model.allow_bus_err = 0;
      final_check();
    endtask
