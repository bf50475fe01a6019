    // ONE LINE FROM BOTH L1S AROUND ITS PROBE JOBS
    // L1 1 asks for a line that L1 0 holds, which opens a probe job of the line at L1 0. Once
    // L1 0 has taken the probe, and 0 to 11 cycles later, L1 0 asks for the line again and both
    // L1s ask for other lines of its set, so a new operation of the line meets the job while it
    // is open, in the cycle it closes, or just after. Odd rounds also send an ACE snoop of the
    // line in that cycle. Grants must carry the latest data, inclusion must hold at every CR and
    // write, and afterwards an isolated hit must still take at most HitTarget cycles.
    task t_line_race();
      int near;
      int hits_timed;
      int worst_hit;
      int worst_snoop_fast;
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      near = 0;
      hits_timed = 0;
      worst_hit = 0;
      worst_snoop_fast = 0;
      for (int round = 0; round < 96; round++) begin
        addr_t line;
        addr_t mate[2];
        int variant;
        int offset;
        int delay;
        int seen;
        bit met;
        bit snooped;
        l2tb_job req;
        l2tb_job racer;
        l2tb_job loads[2];
        line = set_line(60 + round % 3, 2);
        mate[0] = line + addr_t'(SetStride);
        mate[1] = line + addr_t'(2 * SetStride);
        variant = round % 4;
        offset = (round / 4) % 12;
        delay = (round / 48 == 0) ? FastAnswer : 0;
        snooped = round % 2 == 1;
        drop_everywhere(mate[0]);
        drop_everywhere(mate[1]);
        setup(1, mate[0], SET_L2_CLEAN);
        setup(0, mate[1], SET_L2_DIRTY);
        case (variant)
          0, 2: setup(0, line, SET_L1_DIRTY);
          1: setup(0, line, SET_L1_SHARED);
          default: setup(0, line, SET_L1_CLEAN);
        endcase
        agent_prb_delay_min[0] = delay;
        agent_prb_delay_max[0] = delay;
        seen = probes_seen[0];
        case (variant)
          0, 3: req = get(1, DZ_ACQ_GET_UNIQUE, line);
          1: req = job(1, J_STORE, line + addr_t'(8 * (round % (LineBytes / 8))));
          default: req = job(1, J_LOAD, line + addr_t'(8 * (round % (LineBytes / 8))));
        endcase
        wait_probe(0, line, seen, 400, met);
        if (!met) begin
          fail($sformatf("line race round %0d: the request of L1 1 did not probe L1 0 for line %h",
                         round, line));
          wait_job(req);
          continue;
        end
        cycles(offset);
        u_ic.snoop_stat_clear();
        racer = (variant == 1) ? job(0, J_LOAD, line + 8) :
                                 job(0, J_STORE, line + addr_t'(8 * ((round + 3) % (LineBytes / 8))));
        loads[0] = job(1, J_LOAD, mate[0] + 16);
        loads[1] = job(0, J_LOAD, mate[1] + 24);
        if (snooped) phantom(line, SnoopKinds[(round / 2) % 8]);
        wait_job(req);
        wait_job(racer);
        wait_job(loads[0]);
        wait_job(loads[1]);
        wait_all_idle();
        if (racer.acq_cycle != 0 && probe_answered[0].exists(line) &&
            racer.acq_cycle - probe_answered[0][line] <= 2 &&
            probe_answered[0][line] - racer.acq_cycle <= 2) begin
          near++;
        end
        if (snooped && delay == FastAnswer) begin
          if (worst_snoop() > worst_snoop_fast) worst_snoop_fast = worst_snoop();
          if (worst_snoop() > int'(SnoopBusyTarget)) begin
            fail($sformatf("line race round %0d: snoop %b of line %h answered %0d cycles after AC, bound %0d",
                           round, SnoopKinds[(round / 2) % 8], line, worst_snoop(),
                           SnoopBusyTarget));
          end
        end
        agent_prb_delay_min[0] = FastAnswer;
        agent_prb_delay_max[0] = FastAnswer;

        // Another L2's reader sees the latest data, and the set still hits on time
        get_expect(Ports, DZ_ACQ_GET_SHARED, line, DZ_ERR_NONE, "read after the line race");
        drop_everywhere(mate[0]);
        begin
          int fetched;
          l2tb_job hit;
          fetched = fetches(0, mate[0]);
          hit = get(1, DZ_ACQ_GET_SHARED, mate[0]);
          wait_job(hit);
          if (fetches(0, mate[0]) == fetched && hit.acq_cycle != 0) begin
            hits_timed++;
            if (int'(hit.gnt_cycle - hit.acq_cycle) > worst_hit) worst_hit = int'(hit.gnt_cycle - hit.acq_cycle);
            if (hit.gnt_cycle - hit.acq_cycle > longint'(HitTarget)) begin
              fail($sformatf("line race round %0d: hit of line %h granted %0d cycles after the request, bound %0d",
                             round, mate[0], hit.gnt_cycle - hit.acq_cycle, HitTarget));
            end
          end
          drop_everywhere(mate[0]);
        end
        drop_everywhere(line);
      end
      $display("line race: 96 rounds, %0d acquires of L1 0 taken within 2 cycles of its probe answer, %0d isolated hits (worst %0d cycles), worst CR of a snoop meeting the job %0d cycles",
               near, hits_timed, worst_hit, worst_snoop_fast);
      if (near == 0) fail("line race: no acquire of the line came within 2 cycles of the job's answer");
      if (hits_timed == 0) fail("line race: no isolated hit was timed");
      final_check();
    endtask

    // ERRORS IN EVERY WAY OF A SET
    // Every way of one set holds a line of L2 0 alone. For each way in turn: a single flip in a
    // word of its line and another in the same word of the next way's line, read by a hit; a
    // double flip in the next way's clean line while this way's line is read by a hit, which must
    // see neither the error nor a log entry; a single flip read by a ReadShared snoop; and a
    // single flip in a dirty line that leaves as a victim, whose WriteBack must carry the
    // corrected data. The double flip is then read through its own hit, which is granted with
    // DZ_ERR_ECC, and the line is fetched again.
    task fill_set(addr_t base, int count, bit dirty, output addr_t by_way[$]);
      by_way.delete();
      for (int w = 0; w < int'(Cfg.ways); w++) by_way.push_back('1);
      for (int k = 0; k < count; k++) begin
        addr_t line;
        int way;
        line = base + addr_t'(k * SetStride);
        l2_only(line, dirty, way);
        if (way >= 0) by_way[way] = line;
      end
    endtask

    task t_ecc_ways();
      int checked;
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      checked = 0;
      for (int w = 0; w < int'(Cfg.ways); w++) begin
        addr_t by_way[$];
        addr_t base;
        addr_t line;
        addr_t other;
        addr_t a;
        addr_t b;
        int next;
        flip_t f;
        flip_t g;
        logic [31:0] status;
        logic [31:0] kind;
        addr_t logged;
        int fetched;
        next = (w + 1) % int'(Cfg.ways);
        base = set_line(100 + w, 3 * Cfg.ways);
        fill_set(base, Cfg.ways, 1'b0, by_way);
        line = by_way[w];
        other = by_way[next];
        if (line == '1 || other == '1) begin
          fail($sformatf("ECC ways: ways %0d and %0d of the set of %h were not both filled", w,
                         next, base));
          continue;
        end
        a = line + addr_t'(8 * (w % (LineBytes / 8)));
        b = other + addr_t'(8 * (w % (LineBytes / 8)));

        // Single flips in this way and the next, read by a hit of this way
        clear_log(0);
        inject_data(0, a, w, 1, f);
        inject_data(0, b, next, 1, g);
        get_expect(1, DZ_ACQ_GET_SHARED, line, DZ_ERR_NONE, "hit with single flips in two ways");
        expect_log(0, ErrCeData, $sformatf("single flip in way %0d", w), 1'b1, a & ~addr_t'(7),
                   SourceInner);
        for (int n = 0; n < 200 && !f.written; n++) @(posedge clk);
        if (!f.written || !f.restored) begin
          fail($sformatf("ECC ways: corrected word %h of way %0d written %0b restored %0b", a, w,
                         f.written, f.restored));
        end
        get_expect(1, DZ_ACQ_GET_SHARED, other, DZ_ERR_NONE, "hit of the next way's single flip");
        clear_log(0);

        // A double flip in the next way must not reach a hit of this way
        inject_data(0, b, next, 2, g);
        get_expect(0, DZ_ACQ_GET_SHARED, line, DZ_ERR_NONE, "hit beside a double flip in another way");
        cycles(60);
        read_log(0, status, kind, logged);
        if (status[7:0] != '0) begin
          fail($sformatf("ECC ways: hit of way %0d logged %h (type %h address %h) for a double flip in way %0d",
                         w, status, kind, logged, next));
        end
        fetched = fetches(0, other);
        get_expect(1, DZ_ACQ_GET_SHARED, other, DZ_ERR_ECC, "hit of a double flip in a clean line");
        expect_log(0, ErrUeData, $sformatf("double flip in way %0d", next), 1'b1, b & ~addr_t'(7),
                   SourceInner);
        poisoned_line.delete(other);
        get_expect(1, DZ_ACQ_GET_SHARED, other, DZ_ERR_NONE, "Get after the clean line's repair");
        if (fetches(0, other) == fetched) begin
          fail($sformatf("ECC ways: clean line %h with a double flip was not fetched again", other));
        end
        clear_log(0);

        // A single flip read by a snoop
        drop_everywhere(line);
        inject_data(0, line + addr_t'(8 * ((w + 1) % (LineBytes / 8))), w, 1, f);
        phantom(line, AcSnoopReadShared);
        wait_all_idle();
        begin
          logic [4:0] cr;
          cr = last_cr(0, line);
          if (cr == '1 || cr[CrError] || !cr[CrDataTransfer]) begin
            fail($sformatf("ECC ways: ReadShared of line %h with a single flip in way %0d answered %b",
                           line, w, cr));
          end
        end
        expect_log(0, ErrCeData, $sformatf("snoop of a single flip in way %0d", w));
        clear_log(0);

        // A single flip in a dirty victim of this way
        begin
          addr_t dirty_by_way[$];
          addr_t victim;
          longint since;
          int misses;
          fill_set(base + addr_t'(Cfg.ways * SetStride), Cfg.ways, 1'b1, dirty_by_way);
          victim = dirty_by_way[w];
          if (victim == '1) begin
            fail($sformatf("ECC ways: way %0d holds no dirty line", w));
            continue;
          end
          since = longint'(cycle);
          inject_data(0, victim + addr_t'(8 * ((w + 1) % (LineBytes / 8))), w, 1, f);
          misses = 0;
          for (int k = 0; k < 2 * int'(Cfg.ways) + 2 &&
               writes_of(0, victim, AwSnoopWriteBack, since) == 0; k++) begin
            addr_t fresh;
            fresh = base + addr_t'((2 * Cfg.ways + (k % (Cfg.ways + 1))) * SetStride);
            if (!version_known(fresh)) init_line(fresh, 1'b1, 1'b1);
            get_expect(k % 2, DZ_ACQ_GET_SHARED, fresh, DZ_ERR_NONE, "miss in the set");
            misses++;
          end
          wait_all_idle();
          if (writes_of(0, victim, AwSnoopWriteBack, since) == 0) begin
            fail($sformatf("ECC ways: dirty line %h of way %0d was not written back after %0d misses",
                           victim, w, misses));
          end else if (mem_line(victim) != latest(victim)) begin
            fail($sformatf("ECC ways: WriteBack of %h with a single flip in way %0d left %s, latest %s",
                           victim, w, line_hex(mem_line(victim)), line_hex(latest(victim))));
          end else begin
            checked++;
          end
          expect_log(0, ErrCeData, $sformatf("victim with a single flip in way %0d", w));
          clear_log(0);
        end
        checked++;
      end
      $display("ECC ways: %0d of %0d ways checked through hits, snoops and evictions", checked / 2,
               Cfg.ways);
      final_check();
    endtask
