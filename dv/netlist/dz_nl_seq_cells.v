// Two-state models of the ASAP7 flip-flops that the netlists use, for the Verilator builds.
`timescale 1ns / 10ps

// The PDK's UDP tables take Verilator minutes per thousand instances, and its two-state values
// leave nothing of their X rows, so the gate-level tests run these models instead.
// scripts/netlist_check.sh compares them with the PDK's models in Icarus Verilog first.

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule

// SETN wins over RESETN, as in the PDK's table. The table also sets QN when SETN rises while
// RESETN is low, which an edge model would only do at the next clock edge, so that case is
// reported as an error.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

  always @(posedge SETN) begin
    if (RESETN === 1'b0) begin
      $error("%m: SETN released while RESETN is low, which this model does not follow");
    end
  end
endmodule
