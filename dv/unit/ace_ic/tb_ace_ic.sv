// Self-test of the behavioral ACE interconnect with scripted masters.
`include "dz_typedef.svh"

module tb_ace_ic #(
  parameter int unsigned Build      = 0,
  parameter int unsigned NumMasters = 3
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::dz_build_cfg(Build);
  localparam int unsigned LineBytes = Cfg.line_bytes;
  localparam int unsigned BusBytes  = Cfg.ace_data_bits / 8;
  localparam int unsigned Beats     = LineBytes / BusBytes;
  localparam int unsigned PoolLines = 4;

  `DZ_TYPEDEF_ALL(tb, Cfg)

  typedef logic [LineBytes*8-1:0] line_t;
  typedef logic [Cfg.ace_data_bits-1:0] data_t;
  typedef logic [Cfg.pa_bits-1:0] addr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  tb_ace_req_t [NumMasters-1:0] req;
  tb_ace_rsp_t [NumMasters-1:0] rsp;
  int unsigned errors = 0;
  longint cycle = 0;
  line_t golden[addr_t];
  logic [63:0] rng = 64'h0dd_ba11_cafe_f00d;
  int unsigned random_ops = 150;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  dz_tb_ace_ic #(
    .Cfg        (Cfg),
    .NumMasters (NumMasters),
    .ace_req_t  (tb_ace_req_t),
    .ace_rsp_t  (tb_ace_rsp_t)
  ) u_ic (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .ace_req_i (req),
    .ace_rsp_o (rsp)
  );

  for (genvar m = 0; m < NumMasters; m++) begin : gen_master
    tb_ace_ic_master #(
      .Cfg       (Cfg),
      .ace_req_t (tb_ace_req_t),
      .ace_rsp_t (tb_ace_rsp_t),
      .Index     (m)
    ) u_master (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_o  (req[m]),
      .rsp_i  (rsp[m])
    );
  end

  // HELPERS
  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[31:0];
  endfunction

  // A variable bound keeps the word loop from being unrolled at every call
  int unsigned line_words = LineBytes / 4;

  function automatic line_t random_line();
    line_t value;
    for (int unsigned i = 0; i < line_words; i++) value[i*32+:32] = rand32();
    return value;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) begin
      errors++;
      $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic addr_t pool_line(int unsigned index);
    return addr_t'(32'h0001_0000 + index * LineBytes * 3);
  endfunction

  function automatic line_t golden_of(addr_t line);
    return golden.exists(line) ? golden[line] : u_ic.mem_read_line(line);
  endfunction

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    repeat (4) @(negedge clk);
    while (!u_ic.idle()) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) begin
        check(0, "interconnect never went idle");
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // Master access through the generate scope
  task automatic m_read(int unsigned m, logic [3:0] snoop, addr_t line, output logic [3:0] resp,
                        output line_t value);
    case (m)
      0: gen_master[0].u_master.coherent_read(snoop, line, resp, value);
      1: gen_master[1].u_master.coherent_read(snoop, line, resp, value);
      default: gen_master[NumMasters-1].u_master.coherent_read(snoop, line, resp, value);
    endcase
  endtask

  task automatic m_write(int unsigned m, logic [2:0] snoop, addr_t line, output logic [1:0] resp,
                         output bit performed);
    case (m)
      0: gen_master[0].u_master.write_line(snoop, line, resp, performed);
      1: gen_master[1].u_master.write_line(snoop, line, resp, performed);
      default: gen_master[NumMasters-1].u_master.write_line(snoop, line, resp, performed);
    endcase
  endtask

  function automatic int m_state(int unsigned m, addr_t line);
    case (m)
      0: return gen_master[0].u_master.state_of(line);
      1: return gen_master[1].u_master.state_of(line);
      default: return gen_master[NumMasters-1].u_master.state_of(line);
    endcase
  endfunction

  function automatic line_t m_data(int unsigned m, addr_t line);
    case (m)
      0: return gen_master[0].u_master.data.exists(line) ? gen_master[0].u_master.data[line] : '0;
      1: return gen_master[1].u_master.data.exists(line) ? gen_master[1].u_master.data[line] : '0;
      default: return gen_master[NumMasters-1].u_master.data.exists(line) ?
                      gen_master[NumMasters-1].u_master.data[line] : '0;
    endcase
  endfunction

  function automatic void m_preset(int unsigned m, addr_t line, int state, line_t value);
    case (m)
      0: gen_master[0].u_master.preset(line, state, value);
      1: gen_master[1].u_master.preset(line, state, value);
      default: gen_master[NumMasters-1].u_master.preset(line, state, value);
    endcase
  endfunction

  // Take a line Unique through the interconnect, then write it
  task automatic m_own_dirty(int unsigned m, addr_t line, line_t value);
    logic [3:0] resp;
    line_t old;
    m_read(m, dz_pkg::ArSnoopReadUnique, line, resp, old);
    m_preset(m, line, 4, value);
  endtask

  localparam int StI = 0;
  localparam int StSC = 1;
  localparam int StSD = 2;
  localparam int StUC = 3;
  localparam int StUD = 4;

  // DIRECTED TESTS
  task automatic test_backdoor();
    logic [7:0] bytes[$];
    u_ic.mem_write_word(addr_t'(32'h200), 8, 64'h0123_4567_89ab_cdef);
    check(u_ic.mem_read_word(addr_t'(32'h200), 8) == 64'h0123_4567_89ab_cdef, "backdoor word");
    check(u_ic.mem_read_byte(addr_t'(32'h300)) == u_ic.mem_default_byte(addr_t'(32'h300)),
          "default byte");
    bytes = '{8'hef, 8'hcd};
    check(u_ic.mem_compare(addr_t'(32'h200), bytes) == 0, "backdoor compare");
  endtask

  task automatic test_nc();
    logic [1:0] resp;
    data_t value;
    addr_t addr;
    addr = addr_t'(32'h4008);
    gen_master[0].u_master.nc_write(addr, 2, 1'b0, data_t'(64'hfeed_beef) << ((addr % BusBytes) * 8),
                                    ((1 << 4) - 1) << (addr % BusBytes), resp);
    check(resp == 2'b00, "NC write OKAY");
    check(u_ic.mem_read_word(addr, 4) == 64'hfeed_beef, "NC write reached memory");
    gen_master[0].u_master.nc_read(addr, 2, 1'b0, resp, value);
    check(resp == 2'b00 && value[(addr % BusBytes)*8+:32] == 32'hfeed_beef, "NC read data");
  endtask

  task automatic test_exclusive();
    logic [1:0] resp;
    data_t value;
    addr_t addr;
    data_t word;
    addr = addr_t'(32'h5010);
    word = data_t'(64'h1111_2222_3333_4444) << ((addr % BusBytes) * 8);
    gen_master[0].u_master.nc_read(addr, 3, 1'b1, resp, value);
    check(resp == dz_pkg::RespExOkay, "exclusive read EXOKAY");
    gen_master[0].u_master.nc_write(addr, 3, 1'b1, word, 8'hff << (addr % BusBytes), resp);
    check(resp == dz_pkg::RespExOkay, "exclusive write EXOKAY");
    check(u_ic.mem_read_word(addr, 8) == 64'h1111_2222_3333_4444, "exclusive write performed");
    gen_master[0].u_master.nc_write(addr, 3, 1'b1, ~word, 8'hff << (addr % BusBytes), resp);
    check(resp == dz_pkg::RespOkay, "second exclusive write fails");
    check(u_ic.mem_read_word(addr, 8) == 64'h1111_2222_3333_4444, "failed exclusive not written");
    gen_master[0].u_master.nc_read(addr, 3, 1'b1, resp, value);
    gen_master[1].u_master.nc_write(addr, 3, 1'b0, word, 8'hff << (addr % BusBytes), resp);
    gen_master[0].u_master.nc_write(addr, 3, 1'b1, ~word, 8'hff << (addr % BusBytes), resp);
    check(resp == dz_pkg::RespOkay, "exclusive broken by another write");
  endtask

  task automatic test_coherent();
    addr_t line;
    line_t d1;
    line_t value;
    logic [3:0] resp;
    line = pool_line(8);
    d1   = random_line();
    m_own_dirty(1, line, d1);
    m_read(0, dz_pkg::ArSnoopReadShared, line, resp, value);
    check(value == d1, "ReadShared data from dirty snoop");
    check(resp == 4'b1000, $sformatf("ReadShared RRESP %b, expected IsShared", resp));
    check(m_state(1, line) == StSD, "owner kept SharedDirty");
    check(u_ic.mem_read_line(line) != d1, "memory untouched by ReadShared");
    if (NumMasters > 2) begin
      m_read(2, dz_pkg::ArSnoopReadUnique, line, resp, value);
      check(value == d1, "ReadUnique data");
      check(resp == 4'b0100, $sformatf("ReadUnique RRESP %b, expected PassDirty", resp));
      check(m_state(0, line) == StI && m_state(1, line) == StI, "ReadUnique invalidated others");
      m_preset(2, line, StUD, d1);
      m_read(0, dz_pkg::ArSnoopCleanShared, line, resp, value);
      check(resp == 4'b1000, $sformatf("CleanShared RRESP %b", resp));
      check(u_ic.mem_read_line(line) == d1, "CleanShared wrote the dirty line back");
      check(m_state(2, line) == StUC, "CleanShared left the owner clean");
      m_preset(2, line, StI, '0);
    end else begin
      m_read(0, dz_pkg::ArSnoopCleanUnique, line, resp, value);
      check(resp == 4'b0000, "CleanUnique RRESP");
      check(u_ic.mem_read_line(line) == d1, "CleanUnique wrote the dirty line back");
      m_preset(0, line, StI, '0);
    end

    // ReadClean never passes dirty data
    line = pool_line(9);
    d1   = random_line();
    m_own_dirty(1, line, d1);
    m_read(0, dz_pkg::ArSnoopReadClean, line, resp, value);
    check(value == d1 && resp[2] == 1'b0, "ReadClean data, no PassDirty");
    m_preset(1, line, StI, '0);
    m_preset(0, line, StI, '0);
  endtask

  // A snoop of a line is held until the RACK of the read that holds it
  task automatic test_rack_lock();
    addr_t line;
    line_t value0;
    line_t value1;
    logic [3:0] resp0;
    logic [3:0] resp1;
    longint done0;
    longint done1;
    line = pool_line(10);
    gen_master[0].u_master.rack_delay = 40;
    u_ic.gen_checker.u_checker.rack_bound_check = 1'b0;
    fork
      begin
        m_read(0, dz_pkg::ArSnoopReadShared, line, resp0, value0);
        done0 = cycle;
      end
      begin
        repeat (3) @(negedge clk);
        m_read(1, dz_pkg::ArSnoopReadUnique, line, resp1, value1);
        done1 = cycle;
      end
    join
    gen_master[0].u_master.rack_delay = 0;
    u_ic.gen_checker.u_checker.rack_bound_check = 1'b1;
    check(done1 > done0 + 40, $sformatf("second read done at %0d, first at %0d", done1, done0));
    m_preset(0, line, StI, '0);
    m_preset(1, line, StI, '0);
  endtask

  // A WriteBack completes while its writer holds the snoop for that line
  task automatic test_writeback_held_snoop();
    addr_t line;
    line_t d1;
    line_t value;
    logic [3:0] resp;
    logic [1:0] bresp;
    bit performed;
    line = pool_line(11);
    d1   = random_line();
    m_own_dirty(1, line, d1);
    fork
      m_write(1, dz_pkg::AwSnoopWriteBack, line, bresp, performed);
      begin
        repeat (2) @(negedge clk);
        m_read(0, dz_pkg::ArSnoopReadUnique, line, resp, value);
      end
    join
    check(performed && bresp == 2'b00, "WriteBack performed");
    check(value == d1, "reader saw the written-back data");
    check(u_ic.mem_read_line(line) == d1, "memory holds the written-back line");
    m_preset(0, line, StI, '0);
  endtask

  task automatic test_dvm();
    logic [3:0] resp;
    addr_t first;
    first = '0;
    first[0] = 1'b1;
    u_ic.dvm_message(0, first, addr_t'(32'h1234_5000));
    u_ic.dvm_sync(0);
    while (gen_master[0].u_master.dvm_syncs == 0) @(negedge clk);
    check(gen_master[0].u_master.dvm_messages == 2, "two DVM messages seen");
    check(u_ic.dvm_syncs_open(0) == 1, "Sync open");
    gen_master[0].u_master.dvm_complete(resp);
    check(resp == 4'b0000, "DVM Complete answered");
    check(u_ic.dvm_syncs_open(0) == 0, "Sync completed");
  endtask

  task automatic test_errors();
    logic [1:0] resp;
    logic [3:0] rresp;
    data_t value;
    line_t d1;
    line_t line_value;
    addr_t line;
    u_ic.inject_r_error(0, addr_t'(32'h6000), dz_pkg::RespSlvErr);
    gen_master[0].u_master.nc_read(addr_t'(32'h6000), 3, 1'b0, resp, value);
    check(resp == dz_pkg::RespSlvErr, "injected R error");
    u_ic.inject_b_error(0, addr_t'(32'h6000), dz_pkg::RespDecErr);
    gen_master[0].u_master.nc_write(addr_t'(32'h6000), 3, 1'b0, '0, '1, resp);
    check(resp == dz_pkg::RespDecErr, "injected B error");

    // Failed coherent read: the dirty copy taken from the owner goes to memory
    line = pool_line(12);
    d1   = random_line();
    m_own_dirty(1, line, d1);
    u_ic.inject_r_error(0, line, dz_pkg::RespSlvErr);
    m_read(0, dz_pkg::ArSnoopReadUnique, line, rresp, line_value);
    check(rresp == 4'b0010, $sformatf("failed ReadUnique RRESP %b", rresp));
    check(u_ic.mem_read_line(line) == d1, "dirty data kept in memory after an R error");
  endtask

  task automatic test_phantom();
    addr_t line;
    line_t d1;
    line = pool_line(13);
    d1   = random_line();
    m_own_dirty(1, line, d1);
    u_ic.phantom_snoop(line, dz_pkg::AcSnoopReadUnique);
    wait_idle();
    check(u_ic.mem_read_line(line) == d1, "phantom ReadUnique moved dirty data to memory");
    check(m_state(1, line) == StI, "phantom ReadUnique invalidated the owner");
  endtask

  // Fixed latency and R-channel use of streaming reads
  task automatic test_fixed_latency();
    line_t value;
    logic [3:0] resp;
    int unsigned issued;
    longint beats;
    longint window;
    u_ic.set_mode_fixed(60);
    for (int unsigned m = 0; m < NumMasters; m++) u_ic.stats_arm(m);
    m_read(0, dz_pkg::ArSnoopReadShared, addr_t'(32'h8_0000), resp, value);
    check(u_ic.stats_cycles_from_ar(0) == 60 + Beats - 1,
          $sformatf("fixed latency window %0d", u_ic.stats_cycles_from_ar(0)));
    m_preset(0, addr_t'(32'h8_0000), StI, '0);
    u_ic.stats_arm(0);
    issued = 0;
    for (int unsigned lane = 0; lane < 16; lane++) begin
      fork
        automatic int unsigned base = lane;
        begin
          line_t lane_value;
          logic [3:0] lane_resp;
          for (int unsigned k = 0; k < 4; k++) begin
            gen_master[0].u_master.coherent_read(dz_pkg::ArSnoopReadShared,
              addr_t'(32'h9_0000 + (base * 4 + k) * LineBytes), lane_resp, lane_value);
          end
        end
      join_none
    end
    wait fork;
    repeat (2) @(negedge clk);
    beats  = u_ic.stats_beats(0);
    window = u_ic.stats_cycles_from_ar(0);
    $display("streaming: %0d beats in %0d cycles (%0d%%), from first beat %0d cycles", beats,
             window, beats * 100 / window, u_ic.stats_cycles_from_r(0));
    check(beats == 64 * Beats, "every streaming beat counted");
    u_ic.set_mode_random();
  endtask

  // RANDOM TRAFFIC
  // Masters keep line states and data, and every read must return the newest written value.
  task automatic random_master(int unsigned m);
    for (int unsigned op = 0; op < random_ops; op++) begin
      addr_t line;
      int state;
      line_t value;
      logic [3:0] resp;
      logic [1:0] bresp;
      bit performed;
      int unsigned choice;
      // The state is read after the pause, so a snoop in between cannot make it stale
      repeat (rand32() % 4) @(negedge clk);
      line   = pool_line(rand32() % PoolLines);
      state  = m_state(m, line);
      choice = rand32() % 8;
      case (state)
        StI: begin
          case (choice % 6)
            0, 1: begin
              m_read(m, dz_pkg::ArSnoopReadShared, line, resp, value);
              check(value == golden_of(line), $sformatf("master %0d ReadShared 0x%0h stale", m, line));
              m_install(m, line, resp[3] ? (resp[2] ? StSD : StSC) : (resp[2] ? StUD : StUC), value);
            end
            2: begin
              m_read(m, dz_pkg::ArSnoopReadUnique, line, resp, value);
              check(value == golden_of(line), $sformatf("master %0d ReadUnique 0x%0h stale", m, line));
              m_install(m, line, resp[2] ? StUD : StUC, value);
            end
            3: begin
              m_read(m, dz_pkg::ArSnoopMakeUnique, line, resp, value);
              value = random_line();
              golden[line] = value;
              m_install(m, line, StUD, value);
            end
            4: m_read(m, dz_pkg::ArSnoopCleanInvalid, line, resp, value);
            default: m_read(m, dz_pkg::ArSnoopCleanShared, line, resp, value);
          endcase
        end
        StSC, StSD: begin
          if (choice < 5) begin
            m_read(m, dz_pkg::ArSnoopCleanUnique, line, resp, value);
            state = m_state(m, line);
            if (state == StSC || state == StSD) begin
              m_install(m, line, state == StSD ? StUD : StUC, m_data(m, line));
            end else begin
              m_read(m, dz_pkg::ArSnoopReadUnique, line, resp, value);
              check(value == golden_of(line), $sformatf("master %0d refetch 0x%0h stale", m, line));
              m_install(m, line, resp[2] ? StUD : StUC, value);
            end
          end else if (state == StSD) begin
            m_write(m, dz_pkg::AwSnoopWriteBack, line, bresp, performed);
          end else if (choice == 5) begin
            m_write(m, dz_pkg::AwSnoopEvict, line, bresp, performed);
          end else begin
            m_preset(m, line, StI, '0);
          end
        end
        default: begin
          if (choice < 4) begin
            // Store into the Unique copy
            value = m_data(m, line);
            value[(rand32() % (LineBytes / 8))*64+:64] = {rand32(), rand32()};
            golden[line] = value;
            m_install(m, line, StUD, value);
          end else if (state == StUD && choice < 6) begin
            m_write(m, dz_pkg::AwSnoopWriteBack, line, bresp, performed);
          end else if (state == StUD) begin
            m_write(m, dz_pkg::AwSnoopWriteClean, line, bresp, performed);
          end else begin
            m_write(m, dz_pkg::AwSnoopEvict, line, bresp, performed);
          end
        end
      endcase
    end
  endtask

  function automatic void m_install(int unsigned m, addr_t line, int state, line_t value);
    m_preset(m, line, state, value);
  endfunction

  task automatic test_random();
    u_ic.set_mode_random();
    for (int unsigned i = 0; i < PoolLines; i++) u_ic.add_phantom_addr(pool_line(i));
    u_ic.set_phantom(4);
    for (int unsigned m = 0; m < NumMasters; m++) begin
      case (m)
        0: begin
          gen_master[0].u_master.ready_pct = 70;
          gen_master[0].u_master.snoop_delay_max = 3;
        end
        1: begin
          gen_master[1].u_master.ready_pct = 60;
          gen_master[1].u_master.snoop_delay_max = 5;
        end
        default: begin
          gen_master[NumMasters-1].u_master.ready_pct = 80;
          gen_master[NumMasters-1].u_master.snoop_delay_max = 1;
        end
      endcase
    end
    for (int unsigned m = 0; m < NumMasters; m++) begin
      fork
        automatic int unsigned index = m;
        random_master(index);
      join_none
    end
    wait fork;
    u_ic.set_phantom(0);
    wait_idle();

    // Clean copies must match, then every dirty line goes home
    for (int unsigned i = 0; i < PoolLines; i++) begin
      addr_t line;
      line = pool_line(i);
      for (int unsigned m = 0; m < NumMasters; m++) begin
        int state;
        logic [1:0] bresp;
        bit performed;
        state = m_state(m, line);
        if (state != StI) begin
          check(m_data(m, line) == golden_of(line),
                $sformatf("master %0d holds a stale copy of 0x%0h", m, line));
        end
        if (state == StSD || state == StUD) m_write(m, dz_pkg::AwSnoopWriteBack, line, bresp, performed);
      end
    end
    wait_idle();
    for (int unsigned i = 0; i < PoolLines; i++) begin
      check(u_ic.mem_read_line(pool_line(i)) == golden_of(pool_line(i)),
            $sformatf("memory image of 0x%0h", pool_line(i)));
    end
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("random_ops=%d", random_ops));
    // The scripted masters write lines under their own snoops on purpose (held-snoop test)
    u_ic.gen_checker.u_checker.snoop_write_check = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    u_ic.set_mode_fast();
    test_backdoor();
    test_nc();
    test_exclusive();
    test_coherent();
    test_rack_lock();
    test_writeback_held_snoop();
    test_dvm();
    test_errors();
    test_phantom();
    wait_idle();
    test_fixed_latency();
    wait_idle();
    test_random();
    wait_idle();
    errors += u_ic.final_check();
    errors += u_ic.gen_checker.u_checker.final_check();
    for (int unsigned m = 0; m < NumMasters; m++) begin
      case (m)
        0: errors += gen_master[0].u_master.errors;
        1: errors += gen_master[1].u_master.errors;
        default: errors += gen_master[NumMasters-1].u_master.errors;
      endcase
    end
    if (errors == 0) $display("PASS tb_ace_ic build %0d masters %0d", Build, NumMasters);
    else $display("FAIL tb_ace_ic build %0d masters %0d: %0d errors", Build, NumMasters, errors);
    if (errors != 0) $fatal(1, "tb_ace_ic failed");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_ace_ic: watchdog expired");
  end

endmodule
