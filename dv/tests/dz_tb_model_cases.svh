    // PROTOCOL MODEL COUNTEREXAMPLES
    // Cycle of the next AR handshake of cache c to line, and its ID
    task wait_ar(int c, addr_t line, output longint at, output int id);
      forever begin
        @(posedge clk);
        if (ace_req[c].ar_valid && ace_rsp[c].ar_ready &&
            (addr_t'(ace_req[c].ar.addr) & ~addr_t'(LineBytes - 1)) == line) begin
          at = longint'(cycle);
          id = int'(ace_req[c].ar.id);
          return;
        end
      end
    endtask

    // The same, with the AR snoop field
    task wait_ar_snoop(int c, addr_t line, output longint at, output int id,
                       output logic [3:0] snoop);
      forever begin
        @(posedge clk);
        if (ace_req[c].ar_valid && ace_rsp[c].ar_ready &&
            (addr_t'(ace_req[c].ar.addr) & ~addr_t'(LineBytes - 1)) == line) begin
          at = longint'(cycle);
          id = int'(ace_req[c].ar.id);
          snoop = ace_req[c].ar.snoop;
          return;
        end
      end
    endtask

    // Cycle of the last R beat of cache c with ID id
    task wait_r_last(int c, int id, output longint at);
      forever begin
        @(posedge clk);
        if (ace_rsp[c].r_valid && ace_req[c].r_ready && ace_rsp[c].r.last &&
            int'(ace_rsp[c].r.id) == id) begin
          at = longint'(cycle);
          return;
        end
      end
    endtask

    // Write-back order after CleanShared: the data a CleanShared snoop took with PassDirty must
    // not overwrite a later WriteBack of the line from the same cache
    task t_m_writeback_order();
      u_ic.set_mode_random();
      for (int d = 0; d < 24; d++) begin
        addr_t x;
        dz_tb_txn s;
        dz_tb_txn c;
        dz_tb_txn t;
        x = fresh_line();
        void'(st(0, DZ_ST_STORE, x + 8));
        fence(0);
        // CleanShared from cache 1 takes the dirty data and leaves the line UniqueClean
        c = st(1, DZ_ST_CBO_CLEAN, x);
        wait_done(c);
        expect_err(c, DZ_ERR_NONE, "CBO_CLEAN of a line dirty in another cache");
        s = st(0, DZ_ST_STORE, x + 8, 3, '0, d);
        fence(0);
        // more lines of the set than ways, so the line leaves by WriteBack
        for (int k = 1; k <= Cfg.ways + 1; k++) begin
          t = ld(0, same_set_line(x, k));
        end
        wait_done(t);
        fence(0);
        wait_all_idle();
        // a CleanInvalid round leaves memory with the newest data wherever the line was
        phantom(x, AcSnoopCleanInvalid);
        wait_all_idle();
        if (mem_word(x + 8, 8) != stored(s)) begin
          fail($sformatf("memory holds %h after a CleanShared, a later store and its WriteBack, expected %h",
                         mem_word(x + 8, 8), stored(s)));
        end
        t = ld(1, x + 8);
        wait_done(t);
        expect_value(t, stored(s), "load after a CleanShared and a later store and WriteBack");
      end
      final_check();
    endtask

    // Stranded store: the line that a store's ReadUnique brought in is taken by a snoop or
    // replaced before the store drains. The store must fetch the line again and be performed.
    task t_m_stranded_store();
      u_ic.set_mode_fixed(40);
      for (int d = 0; d < 16; d++) begin
        addr_t x;
        longint ar_at;
        longint r_at;
        int id;
        dz_tb_txn s;
        dz_tb_txn f;
        dz_tb_txn t;
        x = fresh_line();
        fork
          s = st(0, DZ_ST_STORE, x + 8);
          wait_ar(0, x, ar_at, id);
        join
        wait_r_last(0, id, r_at);
        cycles(d / 2);
        if (d % 2 == 0) begin
          u_ic.phantom_snoop(x[Cfg.pa_bits-1:0], AcSnoopReadUnique);
        end else begin
          for (int k = 1; k <= Cfg.ways + 1; k++) begin
            void'(ld(0, same_set_line(x, k)));
          end
        end
        f = st(0, DZ_ST_FENCE, '0);
        wait_limit(f, 4000, "fence after a store whose line was lost before it drained");
        expect_err(f, DZ_ERR_NONE, "fence after a store whose line was lost before it drained");
        t = ld(1, x + 8);
        wait_done(t);
        expect_value(t, stored(s), "load of a store whose line was lost before it drained");
      end
      final_check();
    endtask

    // Poisoned fill under a waiting store: a partial store waits on a ReadUnique that takes a
    // poisoned line (PassDirty with an error). The line is installed poisoned, the store is
    // dropped and logged as a bus error from the line fill, and the next fence reports it.
    task t_m_poisoned_fill_store();
      model.allow_ecc_err = 1;
      silent_poison = 1;
      model.allow_bus_err = 1;
      for (int round = 0; round < 3; round++) begin
        addr_t x;
        bit ok;
        dz_tb_txn s;
        dz_tb_txn f;
        dz_tb_txn t;
        x = fresh_line();
        make_poisoned(x, ok);
        if (!ok) begin
          fail("the dirty line to poison was not found in the data array");
          continue;
        end
        clear_log(0);
        s = new();
        s.core = 1;
        s.st_op = DZ_ST_STORE;
        s.addr = x + addr_t'(8 * (round + 1));
        s.size = (round == 2) ? 2 : 3;
        s.delay = 0;
        s.no_check = 1;
        model.fill_store_data(s);
        ports[1].st_q.push_back(s);
        f = st(1, DZ_ST_FENCE, '0);
        wait_done(f);
        expect_err(f, DZ_ERR_BUS, "fence after a store dropped on a poisoned fill");
        begin
          logic [31:0] kind;
          apb_read(1, RegErrType, kind);
          if (kind[6:4] != 3'(SourceFill)) begin
            fail($sformatf("store dropped on a poisoned fill logged with ERR_TYPE %h, expected source 4",
                           kind));
          end
        end
        expect_logged(1, ErrBusRead, x, "store dropped on a poisoned fill");
        clear_log(1);
        t = ld(1, x + 16);
        wait_done(t);
        expect_err(t, DZ_ERR_ECC, "load of the line installed poisoned");
        if (!memory_untouched(x)) begin
          fail("data of a poisoned line reached memory when its fill carried a store");
        end
        f = st(1, DZ_ST_FENCE, '0);
        wait_done(f);
        expect_err(f, DZ_ERR_NONE, "second fence after the dropped store");
        clear_log(1);
        clear_log(0);
      end
      final_check();
    endtask

    // Late free-MSHR wake-up: with every MSHR busy, a miss to another line that reaches the
    // main pipe just before a fill install frees an MSHR must still be woken
    task t_m_late_free_wake();
      u_ic.set_mode_fixed(40);
      for (int d = 30; d < 56; d++) begin
        addr_t busy[$];
        longint ar_at;
        int id;
        dz_tb_txn t;
        dz_tb_txn waiting;
        busy.delete();
        for (int m = 0; m < Cfg.mshrs; m++) begin
          busy.push_back(fresh_line());
        end
        fork
          begin
            foreach (busy[m]) begin
              void'(ld(0, busy[m]));
            end
          end
          wait_ar(0, busy[0], ar_at, id);
        join
        cycles(d);
        waiting = ld(0, fresh_line() + 8);
        wait_limit(waiting, 3000, "miss waiting for a free MSHR near a fill install");
        wait_idle(0);
      end
      final_check();
    endtask

    // Load-pipe registration against a fill install: a load of a pending line that reads its
    // tag copy and the MSHR file in the cycle the install frees the MSHR must not wait on it
    task t_m_load_register();
      u_ic.set_mode_fixed(40);
      for (int round = 0; round < 6; round++) begin
        addr_t x;
        longint ar_at;
        longint r_at;
        int id;
        dz_tb_txn loads[$];
        x = fresh_line();
        fork
          void'(ld(0, x));
          wait_ar(0, x, ar_at, id);
        join
        // one load of the line in every cycle from before the last beat to after the install
        cycles(30 + round);
        for (int k = 0; k < 24; k++) begin
          loads.push_back(ld(0, x + addr_t'(8 * (k % (LineBytes / 8)))));
        end
        foreach (loads[k]) begin
          wait_limit(loads[k], 3000, "load of a line whose fill was being installed");
        end
      end
      final_check();
    endtask

    function bit model_case_test(string name);
      return name inside {"m_writeback_order", "m_stranded_store", "m_poisoned_fill_store",
                          "m_late_free_wake", "m_load_register"};
    endfunction

    task run_model_case(string name);
      case (name)
        "m_writeback_order":     t_m_writeback_order();
        "m_stranded_store":      t_m_stranded_store();
        "m_poisoned_fill_store": t_m_poisoned_fill_store();
        "m_late_free_wake":      t_m_late_free_wake();
        "m_load_register":       t_m_load_register();
        default: fail($sformatf("unknown test %s", name));
      endcase
    endtask
