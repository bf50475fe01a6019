// Core port front end: request routing, registered readies and response muxing.
module dz_pipe_core_if #(
    parameter  dz_pkg::dz_cfg_t Cfg        = dz_pkg::DzL1Default,
    parameter  type             core_req_t = logic,
    parameter  type             core_rsp_t = logic,
    parameter  type             ld_req_t   = logic,
    parameter  type             st_req_t   = logic,
    parameter  type             ld_rsp_t   = logic,
    parameter  type             st_rsp_t   = logic,
    localparam int unsigned     CoreTag    = Cfg.core_tag_bits,
    localparam int unsigned     PaBits     = Cfg.pa_bits,
    localparam int unsigned     LineAddr   = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     WordBits   = Cfg.core_data_bits
) (
    input logic clk_i,
    input logic rst_ni,
    input core_req_t core_req_i,
    output core_rsp_t core_rsp_o,
    input logic init_done_i,
    // Cacheable loads into the load pipe
    output logic lp_valid_o,
    output logic [CoreTag-1:0] lp_tag_o,
    output logic [PaBits-1:0] lp_addr_o,
    output logic [2:0] lp_size_o,
    input logic rq_lp_pending_i,  // a replayed load takes stage 0
    input logic rq_space_i,  // registered: room for every load in flight
    input logic ld_stop_i,  // registered: an urgent load has held the main pipe long
    output logic bubble_o,
    // Cacheable posted stores into the store-merge buffer
    output logic smb_valid_o,
    output logic [PaBits-1:0] smb_addr_o,
    output logic [2:0] smb_size_o,
    output logic [WordBits-1:0] smb_data_o,
    input logic smb_has_free_i,
    // LR, AMO and SC to the atomics unit
    output logic lr_valid_o,
    input logic lr_ready_i,
    output ld_req_t lr_req_o,
    output logic at_valid_o,
    input logic at_ready_i,
    output st_req_t at_req_o,
    input logic at_byp_valid_i,  // release SC to NC or device memory, after its ordering
    output logic at_byp_ready_o,
    input st_req_t at_byp_req_i,
    input logic at_busy_i,  // registered: an atomic is in flight
    input logic mt_busy_i,  // registered: a CBO or FENCE is in flight
    // CBO and FENCE to the maintenance engine
    output logic mt_valid_o,
    input logic mt_ready_i,
    output st_req_t mt_req_o,
    output logic zero_valid_o,  // CBO_ZERO waiting for the maintenance engine
    output logic [LineAddr-1:0] zero_line_o,
    // Uncached and device accesses
    output logic byp_ld_valid_o,
    input logic byp_ld_ready_i,
    output ld_req_t byp_ld_req_o,
    output logic byp_st_valid_o,
    input logic byp_st_ready_i,
    output st_req_t byp_st_req_o,
    output logic byp_resv_clear_o,  // NC or device LR or SC accepted
    // Responses
    input logic lp_rsp_valid_i,
    input ld_rsp_t lp_rsp_i,
    input logic byp_ld_rsp_valid_i,
    input ld_rsp_t byp_ld_rsp_i,
    input logic at_ld_rsp_valid_i,
    output logic at_ld_rsp_ready_o,
    input ld_rsp_t at_ld_rsp_i,
    input logic byp_st_rsp_valid_i,
    input st_rsp_t byp_st_rsp_i,
    input logic at_st_rsp_valid_i,
    output logic at_st_rsp_ready_o,
    input st_rsp_t at_st_rsp_i,
    input logic mt_st_rsp_valid_i,
    output logic mt_st_rsp_ready_o,
    input st_rsp_t mt_st_rsp_i
);

  import dz_pkg::*;

  // Bypass responses come one a cycle and cannot wait. The bubble is registered, so the loads
  // already in stages 0 to 2 answer after the first response is queued and block its pop, and
  // four responses wait when the pops start. The full flag ignores a pop of the same cycle, so
  // a fifth entry takes the push of that cycle.
  localparam int unsigned PipeAnswers = 3;  // load pipe answers after the bubble rises
  localparam int unsigned RspDepth = PipeAnswers + 2;
  localparam int unsigned RspCountBits = $clog2(RspDepth + 1);

  ld_req_t ld_req;
  st_req_t st_req;
  logic    ld_cacheable;
  logic    st_cacheable;

  assign ld_req       = core_req_i.ld;
  assign st_req       = core_req_i.st;
  assign ld_cacheable = (ld_req.mem == DZ_MEM_WB);
  assign st_cacheable = (st_req.mem == DZ_MEM_WB);

  // REQUEST SLOTS
  logic    lr_valid_q;
  ld_req_t lr_q;
  logic    op_valid_q;
  logic    op_to_mt_q;
  st_req_t op_q;
  logic    byp_ld_space;
  logic    byp_st_space;
  logic    ld_ready;
  logic    st_ready;
  logic    ld_fire;
  logic    st_fire;
  logic    bubble_q;

  logic    held_valid_q;
  ld_req_t held_q;
  logic    held_to_byp;
  logic    held_issue;
  logic    held_issue_pipe;
  logic    held_issue_byp;

  // No new load once an urgent one has held the main pipe long, so the hold ends once the loads
  // already waiting have passed and no stream of new loads keeps the cache's own work out
  assign ld_ready = init_done_i && !rq_lp_pending_i && rq_space_i && !bubble_q && !lr_valid_q &&
                    byp_ld_space && !at_busy_i && !op_valid_q && !held_valid_q && !ld_stop_i;
  // Younger stores wait for an atomic, CBO or fence, so none of them can overtake it
  assign st_ready = init_done_i && !op_valid_q && !lr_valid_q && !at_busy_i && !mt_busy_i &&
                    smb_has_free_i && byp_st_space && !held_valid_q;
  assign ld_fire = core_req_i.ld_valid && ld_ready;
  assign st_fire = core_req_i.st_valid && st_ready;

  // Loads
  logic ld_to_pipe;
  logic ld_to_lr;
  logic ld_to_byp;
  logic ld_to_held;
  logic ld_byp_held;
  logic st_writes_at;
  logic st_orders_byp;
  logic st_release_sc;
  logic st_uncached_at;

  // An AMO to NC or device memory is refused by the atomics unit. A release SC there waits in the
  // atomics unit for earlier stores and then enters the bypass queue.
  assign st_release_sc  = (st_req.op == DZ_ST_SC) && st_req.rl;
  assign st_uncached_at = !st_cacheable && (dz_st_op_amo(st_req.op) || st_release_sc);

  // A load taken with an AMO or SC is younger and must see its write, so it waits for the
  // atomic in the held slot. An NC or device load taken with a release SC there waits too, so
  // it enters the bypass queue behind the SC. An NC or device LR ends the reservation as it
  // enters the bypass queue, so it waits behind an AMO or SC as well, and an older SC still
  // finds the reservation live.
  assign st_writes_at  = core_req_i.st_valid && st_ready && st_cacheable &&
                         ((st_req.op == DZ_ST_SC) || dz_st_op_amo(st_req.op));
  assign st_orders_byp = core_req_i.st_valid && st_ready && !st_cacheable && st_release_sc;
  assign ld_byp_held   = st_orders_byp || ((ld_req.op == DZ_LD_LR) && st_writes_at);
  assign ld_to_byp     = ld_fire && !ld_cacheable && !ld_byp_held;
  assign ld_to_lr      = ld_fire && ld_cacheable && (ld_req.op == DZ_LD_LR);
  assign ld_to_held    = ld_fire && ((ld_cacheable && (ld_req.op == DZ_LD_LOAD) && st_writes_at) ||
                                     (!ld_cacheable && ld_byp_held));
  assign ld_to_pipe    = ld_fire && ld_cacheable && (ld_req.op == DZ_LD_LOAD) && !st_writes_at;

  // The held load takes the load pipe slot that new loads leave free while it waits
  assign held_to_byp     = held_q.mem != DZ_MEM_WB;
  assign held_issue_pipe = held_valid_q && !held_to_byp && init_done_i && !rq_lp_pending_i &&
                           rq_space_i && !bubble_q && !op_valid_q && !at_busy_i;
  assign held_issue_byp  = held_valid_q && held_to_byp && byp_ld_space && !op_valid_q &&
                           !at_busy_i;
  assign held_issue      = held_issue_pipe || held_issue_byp;

  assign lp_valid_o = ld_to_pipe || held_issue_pipe;
  assign lp_tag_o   = held_valid_q ? held_q.tag : ld_req.tag;
  assign lp_addr_o  = held_valid_q ? held_q.addr : ld_req.addr;
  assign lp_size_o  = held_valid_q ? held_q.size : ld_req.size;

  // Stores: FENCE and CBOs on any memory type go to the maintenance engine
  logic st_to_smb;
  logic st_to_byp;
  logic st_to_op;
  logic st_is_mt;

  assign st_is_mt = (st_req.op == DZ_ST_FENCE) || dz_st_op_cbo(st_req.op);
  assign st_to_smb = st_fire && st_cacheable && (st_req.op == DZ_ST_STORE);
  assign st_to_byp = st_fire && !st_cacheable && !st_is_mt && !st_uncached_at;
  assign st_to_op = st_fire && (st_is_mt || st_uncached_at ||
                                (st_cacheable && (st_req.op != DZ_ST_STORE)));

  // Every SC and an LR to another line end the reservation, whatever their memory type. The
  // atomics unit ends it for the SC that it passes to the bypass.
  assign byp_resv_clear_o = (st_to_byp && (st_req.op == DZ_ST_SC)) ||
                            (ld_to_byp && (ld_req.op == DZ_LD_LR)) ||
                            (held_issue_byp && (held_q.op == DZ_LD_LR));

  assign smb_valid_o = st_to_smb;
  assign smb_addr_o = st_req.addr;
  assign smb_size_o = st_req.size;
  assign smb_data_o = st_req.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_valid_q <= 1'b0;
      lr_q       <= '0;
      op_valid_q <= 1'b0;
      op_to_mt_q <= 1'b0;
      op_q       <= '0;
      held_valid_q <= 1'b0;
      held_q       <= '0;
    end else begin
      if (held_issue) begin
        held_valid_q <= 1'b0;
      end
      if (ld_to_held) begin
        held_valid_q <= 1'b1;
        held_q       <= ld_req;
      end
      if (lr_valid_o && lr_ready_i) begin
        lr_valid_q <= 1'b0;
      end
      if (ld_to_lr) begin
        lr_valid_q <= 1'b1;
        lr_q       <= ld_req;
      end
      if ((at_valid_o && at_ready_i) || (mt_valid_o && mt_ready_i)) begin
        op_valid_q <= 1'b0;
      end
      if (st_to_op) begin
        op_valid_q <= 1'b1;
        op_to_mt_q <= st_is_mt;
        op_q       <= st_req;
      end
    end
  end

  // An LR reads through the atomics unit, not the load pipe that holds loads behind a CBO_ZERO of
  // their line, so it waits for every CBO and fence taken before it
  assign lr_valid_o = lr_valid_q && !op_valid_q && !mt_busy_i;
  assign lr_req_o   = lr_q;
  assign at_valid_o = op_valid_q && !op_to_mt_q;
  assign at_req_o   = op_q;
  assign mt_valid_o = op_valid_q && op_to_mt_q;
  assign mt_req_o   = op_q;

  assign zero_valid_o = op_valid_q && op_to_mt_q && (op_q.op == DZ_ST_CBO_ZERO);
  assign zero_line_o  = op_q.addr[PaBits-1:PaBits-LineAddr];

  // Uncached requests enter the bypass queue directly, whose readies come from its registered
  // count. One queue for loads and stores keeps an NC load ahead of a younger NC store, and an NC
  // store is counted as pending for a fence from the cycle after its handshake.
  assign byp_ld_space   = byp_ld_ready_i;
  assign byp_st_space   = byp_st_ready_i;
  assign byp_ld_valid_o = ld_to_byp || held_issue_byp;
  assign byp_ld_req_o   = held_valid_q ? held_q : ld_req;
  assign byp_st_valid_o = st_to_byp || at_byp_valid_i;
  assign byp_st_req_o   = at_byp_valid_i ? at_byp_req_i : st_req;
  assign at_byp_ready_o = byp_st_space;

  // LOAD RESPONSES
  // The load pipe owns ld_rsp in its stage 3. Other responses queue, and while one waits the
  // front end inserts bubbles into load stage 0, which free a response slot three cycles later.
  logic                       byp_q_valid;
  logic                       byp_q_pop;
  ld_rsp_t                    byp_q_rsp;
  logic    [RspCountBits-1:0] byp_q_count;
  logic                       byp_q_space;

  dz_fifo #(
      .Depth(RspDepth),
      .T    (ld_rsp_t)
  ) u_ld_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (byp_ld_rsp_valid_i),
      .in_ready_o (byp_q_space),
      .in_data_i  (byp_ld_rsp_i),
      .out_valid_o(byp_q_valid),
      .out_ready_i(byp_q_pop),
      .out_data_o (byp_q_rsp),
      .count_o    (byp_q_count)
  );

  assign byp_q_pop         = byp_q_valid && !lp_rsp_valid_i;
  assign at_ld_rsp_ready_o = at_ld_rsp_valid_i && !lp_rsp_valid_i && !byp_q_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_q <= 1'b0;
    end else begin
      bubble_q <= (byp_q_count != '0) || byp_ld_rsp_valid_i || at_ld_rsp_valid_i;
    end
  end

  assign bubble_o = bubble_q;

  always_comb begin
    core_rsp_o              = '0;
    core_rsp_o.ld_ready     = ld_ready;
    core_rsp_o.st_ready     = st_ready;
    core_rsp_o.ld_rsp_valid = lp_rsp_valid_i || byp_q_valid || at_ld_rsp_valid_i;
    if (lp_rsp_valid_i) begin
      core_rsp_o.ld_rsp = lp_rsp_i;
    end else if (byp_q_valid) begin
      core_rsp_o.ld_rsp = byp_q_rsp;
    end else begin
      core_rsp_o.ld_rsp = at_ld_rsp_i;
    end

    // Store responses: the bypass has no backpressure, the others hold until taken
    core_rsp_o.st_rsp_valid = byp_st_rsp_valid_i || at_st_rsp_valid_i || mt_st_rsp_valid_i;
    if (byp_st_rsp_valid_i) begin
      core_rsp_o.st_rsp = byp_st_rsp_i;
    end else if (at_st_rsp_valid_i) begin
      core_rsp_o.st_rsp = at_st_rsp_i;
    end else begin
      core_rsp_o.st_rsp = mt_st_rsp_i;
    end
  end

  assign at_st_rsp_ready_o = at_st_rsp_valid_i && !byp_st_rsp_valid_i;
  assign mt_st_rsp_ready_o = mt_st_rsp_valid_i && !byp_st_rsp_valid_i && !at_st_rsp_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) byp_ld_rsp_valid_i |-> byp_q_space)
  else $error("dz_pipe_core_if: load response queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) byp_q_space)
  else $error("dz_pipe_core_if: load response queue full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_rsp_valid_i |-> int'(byp_q_count) <= PipeAnswers)
  else $error("dz_pipe_core_if: load pipe answered in a cycle with too many responses waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lp_rsp_valid_i && $past(bubble_q, 3)))
  else $error("dz_pipe_core_if: load pipe answered in a bubble slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_stop_i |-> !ld_fire)
  else $error("dz_pipe_core_if: new load taken under a long load hold");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ld_to_pipe && held_valid_q))
  else $error("dz_pipe_core_if: new load issued past a held one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ld_to_held |=> op_valid_q)
  else $error("dz_pipe_core_if: load held without an atomic to wait for");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(at_byp_valid_i && st_to_byp))
  else $error("dz_pipe_core_if: core store and atomics unit both entered the bypass");

  assert property (@(posedge clk_i) disable iff (!rst_ni) at_byp_valid_i |-> at_busy_i)
  else $error("dz_pipe_core_if: atomics unit passed an SC to the bypass while idle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   at_byp_valid_i |-> (at_byp_req_i.op == DZ_ST_SC) && (at_byp_req_i.mem != DZ_MEM_WB))
  else $error("dz_pipe_core_if: atomics unit passed something other than an NC or device SC");
`endif

endmodule
