// Victim lines on their way out as WriteBack, WriteClean or Evict.
module dz_evict_buffer #(
    parameter  dz_pkg::dz_cfg_t Cfg          = dz_pkg::DzL1Default,
    localparam int unsigned     Entries      = Cfg.evict_entries,
    localparam int unsigned     IdxBits      = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned     CountBits    = $clog2(Cfg.evict_entries + 1),
    localparam int unsigned     LineAddrBits = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     LineBits     = dz_pkg::dz_line_bits(Cfg),
    localparam int unsigned     PoisonBits   = LineBits / 64,
    localparam int unsigned     AceBits      = Cfg.ace_data_bits,
    localparam int unsigned     StrbBits     = AceBits / 8,
    localparam int unsigned     PipeSnoops   = 3,
    localparam int unsigned     QueueSnoops  = Cfg.snoop_entries + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic evict_notify_i,  // clean victims send Evict
    // Allocation (main-pipe stage 3)
    input logic alloc_valid_i,
    input logic [LineAddrBits-1:0] alloc_line_i,
    input dz_pkg::dz_state_e alloc_state_i,
    input dz_evict_pkg::dz_evict_op_e alloc_op_i,
    input logic [LineBits-1:0] alloc_data_i,
    input logic [PoisonBits-1:0] alloc_poison_i,
    input logic alloc_keep_i,
    output logic [IdxBits-1:0] alloc_idx_o,
    output logic [CountBits-1:0] free_count_o,
    // Lookup (main-pipe stage 1)
    input logic [LineAddrBits-1:0] lk_line_i,
    output logic lk_hit_o,
    output logic [IdxBits-1:0] lk_idx_o,
    output dz_pkg::dz_state_e lk_state_o,
    output logic lk_committed_o,
    output logic [Entries-1:0] ent_valid_o,
    output logic [Entries-1:0][LineAddrBits-1:0] ent_line_o,
    output logic [Entries-1:0] ent_keep_o,  // WriteClean: the line stays in the array
    // Snoop update (main-pipe stage 3)
    input logic snp_valid_i,
    input logic [IdxBits-1:0] snp_idx_i,
    input dz_evict_pkg::dz_evict_snp_e snp_cmd_i,
    output logic [LineBits-1:0] snp_data_o,
    output logic [PoisonBits-1:0] snp_poison_o,
    // Snoops in main-pipe stages 1 to 3
    input logic [PipeSnoops-1:0] pipe_snoop_valid_i,
    input logic [PipeSnoops-1:0][LineAddrBits-1:0] pipe_snoop_line_i,
    // Snoops from AC handshake until CR handshake
    input logic [QueueSnoops-1:0] queue_snoop_valid_i,
    input logic [QueueSnoops-1:0][LineAddrBits-1:0] queue_snoop_line_i,
    input logic [QueueSnoops-1:0] queue_snoop_decided_i,  // answer known, CR turn awaited
    // Line whose newly arriving snoops the snoop queue holds back
    output logic hold_valid_o,
    output logic [LineAddrBits-1:0] hold_line_o,
    // AW, offered only while AC is closed
    output logic ac_stall_o,
    output logic aw_valid_o,
    input logic aw_ready_i,
    output logic [IdxBits-1:0] aw_idx_o,
    output logic [LineAddrBits-1:0] aw_line_o,
    output dz_evict_pkg::dz_evict_op_e aw_op_o,
    output logic aw_unique_o,
    // W
    output logic w_valid_o,
    input logic w_ready_i,
    output logic [AceBits-1:0] w_data_o,
    output logic [StrbBits-1:0] w_strb_o,
    output logic w_last_o,
    // B
    input logic b_valid_i,
    input logic [IdxBits-1:0] b_idx_i,
    input logic [1:0] b_resp_i,
    // Completion
    output logic done_valid_o,
    output logic [IdxBits-1:0] done_idx_o,
    output logic [LineAddrBits-1:0] done_line_o,
    output dz_evict_pkg::dz_evict_op_e done_op_o,
    output logic done_err_o,
    output logic done_cancel_o  // freed without a write
);

  import dz_pkg::*;
  import dz_evict_pkg::*;

  localparam int unsigned Beats = dz_beats(Cfg);
  localparam int unsigned BeatCountBits = dz_beat_bits(Cfg);
  localparam int unsigned BeatPoisonBits = AceBits / 64;

  // ENTRY STATE
  logic [Entries-1:0] valid_q;  // occupied, including entries retiring
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] retire_q;  // finished, completion not yet reported
  logic [Entries-1:0] live;
  logic [Entries-1:0][LineAddrBits-1:0] line_q;
  dz_state_e [Entries-1:0] state_q;
  dz_evict_op_e [Entries-1:0] op_q;
  logic [Entries-1:0] keep_q;
  logic [Entries-1:0] committed_q;  // AW taken by the ACE master
  logic [Entries-1:0] w_done_q;
  logic [Entries-1:0] err_q;
  logic [Entries-1:0] cancel_q;
  logic [Entries-1:0][LineBits-1:0] data_q;
  logic [Entries-1:0][PoisonBits-1:0] poison_q;

  logic [IdxBits-1:0] free_idx_q;
  logic [CountBits-1:0] free_count_q;

  assign live = valid_q & ~retire_q;

  // ALLOCATION
  // A clean victim is dropped here when Evict notifications are off.
  logic alloc;
  assign alloc = alloc_valid_i && (evict_notify_i || (alloc_op_i != DZ_EVICT_EVICT));

  // SNOOP UPDATE
  logic snp_drop;  // the update leaves nothing to write
  assign snp_drop = (snp_cmd_i == DZ_EVICT_SNP_CANCEL)
                 || (((snp_cmd_i == DZ_EVICT_SNP_TO_CLEAN)
                 || (snp_cmd_i == DZ_EVICT_SNP_TO_SHARED_CLEAN))
                 && (keep_q[snp_idx_i] || !evict_notify_i));

  // COMMIT
  logic [Entries-1:0] snoop_block;
  logic [Entries-1:0] snoop_open;  // a blocking snoop of the line is not decided yet
  logic [Entries-1:0] aw_candidate;
  logic [IdxBits-1:0] aw_grant_idx;
  logic               aw_grant_valid;
  logic               aw_slot_free;
  logic               aw_load;
  logic               aw_fire;
  logic               aw_valid_q;
  logic               aw_valid_d;
  logic [IdxBits-1:0] aw_idx_q;
  logic               aw_go_q;
  logic               aw_go_d;
  logic               aw_drop;
  logic               w_idle;  // no earlier write owes W beats
  logic               w_idle_next;

  // AW also waits while a snoop to the line has no CR handshake yet. The snoop may have been
  // answered from this entry, or from the array copy that became this victim, and an earlier AW
  // would reach the interconnect ahead of a CR that still reports the line as held.
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_block
    logic [PipeSnoops-1:0] stage_match;
    logic [QueueSnoops-1:0] queue_match;
    for (genvar stage = 0; stage < PipeSnoops; stage++) begin : gen_stage
      assign stage_match[stage] = pipe_snoop_valid_i[stage]
                               && (pipe_snoop_line_i[stage] == line_q[entry]);
    end
    for (genvar slot = 0; slot < QueueSnoops; slot++) begin : gen_queue
      assign queue_match[slot] = queue_snoop_valid_i[slot]
                              && (queue_snoop_line_i[slot] == line_q[entry]);
    end
    assign snoop_block[entry] = |{stage_match, queue_match};
    assign snoop_open[entry] = |{stage_match, queue_match & ~queue_snoop_decided_i};
    assign aw_candidate[entry] = live[entry] && !committed_q[entry] && !snoop_block[entry]
                              && !(snp_valid_i && (snp_idx_i == IdxBits'(entry)))
                              && !(aw_valid_q && (aw_idx_q == IdxBits'(entry)));
  end

  // SNOOP HOLD
  // Cycles in which the entry waits only for the CR turn of snoops already decided are not
  // counted, because the snoops ahead of them in AC order set that wait, not this line.
  // An entry that snoops of its line have kept from AWVALID for HoldAfter cycles has the snoop
  // queue hold back every snoop of that line that arrives from then on, until the entry raises
  // AWVALID. Only the snoops queued before the hold then stand between the entry and its AW, so
  // a stream of snoops to one line cannot delay the write without bound. One line is held at a
  // time. The held snoops are younger than every snoop the entry still waits for, so no CR that
  // the entry waits for is ordered behind one of them.
  localparam int unsigned HoldAfter = 16;
  localparam int unsigned WaitBits = $clog2(HoldAfter + 1);

  logic [Entries-1:0][WaitBits-1:0] wait_q;  // cycles kept from AWVALID by snoops
  logic [Entries-1:0]               starved;
  logic [        IdxBits-1:0]       starved_idx;
  logic                             starved_any;
  logic                             hold_q;
  logic [        IdxBits-1:0]       hold_idx_q;
  logic                             hold_live;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_starved
    assign starved[entry] = live[entry] && !committed_q[entry] &&
                            (32'(wait_q[entry]) == HoldAfter);
  end

  dz_find_first #(
      .N(Entries)
  ) u_starved_first (
      .in_i    (starved),
      .onehot_o(),
      .index_o (starved_idx),
      .valid_o (starved_any)
  );

  assign hold_live = hold_q && live[hold_idx_q] && !committed_q[hold_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_idx_q <= '0;
    end else if (!hold_live) begin
      hold_q     <= starved_any;
      hold_idx_q <= starved_idx;
    end
  end

  assign hold_valid_o = hold_live;
  assign hold_line_o  = line_q[hold_idx_q];

  // A write is offered only when the W beats of every earlier write have left, so its own
  // beats follow its AW at once and its B, and the CR of a snoop waiting for that B, are not
  // delayed by the beats of other writes.
  //
  // An entry chosen into the AW register is not committed yet. It is offered to the ACE master
  // only in go cycles, in which the snoop unit accepts no AC, and is withdrawn as soon as a
  // snoop of its line is queued or in the pipe. The master's AW register adds a cycle, so a
  // snoop accepted in the cycle of the handshake would otherwise come before AWVALID rises at
  // the port. A go cycle that ends without a handshake is followed by one with AC open, so a
  // stalled AW closes AC at most every other cycle.
  assign aw_drop      = aw_valid_q && snoop_block[aw_idx_q];
  assign aw_valid_o   = aw_valid_q && aw_go_q && !snoop_block[aw_idx_q] && w_idle;
  assign aw_fire      = aw_valid_o && aw_ready_i;
  assign aw_slot_free = !aw_valid_q || aw_fire || aw_drop;
  assign aw_valid_d   = aw_slot_free ? aw_load : aw_valid_q;
  assign aw_go_d      = aw_valid_d && w_idle_next && !(aw_go_q && aw_valid_q && !aw_fire);
  assign ac_stall_o   = aw_go_q;

  dz_rr_arb #(
      .N(Entries)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (aw_candidate & {Entries{aw_slot_free}}),
      .hold_i     (1'b0),
      .advance_i  (1'b1),
      .gnt_o      (),
      .gnt_index_o(aw_grant_idx),
      .gnt_valid_o(aw_grant_valid)
  );

  assign aw_load = aw_grant_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_idx_q   <= '0;
      aw_go_q    <= 1'b0;
    end else begin
      aw_valid_q <= aw_valid_d;
      aw_go_q    <= aw_go_d;
      if (aw_slot_free && aw_load) begin
        aw_idx_q <= aw_grant_idx;
      end
    end
  end

  assign aw_idx_o    = aw_idx_q;
  assign aw_line_o   = line_q[aw_idx_q];
  assign aw_op_o     = op_q[aw_idx_q];
  assign aw_unique_o = dz_state_unique(state_q[aw_idx_q]);

  // W BEATS IN AW ORDER
  logic                      w_order_valid;
  logic [       IdxBits-1:0] w_idx;
  logic [ BeatCountBits-1:0] w_beat_q;
  logic                      w_fire;
  logic                      w_done;
  logic [      LineBits-1:0] w_line_data;
  logic [    PoisonBits-1:0] w_line_poison;
  logic [BeatPoisonBits-1:0] w_beat_poison;

  dz_fifo #(
      .Depth(Entries),
      .T    (logic [IdxBits-1:0])
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (aw_fire && dz_evict_op_has_data(aw_op_o)),
      .in_ready_o (),
      .in_data_i  (aw_idx_q),
      .out_valid_o(w_order_valid),
      .out_ready_i(w_done),
      .out_data_o (w_idx),
      .count_o    ()
  );

  assign w_fire        = w_valid_o && w_ready_i;
  assign w_done        = w_fire && w_last_o;

  // At most one write owes W beats, so the order FIFO is empty in the next cycle when its one
  // write finishes and no write with data is taken
  assign w_idle        = !w_order_valid;
  assign w_idle_next   = (w_idle || w_done) && !(aw_fire && dz_evict_op_has_data(aw_op_o));
  assign w_line_data   = data_q[w_idx];
  assign w_line_poison = poison_q[w_idx];
  assign w_beat_poison = w_line_poison[w_beat_q*BeatPoisonBits+:BeatPoisonBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last_o ? '0 : w_beat_q + 1'b1;
    end
  end

  assign w_valid_o = w_order_valid;
  assign w_data_o  = w_line_data[w_beat_q*AceBits+:AceBits];
  assign w_last_o  = (w_beat_q == BeatCountBits'(Beats - 1));

  // A poisoned word is never written as good data, so its byte strobes are off
  for (genvar word = 0; word < BeatPoisonBits; word++) begin : gen_strb
    assign w_strb_o[word*8+:8] = {8{!w_beat_poison[word]}};
  end

  // COMPLETION
  // B is reported in the next cycle. Entries cancelled by a snoop wait in retire_q for a cycle
  // without B.
  logic [IdxBits-1:0] retire_first_idx;
  logic               retire_any;
  logic               report_valid;
  logic [IdxBits-1:0] report_idx;
  logic               report_err;
  logic               report_cancel;

  dz_find_first #(
      .N(Entries)
  ) u_retire_first (
      .in_i    (retire_q),
      .onehot_o(),
      .index_o (retire_first_idx),
      .valid_o (retire_any)
  );

  always_comb begin
    report_valid  = b_valid_i || retire_any;
    report_idx    = b_valid_i ? b_idx_i : retire_first_idx;
    report_err    = b_valid_i ? dz_resp_err(b_resp_i) : err_q[retire_first_idx];
    report_cancel = b_valid_i ? 1'b0 : cancel_q[retire_first_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o  <= 1'b0;
      done_idx_o    <= '0;
      done_line_o   <= '0;
      done_op_o     <= DZ_EVICT_WRITE_BACK;
      done_err_o    <= 1'b0;
      done_cancel_o <= 1'b0;
    end else begin
      done_valid_o <= report_valid;
      if (report_valid) begin
        done_idx_o    <= report_idx;
        done_line_o   <= line_q[report_idx];
        done_op_o     <= op_q[report_idx];
        done_err_o    <= report_err;
        done_cancel_o <= report_cancel;
      end
    end
  end

  // ENTRY UPDATE
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    localparam logic [IdxBits-1:0] Index = IdxBits'(entry);

    logic alloc_here;
    logic snp_here;
    logic report_here;

    assign alloc_here  = alloc && (free_idx_q == Index);
    assign snp_here    = snp_valid_i && (snp_idx_i == Index);
    assign report_here = report_valid && (report_idx == Index);

    always_comb begin
      valid_d[entry] = valid_q[entry];
      if (alloc_here) begin
        valid_d[entry] = 1'b1;
      end else if (report_here) begin
        valid_d[entry] = 1'b0;
      end
    end

    // Control fields
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]     <= 1'b0;
        retire_q[entry]    <= 1'b0;
        committed_q[entry] <= 1'b0;
        w_done_q[entry]    <= 1'b0;
        err_q[entry]       <= 1'b0;
        cancel_q[entry]    <= 1'b0;
        state_q[entry]     <= DZ_STATE_I;
        op_q[entry]        <= DZ_EVICT_EVICT;
        keep_q[entry]      <= 1'b0;
        wait_q[entry]      <= '0;
      end else begin
        valid_q[entry] <= valid_d[entry];
        if (alloc_here) begin
          wait_q[entry]      <= '0;
          retire_q[entry]    <= 1'b0;
          committed_q[entry] <= 1'b0;
          w_done_q[entry]    <= 1'b0;
          err_q[entry]       <= 1'b0;
          cancel_q[entry]    <= 1'b0;
          state_q[entry]     <= alloc_state_i;
          op_q[entry]        <= alloc_op_i;
          keep_q[entry]      <= alloc_keep_i;
        end else begin
          if (report_here) begin
            retire_q[entry] <= 1'b0;
          end

          // Snoop updates before commit
          if (snp_here && snp_drop) begin
            retire_q[entry] <= 1'b1;
            cancel_q[entry] <= 1'b1;
          end else if (snp_here) begin
            unique case (snp_cmd_i)
              DZ_EVICT_SNP_TO_CLEAN: begin
                op_q[entry]    <= DZ_EVICT_EVICT;
                state_q[entry] <= dz_state_unique(state_q[entry]) ? DZ_STATE_UC : DZ_STATE_SC;
              end
              DZ_EVICT_SNP_TO_SHARED: begin
                state_q[entry] <= dz_state_dirty(state_q[entry]) ? DZ_STATE_SD : DZ_STATE_SC;
              end
              default: begin
                op_q[entry]    <= DZ_EVICT_EVICT;
                state_q[entry] <= DZ_STATE_SC;
              end
            endcase
          end

          if (!committed_q[entry] && snoop_open[entry] && (32'(wait_q[entry]) < HoldAfter)) begin
            wait_q[entry] <= wait_q[entry] + 1'b1;
          end

          // Write progress
          if (aw_fire && (aw_idx_q == Index)) begin
            committed_q[entry] <= 1'b1;
          end
          if (w_done && (w_idx == Index)) begin
            w_done_q[entry] <= 1'b1;
          end
          if (b_valid_i && (b_idx_i == Index)) begin
            err_q[entry] <= dz_resp_err(b_resp_i);
          end
        end
      end
    end

    // Payload
    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[entry]   <= alloc_line_i;
        data_q[entry]   <= alloc_data_i;
        poison_q[entry] <= alloc_poison_i;
      end
    end
  end

  // LOOKUP
  logic [Entries-1:0] lk_match;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_match
    assign lk_match[entry] = live[entry] && (line_q[entry] == lk_line_i);
  end

  assign lk_hit_o = |lk_match;

  dz_onehot_to_bin #(
      .N(Entries)
  ) u_lk_idx (
      .onehot_i(lk_match),
      .index_o (lk_idx_o)
  );

  assign lk_state_o     = state_q[lk_idx_o];
  assign lk_committed_o = committed_q[lk_idx_o];
  assign ent_valid_o    = live;
  assign ent_line_o     = line_q;
  assign ent_keep_o     = live & keep_q;
  assign snp_data_o     = data_q[snp_idx_i];
  assign snp_poison_o   = poison_q[snp_idx_i];

  // FREE ENTRIES
  logic [  IdxBits-1:0] free_first_idx;
  logic [CountBits-1:0] free_count_d;

  dz_find_first #(
      .N(Entries)
  ) u_free_first (
      .in_i    (~valid_d),
      .onehot_o(),
      .index_o (free_first_idx),
      .valid_o ()
  );

  always_comb begin
    free_count_d = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      free_count_d += CountBits'(!valid_d[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_idx_q   <= '0;
      free_count_q <= CountBits'(Entries);
    end else begin
      free_idx_q   <= free_first_idx;
      free_count_q <= free_count_d;
    end
  end

  assign alloc_idx_o  = free_idx_q;
  assign free_count_o = free_count_q;


  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CountBits-1:0] valid_count;
  logic                 alloc_line_live;
  logic                 duplicate_line;

  always_comb begin
    valid_count     = '0;
    alloc_line_live = 1'b0;
    duplicate_line  = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      valid_count += CountBits'(valid_q[entry]);
      if (live[entry] && (line_q[entry] == alloc_line_i)) begin
        alloc_line_live = 1'b1;
      end
      for (int other = entry + 1; other < Entries; other++) begin
        if (live[entry] && live[other] && (line_q[entry] == line_q[other])) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  initial begin
    assert (dz_cfg_legal(Cfg))
    else $fatal(1, "dz_evict_buffer: illegal configuration");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc |-> (free_count_q != '0) && !valid_q[free_idx_q])
  else $error("dz_evict_buffer: allocation into a valid entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !alloc_line_live)
  else $error("dz_evict_buffer: allocation of a line that already has an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_line)
  else $error("dz_evict_buffer: two entries hold one line");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i |-> (alloc_op_i == DZ_EVICT_EVICT) != dz_state_dirty(
      alloc_state_i
  ))
  else $error("dz_evict_buffer: victim operation does not match its state");

  // The main pipe never chooses a poisoned dirty line as victim
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && dz_evict_op_has_data(
      alloc_op_i
  ) |-> alloc_poison_i == '0)
  else $error("dz_evict_buffer: poisoned line given to a write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_valid_i |-> live[snp_idx_i] && !committed_q[snp_idx_i])
  else $error("dz_evict_buffer: snoop update to an entry that is gone or committed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_load && aw_slot_free |-> !snoop_block[aw_grant_idx])
  else $error("dz_evict_buffer: AW raised while a snoop to the line is in the pipe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_q && !aw_slot_free |=> aw_valid_q && $stable(
      aw_idx_o
  ) && $stable(
      aw_line_o
  ) && $stable(
      aw_op_o
  ) && $stable(
      aw_unique_o
  ))
  else $error("dz_evict_buffer: chosen AW changed before its handshake or withdrawal");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_q |-> live[aw_idx_q] && !committed_q[aw_idx_q])
  else $error("dz_evict_buffer: AW chosen for an entry that is gone or committed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> ac_stall_o)
  else $error("dz_evict_buffer: AW offered in a cycle with AC open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_valid_i |-> !(aw_valid_q && (aw_idx_q == snp_idx_i)))
  else $error("dz_evict_buffer: snoop update to the entry in the AW register");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o |-> live[w_idx] && committed_q[w_idx] && !w_done_q[w_idx]
                   && dz_evict_op_has_data(
      op_q[w_idx]
  ))
  else $error("dz_evict_buffer: W beat for an entry without a pending write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_last_o
  ))
  else $error("dz_evict_buffer: W changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> live[b_idx_i] && committed_q[b_idx_i]
                   && (w_done_q[b_idx_i] || !dz_evict_op_has_data(
      op_q[b_idx_i]
  )))
  else $error("dz_evict_buffer: B that matches no finished write");

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> b_resp_i != RespExOkay)
  else $error("dz_evict_buffer: EXOKAY on a write that was not exclusive");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_count_q == CountBits'(Entries) - valid_count)
  else $error("dz_evict_buffer: free count out of step with the entries");
`endif

endmodule
