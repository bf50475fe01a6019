// Formal harness of dz_rr_arb: one-hot grant and a bounded wait for a held request.
module dz_rr_arb_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         hold_i,
    input logic         advance_i
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitWidth = $clog2(N + 1);

  logic [         N-1:0] gnt;
  logic [IndexWidth-1:0] gnt_index;
  logic                  gnt_valid;

  dz_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .hold_i     (hold_i),
      .advance_i  (advance_i),
      .gnt_o      (gnt),
      .gnt_index_o(gnt_index),
      .gnt_valid_o(gnt_valid)
  );

  // ENVIRONMENT
  logic         init_q = 1'b1;
  logic [N-1:0] last_gnt_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gnt_q <= '0;
    end else if (gnt_valid && advance_i) begin
      last_gnt_q <= gnt;
    end
  end

  // A hold is only asked for while the last winner still requests
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (hold_i) begin
      assume ((last_gnt_q & req_i) != '0);
    end
  end

  // WAIT COUNTERS
  // Cycles in which a requester was passed over by a used grant that was not held. A grant that
  // is not used leaves the turn where it was.
  logic [WaitWidth-1:0] wait_q[N];

  for (genvar index = 0; index < N; index++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[index] <= '0;
      end else if (!req_i[index] || (gnt[index] && advance_i)) begin
        wait_q[index] <= '0;
      end else if (!hold_i && advance_i) begin
        wait_q[index] <= wait_q[index] + 1'b1;
      end
    end

    always_comb begin
      if (rst_ni && !init_q) begin
        wait_bound : assert (int'(wait_q[index]) <= N - 1);
        wait_longest : cover (int'(wait_q[index]) == N - 1 && gnt[index] && advance_i);
        if (int'(wait_q[index]) == N - 1 && req_i[index] && !hold_i) begin
          granted_in_turn : assert (gnt[index]);
        end
      end
    end
  end

  // GRANT SHAPE
  always_comb begin
    if (rst_ni && !init_q) begin
      grant_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      grant_requested : assert ((gnt & ~req_i) == '0);
      grant_valid : assert (gnt_valid == (gnt != '0));
      grant_index : assert (!gnt_valid || gnt[gnt_index]);
      if (!hold_i && req_i != '0) begin
        grant_given : assert (gnt_valid);
      end
      if (hold_i) begin
        grant_held : assert (gnt == last_gnt_q);
      end
      turn_used_grants : assert (u_dut.last_gnt_q == last_gnt_q);
    end
  end

endmodule
