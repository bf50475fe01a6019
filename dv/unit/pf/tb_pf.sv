// Directed and random tests of the stride prefetcher.
`timescale 1ns / 1ps

module tb_pf #(
    parameter int unsigned Build = 0,
    parameter int unsigned Seed  = 1
);

  import dz_pkg::*;

  localparam dz_cfg_t Cfg = dz_build_cfg(Build);
  localparam int unsigned Streams = Cfg.pf_streams;
  localparam int unsigned LineAddrBits = dz_line_addr_bits(Cfg);
  localparam int unsigned PageLines = 4096 / Cfg.line_bytes;
  localparam int unsigned PageLineBits = $clog2(PageLines);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Flops start from random values, so the checks wait for the first reset edge
  initial $assertoff;

  logic enable;
  logic [Streams-1:0] stream_enable;
  logic [3:0] degree;
  logic [7:0] distance;
  logic train_valid;
  logic [LineAddrBits-1:0] train_line;
  logic req_valid;
  logic req_ready;
  logic [LineAddrBits-1:0] req_line;

  dz_pf_stride #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .stream_enable_i(stream_enable),
      .degree_i       (degree),
      .distance_i     (distance),
      .train_valid_i  (train_valid),
      .train_line_i   (train_line),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_line_o     (req_line)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int requests = 0;
  logic [LineAddrBits-1:0] seen[$];
  bit random_ready = 1'b0;

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // Requests are collected at every handshake
  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      seen.push_back(req_line);
      requests++;
    end
  end

  always @(negedge clk) req_ready <= random_ready ? ($urandom_range(0, 2) != 0) : 1'b1;

  task automatic train(logic [LineAddrBits-1:0] line);
    @(negedge clk);
    train_valid = 1'b1;
    train_line  = line;
    @(negedge clk);
    train_valid = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic logic [LineAddrBits-1:0] page_base(int page);
    return LineAddrBits'(page) << PageLineBits;
  endfunction

  // Expected requests after a confirmed miss at line: distance strides ahead, degree of them,
  // stopping at the page edge
  task automatic expect_burst(logic [LineAddrBits-1:0] line, int stride, int ahead, int deg,
                              string name);
    int first;
    int offset;
    logic [LineAddrBits-1:0] expected[$];
    first  = (ahead == 0) ? 1 : ahead;
    offset = int'(line[PageLineBits-1:0]);
    for (int k = 0; k < deg; k++) begin
      int target = offset + (first + k) * stride;
      if (target < 0 || target >= PageLines) break;
      expected.push_back({line[LineAddrBits-1:PageLineBits], PageLineBits'(target)});
    end
    if (seen.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d requests after line %0h, expected %0d", name, seen.size(), line, expected.size()
           ));
    end else begin
      foreach (expected[k]) begin
        if (seen[k] != expected[k])
          fail($sformatf("%s: request %0d line %0h, expected %0h", name, k, seen[k], expected[k]));
      end
    end
    seen.delete();
  endtask

  // One stream with widely spaced misses: every miss from the third on issues a full burst
  task automatic single_stream(int page, int start, int stride, int ahead, int deg, int misses);
    logic [LineAddrBits-1:0] line;
    distance = 8'(ahead);
    degree   = 4'(deg);
    seen.delete();
    for (int k = 0; k < misses; k++) begin
      int offset = start + k * stride;
      if (offset < 0 || offset >= PageLines) break;
      line = page_base(page) | LineAddrBits'(offset);
      train(line);
      idle(ahead + deg + 8);
      if (k < 2) begin
        if (seen.size() != 0)
          fail($sformatf("stride %0d: request before the stride was confirmed", stride));
        seen.delete();
      end else begin
        expect_burst(line, stride, ahead, deg, $sformatf("stride %0d", stride));
      end
    end
  endtask

  initial begin
    int unused_seed;
    unused_seed = $urandom(Seed);
    enable = 1'b1;
    stream_enable = '1;
    degree = 4'd2;
    distance = 8'd4;
    train_valid = 1'b0;
    train_line = '0;
    @(posedge clk);
    $asserton;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    idle(4);

    // SINGLE STREAMS
    single_stream(5, 0, 1, 4, 2, 10);
    single_stream(9, 40 % PageLines, 2, 1, 3, 8);
    single_stream(13, PageLines - 1, -1, 2, 4, 8);
    single_stream(17, 1, 3, 0, 1, 6);
    // Bursts cut at the page edge
    single_stream(21, PageLines - 8, 1, 4, 8, 8);

    // TWO STREAMS ON TWO PAGES
    if (Streams >= 2) begin
      logic [LineAddrBits-1:0] line;
      distance = 8'd2;
      degree   = 4'd2;
      for (int k = 0; k < 6; k++) begin
        line = page_base(30) | LineAddrBits'(k);
        train(line);
        idle(14);
        if (k >= 2) expect_burst(line, 1, 2, 2, "interleaved A");
        else seen.delete();
        line = page_base(31) | LineAddrBits'(PageLines - 1 - 2 * k);
        train(line);
        idle(14);
        if (k >= 2) expect_burst(line, -2, 2, 2, "interleaved B");
        else seen.delete();
      end
    end

    // DISABLED
    enable = 1'b0;
    for (int k = 0; k < 8; k++) train(page_base(40) | LineAddrBits'(k));
    idle(20);
    if (seen.size() != 0) fail("requests while disabled");
    enable = 1'b1;
    degree = 4'd0;
    for (int k = 0; k < 8; k++) train(page_base(41) | LineAddrBits'(k));
    idle(20);
    if (seen.size() != 0) fail("requests with degree 0");

    // BACK-TO-BACK MISSES
    // Misses every cycle must train through the forwarding paths
    degree   = 4'd1;
    distance = 8'd3;
    seen.delete();
    @(negedge clk);
    for (int k = 0; k < 12; k++) begin
      train_valid = 1'b1;
      train_line  = page_base(50) | LineAddrBits'(2 * k);
      @(negedge clk);
    end
    train_valid = 1'b0;
    idle(20);
    if (seen.size() == 0) fail("no request from back-to-back misses");
    foreach (seen[k]) begin
      if (seen[k][LineAddrBits-1:PageLineBits] != (LineAddrBits - PageLineBits)'(50)
          || seen[k][0] != 1'b0)
        fail($sformatf("back-to-back: request %0h off the stream", seen[k]));
    end
    seen.delete();

    // RANDOM MISSES
    // Every request stays in the page of a recent miss and on that miss's stride line
    random_ready = 1'b1;
    degree = 4'd3;
    distance = 8'd2;
    begin
      int pages[$];
      for (int k = 0; k < 3000; k++) begin
        int page = $urandom_range(0, 5);
        pages.push_back(page);
        @(negedge clk);
        train_valid = ($urandom_range(0, 1) == 0);
        train_line  = page_base(page) | LineAddrBits'($urandom_range(0, PageLines - 1));
        if ($urandom_range(0, 99) == 0) stream_enable = Streams'($urandom);
        if (stream_enable == '0) stream_enable = '1;
      end
      train_valid = 1'b0;
      idle(40);
      foreach (seen[k]) begin
        if (seen[k][LineAddrBits-1:PageLineBits] > 5)
          fail($sformatf("random: request %0h outside every trained page", seen[k]));
      end
      $display("tb_pf build %0d: %0d requests in total", Build, requests);
    end

    if (errors == 0) begin
      $display("PASS tb_pf build %0d", Build);
      $finish;
    end else begin
      $display("FAIL tb_pf build %0d: %0d errors", Build, errors);
      $fatal(1);
    end
  end

endmodule
