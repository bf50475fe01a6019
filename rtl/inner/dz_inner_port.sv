// One L1's acquire and grant channels and its table of grants not yet acknowledged.
module dz_inner_port #(
    parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default,
    parameter type acq_t = logic,
    parameter type gnt_t = logic,
    parameter int unsigned Port = 0,  // index of this L1
    parameter int unsigned AcqDepth = 2,
    parameter int unsigned GntDepth = 2,
    parameter int unsigned UnackedDepth = 8,
    parameter int unsigned TrackReserve = 4,  // grants the main pipe may have in flight
    localparam int unsigned PortBits = dz_pkg::dz_log2(Cfg.inner_ports),
    localparam int unsigned LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned LineBits = dz_pkg::dz_line_bits(Cfg),
    localparam int unsigned TagBits = Cfg.core_tag_bits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,  // initialization sweep done
    // Acquire channel from the L1
    input logic acq_valid_i,
    output logic acq_ready_o,
    input acq_t acq_i,
    // Acquires to the main pipe
    output logic req_valid_o,
    input logic req_ready_i,
    output acq_t req_o,
    output logic [PortBits-1:0] req_src_o,
    // NC and device acquires, which leave the acquire stream here
    output logic uc_valid_o,
    input logic uc_ready_i,
    // Grants from the main pipe and the data read path, one whole line each
    input logic gnt_in_valid_i,
    output logic gnt_in_ready_o,
    input logic [TagBits-1:0] gnt_in_tag_i,
    input dz_pkg::dz_gnt_op_e gnt_in_op_i,
    input dz_pkg::dz_grant_e gnt_in_grant_i,
    input dz_pkg::dz_err_e gnt_in_err_i,
    input logic gnt_in_exokay_i,
    input logic gnt_in_track_i,  // the L1 will acknowledge it
    input logic [LineBits-1:0] gnt_in_data_i,  // line, or the word in bits 0 up
    output logic gnt_done_o,  // last beat of a grant from the main pipe sent
    // One-beat grants of NC and device acquires
    input logic uc_gnt_valid_i,
    output logic uc_gnt_ready_o,
    input logic [TagBits-1:0] uc_gnt_tag_i,
    input dz_pkg::dz_gnt_op_e uc_gnt_op_i,
    input dz_pkg::dz_err_e uc_gnt_err_i,
    input logic uc_gnt_exokay_i,
    input logic [Cfg.core_data_bits-1:0] uc_gnt_data_i,
    // Grant channel to the L1, always accepted
    output logic gnt_valid_o,
    output gnt_t gnt_o,
    input logic gnt_ack_i,
    // Grant decisions from main-pipe stage 3
    input logic track_valid_i,
    input logic [LineAddrBits-1:0] track_line_i,
    output logic track_ready_o,
    // Granted lines not yet acknowledged
    input logic [LineAddrBits-1:0] lk_line_i,
    output logic lk_hit_o,
    output logic [UnackedDepth-1:0] unacked_valid_o,
    output logic [LineAddrBits-1:0] unacked_line_o[UnackedDepth]
);

  import dz_pkg::*;

  localparam int unsigned CoreBits = Cfg.core_data_bits;
  localparam int unsigned Beats = dz_banks(Cfg);
  localparam int unsigned BeatBits = dz_bank_bits(Cfg);
  localparam int unsigned UnackedBits = dz_log2(UnackedDepth);
  localparam int unsigned UnackedCountBits = $clog2(UnackedDepth + 1);

  typedef logic [UnackedBits-1:0] unacked_ptr_t;
  typedef logic [UnackedCountBits-1:0] unacked_count_t;

  typedef struct packed {
    logic [TagBits-1:0]  tag;
    dz_gnt_op_e          op;
    dz_grant_e           grant;
    dz_err_e             err;
    logic                exokay;
    logic                track;
    logic [LineBits-1:0] data;
  } grant_entry_t;

  function automatic unacked_ptr_t unacked_next(unacked_ptr_t ptr);
    return (int'(ptr) == UnackedDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // PORT ENABLE
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // ACQUIRE QUEUE
  logic acq_fifo_ready;
  logic head_valid;
  logic head_ready;
  logic head_uc;

  dz_fifo #(
      .Depth(AcqDepth),
      .T    (acq_t)
  ) u_acq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (acq_valid_i && enable_q),
      .in_ready_o (acq_fifo_ready),
      .in_data_i  (acq_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (req_o),
      .count_o    ()
  );

  // NC and device acquires go to the bypass and never reach the main pipe
  assign head_uc     = (req_o.op == DZ_ACQ_UC_READ) || (req_o.op == DZ_ACQ_UC_WRITE);
  assign req_valid_o = head_valid && !head_uc;
  assign uc_valid_o  = head_valid && head_uc;
  assign head_ready  = head_uc ? uc_ready_i : req_ready_i;

  assign acq_ready_o = acq_fifo_ready && enable_q;
  assign req_src_o   = PortBits'(Port);

  // GRANT QUEUE AND BEATS
  // The head entry is sent straight from the queue, one beat a cycle, so a grant handed over
  // in cycle t shows its first beat in cycle t+1. An uncached grant goes between two line
  // grants and delays the next one by a cycle.
  grant_entry_t                gnt_in_entry;
  grant_entry_t                gnt_head;
  logic                        gnt_head_valid;
  logic                        gnt_pop;
  logic                        gnt_last;
  logic         [BeatBits-1:0] beat_q;
  logic                        uc_sel;

  assign gnt_in_entry = '{
          tag: gnt_in_tag_i,
          op: gnt_in_op_i,
          grant: gnt_in_grant_i,
          err: gnt_in_err_i,
          exokay: gnt_in_exokay_i,
          track: gnt_in_track_i,
          data: gnt_in_data_i
      };

  dz_fifo #(
      .Depth(GntDepth),
      .T    (grant_entry_t)
  ) u_gnt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (gnt_in_valid_i),
      .in_ready_o (gnt_in_ready_o),
      .in_data_i  (gnt_in_entry),
      .out_valid_o(gnt_head_valid),
      .out_ready_i(gnt_pop),
      .out_data_o (gnt_head),
      .count_o    ()
  );

  // Only line grants have more than one beat
  assign gnt_last = (gnt_head.op != DZ_GNT_DATA) || (int'(beat_q) == Beats - 1);
  assign uc_sel   = uc_gnt_valid_i && (beat_q == '0);
  assign gnt_pop  = gnt_head_valid && gnt_last && !uc_sel;

  assign uc_gnt_ready_o = uc_sel;
  assign gnt_done_o     = gnt_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (gnt_head_valid && !uc_sel) begin
      beat_q <= gnt_last ? '0 : beat_q + 1'b1;
    end
  end

  always_comb begin
    gnt_o = '0;
    gnt_o.tag = gnt_head.tag;
    gnt_o.op = gnt_head.op;
    gnt_o.grant = gnt_head.grant;
    gnt_o.err = gnt_head.err;
    gnt_o.exokay = gnt_head.exokay;
    gnt_o.last = gnt_last;
    gnt_o.data   = (gnt_head.op == DZ_GNT_DATA) ? gnt_head.data[beat_q*CoreBits+:CoreBits] :
        gnt_head.data[CoreBits-1:0];
    if (uc_sel) begin
      gnt_o.tag    = uc_gnt_tag_i;
      gnt_o.op     = uc_gnt_op_i;
      gnt_o.grant  = DZ_GRANT_SHARED;
      gnt_o.err    = uc_gnt_err_i;
      gnt_o.exokay = uc_gnt_exokay_i;
      gnt_o.last   = 1'b1;
      gnt_o.data   = uc_gnt_data_i;
    end
  end

  assign gnt_valid_o = gnt_head_valid || uc_sel;

  // UNACKNOWLEDGED GRANTS
  // Acknowledges come in the order of the grants' last beats, which is the order of the
  // decisions, so the table is a queue that a content match can search.
  logic           [UnackedDepth-1:0] unacked_valid_q;
  logic           [LineAddrBits-1:0] unacked_line_q  [UnackedDepth];
  unacked_ptr_t                      unacked_wr_q;
  unacked_ptr_t                      unacked_rd_q;
  unacked_count_t                    unacked_count_q;
  unacked_count_t                    unacked_count_d;
  logic                              track_ready_q;
  logic                              ack_pop;

  assign ack_pop = gnt_ack_i && unacked_valid_q[unacked_rd_q];
  assign unacked_count_d = unacked_count_q + unacked_count_t'(track_valid_i) -
      unacked_count_t'(ack_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unacked_valid_q <= '0;
      unacked_wr_q    <= '0;
      unacked_rd_q    <= '0;
      unacked_count_q <= '0;
      track_ready_q   <= 1'b0;
    end else begin
      if (ack_pop) begin
        unacked_valid_q[unacked_rd_q] <= 1'b0;
        unacked_rd_q                  <= unacked_next(unacked_rd_q);
      end
      if (track_valid_i) begin
        unacked_valid_q[unacked_wr_q] <= 1'b1;
        unacked_wr_q                  <= unacked_next(unacked_wr_q);
      end
      unacked_count_q <= unacked_count_d;
      track_ready_q   <= enable_q && (int'(unacked_count_d) + TrackReserve <= UnackedDepth);
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_valid_i) begin
      unacked_line_q[unacked_wr_q] <= track_line_i;
    end
  end

  assign track_ready_o = track_ready_q;

  always_comb begin
    lk_hit_o = 1'b0;
    for (int unsigned entry = 0; entry < UnackedDepth; entry++) begin
      lk_hit_o |= unacked_valid_q[entry] && (unacked_line_q[entry] == lk_line_i);
    end
  end

  assign unacked_valid_o = unacked_valid_q;
  assign unacked_line_o  = unacked_line_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Tracked grants whose last beat has left and that wait for their acknowledge
  unacked_count_t sent_unacked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_unacked_q <= '0;
    end else begin
      sent_unacked_q <= sent_unacked_q + unacked_count_t'(gnt_pop && gnt_head.track) -
          unacked_count_t'(gnt_ack_i);
    end
  end

  initial begin
    assert (Port < Cfg.inner_ports)
    else $fatal(1, "dz_inner_port: Port out of range");
    assert (TrackReserve >= 1 && TrackReserve <= UnackedDepth)
    else $fatal(1, "dz_inner_port: TrackReserve must be 1 to UnackedDepth");
    assert (Cfg.core_data_bits <= dz_line_bits(Cfg))
    else $fatal(1, "dz_inner_port: core word wider than a line");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_q |-> !acq_ready_o)
  else $error("dz_inner_port: acquire ready before the port is enabled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   uc_valid_o && !uc_ready_i |=> uc_valid_o && $stable(
      req_o
  ))
  else $error("dz_inner_port: uncached acquire changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("dz_inner_port: acquire to the main pipe changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_in_valid_i |-> gnt_in_ready_o)
  else $error("dz_inner_port: grant handed over while the grant queue is full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   track_valid_i |-> int'(unacked_count_q) < UnackedDepth)
  else $error("dz_inner_port: grant decision with the unacknowledged table full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_ack_i |-> sent_unacked_q != '0)
  else $error("dz_inner_port: acknowledge without a tracked grant whose last beat has left");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_unacked_q <= unacked_count_q)
  else $error("dz_inner_port: more tracked grants sent than decided");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gnt_valid_o && !uc_sel && !gnt_last |=> gnt_valid_o && !uc_sel && $stable(
      gnt_head.tag
  ) && int'(beat_q) > 0)
  else $error("dz_inner_port: line grant interrupted between beats");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   unacked_count_q == unacked_count_t'($countones(
      unacked_valid_q
  )))
  else $error("dz_inner_port: unacknowledged count out of step with the table");
`endif

endmodule
