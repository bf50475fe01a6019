// NC and device acquires of every L1 through the ACE bypass, answered on each L1's grant channel.
module dz_inner_uncached #(
    parameter  dz_pkg::dz_cfg_t Cfg      = dz_pkg::DzL2Default,
    parameter  type             acq_t    = logic,
    parameter  type             ld_req_t = logic,
    parameter  type             st_req_t = logic,
    parameter  type             ld_rsp_t = logic,
    parameter  type             st_rsp_t = logic,
    parameter  int unsigned     Depth    = 2,  // acquires in flight per L1
    localparam int unsigned     Ports    = Cfg.inner_ports,
    localparam int unsigned     PortBits = dz_pkg::dz_log2(Cfg.inner_ports),
    localparam int unsigned     TagBits  = Cfg.core_tag_bits,
    localparam int unsigned     CoreBits = Cfg.core_data_bits
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Acquires from the inner ports
    input  logic               [   Ports-1:0] acq_valid_i,
    output logic               [   Ports-1:0] acq_ready_o,
    input  acq_t                              acq_i        [Ports],
    // Bypass requests, the source L1 above the L1's tag
    output logic                              ld_valid_o,
    input  logic                              ld_ready_i,
    output ld_req_t                           ld_req_o,
    output logic                              st_valid_o,
    input  logic                              st_ready_i,
    output st_req_t                           st_req_o,
    // Bypass responses, every store answered
    input  logic                              ld_rsp_valid_i,
    input  ld_rsp_t                           ld_rsp_i,
    input  logic                              st_rsp_valid_i,
    input  st_rsp_t                           st_rsp_i,
    // Grants to the inner ports
    output logic               [   Ports-1:0] gnt_valid_o,
    input  logic               [   Ports-1:0] gnt_ready_i,
    output logic               [ TagBits-1:0] gnt_tag_o    [Ports],
    output dz_pkg::dz_gnt_op_e                gnt_op_o     [Ports],
    output dz_pkg::dz_err_e                   gnt_err_o    [Ports],
    output logic               [   Ports-1:0] gnt_exokay_o,
    output logic               [CoreBits-1:0] gnt_data_o   [Ports]
);

  import dz_pkg::*;

  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef struct packed {
    logic [TagBits-1:0]  tag;
    dz_gnt_op_e          op;
    dz_err_e             err;
    logic                exokay;
    logic [CoreBits-1:0] data;
  } grant_entry_t;

  // ISSUE
  // One acquire a cycle, round robin over the L1s that have room for its grant. The bypass
  // readies are registered, so the winner is always taken.
  logic [Ports-1:0] room;
  logic [Ports-1:0] eligible;
  logic [Ports-1:0] pick;
  logic [PortBits-1:0] pick_idx;
  logic pick_valid;
  acq_t pick_acq;
  logic pick_write;
  dz_mem_e pick_mem;

  for (genvar port = 0; port < Ports; port++) begin : gen_eligible
    assign eligible[port] = acq_valid_i[port] && room[port] &&
                            ((acq_i[port].op == DZ_ACQ_UC_WRITE) ? st_ready_i : ld_ready_i);
  end

  dz_rr_arb #(
      .N(Ports)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eligible),
      .hold_i     (1'b0),
      .advance_i  (1'b1),
      .gnt_o      (pick),
      .gnt_index_o(pick_idx),
      .gnt_valid_o(pick_valid)
  );

  assign acq_ready_o = pick;
  assign pick_acq    = acq_i[pick_idx];
  assign pick_write  = pick_acq.op == DZ_ACQ_UC_WRITE;
  assign pick_mem    = (pick_acq.mem == DZ_MEM_DEVICE) ? DZ_MEM_DEVICE : DZ_MEM_NC;

  always_comb begin
    ld_req_o       = '0;
    ld_req_o.tag   = {pick_idx, pick_acq.tag};
    ld_req_o.op    = pick_acq.lock ? DZ_LD_LR : DZ_LD_LOAD;
    ld_req_o.addr  = pick_acq.addr;
    ld_req_o.size  = pick_acq.size;
    ld_req_o.mem   = pick_mem;
    ld_req_o.order = pick_acq.order;

    st_req_o       = '0;
    st_req_o.tag   = {pick_idx, pick_acq.tag};
    st_req_o.op    = pick_acq.lock ? DZ_ST_SC : DZ_ST_STORE;
    st_req_o.addr  = pick_acq.addr;
    st_req_o.size  = pick_acq.size;
    st_req_o.data  = pick_acq.data;
    st_req_o.mem   = pick_mem;
    st_req_o.order = pick_acq.order;
  end

  assign ld_valid_o = pick_valid && !pick_write;
  assign st_valid_o = pick_valid && pick_write;

  // RESPONSES
  // Each L1 has a read and a write grant queue as deep as its acquires in flight, so a response
  // of the bypass, which cannot wait, always finds room.
  logic [PortBits-1:0] ld_port;
  logic [PortBits-1:0] st_port;
  grant_entry_t        ld_entry;
  grant_entry_t        st_entry;

  assign ld_port = ld_rsp_i.tag[TagBits+:PortBits];
  assign st_port = st_rsp_i.tag[TagBits+:PortBits];

  always_comb begin
    ld_entry        = '0;
    ld_entry.tag    = ld_rsp_i.tag[TagBits-1:0];
    ld_entry.op     = DZ_GNT_UDATA;
    ld_entry.err    = ld_rsp_i.err;
    ld_entry.data   = ld_rsp_i.data;

    // An SC that succeeded is answered 0, every other store 1
    st_entry        = '0;
    st_entry.tag    = st_rsp_i.tag[TagBits-1:0];
    st_entry.op     = DZ_GNT_ACK;
    st_entry.err    = st_rsp_i.err;
    st_entry.exokay = !st_rsp_i.data[0];
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_port
    logic                 rd_valid;
    logic                 rd_ready;
    grant_entry_t         rd_head;
    logic                 wr_valid;
    logic                 wr_ready;
    grant_entry_t         wr_head;
    logic                 rd_push_ok;
    logic                 wr_push_ok;
    logic                 out_pop;
    grant_entry_t         out_head;
    logic [CountBits-1:0] open_q;

    dz_fifo #(
        .Depth(Depth),
        .T    (grant_entry_t)
    ) u_rd_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (ld_rsp_valid_i && (ld_port == PortBits'(port))),
        .in_ready_o (rd_push_ok),
        .in_data_i  (ld_entry),
        .out_valid_o(rd_valid),
        .out_ready_i(rd_ready),
        .out_data_o (rd_head),
        .count_o    ()
    );

    dz_fifo #(
        .Depth(Depth),
        .T    (grant_entry_t)
    ) u_wr_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (st_rsp_valid_i && (st_port == PortBits'(port))),
        .in_ready_o (wr_push_ok),
        .in_data_i  (st_entry),
        .out_valid_o(wr_valid),
        .out_ready_i(wr_ready),
        .out_data_o (wr_head),
        .count_o    ()
    );

    // Read grants first: the two kinds are not ordered against each other
    assign out_head = rd_valid ? rd_head : wr_head;
    assign out_pop  = gnt_valid_o[port] && gnt_ready_i[port];
    assign rd_ready = out_pop && rd_valid;
    assign wr_ready = out_pop && !rd_valid;

    assign gnt_valid_o[port]  = rd_valid || wr_valid;
    assign gnt_tag_o[port]    = out_head.tag;
    assign gnt_op_o[port]     = out_head.op;
    assign gnt_err_o[port]    = out_head.err;
    assign gnt_exokay_o[port] = out_head.exokay;
    assign gnt_data_o[port]   = out_head.data;

    // Acquires taken and not yet granted
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= '0;
      end else begin
        open_q <= open_q + CountBits'(pick[port]) - CountBits'(out_pop);
      end
    end

    assign room[port] = int'(open_q) < Depth;

    // ASSERTIONS
`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ld_rsp_valid_i && (ld_port == PortBits'(port)) |-> rd_push_ok)
    else $error("dz_inner_uncached: read grant queue of L1 %0d full", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     st_rsp_valid_i && (st_port == PortBits'(port)) |-> wr_push_ok)
    else $error("dz_inner_uncached: write grant queue of L1 %0d full", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni) out_pop |-> open_q != '0)
    else $error("dz_inner_uncached: grant to L1 %0d without an open acquire", port);
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "dz_inner_uncached: Depth must be at least 1");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick))
  else $error("dz_inner_uncached: two acquires taken in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_valid |-> pick_acq.op inside {DZ_ACQ_UC_READ, DZ_ACQ_UC_WRITE})
  else $error("dz_inner_uncached: cached acquire on the uncached path");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (acq_ready_o & ~acq_valid_i) == '0)
  else $error("dz_inner_uncached: acquire taken that was not offered");
`endif

endmodule
