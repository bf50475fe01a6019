    // REGISTERS
    localparam logic [11:0] RegCtrl = 12'h000;
    localparam logic [11:0] RegStatus = 12'h004;
    localparam logic [11:0] RegFlush = 12'h008;
    localparam logic [11:0] RegErrStatus = 12'h010;
    localparam logic [11:0] RegErrAddrLo = 12'h014;
    localparam logic [11:0] RegErrAddrHi = 12'h018;
    localparam logic [11:0] RegErrType = 12'h020;
    localparam logic [11:0] RegCeCount = 12'h024;
    localparam logic [11:0] RegScrubInterval = 12'h028;
    localparam int unsigned CtrlPfEn = 1;
    localparam int unsigned CtrlScrubEn = 2;
    localparam int unsigned StatusFlushBusy = 1;
    localparam int unsigned ErrCeData = 0;
    localparam int unsigned ErrUeData = 1;
    localparam int unsigned ErrPoison = 6;
    localparam int unsigned SourceScrub = 3;
    localparam int unsigned SourceInner = 7;
    localparam int unsigned CoreBytes = Cfg.core_data_bits / 8;
    localparam int unsigned CodeBits = dz_tb_inject_pkg::CodeBits;

    typedef dz_tb_inject_pkg::dz_tb_ram ram_t;
    typedef dz_tb_inject_pkg::dz_tb_flip flip_t;
    typedef dz_tb_inject_pkg::word_t ram_word_t;

    // One APB4 transfer with the setup and access phases on falling edges. With at_once the
    // caller is at a falling edge and the setup phase starts there.
    task apb(int c, bit write, logic [11:0] addr, logic [31:0] wdata,
             output logic [31:0] rdata, input bit at_once = 1'b0);
      int n;
      if (!at_once) @(negedge clk);
      apb_req[c] = '0;
      apb_req[c].paddr = addr;
      apb_req[c].pwrite = write;
      apb_req[c].pwdata = wdata;
      apb_req[c].pstrb = 4'hf;
      apb_req[c].psel = 1'b1;
      @(negedge clk);
      apb_req[c].penable = 1'b1;
      n = 0;
      @(posedge clk);
      while (!apb_rsp[c].pready && n < 64) begin
        @(posedge clk);
        n++;
      end
      if (!apb_rsp[c].pready) fail($sformatf("L2 %0d: APB transfer to %h not completed", c, addr));
      if (apb_rsp[c].pslverr) fail($sformatf("L2 %0d: APB transfer to %h got PSLVERR", c, addr));
      rdata = apb_rsp[c].prdata;
      @(negedge clk);
      apb_req[c].psel = 1'b0;
      apb_req[c].penable = 1'b0;
    endtask

    task reg_read(int c, logic [11:0] addr, output logic [31:0] value);
      apb(c, 1'b0, addr, '0, value);
    endtask

    task reg_write(int c, logic [11:0] addr, logic [31:0] value);
      logic [31:0] unused;
      apb(c, 1'b1, addr, value, unused);
    endtask

    // Error log of one L2: status, type and address
    task read_log(int c, output logic [31:0] status, output logic [31:0] kind, output addr_t addr);
      logic [31:0] lo;
      logic [31:0] hi;
      reg_read(c, RegErrStatus, status);
      reg_read(c, RegErrType, kind);
      reg_read(c, RegErrAddrLo, lo);
      reg_read(c, RegErrAddrHi, hi);
      addr = {8'h0, hi[23:0], lo};
    endtask

    task clear_log(int c);
      reg_write(c, RegErrStatus, 32'hff);
    endtask

    // BACKDOOR
    // The bound RAM models name their L2 by the generate loop of the testbench top
    function void map_rams();
      foreach (dz_tb_inject_pkg::rams[k]) begin
        dz_tb_inject_pkg::rams[k].cache = dz_tb_inject_pkg::index_after(
            dz_tb_inject_pkg::rams[k].path, "gen_l2[");
        if (dz_tb_inject_pkg::contains(dz_tb_inject_pkg::rams[k].path, ".u_tag.")) begin
          dz_tb_inject_pkg::rams[k].kind = dz_tb_inject_pkg::RamTagMain;
        end
        if ($test$plusargs("list_rams")) begin
          $display("RAM %0d: %s %0d x %0d, %s, L2 %0d bank %0d way %0d", k,
                   dz_tb_inject_pkg::rams[k].path, dz_tb_inject_pkg::rams[k].depth,
                   dz_tb_inject_pkg::rams[k].width, dz_tb_inject_pkg::rams[k].kind.name(),
                   dz_tb_inject_pkg::rams[k].cache, dz_tb_inject_pkg::rams[k].bank,
                   dz_tb_inject_pkg::rams[k].way);
        end
      end
    endfunction

    function int set_of(addr_t a);
      return int'((a / LineBytes) % Cfg.sets);
    endfunction

    function int bank_of(addr_t a);
      return int'((a % LineBytes) / CoreBytes);
    endfunction

    function int code_of(addr_t a);
      return int'((a % CoreBytes) / 8);
    endfunction

    function ram_t data_ram(int c, int bank, int way);
      ram_t r;
      r = dz_tb_inject_pkg::find(dz_tb_inject_pkg::RamData, c, bank, way);
      if (r == null) fail($sformatf("backdoor: no data RAM for L2 %0d bank %0d way %0d", c, bank,
                                    way));
      return r;
    endfunction

    function ram_t tag_ram(int c, int way);
      ram_t r;
      r = dz_tb_inject_pkg::find(dz_tb_inject_pkg::RamTagMain, c, 0, way);
      if (r == null) fail($sformatf("backdoor: no tag RAM for L2 %0d way %0d", c, way));
      return r;
    endfunction

    task peek(ram_t r, int word, output ram_word_t value);
      r.peek_word = word;
      r.peek_done = 1'b0;
      r.peek_req = 1'b1;
      while (!r.peek_done) @(posedge clk);
      value = r.peek_value;
    endtask

    function logic [63:0] latest_word(addr_t a);
      line_t l;
      l = latest(line_of(a));
      return l[(a % LineBytes) / 8 * 64+:64];
    endfunction

    // Way of L2 c that holds the latest version of the 64-bit word at a, found in the data RAM
    // by its value; the data bits of a code word are taken to be its low 64 bits. A release
    // reaches the RAM through the bank write queue some cycles after its handshake.
    task locate(int c, addr_t a, output int way);
      int found;
      way = -1;
      found = 0;
      for (int attempt = 0; attempt < 20 && found == 0; attempt++) begin
        if (attempt != 0) cycles(4);
        for (int w = 0; w < int'(Cfg.ways); w++) begin
          ram_word_t v;
          ram_t r;
          r = data_ram(c, bank_of(a), w);
          if (r == null) return;
          peek(r, set_of(a), v);
          if (v[code_of(a)*CodeBits+:64] == latest_word(a)) begin
            way = w;
            found++;
          end
        end
      end
      if (found != 1) begin
        fail($sformatf("backdoor: word %h found in %0d ways of L2 %0d", a, found, c));
        way = -1;
      end
    endtask

    task inject_data(int c, addr_t a, int way, int bits, output flip_t f);
      ram_t r;
      r = data_ram(c, bank_of(a), way);
      f = dz_tb_inject_pkg::flip(r, set_of(a), dz_tb_inject_pkg::random_mask(
                                 code_of(a) * CodeBits, CodeBits, bits), bits);
      while (!f.applied) @(posedge clk);
    endtask

    task inject_tag(int c, addr_t a, int way, int bits, output flip_t f);
      ram_t r;
      r = tag_ram(c, way);
      f = dz_tb_inject_pkg::flip(r, set_of(a), dz_tb_inject_pkg::random_mask(0, r.width, bits),
                                 bits);
      while (!f.applied) @(posedge clk);
    endtask

    function bit word_busy(ram_t r, int word);
      foreach (r.open[k]) if (r.open[k].word == word) return 1'b1;
      foreach (r.pending[k]) if (r.pending[k].word == word) return 1'b1;
      return 1'b0;
    endfunction

    // Errors seen by the log since the last clear, and the interrupt with them. The event of a
    // repair can come some tens of cycles after the access that posted it.
    task expect_log(int c, int class_bit, string what, bit check_capture = 1'b0,
                    addr_t addr = '0, int source = -1);
      logic [31:0] status;
      logic [31:0] kind;
      addr_t logged;
      logic [31:0] ctrl;
      logic [31:0] later;
      status = '0;
      for (int n = 0; n < 30 && !status[class_bit]; n++) read_log(c, status, kind, logged);
      reg_read(c, RegCtrl, ctrl);
      // The interrupt is the OR of the status bits that CTRL.IRQ_EN enables. A high interrupt
      // with no enabled bit is read again, because an event may have arrived since the read.
      if ((status[7:0] & ctrl[15:8]) == '0 && irq[c]) begin
        reg_read(c, RegErrStatus, later);
        status = status | later;
      end
      if (!status[class_bit]) begin
        fail($sformatf("%s: ERR_STATUS %h lacks class %0d", what, status, class_bit));
      end else if ((status[7:0] & ctrl[15:8]) != '0 && !irq[c]) begin
        fail($sformatf("%s: ERR_STATUS %h, IRQ_EN %h with the interrupt low", what, status,
                       ctrl[15:8]));
      end else if ((status[7:0] & ctrl[15:8]) == '0 && irq[c]) begin
        fail($sformatf("%s: ERR_STATUS %h, IRQ_EN %h with the interrupt high", what, status,
                       ctrl[15:8]));
      end
      if (check_capture) begin
        if (!kind[31] || int'(kind[2:0]) != class_bit || logged != addr ||
            (source >= 0 && int'(kind[6:4]) != source)) begin
          fail($sformatf("%s: log holds type %h address %h, expected class %0d source %0d address %h",
                         what, kind, logged, class_bit, source, addr));
        end
      end
    endtask

    // Puts the line in L2 0 alone, clean or dirty, and returns the way holding it
    task l2_only(addr_t line, bit dirty, output int way);
      setup(0, line, dirty ? SET_L2_DIRTY : SET_L2_CLEAN);
      locate(0, line, way);
    endtask

    // A Get of a line from L1 a, with the error it must get
    task get_expect(int a, dz_acq_op_e op, addr_t line, dz_err_e err, string what);
      l2tb_job j;
      j = get(a, op, line);
      j.err_ok = err != DZ_ERR_NONE;
      wait_job(j);
      if (j.err != err) fail($sformatf("%s: %s of %h granted with %s, expected %s", what, op.name(),
                                       line, j.err.name(), err.name()));
      if (state_of(a, line) != L1_I) do_job(a, J_PUT, line);
      wait_all_idle();
    endtask

    // SINGLE-BIT ERRORS UNDER RANDOM TRAFFIC
    // Single flips go into data code words and tag entries of pool sets while the L1s run random
    // traffic. Every grant, snoop and final line is checked against the versions, and no grant
    // may carry an error.
    task t_ecc_single();
      int data_flips;
      int tag_flips;
      int read_flips;
      logic [31:0] count;
      map_rams();
      data_flips = 0;
      tag_flips = 0;
      fork
        random_phase(ops);
        while (traffic_on || data_flips + tag_flips == 0) begin
          addr_t a;
          int c;
          int way;
          ram_t r;
          int word;
          cycles($urandom_range(40, 10));
          if (!traffic_on && data_flips + tag_flips != 0) break;
          c = $urandom_range(NumL2s - 1);
          way = $urandom_range(Cfg.ways - 1);
          a = random_addr(3);
          word = set_of(a);
          if ($urandom_range(99) < 25) begin
            r = tag_ram(c, way);
            if (r == null || word_busy(r, word)) continue;
            void'(dz_tb_inject_pkg::flip(r, word, dz_tb_inject_pkg::random_mask(0, r.width, 1),
                                         1));
            tag_flips++;
          end else begin
            r = data_ram(c, bank_of(a), way);
            if (r == null || word_busy(r, word)) continue;
            void'(dz_tb_inject_pkg::flip(r, word, dz_tb_inject_pkg::random_mask(
                                         code_of(a) * CodeBits, CodeBits, 1), 1));
            data_flips++;
          end
        end
      join
      read_flips = 0;
      foreach (dz_tb_inject_pkg::flips[k]) if (dz_tb_inject_pkg::flips[k].reads != 0) read_flips++;
      final_check();
      reg_read(0, RegCeCount, count);
      $display("ECC single: %0d flips injected (%0d data, %0d tag), %0d read while in error, CE_COUNT of L2 0 is %0d",
               data_flips + tag_flips, data_flips, tag_flips, read_flips, count);
      if (read_flips < 10) fail($sformatf("only %0d flips were read while in error", read_flips));
    endtask

    // Way of L2 c whose data RAM holds the latest version of the word at a, or -1
    task find_way(int c, addr_t a, output int way);
      way = -1;
      for (int w = 0; w < int'(Cfg.ways) && way < 0; w++) begin
        ram_word_t v;
        ram_t r;
        r = data_ram(c, bank_of(a), w);
        if (r == null) return;
        peek(r, set_of(a), v);
        if (v[code_of(a)*CodeBits+:64] == latest_word(a)) way = w;
      end
    endtask

    // DOUBLE-BIT ERRORS UNDER RANDOM TRAFFIC
    // One double flip at a time goes into a word of a pool line that an L2 holds, while the L1s
    // run random traffic. Once the L2 has read the word, the error log must hold UE_DATA (or
    // POISON, when an access found the line already poisoned). Grants may carry DZ_ERR_ECC, and
    // the line then counts as poisoned; a grant without an error must still carry the latest data.
    task t_ecc_double_random();
      int injected;
      int consumed;
      int reported;
      int rewritten;
      map_rams();
      for (int a = 0; a < int'(Agents); a++) agent_ecc_ok[a] = 1'b1;
      injected = 0;
      consumed = 0;
      reported = 0;
      rewritten = 0;
      for (int c = 0; c < int'(NumL2s); c++) clear_log(c);
      fork
        random_phase(ops);
        while (traffic_on || injected == 0) begin
          addr_t a;
          int c;
          int way;
          int n;
          flip_t f;
          cycles($urandom_range(60, 20));
          if (!traffic_on && injected != 0) break;
          a = random_addr(3);
          if (poisoned_line.exists(line_of(a))) continue;
          c = $urandom_range(NumL2s - 1);
          find_way(c, a, way);
          if (way < 0) continue;
          inject_data(c, a, way, 2, f);
          injected++;
          n = 0;
          while (f.reads == 0 && !f.written && n < 3000) begin
            @(posedge clk);
            n++;
          end
          if (f.reads == 0) begin
            if (f.written) rewritten++;
            continue;
          end
          consumed++;
          n = 0;
          begin
            logic [31:0] status;
            status = '0;
            while (!(status[ErrUeData] || status[ErrPoison]) && n < 20) begin
              reg_read(c, RegErrStatus, status);
              n++;
            end
            if (status[ErrUeData] || status[ErrPoison]) reported++;
            else fail($sformatf("double-bit error in word %h of L2 %0d read without an error logged",
                                a & ~addr_t'(7), c));
          end
          clear_log(c);
        end
      join
      begin
        longint errors_granted;
        errors_granted = 0;
        for (int a = 0; a < int'(Agents); a++) errors_granted += agent_ecc_grants[a];
        $display("ECC double: %0d double-bit errors injected, %0d read by the L2, %0d of those reported, %0d overwritten before any read, %0d grants with an error",
                 injected, consumed, reported, rewritten, errors_granted);
      end
      if (consumed < 5) fail($sformatf("only %0d injected errors were read by the L2", consumed));
      final_check();
    endtask

    // DOUBLE-BIT ERRORS IN LINES OF THE L2 ALONE
    // The first Get of the line is granted with DZ_ERR_ECC and posts a repair. A clean line is
    // then invalidated, so the next Get fetches it again with good data. A dirty line is
    // poisoned: every Get gets DZ_ERR_ECC, a snoop answers with Error, and memory never receives
    // it. Each error must be logged as UE_DATA with its word address.
    task t_ecc_double();
      int injected;
      int reported;
      addr_t poisoned[$];
      line_t mem_before[$];
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      injected = 0;
      reported = 0;
      for (int round = 0; round < 8; round++) begin
        addr_t line;
        addr_t a;
        int way;
        int fetched;
        bit dirty;
        flip_t f;
        logic [31:0] status;
        logic [31:0] kind;
        addr_t logged;
        dirty = round % 2 == 1;
        line = next_line();
        l2_only(line, dirty, way);
        if (way < 0) continue;
        a = line + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
        clear_log(0);
        fetched = fetches(0, line);
        if (dirty) begin
          poisoned.push_back(line);
          mem_before.push_back(mem_line(line));
        end
        inject_data(0, a, way, 2, f);
        injected++;
        get_expect(1, DZ_ACQ_GET_SHARED, line, DZ_ERR_ECC,
                   $sformatf("double-bit error in a %s line", dirty ? "dirty" : "clean"));
        status = '0;
        for (int n = 0; n < 30 && !status[ErrUeData]; n++) read_log(0, status, kind, logged);
        if (status[ErrUeData]) reported++;
        expect_log(0, ErrUeData, $sformatf("double-bit error in line %h", line), 1'b1,
                   a & ~addr_t'(7), SourceInner);
        if (!dirty) begin
          get_expect(1, DZ_ACQ_GET_SHARED, line, DZ_ERR_NONE, "Get after a clean line's repair");
          if (fetches(0, line) == fetched) begin
            fail($sformatf("clean line %h with a double-bit error was not fetched again", line));
          end
        end else begin
          poisoned_line[line] = 1'b1;
          clear_log(0);
          get_expect(0, DZ_ACQ_GET_UNIQUE, line, DZ_ERR_ECC, "second access to a poisoned line");
          expect_log(0, ErrPoison, $sformatf("access to poisoned line %h", line));

          // A CBO clean of a poisoned line returns DZ_ERR_ECC and leaves it poisoned
          begin
            l2tb_job cbo;
            cbo = job(1, J_CLEAN, line);
            cbo.err_ok = 1'b1;
            wait_job(cbo);
            if (cbo.err != DZ_ERR_ECC) begin
              fail($sformatf("Clean of poisoned line %h answered %s", line, cbo.err.name()));
            end
          end
          u_ic.snoop_stat_clear();
          phantom(line, AcSnoopCleanShared);
          wait_all_idle();
          if (last_cr(0, line) != 5'b11011) begin
            fail($sformatf("CleanShared of poisoned line %h answered %b, expected W S E D", line,
                           last_cr(0, line)));
          end
        end
        clear_log(0);
        if (irq[0]) fail("interrupt still high after the error status was cleared");
      end
      foreach (poisoned[i]) begin
        if (mem_line(poisoned[i]) != mem_before[i]) begin
          fail($sformatf("poisoned line %h reached memory: %s", poisoned[i],
                         line_hex(mem_line(poisoned[i]))));
        end
      end
      $display("ECC double: %0d double-bit errors injected, %0d reported", injected, reported);
      if (reported != injected || injected == 0) begin
        fail($sformatf("%0d of %0d double-bit errors reported", reported, injected));
      end
      final_check();
    endtask

    // SCRUBBER
    // Errors in lines that no request touches are found by the scrubber, which starts at set 0
    // and visits every way of a set in turn. The lines sit in low sets so one pass reaches them
    // early.
    task t_ecc_scrub();
      addr_t lines[3];
      int ways[3];
      flip_t flips[3];
      logic [31:0] ctrl;
      logic [31:0] count;
      int n;
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      for (int k = 0; k < 3; k++) begin
        lines[k] = far_line(k + 1);
        l2_only(lines[k], k == 1, ways[k]);
        if (ways[k] < 0) begin
          final_check();
          return;
        end
      end
      clear_log(0);
      reg_write(0, RegCeCount, 0);
      inject_data(0, lines[0] + 8, ways[0], 1, flips[0]);
      inject_data(0, lines[1] + 16, ways[1], 2, flips[1]);
      inject_data(0, lines[2] + 24, ways[2], 2, flips[2]);
      poisoned_line[lines[1]] = 1'b1;
      reg_write(0, RegScrubInterval, 1);
      reg_read(0, RegCtrl, ctrl);
      ctrl[CtrlScrubEn] = 1'b1;
      reg_write(0, RegCtrl, ctrl);
      n = 0;
      while (!(flips[0].written && flips[1].written && flips[2].written) &&
             n < 4 * int'(Cfg.sets * Cfg.ways)) begin
        @(posedge clk);
        n++;
      end
      ctrl[CtrlScrubEn] = 1'b0;
      reg_write(0, RegCtrl, ctrl);
      $display("scrubber: words rewritten %0b %0b %0b after %0d cycles", flips[0].written,
               flips[1].written, flips[2].written, n);
      if (!flips[0].written) fail("the scrubber did not write back the corrected word");
      else if (!flips[0].restored) fail("the scrubber wrote back a wrong corrected word");
      reg_read(0, RegCeCount, count);
      if (count == 0) fail("CE_COUNT stayed 0 after the scrubber corrected a word");
      expect_log(0, ErrCeData, "scrubbed single-bit error", 1'b1, lines[0] + 8, SourceScrub);
      expect_log(0, ErrUeData, "scrubbed double-bit errors");
      clear_log(0);
      get_expect(1, DZ_ACQ_GET_SHARED, lines[0], DZ_ERR_NONE, "line corrected by the scrubber");
      get_expect(1, DZ_ACQ_GET_SHARED, lines[1], DZ_ERR_ECC, "dirty line poisoned by the scrubber");
      begin
        int fetched;
        fetched = fetches(0, lines[2]);
        get_expect(1, DZ_ACQ_GET_SHARED, lines[2], DZ_ERR_NONE,
                   "clean line invalidated by the scrubber");
        if (fetches(0, lines[2]) == fetched) fail("the scrubbed clean line was not fetched again");
      end
      final_check();
    endtask

    // DIRTY VICTIM WITH A DOUBLE-BIT ERROR
    // Every way of one set holds a dirty line of L2 0 alone, and one of them gets a double-bit
    // error that no access reads. Misses in the set then evict the lines in turn, so the
    // damaged one is read as a victim. It must stay in the L2 poisoned: the repair posted by
    // the victim read logs UE_DATA with source 5 and the word's address, a Get of the line is
    // granted with DZ_ERR_ECC, and memory never receives its data.
    localparam addr_t VictimBase = FarBase + 64'h20_0000 + 7 * LineBytes;
    localparam int unsigned SourceVictim = 5;

    task t_ecc_victim();
      addr_t lines[$];
      addr_t damaged;
      addr_t word;
      line_t mem_before;
      int way;
      flip_t f;
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      for (int k = 0; k < 3 * int'(Cfg.ways); k++) begin
        lines.push_back(VictimBase + addr_t'(k) * SetStride);
        init_line(lines[k], 1'b1, 1'b1);
      end
      for (int k = 0; k < int'(Cfg.ways); k++) l2_only(lines[k], 1'b1, way);
      damaged = lines[$urandom_range(Cfg.ways - 1)];
      word = damaged + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
      locate(0, word, way);
      if (way < 0) begin
        final_check();
        return;
      end
      mem_before = mem_line(damaged);
      clear_log(0);
      inject_data(0, word, way, 2, f);
      for (int k = int'(Cfg.ways); k < 3 * int'(Cfg.ways); k++) begin
        wait_job(get(k % 2, DZ_ACQ_GET_SHARED, lines[k]));
        do_job(k % 2, J_PUT, lines[k]);
      end
      wait_all_idle();
      if (f.reads == 0) fail($sformatf("the damaged line %h was never read as a victim", damaged));
      expect_log(0, ErrUeData, $sformatf("dirty victim %h with a double-bit error", damaged), 1'b1,
                 word & ~addr_t'(7), SourceVictim);
      poisoned_line[damaged] = 1'b1;
      clear_log(0);
      get_expect(1, DZ_ACQ_GET_SHARED, damaged, DZ_ERR_ECC, "Get of a victim poisoned by its read");
      if (mem_line(damaged) != mem_before) begin
        fail($sformatf("dirty victim %h with a double-bit error reached memory: %s", damaged,
                       line_hex(mem_line(damaged))));
      end
      $display("ECC victim: line %h in way %0d read as a victim %0d times", damaged, way, f.reads);
      final_check();
    endtask

    // POISONED FILL WITH ISSHARED
    // L2 1 holds a line SharedDirty that no L1 holds and L2 2 a clean copy, and L2 1's copy gets
    // a double-bit error. A ReadOnce snoop reads the word first, and its repair poisons the line
    // with no L1 in the directory. The ReadShared snoop of L2 0's fill then takes the poisoned
    // line from L2 1 with PassDirty and Error, and L2 2's answer adds IsShared. The fill carries
    // PassDirty, IsShared and SLVERR, and L2 0 must hold the line poisoned Shared: a CleanShared
    // answers W S E D from a poisoned Unique line and S E D from a poisoned Shared one. An L1
    // grant in L2 1 would list that L1, and a line whose error is first found by the ReadShared
    // itself is not yet poisoned at its decision, and L2 1 would keep the line in both cases.
    task t_ecc_fill_shared();
      addr_t line;
      addr_t word;
      int way;
      flip_t f;
      l2tb_job j;
      if (NumL2s < 3) begin
        fail("the test needs three L2s");
        return;
      end
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      line = next_line();
      setup(Ports, line, SET_L2_DIRTY);
      wait_job(get(2 * Ports, DZ_ACQ_GET_SHARED, line));
      do_job(2 * Ports, J_PUT, line);
      wait_all_idle();
      word = line + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
      locate(1, word, way);
      if (way < 0) begin
        fail($sformatf("line %h not found in L2 1", line));
        final_check();
        return;
      end
      for (int c = 0; c < int'(NumL2s); c++) clear_log(c);
      inject_data(1, word, way, 2, f);
      poisoned_line[line] = 1'b1;
      phantom(line, AcSnoopReadOnce);
      wait_all_idle();
      expect_log(1, ErrUeData, $sformatf("double-bit error in line %h", line));
      cycles(50);
      j = get(0, DZ_ACQ_GET_SHARED, line);
      j.err_ok = 1'b1;
      wait_job(j);
      if (j.err == DZ_ERR_NONE) fail($sformatf("Get of poisoned line %h granted without an error",
                                               line));
      if (state_of(0, line) != L1_I) do_job(0, J_PUT, line);
      wait_all_idle();
      // CR bits are W S P E D from bit 4 down
      if (!last_cr(1, line)[2] || !last_cr(1, line)[1] || !last_cr(2, line)[3]) begin
        fail($sformatf("line %h: the ReadShared was answered %b by L2 1 and %b by L2 2, so the fill lacks PassDirty, Error or IsShared",
                       line, last_cr(1, line), last_cr(2, line)));
      end
      phantom(line, AcSnoopCleanShared);
      wait_all_idle();
      $display("ECC fill: CleanShared of the poisoned fill answered %b by L2 0, %b by L2 2",
               last_cr(0, line), last_cr(2, line));
      if (last_cr(0, line) != 5'b01011) begin
        fail($sformatf("CleanShared of line %h filled poisoned with IsShared answered %b, expected S E D",
                       line, last_cr(0, line)));
      end
      for (int c = 0; c < int'(NumL2s); c++) clear_log(c);
      final_check();
    endtask

    // CLEANUNIQUE BESIDE A POISONED SHARED COPY
    // L2 1 holds a line SharedDirty and L2 0 a clean copy, and L2 1's copy is poisoned by a
    // double-bit error. L1 0 then asks for the line Unique, so L2 0 issues CleanUnique. The
    // CleanInvalid snoop must take the poisoned line from L2 1 with PassDirty and Error, the
    // CleanUnique fails with SLVERR, and L2 0 stays Shared and answers the Get with DZ_ERR_BUS.
    // Memory never receives the poisoned data.
    task t_ecc_clean_unique();
      addr_t line;
      addr_t word;
      int way;
      flip_t f;
      l2tb_job j;
      line_t earlier_mem;
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      line = next_line();
      setup(Ports, line, SET_L2_DIRTY);
      wait_job(get(0, DZ_ACQ_GET_SHARED, line));
      do_job(0, J_PUT, line);
      wait_all_idle();
      word = line + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
      locate(1, word, way);
      if (way < 0) begin
        fail($sformatf("line %h not found in L2 1", line));
        final_check();
        return;
      end
      for (int c = 0; c < int'(NumL2s); c++) clear_log(c);
      inject_data(1, word, way, 2, f);
      poisoned_line[line] = 1'b1;
      phantom(line, AcSnoopReadOnce);
      wait_all_idle();
      expect_log(1, ErrUeData, $sformatf("double-bit error in line %h", line));
      cycles(50);
      earlier_mem = mem_line(line);
      j = get(0, DZ_ACQ_GET_UNIQUE, line);
      j.err_ok = 1'b1;
      wait_job(j);
      $display("ECC CleanUnique: Get answered %s, L2 1 answered the CleanInvalid %b", j.err.name(),
               last_cr(1, line));
      if (j.err != DZ_ERR_BUS) begin
        fail($sformatf("GetUnique of line %h beside a poisoned copy answered %s, expected DZ_ERR_BUS",
                       line, j.err.name()));
      end
      if (state_of(0, line) != L1_I) do_job(0, J_PUT, line);
      wait_all_idle();
      // CR bits are W S P E D from bit 4 down
      if (last_cr(1, line) != 5'b00111) begin
        fail($sformatf("CleanInvalid of poisoned Shared line %h answered %b, expected P E D", line,
                       last_cr(1, line)));
      end
      if (mem_line(line) != earlier_mem) begin
        fail($sformatf("poisoned line %h reached memory: %s", line, line_hex(mem_line(line))));
      end
      phantom(line, AcSnoopCleanShared);
      wait_all_idle();
      $display("ECC CleanUnique: CleanShared answered %b by L2 0, %b by L2 1", last_cr(0, line),
               last_cr(1, line));
      if (last_cr(0, line) != 5'b01000 || last_cr(1, line) != 5'b00000) begin
        fail($sformatf("line %h: CleanShared answered %b by L2 0 and %b by L2 1, expected L2 0 Shared and L2 1 without the line",
                       line, last_cr(0, line), last_cr(1, line)));
      end
      for (int c = 0; c < int'(NumL2s); c++) clear_log(c);
      final_check();
    endtask

    // FLUSH VICTIM THAT TURNS UNCORRECTABLE AFTER ITS CHECK
    // A line dirty in L2 0 alone is met by a whole-cache flush. The flush checks the line in
    // stage 1 and reads it again for its write in stage 3, and a double-bit error lands in
    // between, while the flush's operation is in stage 2. The read must find it and put the
    // line back, so nothing is written, the line ends poisoned (a Get answers DZ_ERR_ECC), and
    // UE_DATA is logged. Both flush modes are run.
    task t_ecc_flush_late();
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      for (int round = 0; round < 2; round++) begin
        addr_t line;
        addr_t word;
        int way;
        flip_t f;
        line_t earlier_mem;
        longint since;
        bit hit;
        bit flushed;
        line = next_line();
        l2_only(line, 1'b1, way);
        if (way < 0) begin
          fail($sformatf("line %h not found in L2 0", line));
          continue;
        end
        word = line + addr_t'(8 * $urandom_range(LineBytes / 8 - 1));
        poisoned_line[line] = 1'b1;
        earlier_mem = mem_line(line);
        since = longint'(cycle);
        clear_log(0);
        hit = 1'b0;
        flushed = 1'b0;
        fork
          begin
            flush(0, round == 1);
            flushed = 1'b1;
          end
          while (!flushed && !hit) begin
            @(negedge clk);
            // A netlist has no stage-2 names, so there the flip never comes and the test fails
`ifndef DZ_TB_NETLIST
            if (gen_l2[0].u_cache.u_main.s2_valid &&
                gen_l2[0].u_cache.u_main.s2_op.kind.name() == "OP_FLUSH" &&
                int'(gen_l2[0].u_cache.u_main.s2_op.way) == way &&
                int'(gen_l2[0].u_cache.u_main.s2_op.line) == set_of(line) &&
                gen_l2[0].u_cache.u_main.s2_dec.victim) begin
              f = dz_tb_inject_pkg::flip(data_ram(0, bank_of(word), way), set_of(word),
                                         dz_tb_inject_pkg::random_mask(
                                         code_of(word) * CodeBits, CodeBits, 2), 2);
              hit = 1'b1;
            end
`endif
          end
        join
        wait_all_idle();
        $display("ECC flush victim: round %0d, flip after the check %0b, line %h way %0d", round,
                 hit, line, way);
        if (!hit) begin
          fail($sformatf("the flush never chose line %h as a victim", line));
          continue;
        end
        if (writes_of(0, line, AwSnoopWriteBack, since) + writes_of(0, line, AwSnoopWriteClean, since) != 0) begin
          fail($sformatf("flush victim %h with an uncorrectable word was written", line));
        end
        if (mem_line(line) != earlier_mem) begin
          fail($sformatf("flush victim %h reached memory: %s", line, line_hex(mem_line(line))));
        end
        expect_log(0, ErrUeData, $sformatf("flush victim %h read with an uncorrectable word", line));
        get_expect(1, DZ_ACQ_GET_SHARED, line, DZ_ERR_ECC, "Get of a flush victim put back poisoned");
        clear_log(0);
      end
      final_check();
    endtask

    // EVERY WAY OF A SET POISONED
    // Dirty lines of one set fill every way and each gets a double-bit error and an access, so
    // every way is poisoned. A miss in that set is then answered with DZ_ERR_ECC and the full
    // beat count instead of waiting.
    task t_ecc_set_poisoned();
      int way;
      map_rams();
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      for (int w = 0; w < int'(Cfg.ways); w++) begin
        flip_t f;
        l2_only(pool[w], 1'b1, way);
        if (way < 0) begin
          final_check();
          return;
        end
        inject_data(0, pool[w], way, 2, f);
        poisoned_line[pool[w]] = 1'b1;
        get_expect(1, DZ_ACQ_GET_SHARED, pool[w], DZ_ERR_ECC, "poisoning a way");
      end
      clear_log(0);
      get_expect(0, DZ_ACQ_GET_SHARED, pool[Cfg.ways], DZ_ERR_ECC, "miss in a poisoned set");
      get_expect(1, DZ_ACQ_GET_UNIQUE, pool[Cfg.ways + 1], DZ_ERR_ECC, "miss in a poisoned set");
      expect_log(0, ErrPoison, "miss in a poisoned set");
      clear_log(0);
      final_check();
    endtask

    // WHOLE-CACHE FLUSH UNDER TRAFFIC
    // Flushes run from APB while the L1s run random traffic, alternately cleaning and
    // invalidating. Then, with every L1 line put back, a clean flush must leave memory with the
    // latest version of every line (and with +check_kept, keep the lines), and an invalidating
    // one must leave the L2 empty, so the next Get of each line is fetched again.
    task flush(int c, bit invalidate);
      logic [31:0] status;
      int n;
      reg_write(c, RegFlush, {30'b0, invalidate, 1'b1});
      reg_read(c, RegStatus, status);
      n = 0;
      while (status[StatusFlushBusy] && n < 8 * int'(Cfg.sets * Cfg.ways)) begin
        reg_read(c, RegStatus, status);
        n++;
      end
      if (status[StatusFlushBusy]) fail($sformatf("L2 %0d: flush still busy", c));
    endtask

    task t_flush();
      int flushes;
      u_ic.set_mode_random();
      flushes = 0;
      fork
        random_phase(ops);
        while (traffic_on || flushes == 0) begin
          cycles($urandom_range(400, 100));
          for (int c = 0; c < int'(NumL2s); c++) flush(c, flushes % 2 == 1);
          flushes++;
        end
      join
      $display("flush: %0d flushes of every L2 under traffic", flushes);
      wait_all_idle();
      for (int a = 0; a < int'(Agents); a++) begin
        addr_t lines[$];
        foreach (held[a][line]) lines.push_back(line);
        foreach (lines[i]) do_job(a, J_PUT, lines[i]);
      end
      wait_all_idle();
      for (int c = 0; c < int'(NumL2s); c++) flush(c, 1'b0);
      foreach (versions[line]) begin
        if (!poisoned_line.exists(line) && mem_line(line) != latest(line)) begin
          fail($sformatf("after a clean flush memory of line %h is %s, latest %s", line,
                         line_hex(mem_line(line)), line_hex(latest(line))));
        end
      end

      // A clean flush keeps the lines, so a Get of a line that L2 0 held clean or dirty, or that
      // an L1 held dirty, is a hit afterwards. The lines sit in sets of their own, so no victim
      // can take them.
      if ($test$plusargs("check_kept")) begin
        addr_t lines[$];
        int examined;
        int hits;
        for (int k = 0; k < 8; k++) begin
          addr_t line;
          line = far_line(k + 8);
          setup(0, line, (k % 4 == 3) ? SET_L1_DIRTY : (k % 2 == 0) ? SET_L2_CLEAN : SET_L2_DIRTY);
          if (l2_state(0, line) != L1_I) lines.push_back(line);
        end
        flush(0, 1'b0);
        examined = 0;
        hits = 0;
        foreach (lines[k]) begin
          int fetched;
          examined++;
          if (mem_line(lines[k]) != latest(lines[k])) begin
            fail($sformatf("after a clean flush memory of line %h is %s, latest %s", lines[k],
                           line_hex(mem_line(lines[k])), line_hex(latest(lines[k]))));
          end
          fetched = fetches(0, lines[k]);
          get_expect(1, DZ_ACQ_GET_SHARED, lines[k], DZ_ERR_NONE, "Get after a clean flush");
          if (fetches(0, lines[k]) != fetched) begin
            fail($sformatf("line %h left L2 0 in a clean flush", lines[k]));
          end else begin
            hits++;
          end
        end
        $display("flush: %0d lines held by L2 0 before a clean flush examined, %0d of them hits after it",
                 examined, hits);
        if (examined == 0) fail("no line was held by L2 0 at its clean flush, so none was examined");
      end

      for (int c = 0; c < int'(NumL2s); c++) flush(c, 1'b1);
      for (int k = 0; k < 4; k++) begin
        int fetched;
        fetched = fetches(0, pool[k]);
        get_expect(0, DZ_ACQ_GET_SHARED, pool[k], DZ_ERR_NONE, "Get after an invalidating flush");
        if (fetches(0, pool[k]) == fetched) begin
          fail($sformatf("line %h was still in L2 0 after an invalidating flush", pool[k]));
        end
      end
      final_check();
    endtask

    // CLEAN FLUSH OF LINES AN L1 HOLDS UNIQUE
    // L1 0 holds lines of L2 0 Unique, dirty or clean, each in a set of its own. A flush with
    // INVALIDATE 0 must bring the dirty data to memory and leave L1 0 its Unique copies, so the
    // probe that reaches them must be a clean probe.
    task t_flush_unique();
      addr_t lines[$];
      u_ic.set_mode_fast();
      quiet_agents(FastAnswer);
      for (int k = 0; k < 6; k++) begin
        addr_t line;
        line = far_line(k + 20);
        setup(0, line, (k % 2 == 1) ? SET_L1_DIRTY : SET_L1_CLEAN);
        if (state_of(0, line) != L1_U) begin
          fail($sformatf("line %h is not Unique in L1 0 after its setup", line));
        end
        lines.push_back(line);
      end
      flush(0, 1'b0);
      wait_all_idle();
      foreach (lines[k]) begin
        if (mem_line(lines[k]) != latest(lines[k])) begin
          fail($sformatf("after a clean flush memory of line %h is %s, latest %s", lines[k],
                         line_hex(mem_line(lines[k])), line_hex(latest(lines[k]))));
        end
        if (state_of(0, lines[k]) != L1_U) begin
          fail($sformatf("a clean flush left line %h %s in L1 0, which held it Unique", lines[k],
                         state_of(0, lines[k]).name()));
        end
      end
      $display("flush: %0d lines held Unique by L1 0 cleaned, the last probe was %s", lines.size(),
               probe_last_op[0].name());
      final_check();
    endtask

    // PREFETCHER
    task pf_enable(bit on);
      logic [31:0] ctrl;
      for (int c = 0; c < int'(NumL2s); c++) begin
        reg_read(c, RegCtrl, ctrl);
        ctrl[CtrlPfEn] = on;
        reg_write(c, RegCtrl, ctrl);
        reg_read(c, RegCtrl, ctrl);
        if (ctrl[CtrlPfEn] != on) fail($sformatf("L2 %0d: CTRL.PF_EN reads %0b after writing %0b", c,
                                                ctrl[CtrlPfEn], on));
      end
    endtask

    // One L1 sends dependent GetShared of fresh lines PfStride bytes apart. A line that L2 0 read
    // on ACE before its Get was sent counts as fetched early.
    localparam addr_t PfBase = 64'h0600_0000;
    localparam int unsigned PfLines = 48;
    localparam int unsigned PfStride = 128;

    task pf_stream(addr_t base, output longint taken, output int early);
      longint start;
      early = 0;
      for (int k = 0; k < int'(PfLines); k++) init_line(base + addr_t'(k * PfStride), 1'b1, 1'b1);
      start = longint'(cycle);
      for (int k = 0; k < int'(PfLines); k++) begin
        addr_t line;
        line = base + addr_t'(k * PfStride);
        if (fetches(0, line) != 0) early++;
        wait_job(get(0, DZ_ACQ_GET_SHARED, line));
      end
      taken = longint'(cycle) - start;
      wait_all_idle();
    endtask

    // STRIDED ACQUIRE STREAM
    // The same stream over fresh lines with reads of 60 cycles, once with the prefetcher off and
    // once with it on. Both cycle counts are printed and have no target. With the prefetcher off
    // no line may be read early, and with it on some must be.
    task t_pf_stream();
      longint off_cycles;
      longint on_cycles;
      int off_early;
      int on_early;
      u_ic.set_mode_fixed(60);
      quiet_agents(1);
      pf_enable(1'b0);
      pf_stream(PfBase, off_cycles, off_early);
      pf_enable(1'b1);
      pf_stream(PfBase + 64'h10_0000, on_cycles, on_early);
      pf_enable(1'b0);
      $display("prefetch: %0d dependent GetShared %0d bytes apart, %0d cycles with prefetching off (%0d lines read early), %0d cycles on (%0d lines read early)",
               PfLines, PfStride, off_cycles, off_early, on_cycles, on_early);
      if (off_early != 0) fail($sformatf("%0d lines read before their Get with prefetching off",
                                         off_early));
      if (on_early == 0) fail("with prefetching on no line was read before its Get");
      u_ic.set_mode_fast();
      final_check();
    endtask
