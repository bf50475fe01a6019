// Bound checker of dz_rr_arb: one-hot grant and a bounded wait for a held request.
module dz_rr_arb_sva #(
    parameter  int unsigned N          = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [         N-1:0] req_i,
    input logic                  hold_i,
    input logic                  advance_i,
    input logic [         N-1:0] gnt_o,
    input logic [IndexWidth-1:0] gnt_index_o,
    input logic                  gnt_valid_o
);

  localparam int unsigned WaitWidth = $clog2(N + 1) + 1;

  logic [N-1:0] last_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gnt_q <= '0;
    end else if (gnt_valid_o && advance_i) begin
      last_gnt_q <= gnt_o;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // PROPERTIES
  arb_grant_onehot :
  assert property ($onehot0(gnt_o))
  else $error("dz_rr_arb_sva: grant is not one-hot");

  arb_grant_requested :
  assert property ((gnt_o & ~req_i) == '0)
  else $error("dz_rr_arb_sva: grant without request");

  arb_grant_valid :
  assert property (gnt_valid_o == (gnt_o != '0))
  else $error("dz_rr_arb_sva: grant valid %b with grant %b", gnt_valid_o, gnt_o);

  arb_grant_index :
  assert property (gnt_valid_o |-> gnt_o[gnt_index_o])
  else $error("dz_rr_arb_sva: grant index does not match the grant");

  arb_grant_given :
  assert property (!hold_i && req_i != '0 |-> gnt_valid_o)
  else $error("dz_rr_arb_sva: requests without a grant");

  arb_grant_held :
  assert property (hold_i && (last_gnt_q & req_i) != '0 |-> gnt_o == last_gnt_q)
  else $error("dz_rr_arb_sva: hold did not keep the last grant");

  // A request held high loses at most N-1 used grants that are not held
  for (genvar index = 0; index < N; index++) begin : gen_wait
    logic [WaitWidth-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!req_i[index] || (gnt_o[index] && advance_i)) begin
        wait_q <= '0;
      end else if (!hold_i && advance_i) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    arb_wait_bound :
    assert property (int'(wait_q) <= N - 1)
    else $error("dz_rr_arb_sva: requester %0d passed over %0d times", index, wait_q);

    arb_granted_in_turn :
    assert property (int'(wait_q) == N - 1 && req_i[index] && !hold_i |-> gnt_o[index])
    else $error("dz_rr_arb_sva: requester %0d not granted in its turn", index);
  end

endmodule

bind dz_rr_arb dz_rr_arb_sva #(
    .N(N)
) u_rr_arb_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .hold_i     (hold_i),
    .advance_i  (advance_i),
    .gnt_o      (gnt_o),
    .gnt_index_o(gnt_index_o),
    .gnt_valid_o(gnt_valid_o)
);
