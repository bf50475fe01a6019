// Error log capture around the ERR_STATUS write that frees the log, at one build.
`include "dz_typedef.svh"

module tb_apb_errlog #(
  parameter int unsigned Build = 0
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::dz_build_cfg(Build);
  localparam int unsigned NumErrors = 3;
  localparam int unsigned PaBits    = Cfg.pa_bits;
  localparam int unsigned Trials    = 16;

  `DZ_TYPEDEF_APB(tb_apb)

  // REGISTER MAP UNDER TEST
  localparam logic [11:0] ErrStatus   = 12'h010;
  localparam logic [11:0] ErrAddrLo   = 12'h014;
  localparam logic [11:0] ErrAddrHi   = 12'h018;
  localparam logic [11:0] ErrSyndrome = 12'h01C;
  localparam logic [11:0] ErrType     = 12'h020;

  localparam int unsigned NumClasses  = 7;
  localparam int unsigned BitOverflow = 7;

  // An event as the register block sees it on one input
  typedef struct packed {
    logic [2:0]        err_class;
    logic [2:0]        source;
    logic [PaBits-1:0] addr;
    logic [15:0]       syndrome;
  } event_t;

  logic                             clk;
  logic                             rst_n;
  tb_apb_req_t                      apb_req;
  tb_apb_rsp_t                      apb_rsp;
  logic [NumErrors-1:0]             err_valid;
  logic [NumErrors-1:0][2:0]        err_class;
  logic [NumErrors-1:0][2:0]        err_source;
  logic [NumErrors-1:0][PaBits-1:0] err_addr;
  logic [NumErrors-1:0][15:0]       err_syndrome;

  int errors;
  int checks;

  dz_apb_regs #(
    .Cfg      (Cfg),
    .apb_req_t(tb_apb_req_t),
    .apb_rsp_t(tb_apb_rsp_t),
    .NumErrors(NumErrors)
  ) u_dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .apb_req_i            (apb_req),
    .apb_rsp_o            (apb_rsp),
    .prefetch_enable_o    (),
    .scrub_enable_o       (),
    .ecc_correct_enable_o (),
    .evict_notify_enable_o(),
    .scrub_interval_o     (),
    .pf_streams_o         (),
    .pf_degree_o          (),
    .pf_distance_o        (),
    .lr_window_o          (),
    .flush_start_o        (),
    .flush_invalidate_o   (),
    .init_done_i          (1'b1),
    .flush_busy_i         (1'b0),
    .err_valid_i          (err_valid),
    .err_class_i          (err_class),
    .err_source_i         (err_source),
    .err_addr_i           (err_addr),
    .err_syndrome_i       (err_syndrome),
    .irq_o                ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string what);
    if (errors < 20) $display("FAIL tb_apb_errlog build %0d at %0t: %s", Build, $time, what);
    errors++;
  endtask

  // APB MASTER
  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string what);
    @(posedge clk);
    #1;
    apb_req       = '0;
    apb_req.psel  = 1'b1;
    apb_req.paddr = addr;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    @(posedge clk);
    checks++;
    if (apb_rsp.pready !== 1'b1 || apb_rsp.pslverr !== 1'b0) begin
      fail($sformatf("read %h (%s): PREADY %b PSLVERR %b", addr, what, apb_rsp.pready,
                     apb_rsp.pslverr));
    end else if (apb_rsp.prdata !== expected) begin
      fail($sformatf("read %h (%s): %h, expected %h", addr, what, apb_rsp.prdata, expected));
    end
    #1;
    apb_req = '0;
  endtask

  // EVENTS
  function automatic event_t random_event(int unsigned err_class_value);
    event_t value;
    value.err_class = 3'(err_class_value);
    value.source    = 3'($urandom_range(7));
    value.addr      = PaBits'({$urandom, $urandom});
    // Only ECC classes carry a syndrome
    value.syndrome  = (err_class_value <= 3) ? 16'($urandom_range(255, 1)) : 16'h0;
    return value;
  endfunction

  function automatic int unsigned random_class();
    return $urandom_range(NumClasses - 1);
  endfunction

  task automatic drive_event(int unsigned port, event_t value);
    err_valid[port]    = 1'b1;
    err_class[port]    = value.err_class;
    err_source[port]   = value.source;
    err_addr[port]     = value.addr;
    err_syndrome[port] = value.syndrome;
  endtask

  // Fill the log with one event, then check it was captured alone
  task automatic log_first(event_t value);
    @(posedge clk);
    #1;
    drive_event($urandom_range(NumErrors - 1), value);
    @(posedge clk);
    #1;
    err_valid = '0;
    check_log(32'h1 << value.err_class, value, "first event");
  endtask

  // W1C write of ERR_STATUS with events in a cycle next to it. The access phase is cycle 0,
  // events[port] is driven in cycle offset, and an event with an invalid port is left out.
  task automatic clear_with_events(logic [7:0] clear_bits, int offset, event_t first_value,
                                   int first_port, event_t second_value, int second_port);
    for (int cycle = -1; cycle <= 2; cycle++) begin
      @(posedge clk);
      if (cycle == 1 && apb_rsp.pready !== 1'b1) fail("ERR_STATUS write took a wait state");
      #1;
      apb_req = '0;
      if (cycle == -1 || cycle == 0) begin
        apb_req.psel    = 1'b1;
        apb_req.penable = (cycle == 0);
        apb_req.paddr   = ErrStatus;
        apb_req.pwrite  = 1'b1;
        apb_req.pwdata  = 32'(clear_bits);
        apb_req.pstrb   = 4'h1;
      end
      err_valid = '0;
      if (cycle == offset) begin
        if (first_port >= 0) drive_event(first_port, first_value);
        if (second_port >= 0) drive_event(second_port, second_value);
      end
    end
  endtask

  task automatic check_log(logic [31:0] status, event_t value, string what);
    logic [63:0] addr_wide;
    addr_wide = 64'(value.addr);
    check_reg(ErrStatus, status, {what, ": ERR_STATUS"});
    check_reg(ErrType, 32'h8000_0000 | (32'(value.source) << 4) | 32'(value.err_class),
              {what, ": ERR_TYPE"});
    check_reg(ErrAddrLo, addr_wide[31:0], {what, ": ERR_ADDR_LO"});
    check_reg(ErrAddrHi, addr_wide[63:32], {what, ": ERR_ADDR_HI"});
    check_reg(ErrSyndrome, 32'(value.syndrome), {what, ": ERR_SYNDROME"});
  endtask

  task automatic check_empty(string what);
    check_reg(ErrStatus, 32'h0, {what, ": ERR_STATUS"});
    check_reg(ErrType, 32'h0, {what, ": ERR_TYPE"});
    check_reg(ErrAddrLo, 32'h0, {what, ": ERR_ADDR_LO"});
    check_reg(ErrSyndrome, 32'h0, {what, ": ERR_SYNDROME"});
  endtask

  task automatic clear_all();
    clear_with_events(8'hFF, 9, '0, -1, '0, -1);
    check_empty("log emptied between cases");
  endtask

  initial begin
    event_t old_event;
    event_t new_event;
    event_t other_event;
    int     low_port;
    int     high_port;
    errors       = 0;
    checks       = 0;
    apb_req      = '0;
    err_valid    = '0;
    err_class    = '0;
    err_source   = '0;
    err_addr     = '0;
    err_syndrome = '0;
    rst_n        = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int trial = 0; trial < Trials; trial++) begin
      // EVENT IN THE CLEAR CYCLE
      // The write clears the only set bit, so the event is captured and sets no OVERFLOW
      old_event = random_event(random_class());
      new_event = random_event(random_class());
      log_first(old_event);
      clear_with_events(8'(1 << old_event.err_class), 0, new_event,
                        $urandom_range(NumErrors - 1), '0, -1);
      check_log(32'h1 << new_event.err_class, new_event, "event in the clear cycle");
      clear_all();

      // the same class as the bit being cleared keeps its bit
      old_event = random_event(random_class());
      new_event = random_event(32'(old_event.err_class));
      log_first(old_event);
      clear_with_events(8'hFF, 0, new_event, $urandom_range(NumErrors - 1), '0, -1);
      check_log(32'h1 << new_event.err_class, new_event, "same class in the clear cycle");
      clear_all();

      // two events in the clear cycle: the lower input is captured, the other overflows
      old_event   = random_event(random_class());
      new_event   = random_event(random_class());
      other_event = random_event(random_class());
      low_port    = $urandom_range(NumErrors - 2);
      high_port   = $urandom_range(NumErrors - 1, low_port + 1);
      log_first(old_event);
      clear_with_events(8'(1 << old_event.err_class), 0, new_event, low_port, other_event,
                        high_port);
      check_log((32'h1 << new_event.err_class) | (32'h1 << other_event.err_class) |
                (32'h1 << BitOverflow), new_event, "two events in the clear cycle");
      clear_all();

      // NEIGHBOURING CYCLES
      // One cycle before the clear the log is full, so the event overflows and its bits keep
      // the log after the old bit is cleared
      old_event = random_event(random_class());
      new_event = random_event(random_class());
      while (new_event.err_class == old_event.err_class) new_event = random_event(random_class());
      log_first(old_event);
      clear_with_events(8'(1 << old_event.err_class), -1, new_event,
                        $urandom_range(NumErrors - 1), '0, -1);
      check_log((32'h1 << new_event.err_class) | (32'h1 << BitOverflow), old_event,
                "event one cycle before the clear");
      clear_all();

      // One cycle after the clear the log is empty and takes the event
      old_event = random_event(random_class());
      new_event = random_event(random_class());
      log_first(old_event);
      clear_with_events(8'(1 << old_event.err_class), 1, new_event,
                        $urandom_range(NumErrors - 1), '0, -1);
      check_log(32'h1 << new_event.err_class, new_event, "event one cycle after the clear");
      clear_all();

      // A CLEAR THAT LEAVES A BIT SET
      // The log stays full, so an event in the write's cycle overflows
      old_event = random_event(random_class());
      new_event = random_event(random_class());
      log_first(old_event);
      clear_with_events(8'(1 << old_event.err_class), 0, '0, -1, '0, -1);
      check_empty("old bit cleared with no event");
      log_first(old_event);
      other_event = random_event(random_class());
      while (other_event.err_class == old_event.err_class) begin
        other_event = random_event(random_class());
      end
      @(posedge clk);
      #1;
      drive_event(0, other_event);
      @(posedge clk);
      #1;
      err_valid = '0;
      clear_with_events(8'(1 << old_event.err_class), 0, new_event,
                        $urandom_range(NumErrors - 1), '0, -1);
      check_log((32'h1 << other_event.err_class) | (32'h1 << new_event.err_class) |
                (32'h1 << BitOverflow), old_event, "event with a bit left set");
      clear_all();
    end

    if (errors == 0) begin
      $display("PASS tb_apb_errlog build %0d: %0d register reads checked", Build, checks);
      $finish;
    end else begin
      $display("FAIL tb_apb_errlog build %0d: %0d mismatches in %0d reads", Build, errors, checks);
      $fatal(1);
    end
  end

endmodule
