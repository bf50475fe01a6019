// APB control and status registers with the first-error log and the interrupt.
module dz_apb_regs #(
    parameter  dz_pkg::dz_cfg_t Cfg       = dz_pkg::DzL1Default,
    parameter  type             apb_req_t = logic,
    parameter  type             apb_rsp_t = logic,
    parameter  int unsigned     NumErrors = 2,                    // error event inputs
    localparam int unsigned     PaBits    = Cfg.pa_bits
) (
    input logic clk_i,
    input logic rst_ni,
    // APB
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    // Control
    output logic prefetch_enable_o,
    output logic scrub_enable_o,
    output logic ecc_correct_enable_o,
    output logic evict_notify_enable_o,
    output logic [23:0] scrub_interval_o,
    output logic [4:0] pf_streams_o,
    output logic [3:0] pf_degree_o,
    output logic [7:0] pf_distance_o,
    output logic [7:0] lr_window_o,
    output logic flush_start_o,  // one-cycle pulse
    output logic flush_invalidate_o,  // mode of the last flush started
    // Status
    input logic init_done_i,
    input logic flush_busy_i,
    // Error events
    input logic [NumErrors-1:0] err_valid_i,
    input logic [NumErrors-1:0][2:0] err_class_i,
    input logic [NumErrors-1:0][2:0] err_source_i,
    input logic [NumErrors-1:0][PaBits-1:0] err_addr_i,
    input logic [NumErrors-1:0][15:0] err_syndrome_i,
    output logic irq_o
);

  // REGISTER OFFSETS
  localparam logic [11:0] AddrCtrl = 12'h000;
  localparam logic [11:0] AddrStatus = 12'h004;
  localparam logic [11:0] AddrFlush = 12'h008;
  localparam logic [11:0] AddrErrStatus = 12'h010;
  localparam logic [11:0] AddrErrAddrLo = 12'h014;
  localparam logic [11:0] AddrErrAddrHi = 12'h018;
  localparam logic [11:0] AddrErrSyndrome = 12'h01C;
  localparam logic [11:0] AddrErrType = 12'h020;
  localparam logic [11:0] AddrCeCount = 12'h024;
  localparam logic [11:0] AddrScrubInterval = 12'h028;
  localparam logic [11:0] AddrPfCtrl = 12'h02C;
  localparam logic [11:0] AddrLrWindow = 12'h030;
  localparam logic [11:0] AddrConfig0 = 12'h040;
  localparam logic [11:0] AddrConfig1 = 12'h044;

  // ERROR CLASSES
  // Bit positions in ERR_STATUS and CTRL.IRQ_EN; codes 0 to 6 on err_class_i
  localparam int unsigned ErrCeData = 0;
  localparam int unsigned ErrUeData = 1;
  localparam int unsigned ErrCeTag = 2;
  localparam int unsigned ErrUeTag = 3;
  localparam int unsigned ErrBusRead = 4;
  localparam int unsigned ErrBusWrite = 5;
  localparam int unsigned ErrPoison = 6;
  localparam int unsigned ErrOverflow = 7;
  localparam int unsigned NumClasses = 8;

  // REGISTERS OF THE VARIANT
  // The L2 has no LR/SC, so LR_WINDOW is not in its map
  localparam bit HasLrWindow = (Cfg.variant == dz_pkg::DZ_VARIANT_L1);

  // RESET VALUES
  localparam logic [NumClasses-1:0] IrqEnableReset = NumClasses'(
      (1 << ErrUeData) | (1 << ErrUeTag) | (1 << ErrBusRead) | (1 << ErrBusWrite) |
      (1 << ErrPoison));
  localparam logic [23:0] ScrubIntervalReset = 24'd4096;
  localparam logic [3:0] PfDegreeReset = 4'd2;
  localparam logic [7:0] PfDistanceReset = 8'd4;
  localparam logic [7:0] LrWindowReset = 8'd16;
  localparam logic [4:0] PfStreamsReset = 5'(Cfg.pf_streams);

  // READ-ONLY CONFIGURATION
  localparam logic [31:0] Config0 = {
    7'd0,
    1'(Cfg.variant),
    2'd0,
    6'(Cfg.mshrs),
    4'($clog2(Cfg.line_bytes)),
    4'($clog2(Cfg.sets)),
    3'd0,
    5'(Cfg.ways)
  };
  localparam logic [31:0] Config1 = {
    18'd0, 6'(Cfg.pa_bits), 4'($clog2(Cfg.core_data_bits)), 4'($clog2(Cfg.ace_data_bits))
  };

  // APB DECODE
  logic        ready_q;
  logic        access;
  logic        write;
  logic        read;
  logic        mapped;
  logic [31:0] write_mask;
  logic [31:0] wdata;
  logic [31:0] rdata;

  // PPROT carries nothing this block checks
  logic        unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign write = access && apb_req_i.pwrite && mapped;
  assign read = access && !apb_req_i.pwrite;
  assign wdata = apb_req_i.pwdata;

  for (genvar lane = 0; lane < 4; lane++) begin : gen_write_mask
    assign write_mask[lane*8+:8] = {8{apb_req_i.pstrb[lane]}};
  end

  always_comb begin
    unique case (apb_req_i.paddr)
      AddrCtrl, AddrStatus, AddrFlush, AddrErrStatus, AddrErrAddrLo, AddrErrAddrHi,
      AddrErrSyndrome, AddrErrType, AddrCeCount, AddrScrubInterval, AddrPfCtrl, AddrConfig0,
      AddrConfig1:
      mapped = 1'b1;
      AddrLrWindow: mapped = HasLrWindow;
      default: mapped = 1'b0;
    endcase
  end

  // Not ready in reset, so no transfer completes while the registers are held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // CONTROL REGISTERS
  logic [31:0] ctrl_q;
  logic [31:0] ctrl_d;
  logic [31:0] scrub_interval_q;
  logic [31:0] pf_ctrl_q;
  logic [31:0] lr_window_q;
  logic        flush_invalidate_q;
  logic        flush_start_q;

  // CTRL fields
  localparam int unsigned CtrlPfEn = 1;
  localparam int unsigned CtrlScrubEn = 2;
  localparam int unsigned CtrlEccCorrEn = 3;
  localparam int unsigned CtrlEvictEn = 4;
  localparam int unsigned CtrlIrqEnLsb = 8;

  localparam logic [31:0] CtrlWritable = 32'h0000_FF1E;
  localparam logic [31:0] CtrlReset = (32'(IrqEnableReset) << CtrlIrqEnLsb) |
                                      (32'd1 << CtrlEccCorrEn) | (32'd1 << CtrlEvictEn);

  localparam logic [31:0] ScrubWritable = 32'h00FF_FFFF;
  localparam logic [31:0] PfWritable = 32'h00FF_0F1F;
  localparam logic [31:0] PfReset = {
    8'd0, PfDistanceReset, 4'd0, PfDegreeReset, 3'd0, PfStreamsReset
  };
  localparam logic [31:0] LrWritable = 32'h0000_00FF;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] byte_mask, logic [31:0] writable);
    logic [31:0] update;
    update = byte_mask & writable;
    return (old_value & ~update) | (new_value & update);
  endfunction

  assign ctrl_d = merge(ctrl_q, wdata, write_mask, CtrlWritable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q             <= CtrlReset;
      scrub_interval_q   <= 32'(ScrubIntervalReset);
      pf_ctrl_q          <= PfReset;
      lr_window_q        <= 32'(LrWindowReset);
      flush_invalidate_q <= 1'b0;
      flush_start_q      <= 1'b0;
    end else begin
      flush_start_q <= 1'b0;
      if (write) begin
        unique case (apb_req_i.paddr)
          AddrCtrl:     ctrl_q <= ctrl_d;
          AddrScrubInterval: begin
            scrub_interval_q <= merge(scrub_interval_q, wdata, write_mask, ScrubWritable);
          end
          AddrPfCtrl:   pf_ctrl_q <= merge(pf_ctrl_q, wdata, write_mask, PfWritable);
          AddrLrWindow: lr_window_q <= merge(lr_window_q, wdata, write_mask, LrWritable);
          // A start while a flush runs is ignored
          AddrFlush: begin
            if (apb_req_i.pstrb[0] && wdata[0] && !flush_busy_i) begin
              flush_start_q      <= 1'b1;
              flush_invalidate_q <= wdata[1];
            end
          end
          default:      ;
        endcase
      end
    end
  end

  assign prefetch_enable_o = ctrl_q[CtrlPfEn];
  assign scrub_enable_o = ctrl_q[CtrlScrubEn];
  assign ecc_correct_enable_o = ctrl_q[CtrlEccCorrEn];
  assign evict_notify_enable_o = ctrl_q[CtrlEvictEn];
  assign scrub_interval_o = scrub_interval_q[23:0];
  assign pf_streams_o = (pf_ctrl_q[4:0] > PfStreamsReset) ? PfStreamsReset : pf_ctrl_q[4:0];
  assign pf_degree_o = pf_ctrl_q[11:8];
  assign pf_distance_o = pf_ctrl_q[23:16];
  assign lr_window_o = lr_window_q[7:0];
  assign flush_start_o = flush_start_q;
  assign flush_invalidate_o = flush_invalidate_q;

  // ERROR LOG
  logic [         NumClasses-1:0] err_status_q;
  logic [         NumClasses-1:0] err_status_d;
  logic [         NumClasses-1:0] err_clear;
  logic [         NumClasses-1:0] err_set;
  logic                           log_valid_q;
  logic                           log_free;
  logic [             PaBits-1:0] log_addr_q;
  logic [                   15:0] log_syndrome_q;
  logic [                    2:0] log_class_q;
  logic [                    2:0] log_source_q;
  logic [          NumErrors-1:0] first_event;
  logic                           any_event;
  logic                           extra_events;
  logic [                   15:0] ce_count_q;
  logic [$clog2(NumErrors+1)-1:0] ce_events;
  logic [                   16:0] ce_sum;

  dz_find_first #(
      .N(NumErrors)
  ) u_first_event (
      .in_i    (err_valid_i),
      .onehot_o(first_event),
      .index_o (),
      .valid_o (any_event)
  );

  // A write that clears the last set status bit frees the log for an event in its own cycle
  assign log_free = !log_valid_q || (err_status_q & ~err_clear) == '0;

  // Events other than the one captured overflow the log
  assign extra_events = (err_valid_i & ~first_event) != '0;

  always_comb begin
    err_set   = '0;
    ce_events = '0;
    for (int unsigned index = 0; index < NumErrors; index++) begin
      if (err_valid_i[index]) begin
        err_set[err_class_i[index]] = 1'b1;
        if (err_class_i[index] == 3'(ErrCeData) || err_class_i[index] == 3'(ErrCeTag)) begin
          ce_events = ce_events + 1'b1;
        end
      end
    end
    if ((any_event && !log_free) || extra_events) begin
      err_set[ErrOverflow] = 1'b1;
    end
  end

  assign err_clear    = (write && apb_req_i.paddr == AddrErrStatus && apb_req_i.pstrb[0]) ?
                        wdata[NumClasses-1:0] : '0;
  assign err_status_d = (err_status_q & ~err_clear) | err_set;
  assign ce_sum = 17'(ce_count_q) + 17'(ce_events);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      log_valid_q  <= 1'b0;
      ce_count_q   <= '0;
    end else begin
      err_status_q <= err_status_d;

      // The log frees once every status bit is cleared
      if (any_event && log_free) begin
        log_valid_q <= 1'b1;
      end else if (err_status_d == '0) begin
        log_valid_q <= 1'b0;
      end

      // Any write clears the count; a count that reaches all ones stays there
      if (write && apb_req_i.paddr == AddrCeCount) begin
        ce_count_q <= '0;
      end else if (ce_sum[16]) begin
        ce_count_q <= '1;
      end else begin
        ce_count_q <= ce_sum[15:0];
      end
    end
  end

  // Log payload is data only; it is read only while log_valid_q is set
  always_ff @(posedge clk_i) begin
    if (any_event && log_free) begin
      for (int unsigned index = 0; index < NumErrors; index++) begin
        if (first_event[index]) begin
          log_addr_q     <= err_addr_i[index];
          log_syndrome_q <= err_syndrome_i[index];
          log_class_q    <= err_class_i[index];
          log_source_q   <= err_source_i[index];
        end
      end
    end
  end

  assign irq_o = |(err_status_q & ctrl_q[CtrlIrqEnLsb+:NumClasses]);

  // READ DATA
  logic [63:0] log_addr_wide;

  assign log_addr_wide = 64'(log_addr_q);

  always_comb begin
    rdata = '0;
    unique case (apb_req_i.paddr)
      AddrCtrl: rdata = ctrl_q;
      AddrStatus: rdata = {30'd0, flush_busy_i, init_done_i};
      AddrFlush: rdata = {30'd0, flush_invalidate_q, 1'b0};
      AddrErrStatus: rdata = 32'(err_status_q);
      AddrErrAddrLo: rdata = log_valid_q ? log_addr_wide[31:0] : '0;
      AddrErrAddrHi: rdata = log_valid_q ? log_addr_wide[63:32] : '0;
      AddrErrSyndrome: rdata = log_valid_q ? 32'(log_syndrome_q) : '0;
      AddrErrType: rdata = log_valid_q ? {log_valid_q, 24'd0, log_source_q, 1'b0, log_class_q} : '0;
      AddrCeCount: rdata = 32'(ce_count_q);
      AddrScrubInterval: rdata = scrub_interval_q;
      AddrPfCtrl: rdata = pf_ctrl_q;
      AddrLrWindow: rdata = lr_window_q;
      AddrConfig0: rdata = Config0;
      AddrConfig1: rdata = Config1;
      default: rdata = '0;
    endcase
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = ready_q;
    apb_rsp_o.prdata  = read ? rdata : '0;
    apb_rsp_o.pslverr = access && !mapped;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("dz_apb_regs: PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else $error("dz_apb_regs: setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
                   $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ))
  else $error("dz_apb_regs: request changed during wait states");

  for (genvar index = 0; index < NumErrors; index++) begin : gen_event_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     err_valid_i[index] |-> err_class_i[index] < 3'(ErrOverflow))
    else $error("dz_apb_regs: error event %0d has an illegal class", index);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   irq_o == |(err_status_q & ctrl_q[CtrlIrqEnLsb+:NumClasses]))
  else $error("dz_apb_regs: interrupt out of step with status");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_start_q |=> !flush_start_q)
  else $error("dz_apb_regs: flush start longer than one cycle");
`endif

endmodule
