// Register map, error log and interrupt of the APB unit at one build.
`include "dz_typedef.svh"

module tb_apb_regs #(
  parameter int unsigned Build = 0
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::dz_build_cfg(Build);
  localparam int unsigned NumErrors = 2;
  localparam int unsigned PaBits    = Cfg.pa_bits;

  `DZ_TYPEDEF_APB(tb_apb)

  // REGISTER MAP UNDER TEST
  localparam logic [11:0] Ctrl          = 12'h000;
  localparam logic [11:0] Status        = 12'h004;
  localparam logic [11:0] Flush         = 12'h008;
  localparam logic [11:0] ErrStatus     = 12'h010;
  localparam logic [11:0] ErrAddrLo     = 12'h014;
  localparam logic [11:0] ErrAddrHi     = 12'h018;
  localparam logic [11:0] ErrSyndrome   = 12'h01C;
  localparam logic [11:0] ErrType       = 12'h020;
  localparam logic [11:0] CeCount       = 12'h024;
  localparam logic [11:0] ScrubInterval = 12'h028;
  localparam logic [11:0] PfCtrl        = 12'h02C;
  localparam logic [11:0] LrWindow      = 12'h030;
  localparam logic [11:0] Config0       = 12'h040;
  localparam logic [11:0] Config1       = 12'h044;

  localparam int unsigned ClassCeData   = 0;
  localparam int unsigned ClassUeData   = 1;
  localparam int unsigned ClassCeTag    = 2;
  localparam int unsigned ClassUeTag    = 3;
  localparam int unsigned ClassBusRead  = 4;
  localparam int unsigned ClassBusWrite = 5;
  localparam int unsigned ClassPoison   = 6;
  localparam int unsigned BitOverflow   = 7;

  logic                                clk;
  logic                                rst_n;
  tb_apb_req_t                         apb_req;
  tb_apb_rsp_t                         apb_rsp;
  logic                                prefetch_enable;
  logic                                scrub_enable;
  logic                                ecc_correct_enable;
  logic                                evict_notify_enable;
  logic [23:0]                         scrub_interval;
  logic [4:0]                          pf_streams;
  logic [3:0]                          pf_degree;
  logic [7:0]                          pf_distance;
  logic [7:0]                          lr_window;
  logic                                flush_start;
  logic                                flush_invalidate;
  logic                                init_done;
  logic                                flush_busy;
  logic [NumErrors-1:0]                err_valid;
  logic [NumErrors-1:0][2:0]           err_class;
  logic [NumErrors-1:0][2:0]           err_source;
  logic [NumErrors-1:0][PaBits-1:0]    err_addr;
  logic [NumErrors-1:0][15:0]          err_syndrome;
  logic                                irq;

  int errors;
  int flush_pulses;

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
    .prefetch_enable_o    (prefetch_enable),
    .scrub_enable_o       (scrub_enable),
    .ecc_correct_enable_o (ecc_correct_enable),
    .evict_notify_enable_o(evict_notify_enable),
    .scrub_interval_o     (scrub_interval),
    .pf_streams_o         (pf_streams),
    .pf_degree_o          (pf_degree),
    .pf_distance_o        (pf_distance),
    .lr_window_o          (lr_window),
    .flush_start_o        (flush_start),
    .flush_invalidate_o   (flush_invalidate),
    .init_done_i          (init_done),
    .flush_busy_i         (flush_busy),
    .err_valid_i          (err_valid),
    .err_class_i          (err_class),
    .err_source_i         (err_source),
    .err_addr_i           (err_addr),
    .err_syndrome_i       (err_syndrome),
    .irq_o                (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) if (rst_n && flush_start) flush_pulses++;

  task automatic fail(string what);
    if (errors < 20) $display("FAIL tb_apb_regs build %0d at %0t: %s", Build, $time, what);
    errors++;
  endtask

  // APB MASTER
  task automatic apb_access(input logic [11:0] addr, input logic write, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output logic slverr);
    int unsigned waits;
    @(posedge clk);
    #1;
    apb_req         = '0;
    apb_req.psel    = 1'b1;
    apb_req.paddr   = addr;
    apb_req.pwrite  = write;
    apb_req.pwdata  = data;
    apb_req.pstrb   = write ? strb : 4'b0000;
    apb_req.pprot   = 3'($urandom_range(7));
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 20) begin
        fail("PREADY never rose");
        break;
      end
    end
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    #1;
    apb_req = '0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           logic expect_error = 1'b0);
    logic [31:0] unused;
    logic        slverr;
    apb_access(addr, 1'b1, data, strb, unused, slverr);
    if (slverr !== expect_error) begin
      fail($sformatf("write %h: PSLVERR %b, expected %b", addr, slverr, expect_error));
    end
  endtask

  task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string what,
                           logic expect_error = 1'b0);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(addr, 1'b0, '0, 4'h0, rdata, slverr);
    if (slverr !== expect_error) begin
      fail($sformatf("read %h (%s): PSLVERR %b, expected %b", addr, what, slverr, expect_error));
    end else if (!expect_error && rdata !== expected) begin
      fail($sformatf("read %h (%s): %h, expected %h", addr, what, rdata, expected));
    end
  endtask

  // ERROR EVENTS
  task automatic error_event(int unsigned port, int unsigned err_class_value,
                             int unsigned source, logic [PaBits-1:0] addr,
                             logic [15:0] syndrome);
    @(posedge clk);
    #1;
    err_valid[port]    = 1'b1;
    err_class[port]    = 3'(err_class_value);
    err_source[port]   = 3'(source);
    err_addr[port]     = addr;
    err_syndrome[port] = syndrome;
    @(posedge clk);
    #1;
    err_valid = '0;
  endtask

  function automatic logic [PaBits-1:0] random_addr();
    return PaBits'({$urandom, $urandom});
  endfunction

  // EXPECTED VALUES, written from the register map
  function automatic logic [31:0] expected_config0();
    return (32'(Cfg.variant) << 24) | (32'(Cfg.mshrs) << 16) |
           (32'($clog2(Cfg.line_bytes)) << 12) | (32'($clog2(Cfg.sets)) << 8) | 32'(Cfg.ways);
  endfunction

  function automatic logic [31:0] expected_config1();
    return (32'(Cfg.pa_bits) << 8) | (32'($clog2(Cfg.core_data_bits)) << 4) |
           32'($clog2(Cfg.ace_data_bits));
  endfunction

  localparam logic [11:0] Unmapped [8] = '{
    12'h00C, 12'h034, 12'h03C, 12'h048, 12'h100, 12'hFFC, 12'h001, 12'h006
  };

  // The L2 map has no LR_WINDOW
  localparam bit IsL1 = (Cfg.variant == dz_pkg::DZ_VARIANT_L1);
  localparam logic [31:0] CtrlWritable = 32'h0000_FF1E;

  localparam logic [31:0] CtrlResetValue = 32'h0000_7A18;
  localparam logic [31:0] PfResetValue   = 32'h0004_0200 | 32'(Cfg.pf_streams);

  task automatic check_resets();
    check_reg(Ctrl, CtrlResetValue, "CTRL reset");
    check_reg(Status, {30'd0, flush_busy, init_done}, "STATUS");
    check_reg(Flush, 32'h0, "FLUSH reset");
    check_reg(ErrStatus, 32'h0, "ERR_STATUS reset");
    check_reg(ErrAddrLo, 32'h0, "ERR_ADDR_LO reset");
    check_reg(ErrAddrHi, 32'h0, "ERR_ADDR_HI reset");
    check_reg(ErrSyndrome, 32'h0, "ERR_SYNDROME reset");
    check_reg(ErrType, 32'h0, "ERR_TYPE reset");
    check_reg(CeCount, 32'h0, "CE_COUNT reset");
    check_reg(ScrubInterval, 32'd4096, "SCRUB_INTERVAL reset");
    check_reg(PfCtrl, PfResetValue, "PF_CTRL reset");
    if (IsL1) begin
      check_reg(LrWindow, 32'd16, "LR_WINDOW reset");
    end else begin
      check_reg(LrWindow, 32'h0, "LR_WINDOW not in the L2 map", 1'b1);
    end
    check_reg(Config0, expected_config0(), "CONFIG0");
    check_reg(Config1, expected_config1(), "CONFIG1");
    if (prefetch_enable || scrub_enable || !ecc_correct_enable ||
        !evict_notify_enable) begin
      fail("control outputs differ from the CTRL reset value");
    end
    if (scrub_interval != 24'd4096 || lr_window != 8'd16 || pf_degree != 4'd2 ||
        pf_distance != 8'd4 || 32'(pf_streams) != Cfg.pf_streams) begin
      fail("field outputs differ from their reset values");
    end
    if (irq || flush_start) fail("interrupt or flush start after reset");
  endtask

  // Writable bits of one register: all ones, all zeros, random, then one byte lane
  task automatic check_rw(logic [11:0] addr, logic [31:0] writable, string name);
    logic [31:0] value;
    logic [31:0] expected_value;
    write_reg(addr, 32'hFFFF_FFFF);
    check_reg(addr, writable, {name, " all ones"});
    write_reg(addr, 32'h0);
    check_reg(addr, 32'h0, {name, " all zeros"});
    for (int trial = 0; trial < 4; trial++) begin
      value = $urandom;
      write_reg(addr, value);
      check_reg(addr, value & writable, {name, " random"});
    end
    expected_value = value & writable;
    for (int lane = 0; lane < 4; lane++) begin
      value = $urandom;
      write_reg(addr, value, 4'(1 << lane));
      expected_value = (expected_value & ~(32'hFF << (8 * lane))) | (value & writable & (32'hFF << (8 * lane)));
      check_reg(addr, expected_value, $sformatf("%s lane %0d", name, lane));
    end
  endtask

  initial begin
    logic [PaBits-1:0] first_addr;
    logic [63:0]       first_addr_wide;
    logic [31:0]       rdata;
    logic              slverr;
    errors       = 0;
    flush_pulses = 0;
    apb_req      = '0;
    err_valid    = '0;
    err_class    = '0;
    err_source   = '0;
    err_addr     = '0;
    err_syndrome = '0;
    init_done    = 1'b0;
    flush_busy   = 1'b0;
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;

    // NOT READY IN RESET
    repeat (3) @(posedge clk);
    if (apb_rsp.pready !== 1'b0) fail("PREADY high in reset");
    #1;
    apb_req.psel = 1'b1;
    apb_req.paddr = Ctrl;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    @(posedge clk);
    if (apb_rsp.pready !== 1'b0) fail("transfer completed in reset");
    // an access pending at release completes on the second edge after it
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (apb_rsp.pready !== 1'b0) fail("PREADY high at the first edge after reset");
    @(posedge clk);
    if (apb_rsp.pready !== 1'b1) fail("PREADY low at the second edge after reset");
    #1 apb_req = '0;

    // RESET VALUES
    init_done = 1'b1;
    check_resets();
    flush_busy = 1'b1;
    check_reg(Status, 32'h3, "STATUS with flush busy");
    flush_busy = 1'b0;

    // READ AND WRITE
    check_rw(Ctrl, CtrlWritable, "CTRL");
    check_rw(ScrubInterval, 32'h00FF_FFFF, "SCRUB_INTERVAL");

    write_reg(Ctrl, 32'h0000_0016);
    @(posedge clk);
    if (!prefetch_enable || !scrub_enable || ecc_correct_enable ||
        !evict_notify_enable) begin
      fail("control outputs do not follow CTRL");
    end
    write_reg(ScrubInterval, 32'h0012_3456);
    @(posedge clk);
    if (scrub_interval != 24'h12_3456) fail("SCRUB_INTERVAL output does not follow the register");
    check_rw(PfCtrl, 32'h00FF_0F1F, "PF_CTRL");
    if (!IsL1) begin
      // a write to LR_WINDOW, outside the L2 map, is refused and changes nothing
      write_reg(LrWindow, 32'h0000_0021, 4'hF, 1'b1);
      @(posedge clk);
      if (lr_window != 8'd16) fail("a refused write changed an output");
    end else begin
      check_rw(LrWindow, 32'h0000_00FF, "LR_WINDOW");
      write_reg(LrWindow, 32'h0000_0021);
      @(posedge clk);
      if (lr_window != 8'h21) fail("LR_WINDOW output does not follow the register");
    end
    write_reg(PfCtrl, 32'h0033_0705);
    @(posedge clk);
    if (32'(pf_streams) != ((Cfg.pf_streams < 5) ? Cfg.pf_streams : 5) || pf_degree != 4'd7 ||
        pf_distance != 8'h33) begin
      fail("prefetch field outputs do not follow PF_CTRL");
    end

    // streams beyond the build's count act as the count, the register keeps the value written
    write_reg(PfCtrl, 32'h0000_001F);
    @(posedge clk);
    if (32'(pf_streams) != Cfg.pf_streams) fail("stream count output not limited to the build");
    check_reg(PfCtrl, 32'h0000_001F, "PF_CTRL keeps the value written");
    write_reg(PfCtrl, 32'h0000_0001);
    @(posedge clk);
    if (pf_streams != 5'd1) fail("stream count output does not follow PF_CTRL");

    // READ-ONLY REGISTERS IGNORE WRITES
    write_reg(Status, 32'hFFFF_FFFF);
    write_reg(Config0, 32'hFFFF_FFFF);
    write_reg(Config1, 32'hFFFF_FFFF);
    write_reg(ErrAddrLo, 32'hFFFF_FFFF);
    write_reg(ErrType, 32'hFFFF_FFFF);
    check_reg(Config0, expected_config0(), "CONFIG0 after write");
    check_reg(Config1, expected_config1(), "CONFIG1 after write");
    check_reg(ErrAddrLo, 32'h0, "ERR_ADDR_LO after write");
    check_reg(ErrType, 32'h0, "ERR_TYPE after write");

    // UNMAPPED ADDRESSES
    foreach (Unmapped[index]) begin
      write_reg(Unmapped[index], 32'hFFFF_FFFF, 4'hF, 1'b1);
      check_reg(Unmapped[index], 32'h0, $sformatf("unmapped %h", Unmapped[index]), 1'b1);
    end
    write_reg(Ctrl, CtrlResetValue);
    check_reg(Ctrl, CtrlResetValue, "CTRL after unmapped writes");

    // FLUSH COMMAND
    flush_pulses = 0;
    write_reg(Flush, 32'h3);
    repeat (2) @(posedge clk);
    if (flush_pulses != 1 || !flush_invalidate) fail("flush clean+invalidate did not start once");
    check_reg(Flush, 32'h2, "FLUSH mode");
    flush_busy = 1'b1;
    write_reg(Flush, 32'h1);
    repeat (2) @(posedge clk);
    if (flush_pulses != 1) fail("flush started while busy");
    flush_busy = 1'b0;
    write_reg(Flush, 32'h1);
    repeat (2) @(posedge clk);
    if (flush_pulses != 2 || flush_invalidate) fail("flush clean did not start once");
    write_reg(Flush, 32'h1, 4'h2);
    repeat (2) @(posedge clk);
    if (flush_pulses != 2) fail("flush started without its byte strobe");

    // FIRST ERROR LOGGED, LATER ONES OVERFLOW
    first_addr = random_addr();
    error_event(0, ClassUeData, 3, first_addr, 16'h00A5);
    @(posedge clk);
    first_addr_wide = 64'(first_addr);
    check_reg(ErrStatus, 32'h1 << ClassUeData, "ERR_STATUS after an uncorrectable error");
    check_reg(ErrAddrLo, first_addr_wide[31:0], "ERR_ADDR_LO");
    check_reg(ErrAddrHi, first_addr_wide[63:32], "ERR_ADDR_HI");
    check_reg(ErrSyndrome, 32'h00A5, "ERR_SYNDROME");
    check_reg(ErrType, 32'h8000_0000 | (32'd3 << 4) | ClassUeData, "ERR_TYPE");
    if (!irq) fail("no interrupt for an uncorrectable data error");

    error_event(1, ClassCeData, 1, random_addr(), 16'h0011);
    check_reg(ErrStatus, (32'h1 << ClassUeData) | (32'h1 << ClassCeData) | (32'h1 << BitOverflow),
              "ERR_STATUS after a second error");
    check_reg(ErrAddrLo, first_addr_wide[31:0], "ERR_ADDR_LO kept");
    check_reg(ErrSyndrome, 32'h00A5, "ERR_SYNDROME kept");
    check_reg(CeCount, 32'd1, "CE_COUNT after one correctable");

    // W1C of some bits keeps the log
    write_reg(ErrStatus, (32'h1 << ClassUeData) | (32'h1 << BitOverflow));
    check_reg(ErrStatus, 32'h1 << ClassCeData, "ERR_STATUS after partial clear");
    check_reg(ErrType, 32'h8000_0000 | (32'd3 << 4) | ClassUeData, "ERR_TYPE kept");
    if (irq) fail("interrupt for a correctable error with its enable off");

    // interrupt follows the enables
    write_reg(Ctrl, CtrlResetValue | (32'h1 << (8 + ClassCeData)));
    @(posedge clk);
    if (!irq) fail("no interrupt after enabling correctable errors");
    write_reg(Ctrl, CtrlResetValue);
    @(posedge clk);
    if (irq) fail("interrupt after disabling correctable errors");

    // clearing the last bit frees the log
    write_reg(ErrStatus, 32'hFF);
    check_reg(ErrStatus, 32'h0, "ERR_STATUS cleared");
    check_reg(ErrType, 32'h0, "ERR_TYPE after clear");
    check_reg(ErrAddrLo, 32'h0, "ERR_ADDR_LO after clear");

    // two events in one cycle: port 0 is logged, port 1 overflows
    @(posedge clk);
    #1;
    err_valid       = 2'b11;
    err_class[0]    = 3'(ClassBusWrite);
    err_class[1]    = 3'(ClassUeTag);
    err_source      = {3'd5, 3'd2};
    err_addr[0]     = random_addr();
    err_addr[1]     = random_addr();
    err_syndrome[0] = 16'h0;
    err_syndrome[1] = 16'h0042;
    first_addr_wide = 64'(err_addr[0]);
    @(posedge clk);
    #1 err_valid = '0;
    check_reg(ErrStatus, (32'h1 << ClassBusWrite) | (32'h1 << ClassUeTag) |
              (32'h1 << BitOverflow), "ERR_STATUS after two events");
    check_reg(ErrType, 32'h8000_0000 | (32'd2 << 4) | ClassBusWrite, "ERR_TYPE of port 0");
    check_reg(ErrAddrLo, first_addr_wide[31:0], "ERR_ADDR_LO of port 0");
    check_reg(ErrAddrHi, first_addr_wide[63:32], "ERR_ADDR_HI of port 0");
    write_reg(ErrStatus, 32'hFF);

    // every class sets its own bit and raises the interrupt when enabled
    write_reg(Ctrl, CtrlResetValue | 32'h0000_FF00);
    for (int unsigned class_index = 0; class_index < 7; class_index++) begin
      error_event(class_index % 2, class_index, 0, random_addr(), 16'(class_index));
      check_reg(ErrStatus, 32'h1 << class_index, $sformatf("ERR_STATUS of class %0d", class_index));
      check_reg(ErrType, 32'h8000_0000 | class_index, $sformatf("ERR_TYPE of class %0d", class_index));
      if (!irq) fail($sformatf("no interrupt for class %0d", class_index));
      write_reg(ErrStatus, 32'hFF);
      @(posedge clk);
      if (irq) fail($sformatf("interrupt stays after clearing class %0d", class_index));
    end
    write_reg(Ctrl, CtrlResetValue);

    // CORRECTABLE COUNT: clear by any write, saturates
    write_reg(CeCount, 32'h1234);
    check_reg(CeCount, 32'h0, "CE_COUNT cleared");
    @(posedge clk);
    #1;
    err_valid    = 2'b11;
    err_class[0] = 3'(ClassCeData);
    err_class[1] = 3'(ClassCeTag);
    repeat (32768 + 10) @(posedge clk);
    #1 err_valid = '0;
    check_reg(CeCount, 32'h0000_FFFF, "CE_COUNT saturated");
    write_reg(CeCount, 32'h0);
    check_reg(CeCount, 32'h0, "CE_COUNT cleared after saturation");
    write_reg(ErrStatus, 32'hFF);
    check_reg(ErrStatus, 32'h0, "ERR_STATUS cleared at the end");

    // RESET IN THE MIDDLE OF USE
    write_reg(Ctrl, 32'h0000_0000);
    error_event(0, ClassPoison, 0, random_addr(), 16'h0);
    #3 rst_n = 1'b0;
    #1;
    if (irq) fail("interrupt in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    check_resets();

    if (errors == 0) begin
      $display("PASS tb_apb_regs build %0d", Build);
      $finish;
    end else begin
      $display("FAIL tb_apb_regs build %0d: %0d mismatches", Build, errors);
      $fatal(1);
    end
  end

endmodule
