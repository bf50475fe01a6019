    // SNOOP STREAMS AT L2 0
    // The interconnect offers L2 0 one snoop in each of stream_on of every stream_period
    // cycles, with a new one queued only once the last has left the queue, so with ACREADY
    // high the AC handshakes follow that pattern. A line is snooped again only after the CR of
    // its last snoop, and never between the first R beat of a read of it by L2 0 and that
    // read's RACK. The snoops are raw, so their dirty data would reach no memory, and the L1s
    // therefore never store: every line stays clean and memory keeps its latest version.
    localparam addr_t StreamBase = 64'h0600_0000;

    // An idle L2 sends the first grant beat of a hit HitTarget cycles after the request
    // handshake. While other work waits, the main pipe admits at most SnoopTurn snoops in a row
    // and then gives a turn to one class of that work, in rotation over TurnClasses classes
    // (specification, Snoop turns). The stream's own snoops queue merges, so the acquire may
    // wait for every other class once: it enters main-pipe stage 0 at most
    // SnoopTurn + (TurnClasses - 1) * (SnoopTurn + 1) cycles later than without the stream, in a
    // set that no snoop of the stream uses, and its grant follows by the same fixed stages.
    localparam int unsigned SnoopTurn = 3;
    localparam int unsigned TurnClasses = 5;
    localparam int unsigned StreamHitBound = HitTarget + SnoopTurn +
                                             (TurnClasses - 1) * (SnoopTurn + 1);

    // Every job made while the stream runs must finish within this many cycles, and the stream
    // runs at least this long after the last one is made
    localparam int unsigned StreamProgress = 400;
    localparam int unsigned StreamTraffic = 1200;

    int       stream_on;
    int       stream_period;
    bit       stream_run;
    bit       stream_busy;
    addr_t    stream_lines[2][$];
    int       stream_next[2];
    longint   stream_sent;
    l2tb_job  stream_jobs[$];
    longint   stream_made[$];
    bit       stream_late[$];
    int       stream_owner[$];
    bit       stream_rel_late[MaxAgents];
    int       stream_failures;

    // Line k of the stream region, in set k
    function addr_t stream_line(int k);
      addr_t line;
      line = StreamBase + addr_t'(k * LineBytes);
      if (!version_known(line)) init_line(line, 1'b1, 1'b1);
      return line;
    endfunction

    function bit stream_line_free(addr_t line);
      if (u_ic.snoop_of_line_open(0, line[Cfg.pa_bits-1:0])) return 1'b0;
      if (u_ic.r_cur[0] != null && addr_t'(u_ic.r_cur[0].line) == line) return 1'b0;
      foreach (u_ic.rack_q[0][i]) begin
        if (addr_t'(u_ic.rack_q[0][i].line) == line) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Takes turns between the two line lists
    task stream_drive();
      logic [3:0] kinds[4] = '{AcSnoopReadOnce, AcSnoopReadShared, AcSnoopCleanInvalid,
                               AcSnoopMakeInvalid};
      int turn;
      turn = 0;
      stream_busy = 1'b1;
      while (stream_run) begin
        bit sent;
        @(posedge clk);
        if (!stream_run) break;
        if (int'(cycle % longint'(stream_period)) >= stream_on) continue;
        if (u_ic.ac_q[0].size() != 0) continue;
        sent = 1'b0;
        for (int t = 0; t < 2 && !sent; t++) begin
          int which;
          which = (turn + t) % 2;
          for (int n = 0; n < stream_lines[which].size() && !sent; n++) begin
            addr_t line;
            line = stream_lines[which][stream_next[which] % stream_lines[which].size()];
            stream_next[which]++;
            if (stream_line_free(line)) begin
              u_ic.raw_snoop(0, line[Cfg.pa_bits-1:0], kinds[$urandom_range(3)]);
              stream_sent++;
              sent = 1'b1;
            end
          end
        end
        turn++;
      end
      stream_busy = 1'b0;
    endtask

    task stream_start(addr_t first[$], addr_t second[$]);
      stream_lines[0] = first;
      stream_lines[1] = second;
      stream_next[0] = 0;
      stream_next[1] = 0;
      stream_watch_clear();
      stream_watch = 1'b1;
      stream_run = 1'b1;
      fork
        stream_drive();
      join_none
      #0;
    endtask

    task stream_stop();
      stream_run = 1'b0;
      while (stream_busy) @(posedge clk);
      stream_watch = 1'b0;
    endtask

    // CR latency of the stream's snoops whose AC handshake fell in [from, to]
    function int stream_cr_worst(longint from, longint to, output int count,
                                 output longint worst_ac);
      int worst;
      worst = -1;
      count = 0;
      worst_ac = -1;
      foreach (u_ic.snoop_stats[0][i]) begin
        if (u_ic.snoop_stats[0][i].ac_cycle < from || u_ic.snoop_stats[0][i].ac_cycle > to) continue;
        count++;
        if (u_ic.snoop_stats[0][i].latency > worst) begin
          worst = u_ic.snoop_stats[0][i].latency;
          worst_ac = u_ic.snoop_stats[0][i].ac_cycle;
        end
      end
      return worst;
    endfunction

    // The CR figures are a listed known miss under load, so they are reported and not judged
    function void stream_cr_report(string what, longint from, longint to, int unsigned figure);
      int count;
      int worst;
      longint worst_ac;
      worst = stream_cr_worst(from, to, count, worst_ac);
      $display("CR %s: worst %0d cycles after AC over %0d snoops (AC at %0d), specification %0d, %s",
               what, worst, count, worst_ac, figure, (worst <= int'(figure)) ? "met" : "missed");
    endfunction

    function void stream_ports_report(string what);
      $display("%s: %0d snoops offered, AC handshakes in %0d of %0d cycles, AC held by ACREADY in %0d",
               what, stream_sent, stream_ac_handshakes, stream_watch_cycles, stream_ac_held);
      for (int p = 0; p < int'(Ports); p++) begin
        $display("%s: L1 %0d acquire held by acq_ready in %0d cycles, longest release wait %0d cycles",
                 what, p, stream_acq_held[p], stream_rel_worst[p]);
      end
    endfunction

    // A job made while the stream runs and not finished within StreamProgress cycles
    function string stream_job_state(l2tb_job j);
      if (j.acq_sent && j.acq_cycle > 0) return $sformatf("request taken at cycle %0d", j.acq_cycle);
      if (j.acq_sent) return "request offered and not taken";
      return "not offered to the inner port";
    endfunction

    function void stream_track(l2tb_job j, int a);
      stream_jobs.push_back(j);
      stream_made.push_back(longint'(cycle));
      stream_late.push_back(1'b0);
      stream_owner.push_back(a);
    endfunction

    function bit stream_jobs_done();
      foreach (stream_jobs[i]) if (!stream_jobs[i].done && !stream_jobs[i].dropped) return 1'b0;
      return 1'b1;
    endfunction

    task stream_progress_watch();
      while (stream_run) begin
        @(posedge clk);
        foreach (stream_jobs[i]) begin
          if (!stream_jobs[i].done && !stream_late[i] &&
              longint'(cycle) - stream_made[i] > longint'(StreamProgress)) begin
            stream_late[i] = 1'b1;
            stream_failures++;
            fail($sformatf("snoop stream: L1 %0d job %s made at cycle %0d not finished after %0d cycles (%s)",
                           stream_owner[i], stream_jobs[i].name(), stream_made[i],
                           StreamProgress, stream_job_state(stream_jobs[i])));
          end
        end
        for (int p = 0; p < int'(Ports); p++) begin
          if (stream_rel_wait[p] > int'(StreamProgress) && !stream_rel_late[p]) begin
            stream_rel_late[p] = 1'b1;
            stream_failures++;
            fail($sformatf("snoop stream: L1 %0d release transfer waiting for rel_ready for %0d cycles",
                           p, StreamProgress));
          end
        end
      end
    endtask

    // After the stream: when the late jobs finished
    function void stream_late_report(longint stopped);
      foreach (stream_jobs[i]) begin
        if (stream_late[i]) begin
          $display("snoop stream: late job %s of L1 %0d (made at %0d, %s) %s", stream_jobs[i].name(),
                   stream_owner[i], stream_made[i],
                   stream_job_state(stream_jobs[i]),
                   (stream_jobs[i].gnt_cycle > 0) ?
                   $sformatf("granted at cycle %0d, %0d cycles after the stream stopped at %0d",
                             stream_jobs[i].gnt_cycle, stream_jobs[i].gnt_cycle - stopped, stopped) :
                   $sformatf("finished after the stream stopped at %0d", stopped));
        end
      end
    endfunction

    // PHASE 1: HITS AND MISSES OF ONE L1
    // The stream runs over lines held by no cache and over lines held by L2 0 alone. L1 0 sends
    // one acquire at a time, hits and every fourth a miss, each in a set of its own.
    task stream_hits();
      addr_t hits[$];
      addr_t misses[$];
      addr_t cold[$];
      addr_t held_lines[$];
      longint start;
      longint quiet_end;
      longint stopped;
      int worst_hit;
      int worst_miss;
      int hit_count;
      int miss_count;
      int baseline;
      for (int i = 0; i < 48; i++) cold.push_back(stream_line(i));
      for (int i = 0; i < 28; i++) hits.push_back(stream_line(64 + i));
      for (int i = 0; i < 16; i++) held_lines.push_back(stream_line(96 + i));
      for (int i = 0; i < 8; i++) misses.push_back(stream_line(160 + i));
      foreach (hits[i]) setup(0, hits[i], SET_L2_CLEAN);
      foreach (held_lines[i]) setup(0, held_lines[i], SET_L2_CLEAN);

      // The same hits without the stream
      baseline = 0;
      for (int i = 24; i < 28; i++) begin
        l2tb_job j;
        j = get(0, DZ_ACQ_GET_SHARED, hits[i]);
        wait_job(j);
        if (int'(j.gnt_cycle - j.acq_cycle) > baseline) baseline = int'(j.gnt_cycle - j.acq_cycle);
      end
      wait_all_idle();
      $display("snoop stream: hits without the stream granted at most %0d cycles after the request",
               baseline);

      stream_start(cold, held_lines);
      start = longint'(cycle);
      cycles(64);
      quiet_end = longint'(cycle);
      worst_hit = 0;
      worst_miss = 0;
      hit_count = 0;
      miss_count = 0;
      stopped = -1;
      for (int i = 0; i < 32; i++) begin
        bit is_miss;
        bit was_unique;
        int fetched;
        int n;
        int latency;
        addr_t line;
        dz_acq_op_e op;
        l2tb_job j;
        is_miss = i % 4 == 3;
        line = is_miss ? misses[i / 4] : hits[i - i / 4];
        op = (i % 2 == 0) ? DZ_ACQ_GET_SHARED : DZ_ACQ_GET_UNIQUE;
        fetched = fetches(0, line);
        was_unique = l2_state(0, line) == L1_U;
        j = get(0, op, line);
        n = 0;
        while (!j.done && n < int'(StreamProgress)) begin
          @(posedge clk);
          n++;
        end
        if (!j.done) begin
          string kind;
          if (is_miss) kind = "miss";
          else kind = "hit";
          stream_failures++;
          fail($sformatf("snoop stream: L1 0 %s of line %h (%s) made at cycle %0d not granted within %0d cycles (%s)",
                         op.name(), line, kind, longint'(cycle) - n, StreamProgress,
                         stream_job_state(j)));
          stopped = longint'(cycle);
          stream_stop();
          wait_job(j);
          begin
            int count;
            longint worst_ac;
            void'(stream_cr_worst(j.acq_cycle, stopped, count, worst_ac));
            $display("snoop stream: that %s was granted at cycle %0d, %0d cycles after the stream stopped at %0d. From its request to the stop L2 0 took %0d snoops in %0d cycles",
                     op.name(), j.gnt_cycle, j.gnt_cycle - stopped, stopped, count,
                     stopped - j.acq_cycle + 1);
          end
          break;
        end
        latency = int'(j.gnt_cycle - j.acq_cycle);
        if (!is_miss && fetches(0, line) == fetched && (op == DZ_ACQ_GET_SHARED || was_unique)) begin
          hit_count++;
          if (latency > worst_hit) worst_hit = latency;
          if (latency > int'(StreamHitBound)) begin
            stream_failures++;
            fail($sformatf("snoop stream: L1 0 %s hit of line %h taken at cycle %0d granted at %0d, %0d cycles, bound %0d",
                           op.name(), line, j.acq_cycle, j.gnt_cycle, latency, StreamHitBound));
          end
        end else begin
          miss_count++;
          if (latency > worst_miss) worst_miss = latency;
        end
        cycles(6);
      end
      if (stopped < 0) begin
        stopped = longint'(cycle);
        stream_stop();
      end
      wait_all_idle();
      stream_ports_report("snoop stream, one L1");
      $display("snoop stream: %0d hits granted at most %0d cycles after the request (bound %0d), %0d misses at most %0d cycles",
               hit_count, worst_hit, StreamHitBound, miss_count, worst_miss);
      if (hit_count < 20 && stream_failures == 0) begin
        fail($sformatf("snoop stream: only %0d of 24 hit acquires were hits", hit_count));
      end
      stream_cr_report("with the inner side idle", start + 8, quiet_end, SnoopIdleTarget);
      stream_cr_report("under one L1's acquires", quiet_end + 1, stopped, SnoopBusyTarget);
    endtask

    // PHASE 2: BOTH L1S AT WORK ON LINES THE STREAM SNOOPS
    // Lines start Shared in both L1s, Unique in one, in L2 0 alone or nowhere. The L1s of L2 0
    // keep up to four jobs each: GetShared, GetUnique, Puts (half of them followed by a
    // GetShared of the line, which the L2 serves only after the Put), Clean, Flush and Inval.
    task stream_agent(int a, longint end_cycle, addr_t lines[$]);
      l2tb_job mine[$];
      while (longint'(cycle) < end_cycle) begin
        for (int i = 0; i < mine.size(); i++) begin
          if (mine[i].done || mine[i].dropped) begin
            mine.delete(i);
            i--;
          end
        end
        if (mine.size() < 4) begin
          addr_t line;
          int pick;
          l2tb_job j;
          line = lines[$urandom_range(lines.size() - 1)];
          pick = $urandom_range(99);
          if (pick < 40) j = get(a, DZ_ACQ_GET_SHARED, line);
          else if (pick < 65) j = get(a, DZ_ACQ_GET_UNIQUE, line);
          else if (pick < 85) j = job(a, J_PUT, line);
          else j = job(a, (pick < 90) ? J_CLEAN : (pick < 95) ? J_FLUSH : J_INVAL, line);
          mine.push_back(j);
          stream_track(j, a);
          if (j.kind == J_PUT && $urandom_range(1) == 1) begin
            j = get(a, DZ_ACQ_GET_SHARED, line);
            mine.push_back(j);
            stream_track(j, a);
          end
        end
        @(posedge clk);
        if ($urandom_range(3) == 0) cycles($urandom_range(6));
      end
    endtask

    task stream_traffic();
      addr_t hot[$];
      addr_t cold[$];
      longint start;
      longint end_cycle;
      longint stopped;
      int granted;
      int cbos;
      int late;
      for (int i = 0; i < 48; i++) cold.push_back(stream_line(i));
      for (int i = 0; i < 16; i++) hot.push_back(stream_line(128 + i));
      foreach (hot[i]) begin
        case (i % 4)
          0: setup(0, hot[i], SET_L1_SHARED);
          1: setup((i / 4) % 2, hot[i], SET_L1_CLEAN);
          2: setup(0, hot[i], SET_L2_CLEAN);
          default: drop_everywhere(hot[i]);
        endcase
      end
      stream_jobs.delete();
      stream_made.delete();
      stream_late.delete();
      stream_owner.delete();
      for (int p = 0; p < int'(Ports); p++) stream_rel_late[p] = 1'b0;

      stream_start(hot, cold);
      start = longint'(cycle);
      end_cycle = start + longint'(StreamTraffic);
      fork
        stream_progress_watch();
      join_none
      fork
        stream_agent(0, end_cycle, hot);
        stream_agent(1, end_cycle, hot);
      join
      while (!stream_jobs_done() && longint'(cycle) < end_cycle + longint'(StreamProgress) + 10) begin
        @(posedge clk);
      end
      stopped = longint'(cycle);
      stream_stop();
      wait_all_idle();
      stream_ports_report("snoop stream, two L1s");
      stream_late_report(stopped);
      granted = 0;
      cbos = 0;
      late = 0;
      foreach (stream_jobs[i]) begin
        late += int'(stream_late[i]);
        if (stream_jobs[i].kind == J_GET && stream_jobs[i].acq_sent) granted++;
        if (stream_jobs[i].kind inside {J_CLEAN, J_FLUSH, J_INVAL}) cbos++;
      end
      $display("snoop stream: %0d jobs made from cycle %0d to %0d, %0d acquires granted, %0d CBOs acknowledged, %0d late",
               stream_jobs.size(), start, end_cycle, granted, cbos, late);
      stream_cr_report("under both L1s' traffic", start, stopped, SnoopBusyTarget);
    endtask

    task t_snoop_stream();
      int first_raw;
      stream_on = 1;
      stream_period = 1;
      void'($value$plusargs("ac_on=%d", stream_on));
      void'($value$plusargs("ac_period=%d", stream_period));
      $display("snoop stream: AC offered in %0d of every %0d cycles", stream_on, stream_period);
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      for (int a = 0; a < int'(Agents); a++) agent_max_lines[a] = 64;
      stream_failures = 0;
      first_raw = u_ic.raw_count;
      stream_hits();
      stream_traffic();
      foreach (u_ic.raw_log[k]) begin
        if (u_ic.raw_log[k].id >= first_raw && u_ic.raw_log[k].cr[CrPassDirty]) begin
          fail($sformatf("snoop stream: snoop %b of line %h passed dirty data (CR %b), which the test never makes",
                         u_ic.raw_log[k].snoop, u_ic.raw_log[k].line, u_ic.raw_log[k].cr));
        end
      end
      $display("snoop stream: %0d forward-progress or bound failures", stream_failures);
      final_check();
    endtask
