// L2 acquire queue: new acquires from the L1s and acquires that wait for an MSHR, an eviction or a probe.
module dz_pipe_l2_replay #(
    parameter  dz_pkg::dz_cfg_t Cfg          = dz_pkg::DzL2Default,
    parameter  type             acq_t        = logic,
    parameter  int unsigned     ProbeEntries = 4,
    localparam int unsigned     Ports        = Cfg.inner_ports,
    localparam int unsigned     PortBits     = dz_pkg::dz_log2(Cfg.inner_ports),
    localparam int unsigned     Entries      = Cfg.replay_entries,
    localparam int unsigned     EntryBits    = dz_pkg::dz_log2(Cfg.replay_entries),
    localparam int unsigned     Mshrs        = Cfg.mshrs,
    localparam int unsigned     MshrBits     = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned     Evicts       = Cfg.evict_entries,
    localparam int unsigned     EvictBits    = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned     ProbeBits    = dz_pkg::dz_log2(ProbeEntries),
    localparam int unsigned     CoreTag      = Cfg.core_tag_bits,
    localparam int unsigned     PaBits       = Cfg.pa_bits,
    localparam int unsigned     WaitBits     = 5
) (
    input logic clk_i,
    input logic rst_ni,
    // Acquires from the inner ports
    input logic [Ports-1:0] acq_valid_i,
    output logic [Ports-1:0] acq_ready_o,
    input acq_t acq_i[Ports],
    // One acquire to the main pipe
    input logic [Ports-1:0] port_ok_i,  // the pipe may take an acquire of this L1
    output logic issue_valid_o,
    input logic issue_ready_i,
    output acq_t issue_acq_o,
    output logic [PortBits-1:0] issue_src_o,
    output logic [EntryBits-1:0] issue_idx_o,
    // Outcome from main-pipe stage 3
    input logic upd_valid_i,
    input logic [EntryBits-1:0] upd_idx_i,
    input logic upd_done_i,
    input logic [2:0] upd_cond_i,
    input logic [WaitBits-1:0] upd_wait_i,
    // Wake events and the resources behind them
    input logic mshr_done_valid_i,
    input logic [MshrBits-1:0] mshr_done_idx_i,
    input logic [Mshrs-1:0] mshr_valid_i,
    input logic mshr_wake_any_i,  // a fill install entered stage 0
    input logic mshr_avail_i,  // the MSHR file has a free entry
    input logic ev_done_valid_i,
    input logic [EvictBits-1:0] ev_done_idx_i,
    input logic [Evicts-1:0] ev_valid_i,
    input logic probe_done_valid_i,
    input logic [ProbeBits-1:0] probe_done_idx_i,
    input logic [ProbeEntries-1:0] probe_valid_i,
    input logic cbo_busy_i,  // a CBO is open
    input logic flush_busy_i,  // a whole-cache flush runs, which CBOs wait for
    input logic put_done_i,  // a Put left main-pipe stage 3
    output logic empty_o
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  // Wait conditions of the L2: the replay encodings, with the probe table in place of a way,
  // and a way of the set in an encoding of its own
  localparam logic [2:0] CondProbe = DZ_RQ_WAY;
  localparam logic [2:0] CondPut = 3'd5;
  localparam logic [2:0] CondWay = 3'd6;
  localparam logic [2:0] CondCbo = 3'd7;

  typedef enum logic [1:0] {
    ENT_FREE  = 2'd0,
    ENT_BUSY  = 2'd1,  // in the main pipe
    ENT_WAIT  = 2'd2,
    ENT_READY = 2'd3
  } ent_state_e;

  // NEW ACQUIRES
  // The winner of the round-robin over the L1s is registered, which keeps the arbiter off the
  // main pipe's stage-0 path.
  logic [   Ports-1:0] port_gnt;
  logic [PortBits-1:0] port_idx;
  logic                port_any;
  logic                new_valid_q;
  acq_t                new_acq_q;
  logic [PortBits-1:0] new_src_q;
  logic                new_take;
  logic                new_load;

  dz_rr_arb #(
      .N(Ports)
  ) u_port_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (acq_valid_i),
      .hold_i     (1'b0),
      .advance_i  (1'b1),
      .gnt_o      (port_gnt),
      .gnt_index_o(port_idx),
      .gnt_valid_o(port_any)
  );

  assign new_load = port_any && (!new_valid_q || new_take);

  for (genvar port = 0; port < Ports; port++) begin : gen_acq_ready
    assign acq_ready_o[port] = new_load && port_gnt[port];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q <= 1'b0;
      new_src_q   <= '0;
    end else if (new_load) begin
      new_valid_q <= 1'b1;
      new_src_q   <= port_idx;
    end else if (new_take) begin
      new_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_load) begin
      new_acq_q <= acq_i[port_idx];
    end
  end

  // ENTRIES
  // A waiting acquire keeps only the fields the main pipe reads (tag, opcode and address). The
  // whole request, with its line of write data, would need an SRAM macro and a registered read.
  ent_state_e                 state_q    [Entries];
  logic       [          2:0] cond_q     [Entries];
  logic       [ WaitBits-1:0] wait_q     [Entries];
  logic       [  CoreTag-1:0] tag_q      [Entries];
  dz_acq_op_e                 op_q       [Entries];
  logic       [   PaBits-1:0] addr_q     [Entries];
  logic       [ PortBits-1:0] src_q      [Entries];

  logic       [  Entries-1:0] free_vec;
  logic       [  Entries-1:0] ready_vec;
  logic       [  Entries-1:0] wake_vec;
  logic       [EntryBits-1:0] free_idx;
  logic                       free_any;
  logic       [EntryBits-1:0] ready_idx;
  logic                       ready_any;
  logic       [  Entries-1:0] token_q;  // woken for a free MSHR, outcome not yet back

  // FREE-MSHR WAKE-UPS
  // An install wakes one waiter for a free MSHR as it enters stage 0. Besides, while an MSHR
  // is free and no woken waiter is unresolved, the first waiter is woken, so a wake-up taken
  // by a request that did not allocate passes on to the next one.
  logic [Entries-1:0] any_wait;
  logic [Entries-1:0] any_pick;
  logic               any_pending;
  logic               token_out;
  logic               wake_any;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      any_wait[entry] = (state_q[entry] == ENT_WAIT) && (cond_q[entry] == DZ_RQ_ANY_MSHR);
    end
  end

  dz_find_first #(
      .N(Entries)
  ) u_any_pick (
      .in_i    (any_wait),
      .onehot_o(any_pick),
      .index_o (),
      .valid_o (any_pending)
  );

  assign token_out = token_q != '0;
  assign wake_any  = any_pending && (mshr_wake_any_i || (mshr_avail_i && !token_out));

  // WAY EVENTS
  // A way is released by a freed MSHR, a finished probe job or a finished eviction. The
  // decision to wait was made from lookups two cycles before the outcome arrives, so events
  // of those cycles count too.
  logic       way_event;
  logic [1:0] way_hist_q;

  assign way_event = mshr_done_valid_i || probe_done_valid_i || ev_done_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_hist_q <= '0;
    end else begin
      way_hist_q <= {way_hist_q[0], way_event};
    end
  end

  // A resource that is gone, or that completes now, never wakes its waiter: take it as ready.
  // The wait index is as wide as the largest table, so small tables leave its top bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cond_met(logic [2:0] cond, logic [WaitBits-1:0] index,
                                    dz_acq_op_e op);
    logic met;
    met = 1'b0;
    case (cond)
      DZ_RQ_READY:    met = 1'b1;
      DZ_RQ_MSHR: begin
        met = !mshr_valid_i[MshrBits'(index)] ||
              (mshr_done_valid_i && (mshr_done_idx_i == MshrBits'(index)));
      end
      DZ_RQ_ANY_MSHR: met = 1'b0;
      CondWay:        met = way_event || (way_hist_q != '0);
      DZ_RQ_EVICT: begin
        met = !ev_valid_i[EvictBits'(index)] ||
              (ev_done_valid_i && (ev_done_idx_i == EvictBits'(index)));
      end
      CondProbe: begin
        met = !probe_valid_i[ProbeBits'(index)] ||
              (probe_done_valid_i && (probe_done_idx_i == ProbeBits'(index)));
      end
      CondCbo: begin
        met = !cbo_busy_i && !(flush_busy_i && ((op == DZ_ACQ_CLEAN) || (op == DZ_ACQ_FLUSH) ||
                                                (op == DZ_ACQ_INVAL)));
      end
      CondPut:        met = put_done_i;
      default:        met = 1'b1;
    endcase
    return met;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_vec[entry]  = (state_q[entry] == ENT_FREE);
      ready_vec[entry] = (state_q[entry] == ENT_READY) && port_ok_i[src_q[entry]];
      wake_vec[entry]  = (state_q[entry] == ENT_WAIT) &&
          ((cond_q[entry] == DZ_RQ_ANY_MSHR) ? (wake_any && any_pick[entry]) :
          (cond_q[entry] == CondWay) ? way_event :
          cond_met(cond_q[entry], wait_q[entry], op_q[entry]));
    end
  end

  dz_find_first #(
      .N(Entries)
  ) u_free_pick (
      .in_i    (free_vec),
      .onehot_o(),
      .index_o (free_idx),
      .valid_o (free_any)
  );

  dz_find_first #(
      .N(Entries)
  ) u_ready_pick (
      .in_i    (ready_vec),
      .onehot_o(),
      .index_o (ready_idx),
      .valid_o (ready_any)
  );

  // ISSUE
  // Woken requests go first. A new request needs a free entry, which it keeps until the pipe
  // reports it done, so a request that has to wait never needs space later.
  logic issue_new;
  logic issue_old;

  assign issue_old     = ready_any;
  assign issue_new     = !ready_any && new_valid_q && free_any && port_ok_i[new_src_q];
  assign issue_valid_o = issue_old || issue_new;
  acq_t old_acq;

  always_comb begin
    old_acq      = '0;
    old_acq.tag  = tag_q[ready_idx];
    old_acq.op   = op_q[ready_idx];
    old_acq.addr = addr_q[ready_idx];
  end

  assign issue_acq_o   = issue_old ? old_acq : new_acq_q;
  assign issue_src_o   = issue_old ? src_q[ready_idx] : new_src_q;
  assign issue_idx_o   = issue_old ? ready_idx : free_idx;
  assign new_take      = issue_new && issue_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        state_q[entry] <= ENT_FREE;
        cond_q[entry]  <= DZ_RQ_READY;
        wait_q[entry]  <= '0;
        src_q[entry]   <= '0;
      end
      token_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (wake_vec[entry]) begin
          state_q[entry] <= ENT_READY;
          if (cond_q[entry] == DZ_RQ_ANY_MSHR) begin
            token_q[entry] <= 1'b1;
          end
        end
      end
      if (issue_valid_o && issue_ready_i) begin
        state_q[issue_idx_o] <= ENT_BUSY;
        if (issue_new) begin
          src_q[issue_idx_o] <= new_src_q;
        end
      end
      if (upd_valid_i) begin
        token_q[upd_idx_i] <= 1'b0;
        if (upd_done_i) begin
          state_q[upd_idx_i] <= ENT_FREE;
        end else if (cond_met(upd_cond_i, upd_wait_i, op_q[upd_idx_i])) begin
          state_q[upd_idx_i] <= ENT_READY;
        end else begin
          state_q[upd_idx_i] <= ENT_WAIT;
          cond_q[upd_idx_i]  <= upd_cond_i;
          wait_q[upd_idx_i]  <= upd_wait_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_new && issue_ready_i) begin
      tag_q[free_idx]  <= new_acq_q.tag;
      op_q[free_idx]   <= new_acq_q.op;
      addr_q[free_idx] <= new_acq_q.addr;
    end
  end

  assign empty_o = (free_vec == '1) && !new_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Mshrs <= (1 << WaitBits) && Evicts <= (1 << WaitBits) &&
            ProbeEntries <= (1 << WaitBits))
    else $fatal(1, "dz_pipe_l2_replay: wait index too narrow");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i |-> state_q[upd_idx_i] == ENT_BUSY)
  else $error("dz_pipe_l2_replay: outcome for an entry that is not in the pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o && issue_ready_i |-> (state_q[issue_idx_o] == ENT_FREE) ||
                   (state_q[issue_idx_o] == ENT_READY))
  else $error("dz_pipe_l2_replay: issue of an entry that is waiting or in the pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o && issue_ready_i |-> !(upd_valid_i && (upd_idx_i == issue_idx_o)))
  else $error("dz_pipe_l2_replay: entry issued in the cycle its outcome arrives");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_valid_o && !issue_ready_i && issue_new |=> new_valid_q)
  else $error("dz_pipe_l2_replay: new acquire lost while stalled");
`endif

endmodule
