// Round-robin arbiter with a hold input for a stalled winner.
module dz_rr_arb #(
    parameter  int unsigned N          = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] req_i,
    input  logic                  hold_i,       // keep the last winner's grant
    input  logic                  advance_i,    // this cycle's grant is used and moves the turn
    output logic [         N-1:0] gnt_o,
    output logic [IndexWidth-1:0] gnt_index_o,
    output logic                  gnt_valid_o
);

  logic [N-1:0] last_gnt_q;  // winner of the last used grant
  logic [N-1:0] above_last_q;  // requesters after the last winner in turn
  logic [N-1:0] masked_first;
  logic [N-1:0] any_first;
  logic         masked_valid;
  logic         any_valid;

  // NEXT IN TURN
  dz_find_first #(
      .N(N)
  ) u_first_masked (
      .in_i    (req_i & above_last_q),
      .onehot_o(masked_first),
      .index_o (),
      .valid_o (masked_valid)
  );

  dz_find_first #(
      .N(N)
  ) u_first_any (
      .in_i    (req_i),
      .onehot_o(any_first),
      .index_o (),
      .valid_o (any_valid)
  );

  always_comb begin
    if (hold_i) begin
      gnt_o = last_gnt_q & req_i;
    end else if (masked_valid) begin
      gnt_o = masked_first;
    end else begin
      gnt_o = any_first;
    end
  end

  assign gnt_valid_o = hold_i ? |(last_gnt_q & req_i) : any_valid;

  dz_onehot_to_bin #(
      .N(N)
  ) u_gnt_index (
      .onehot_i(gnt_o),
      .index_o (gnt_index_o)
  );

  // TURN STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gnt_q   <= '0;
      above_last_q <= '0;
    end else if (gnt_valid_o && advance_i) begin
      last_gnt_q   <= gnt_o;
      above_last_q <= ~((gnt_o << 1) - N'(1));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("dz_rr_arb: grant is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("dz_rr_arb: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o == (gnt_o != '0))
  else $error("dz_rr_arb: grant valid out of step with grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_i || (last_gnt_q & req_i) != '0)
  else $error("dz_rr_arb: hold while the last winner no longer requests");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) && !hold_i |-> gnt_valid_o)
  else $error("dz_rr_arb: requests without a grant");
`endif

endmodule
