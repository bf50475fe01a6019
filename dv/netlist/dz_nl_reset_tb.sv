// Reset check of a synthesized build top in Icarus Verilog, from X state (DZ_NL_L2 for the L2).
`timescale 1ns / 10ps

module dz_nl_reset_tb;

  // Port widths and the handshake bit positions, written by scripts/netlist_check.sh
  `include "dz_nl_widths.svh"

  localparam int ResetCycles = 16;
  localparam int SettleCycles = 2;  // cycles after the reset edge before outputs are judged
  localparam int RunCycles = 2000;  // cycles after release

  logic                   clk;
  logic                   rst_n;
  logic [AceReqBits-1:0]  ace_req;
  logic [AceRspBits-1:0]  ace_rsp;
  logic                   tlbm_valid;
  logic                   tlbm_ready;
  logic [TlbmBits-1:0]    tlbm_msg;
  logic                   tlbm_sync_done;
  logic [ApbReqBits-1:0]  apb_req;
  logic [ApbRspBits-1:0]  apb_rsp;
  logic                   irq;

`ifdef DZ_NL_L2
  logic [InnerReqBits-1:0] inner_req;
  logic [InnerRspBits-1:0] inner_rsp;

  dz_l2_build u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .inner_req_i     (inner_req),
      .inner_rsp_o     (inner_rsp),
      .ace_req_o       (ace_req),
      .ace_rsp_i       (ace_rsp),
      .tlbm_valid_o    (tlbm_valid),
      .tlbm_ready_i    (tlbm_ready),
      .tlbm_o          (tlbm_msg),
      .tlbm_sync_done_i(tlbm_sync_done),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .irq_o           (irq)
  );
`else
  logic [CoreReqBits-1:0] core_req;
  logic [CoreRspBits-1:0] core_rsp;

  dz_l1_build u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .core_req_i      (core_req),
      .core_rsp_o      (core_rsp),
      .ace_req_o       (ace_req),
      .ace_rsp_i       (ace_rsp),
      .tlbm_valid_o    (tlbm_valid),
      .tlbm_ready_i    (tlbm_ready),
      .tlbm_o          (tlbm_msg),
      .tlbm_sync_done_i(tlbm_sync_done),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .irq_o           (irq)
  );
`endif

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // CHECK
  integer checks;
  integer unknown;
  integer cycle;
  logic   judged;

  task automatic expect_known(input logic value, input string name);
    checks = checks + 1;
    if (value !== 1'b0 && value !== 1'b1) begin
      unknown = unknown + 1;
      if (unknown <= 20) begin
        $display("FAIL cycle %0d: %s is %b", cycle, name, value);
      end
    end
  endtask

  always @(negedge clk) begin
    if (judged) begin
      `include "dz_nl_checks.svh"
      expect_known(tlbm_valid, "tlbm_valid_o");
      expect_known(irq, "irq_o");
    end
  end

  // STIMULUS
  // Data inputs stay X for the whole run, and only the valid, ready and select bits are driven.
  initial begin
    checks = 0;
    unknown = 0;
    cycle = 0;
    judged = 1'b0;
    rst_n = 1'bx;
`ifdef DZ_NL_L2
    inner_req = 'x;
`else
    core_req = 'x;
`endif
    ace_rsp = 'x;
    apb_req = 'x;
    tlbm_ready = 1'b0;
    tlbm_sync_done = 1'b0;
    `include "dz_nl_idle.svh"

    repeat (2) @(posedge clk);
    rst_n = 1'b0;
    for (cycle = -ResetCycles; cycle < RunCycles; cycle++) begin
      if (cycle == -ResetCycles + SettleCycles) begin
        judged = 1'b1;
      end
      if (cycle == 0) begin
        rst_n = 1'b1;
      end
      @(posedge clk);
    end

    $display("%0d output bits judged over %0d cycles in and after reset, %0d unknown",
             checks, ResetCycles - SettleCycles + RunCycles, unknown);
    if (checks == 0 || unknown != 0) begin
      $display("FAIL netlist reset from X");
    end else begin
      $display("PASS netlist reset from X");
    end
    $finish;
  end

endmodule
