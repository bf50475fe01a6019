    // LOADS UNDER THE TIMED SCRUB
    // A scrub reads every bank for one cycle, and a load that loses its bank to it is replayed
    // (Core port). SCRUB_INTERVAL may hold any value, so loads of resident lines must still be
    // answered within a bound at every interval. The specification states no figure for it, so
    // ScrubLoadBound is the testbench's own.
    localparam int unsigned ScrubLoadBound = 200;
    localparam int unsigned ScrubRecoverCycles = 2000;  // wait for a late load, scrubbing off
    localparam int unsigned ScrubIntervalLast = 8;
    localparam int unsigned ScrubOffsetLast = 8;
    localparam int unsigned ScrubHeldLines = 6;
    localparam int unsigned ScrubBursts = 8;
    localparam int unsigned ScrubDetailLimit = 12;       // failing cases printed in full

    // Three loads of two lines, in three banks
    localparam addr_t ScrubFirstBurst[3] = '{64'h0010_46b0, 64'h0010_4768, 64'h0010_4758};

    addr_t scrub_lines[$];

    // Burst 0 is ScrubFirstBurst. Bursts 1 to 4 load that many lines in different banks,
    // bursts 5 to 7 two to four lines in one bank. The first line and bank move with the case.
    function void scrub_burst(int burst, int rotate, ref addr_t addrs[$]);
      int count;
      int bank;
      bit one_bank;
      addrs.delete();
      if (burst == 0) begin
        foreach (ScrubFirstBurst[k]) addrs.push_back(ScrubFirstBurst[k]);
        return;
      end
      one_bank = burst > 4;
      count = one_bank ? burst - 3 : burst;
      bank = rotate % Banks;
      for (int k = 0; k < count; k++) begin
        addr_t line;
        line = scrub_lines[(rotate + k) % scrub_lines.size()];
        addrs.push_back(line + addr_t'(((one_bank ? bank : bank + k) % Banks) * CoreBytes));
      end
    endfunction

    function string scrub_burst_name(int burst);
      if (burst == 0) return "3 of two lines";
      if (burst > 4) return $sformatf("%0d in one bank", burst - 3);
      return $sformatf("%0d in different banks", burst);
    endfunction

    // Six lines held Unique, clean and dirty in turn, with the lines of ScrubFirstBurst first
    task scrub_hold_lines();
      scrub_lines.delete();
      foreach (ScrubFirstBurst[k]) begin
        addr_t line;
        bit seen;
        line = ScrubFirstBurst[k] & ~addr_t'(LineBytes - 1);
        seen = 0;
        foreach (scrub_lines[j]) seen |= scrub_lines[j] == line;
        if (!seen) begin
          init_line(line, 1'b1);
          scrub_lines.push_back(line);
        end
      end
      while (scrub_lines.size() < ScrubHeldLines) begin
        scrub_lines.push_back(fresh_line());
      end
      rule_watch_start();
      foreach (scrub_lines[k]) begin
        make_state(scrub_lines[k], (k % 2 == 0) ? 1 : 2);
      end
      wait_all_idle();
      cycles(2);
      rule_watch_on = 0;

      // Unique: cache 0 read each line without IsShared and no snoop has reached it since
      foreach (scrub_lines[k]) begin
        int reads;
        bit shared;
        reads = 0;
        shared = 0;
        foreach (rule_ar[a]) begin
          if (rule_ar[a].cache != 0 || !same_line(rule_ar[a].addr, scrub_lines[k])) continue;
          reads++;
          foreach (rule_r_last[r]) begin
            if (rule_r_last[r].cache == 0 && rule_r_last[r].id == rule_ar[a].id &&
                rule_r_last[r].cycle > rule_ar[a].cycle) begin
              shared |= rule_r_last[r].resp[3];
              break;
            end
          end
        end
        foreach (rule_ac[a]) begin
          shared |= rule_ac[a].cache == 0 && same_line(rule_ac[a].addr, scrub_lines[k]);
        end
        if (reads == 0 || shared) begin
          fail($sformatf("line %h is not held Unique by cache 0 before the scrub cases",
                         scrub_lines[k]));
        end
      end
    endtask

    // With every ready high and cache 0 quiet, each case writes SCRUB_INTERVAL, sets SCRUB_EN
    // three cycles later and queues a burst of loads 0 to 8 cycles after CTRL holds it, which
    // puts the burst at every phase of intervals up to 9. Each load must be answered without
    // an error within the bound, and the scoreboard checks its data. A late load fails the case,
    // scrubbing is then turned off, and the run ends if the load is still not answered. Late
    // cases are printed per interval as one group per offset, in burst order.
    task t_rule_scrub_starve();
      logic [31:0] ctrl;
      int cases;
      int failed;
      int failed_at[ScrubIntervalLast + 1];
      int worst_at[ScrubIntervalLast + 1];
      int worst;
      string grid;
      u_ic.set_mode_fast();
      ports[0].valid_gap_pct = 0;
      scrub_hold_lines();
      apb_read(0, RegCtrl, ctrl);
      ctrl &= ~CtrlScrubEn;
      apb_write(0, RegCtrl, ctrl);
      cycles(8);
      cases = 0;
      failed = 0;
      worst = 0;

      for (int interval = 0; interval <= ScrubIntervalLast; interval++) begin
        failed_at[interval] = 0;
        worst_at[interval] = 0;
        grid = "";
        for (int offset = 0; offset <= ScrubOffsetLast; offset++) begin
          grid = {grid, " "};
          for (int burst = 0; burst < ScrubBursts; burst++) begin
            addr_t addrs[$];
            dz_tb_txn loads[$];
            longint enabled;
            longint queued;
            bit late;
            bit done;

            scrub_burst(burst, cases, addrs);
            apb_write(0, RegScrubInterval, 32'(interval));
            cycles(3);
            apb_write(0, RegCtrl, ctrl | CtrlScrubEn);
            @(posedge clk);
            enabled = longint'(cycle);
            cycles(offset);
            foreach (addrs[k]) loads.push_back(ld(0, addrs[k]));
            queued = longint'(cycle);

            // Wait for the burst, no longer than the bound per load
            late = 0;
            forever begin
              done = 1;
              foreach (loads[k]) begin
                if (!loads[k].done) begin
                  done = 0;
                  if (loads[k].issued ? longint'(cycle) - loads[k].issue_cycle > ScrubLoadBound :
                      longint'(cycle) - queued > ScrubLoadBound) begin
                    late = 1;
                  end
                end
              end
              if (done || late) break;
              @(posedge clk);
            end

            if (late) begin
              failed++;
              failed_at[interval]++;
              if (failed <= ScrubDetailLimit) begin
                fail($sformatf("SCRUB_INTERVAL %0d, burst %s queued %0d cycles after SCRUB_EN: %s",
                               interval, scrub_burst_name(burst), offset,
                               "a load not answered within the testbench's bound"));
                foreach (loads[k]) begin
                  string outcome;
                  if (!loads[k].issued) begin
                    outcome = $sformatf("not taken %0d cycles after it was queued",
                                        longint'(cycle) - queued);
                  end else if (loads[k].done) begin
                    outcome = $sformatf("answered after %0d cycles", latency(loads[k]));
                  end else begin
                    outcome = $sformatf("not answered after %0d cycles",
                                        longint'(cycle) - loads[k].issue_cycle);
                  end
                  if (loads[k].issued) begin
                    outcome = $sformatf("taken %0d cycles after SCRUB_EN (cycle %0d), %s",
                                        loads[k].issue_cycle - enabled, loads[k].issue_cycle,
                                        outcome);
                  end
                  $display("  %s bank %0d, %s", loads[k].name(), bank_of(loads[k].addr), outcome);
                end
              end else begin
                fail($sformatf("SCRUB_INTERVAL %0d, burst %s at offset %0d: a load was late",
                               interval, scrub_burst_name(burst), offset));
              end
            end
            apb_write(0, RegCtrl, ctrl);

            // A late load may still come once scrubbing is off
            if (late) begin
              for (int n = 0; n < ScrubRecoverCycles && !ports[0].idle(); n++) begin
                @(posedge clk);
              end
              if (!ports[0].idle()) begin
                fail($sformatf("loads still not answered %0d cycles after SCRUB_EN was cleared",
                               ScrubRecoverCycles));
                ports[0].show();
                finish_test();
              end
              $display("  every load of the case was answered by cycle %0d, SCRUB_EN cleared",
                       cycle);
            end

            foreach (loads[k]) begin
              expect_err(loads[k], DZ_ERR_NONE, "load under the timed scrub");
              if (!late && latency(loads[k]) > worst_at[interval]) begin
                worst_at[interval] = latency(loads[k]);
              end
            end
            grid = {grid, late ? "x" : "."};
            wait_all_idle();
            cycles(4);
            cases++;
          end
        end
        if (worst_at[interval] > worst) worst = worst_at[interval];
        $display("SCRUB STARVE SCRUB_INTERVAL %0d: %0d of %0d cases late, worst in time %0d cycles",
                 interval, failed_at[interval], (ScrubOffsetLast + 1) * ScrubBursts,
                 worst_at[interval]);
        $display("SCRUB STARVE SCRUB_INTERVAL %0d, late cases by offset 0 to %0d:%s", interval,
                 ScrubOffsetLast, grid);
      end
      $display("SCRUB STARVE %0d cases, %0d late, bound %0d cycles, worst in time %0d cycles (cycle %0d)",
               cases, failed, ScrubLoadBound, worst, cycle);
      apb_write(0, RegScrubInterval, 32'h1000);
      final_check();
    endtask
