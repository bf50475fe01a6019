// Round-robin order, fairness bound and hold for one arbiter width.
module tb_rr_arb_n #(
  parameter int unsigned N      = 4,
  parameter int unsigned Cycles = 20000
) (
  input  logic clk_i,
  output logic done_o,
  output int   errors_o
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;

  logic                  rst_n;
  logic [N-1:0]          req;
  logic                  hold;
  logic                  advance;
  logic [N-1:0]          gnt;
  logic [IndexWidth-1:0] gnt_index;
  logic                  gnt_valid;

  int unsigned waited [N];   // grants to others since the request was raised
  int unsigned worst_wait;
  int unsigned accepted;
  int unsigned holds;
  int unsigned unused;       // grants not used, which leave the turn and the hold as they were
  int unsigned first_accepted;  // accepted grants of the first random pass

  dz_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .req_i      (req),
    .hold_i     (hold),
    .advance_i  (advance),
    .gnt_o      (gnt),
    .gnt_index_o(gnt_index),
    .gnt_valid_o(gnt_valid)
  );

  task automatic fail(string what);
    if (errors_o < 10) begin
      $display("FAIL rr_arb N=%0d at %0t: %s", N, $time, what);
    end
    errors_o++;
  endtask

  initial begin
    logic [N-1:0]          last_gnt;
    logic [IndexWidth-1:0] last_index;
    logic                  stall;
    logic [N-1:0]          drop;
    logic                  moved;
    errors_o   = 0;
    done_o     = 1'b0;
    worst_wait = 0;
    accepted   = 0;
    holds      = 0;
    unused     = 0;
    rst_n      = 1'b0;
    req        = '0;
    hold       = 1'b0;
    advance    = 1'b1;
    repeat (3) @(posedge clk_i);
    #1 rst_n = 1'b1;

    // STRICT ROTATION UNDER FULL LOAD
    req = '1;
    #1;
    last_index = gnt_index;
    for (int unsigned cycle = 0; cycle < 8 * N; cycle++) begin
      moved = advance;
      @(posedge clk_i);
      #1;
      if (!gnt_valid || gnt !== N'(1) << gnt_index) fail("bad grant under full load");
      if (moved && N > 1 && 32'(gnt_index) != (32'(last_index) + 1) % N) begin
        fail($sformatf("grant %0d follows %0d", gnt_index, last_index));
      end
      if (!moved && gnt_index != last_index) begin
        fail($sformatf("grant %0d follows %0d, which was not used", gnt_index, last_index));
      end
      last_index = gnt_index;
      advance    = ($urandom_range(99) >= 25);
    end
    advance = 1'b1;

    // RANDOM REQUESTS WITH STALLS
    // The second pass also leaves a fifth of the grants unused, so the first pass alone keeps
    // the traffic check
    for (int unsigned pass = 0; pass < 2; pass++) begin
      req = '0;
      foreach (waited[index]) waited[index] = 0;
      stall    = 1'b0;
      last_gnt = '0;
      drop     = '0;
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        @(posedge clk_i);
        #1;
        // the winner of an accepted grant drops its request in the next cycle
        req = req & ~drop;
        for (int unsigned index = 0; index < N; index++) begin
          if (!req[index] && !drop[index] && $urandom_range(99) < 40) begin
            req[index]    = 1'b1;
            waited[index] = 0;
          end
        end
        hold    = stall;
        advance = (pass == 0) || ($urandom_range(99) >= 20);
        #1;

        if (!$onehot0(gnt)) fail("grant is not one-hot");
        if ((gnt & ~req) != '0) fail("grant without request");
        if (gnt_valid !== (gnt != '0)) fail("grant valid disagrees with grant");
        if (!hold && (req != '0) && !gnt_valid) fail("requests but no grant");
        if (hold && gnt !== last_gnt) fail("hold did not keep the grant");
        if (gnt_valid && gnt !== N'(1) << gnt_index) fail("grant index disagrees with grant");

        // a grant that is not used changes nothing, and a used one is stalled (held next cycle) or
        // accepted and the request dropped
        drop = '0;
        if (!advance) begin
          if (gnt_valid) unused++;
        end else begin
          stall = gnt_valid && ($urandom_range(99) < 30);
          if (stall) holds++;
          last_gnt = gnt;
        end
        if (advance && gnt_valid && !stall) begin
          accepted++;
          for (int unsigned index = 0; index < N; index++) begin
            if (gnt[index]) begin
              if (waited[index] > worst_wait) worst_wait = waited[index];
              if (waited[index] > N - 1) begin
                fail($sformatf("requester %0d waited for %0d other grants", index, waited[index]));
              end
              drop[index] = 1'b1;
            end else if (req[index]) begin
              waited[index]++;
            end
          end
        end
      end
      if (pass == 0) begin
        first_accepted = accepted;
      end
    end

    if (first_accepted < Cycles / 4 || holds == 0 || unused == 0) fail("weak traffic");
    $display("rr_arb N=%0d: %0d accepted grants, %0d holds, %0d unused, %0s", N, accepted, holds,
             unused, $sformatf("worst wait %0d grants, %0d errors", worst_wait, errors_o));
    done_o = 1'b1;
  end

endmodule
