// Miss status holding registers: one entry per coherent read, indexed by its ARID.
module dz_mshr_file #(
    parameter  dz_pkg::dz_cfg_t Cfg            = dz_pkg::DzL1Default,
    localparam int unsigned     Mshrs          = Cfg.mshrs,
    localparam int unsigned     IdxBits        = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned     CountBits      = $clog2(Cfg.mshrs + 1),
    localparam int unsigned     LineAddrBits   = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     SetBits        = dz_pkg::dz_index_bits(Cfg),
    localparam int unsigned     Ways           = Cfg.ways,
    localparam int unsigned     WayBits        = dz_pkg::dz_way_bits(Cfg),
    localparam int unsigned     Banks          = dz_pkg::dz_banks(Cfg),
    localparam int unsigned     BankWordBits   = Cfg.core_data_bits,
    localparam int unsigned     BankPoisonBits = BankWordBits / 64,
    localparam int unsigned     AceBits        = Cfg.ace_data_bits
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    // Entry status
    output logic                        [       Mshrs-1:0]                     ent_valid_o,
    output logic                        [       Mshrs-1:0][  LineAddrBits-1:0] ent_line_o,
    output logic                        [       Mshrs-1:0][       WayBits-1:0] ent_way_o,
    output dz_mshr_pkg::dz_mshr_op_e    [       Mshrs-1:0]                     ent_op_o,
    output dz_mshr_pkg::dz_mshr_phase_e [       Mshrs-1:0]                     ent_phase_o,
    output logic                        [       Mshrs-1:0]                     ent_upgrade_o,
    output logic                        [       Mshrs-1:0]                     ent_lost_o,
    output logic                        [       Mshrs-1:0]                     ent_store_o,
    output logic                        [       Mshrs-1:0]                     ent_prefetch_o,
    output logic                        [       Mshrs-1:0]                     ent_err_o,
    // Line lookups for the main pipe and the load pipe
    input  logic                        [LineAddrBits-1:0]                     mp_lk_line_i,
    output logic                                                               mp_lk_hit_o,
    output logic                        [     IdxBits-1:0]                     mp_lk_idx_o,
    input  logic                        [LineAddrBits-1:0]                     lp_lk_line_i,
    output logic                                                               lp_lk_hit_o,
    output logic                        [     IdxBits-1:0]                     lp_lk_idx_o,
    // Way reservation
    input  logic                        [     SetBits-1:0]                     rsv_set_i,
    output logic                        [        Ways-1:0]                     rsv_way_mask_o,
    // Free entry
    output logic                                                               free_valid_o,
    output logic                        [     IdxBits-1:0]                     free_idx_o,
    output logic                        [   CountBits-1:0]                     free_count_o,
    // Main-pipe command (stage 3)
    input  logic                                                               cmd_valid_i,
    input  logic                                                               cmd_planned_i,
    input  dz_mshr_pkg::dz_mshr_cmd_e                                          cmd_op_i,
    input  logic                        [     IdxBits-1:0]                     cmd_idx_i,
    input  logic                        [LineAddrBits-1:0]                     cmd_line_i,
    input  logic                        [     WayBits-1:0]                     cmd_way_i,
    input  dz_mshr_pkg::dz_mshr_op_e                                           cmd_req_op_i,
    input  logic                                                               cmd_prefetch_i,
    input  logic                                                               cmd_store_i,
    // AR request
    output logic                                                               ar_valid_o,
    input  logic                                                               ar_ready_i,
    output logic                        [     IdxBits-1:0]                     ar_idx_o,
    output logic                        [LineAddrBits-1:0]                     ar_line_o,
    output dz_mshr_pkg::dz_mshr_op_e                                           ar_op_o,
    // R beats
    input  logic                                                               r_valid_i,
    output logic                                                               r_ready_o,
    input  logic                        [     IdxBits-1:0]                     r_idx_i,
    input  logic                        [     AceBits-1:0]                     r_data_i,
    input  logic                        [             3:0]                     r_resp_i,
    input  logic                                                               r_last_i,
    // Data array fill port
    output logic                                                               fl_wr_valid_o,
    input  logic                                                               fl_wr_ready_i,
    output logic                        [     SetBits-1:0]                     fl_wr_set_o,
    output logic                        [     WayBits-1:0]                     fl_wr_way_o,
    output logic                        [       Banks-1:0]                     fl_wr_bank_mask_o,
    output logic                        [       Banks-1:0][  BankWordBits-1:0] fl_wr_data_o,
    output logic                        [       Banks-1:0][BankPoisonBits-1:0] fl_wr_poison_o,
    // Install request
    output logic                                                               inst_valid_o,
    input  logic                                                               inst_ready_i,
    output logic                        [     IdxBits-1:0]                     inst_idx_o,
    output logic                        [LineAddrBits-1:0]                     inst_line_o,
    output logic                        [     WayBits-1:0]                     inst_way_o,
    output dz_pkg::dz_state_e                                                  inst_state_o,
    output logic                                                               inst_err_o,
    output logic                                                               inst_wake_o
);

  import dz_pkg::*;
  import dz_mshr_pkg::*;

  // ENTRY STATE
  logic [Mshrs-1:0] valid_q;
  logic [Mshrs-1:0] valid_d;
  logic [Mshrs-1:0][LineAddrBits-1:0] line_q;
  logic [Mshrs-1:0][WayBits-1:0] way_q;
  dz_mshr_op_e [Mshrs-1:0] op_q;
  dz_mshr_phase_e [Mshrs-1:0] phase_q;
  logic [Mshrs-1:0] upgrade_q;
  logic [Mshrs-1:0] lost_q;
  logic [Mshrs-1:0] store_q;
  logic [Mshrs-1:0] prefetch_q;
  logic [Mshrs-1:0] err_q;
  logic [Mshrs-1:0] pass_dirty_q;
  logic [Mshrs-1:0] shared_q;
  logic [Mshrs-1:0] inst_sent_q;  // install accepted, FREE or REISSUE follows

  logic [Mshrs-1:0][SetBits-1:0] ent_set;
  logic [Mshrs-1:0] ent_dataless;

  logic free_valid_q;
  logic [IdxBits-1:0] free_idx_q;
  logic [CountBits-1:0] free_count_q;

  // Fill events
  logic beat_valid;
  logic [IdxBits-1:0] beat_idx;
  logic [3:0] beat_resp;
  logic beat_last;
  logic written_valid;
  logic [IdxBits-1:0] written_idx;
  logic written_last;

  // Requests
  logic [Mshrs-1:0] ar_request;
  logic [Mshrs-1:0] ar_grant;
  logic ar_hold_q;
  logic ar_fire;
  logic [Mshrs-1:0] inst_request;
  logic [Mshrs-1:0] inst_grant;
  logic inst_hold_q;
  logic inst_fire;

  for (genvar entry = 0; entry < Mshrs; entry++) begin : gen_fields
    assign ent_set[entry]      = line_q[entry][SetBits-1:0];
    assign ent_dataless[entry] = dz_mshr_op_dataless(op_q[entry]);
  end

  // COMMAND DECODE
  logic cmd_alloc;
  logic cmd_free;
  logic cmd_reissue;
  logic cmd_merge_store;
  logic cmd_set_upgrade;
  logic cmd_mark_lost;

  assign cmd_alloc       = cmd_valid_i && (cmd_op_i == DZ_MSHR_CMD_ALLOC);
  assign cmd_free        = cmd_valid_i && (cmd_op_i == DZ_MSHR_CMD_FREE);
  assign cmd_reissue     = cmd_valid_i && (cmd_op_i == DZ_MSHR_CMD_REISSUE);
  assign cmd_merge_store = cmd_valid_i && (cmd_op_i == DZ_MSHR_CMD_MERGE_STORE);
  assign cmd_set_upgrade = cmd_valid_i && (cmd_op_i == DZ_MSHR_CMD_SET_UPGRADE);
  assign cmd_mark_lost   = cmd_valid_i && (cmd_op_i == DZ_MSHR_CMD_MARK_LOST);

  // ENTRY UPDATE
  for (genvar entry = 0; entry < Mshrs; entry++) begin : gen_entry
    localparam logic [IdxBits-1:0] Index = IdxBits'(entry);

    logic alloc_here;
    logic cmd_here;
    logic beat_here;
    logic done_here;

    assign alloc_here = cmd_alloc && (free_idx_q == Index);
    assign cmd_here = cmd_valid_i && (cmd_idx_i == Index);
    assign beat_here = beat_valid && (beat_idx == Index);
    assign done_here  = (written_valid && written_last && (written_idx == Index))
                     || (beat_here && beat_last && ent_dataless[entry]);

    always_comb begin
      valid_d[entry] = valid_q[entry];
      if (alloc_here) begin
        valid_d[entry] = 1'b1;
      end else if (cmd_here && cmd_free) begin
        valid_d[entry] = 1'b0;
      end
    end

    // Control fields
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]      <= 1'b0;
        phase_q[entry]      <= DZ_MSHR_AR_PENDING;
        upgrade_q[entry]    <= 1'b0;
        lost_q[entry]       <= 1'b0;
        store_q[entry]      <= 1'b0;
        prefetch_q[entry]   <= 1'b0;
        err_q[entry]        <= 1'b0;
        pass_dirty_q[entry] <= 1'b0;
        shared_q[entry]     <= 1'b0;
        inst_sent_q[entry]  <= 1'b0;
      end else begin
        valid_q[entry] <= valid_d[entry];
        if (alloc_here) begin
          phase_q[entry]      <= DZ_MSHR_AR_PENDING;
          upgrade_q[entry]    <= 1'b0;
          lost_q[entry]       <= 1'b0;
          store_q[entry]      <= cmd_store_i;
          prefetch_q[entry]   <= cmd_prefetch_i;
          err_q[entry]        <= 1'b0;
          pass_dirty_q[entry] <= 1'b0;
          shared_q[entry]     <= 1'b0;
          inst_sent_q[entry]  <= 1'b0;
        end else if (cmd_here && cmd_reissue) begin
          // The upgrade is what the new transaction serves, and a lost line is refetched by it
          phase_q[entry]      <= DZ_MSHR_AR_PENDING;
          upgrade_q[entry]    <= 1'b0;
          lost_q[entry]       <= 1'b0;
          prefetch_q[entry]   <= 1'b0;
          err_q[entry]        <= 1'b0;
          pass_dirty_q[entry] <= 1'b0;
          shared_q[entry]     <= 1'b0;
          inst_sent_q[entry]  <= 1'b0;
        end else begin
          if (ar_fire && ar_grant[entry]) begin
            phase_q[entry] <= DZ_MSHR_AR_SENT;
          end
          if (beat_here) begin
            if (phase_q[entry] == DZ_MSHR_AR_SENT) begin
              phase_q[entry] <= DZ_MSHR_FIRST_BEAT;
            end
            err_q[entry]        <= err_q[entry] || dz_resp_err(beat_resp[1:0]);
            pass_dirty_q[entry] <= pass_dirty_q[entry] || beat_resp[RrespPassDirty];
            shared_q[entry]     <= shared_q[entry] || beat_resp[RrespIsShared];
          end
          if (done_here) begin
            phase_q[entry] <= DZ_MSHR_DATA_DONE;
          end
          if (inst_fire && inst_grant[entry]) begin
            inst_sent_q[entry] <= 1'b1;
          end
          if (cmd_here && (cmd_merge_store || cmd_set_upgrade)) begin
            store_q[entry]    <= 1'b1;
            prefetch_q[entry] <= 1'b0;
          end
          if (cmd_here && cmd_set_upgrade) begin
            upgrade_q[entry] <= 1'b1;
          end
          if (cmd_here && cmd_mark_lost) begin
            lost_q[entry] <= 1'b1;
          end
        end
      end
    end

    // Payload fields
    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[entry] <= cmd_line_i;
        way_q[entry]  <= cmd_way_i;
        op_q[entry]   <= cmd_req_op_i;
      end else if (cmd_here && cmd_reissue) begin
        op_q[entry] <= cmd_req_op_i;
      end
    end
  end

  // LOOKUPS
  logic [Mshrs-1:0] mp_match;
  logic [Mshrs-1:0] lp_match;
  logic [Mshrs-1:0] rsv_match;

  for (genvar entry = 0; entry < Mshrs; entry++) begin : gen_match
    assign mp_match[entry]  = valid_q[entry] && (line_q[entry] == mp_lk_line_i);
    assign lp_match[entry]  = valid_q[entry] && (line_q[entry] == lp_lk_line_i);
    assign rsv_match[entry] = valid_q[entry] && (ent_set[entry] == rsv_set_i);
  end

  assign mp_lk_hit_o = |mp_match;
  assign lp_lk_hit_o = |lp_match;

  dz_onehot_to_bin #(
      .N(Mshrs)
  ) u_mp_lk_idx (
      .onehot_i(mp_match),
      .index_o (mp_lk_idx_o)
  );

  dz_onehot_to_bin #(
      .N(Mshrs)
  ) u_lp_lk_idx (
      .onehot_i(lp_match),
      .index_o (lp_lk_idx_o)
  );

  always_comb begin
    rsv_way_mask_o = '0;
    for (int entry = 0; entry < Mshrs; entry++) begin
      if (rsv_match[entry]) begin
        rsv_way_mask_o[way_q[entry]] = 1'b1;
      end
    end
  end

  // FREE ENTRY
  // The free index, flag and count see the command as the main pipe planned it, before its
  // stage-3 data check, so the check stays off these registers. An allocation that the check
  // withholds leaves them one entry short for a cycle. A planned FREE is never withheld.
  logic [    Mshrs-1:0] count_valid_d;
  logic [  IdxBits-1:0] free_first_idx;
  logic                 free_any;
  logic [CountBits-1:0] free_count_d;
  logic                 plan_alloc;
  logic                 plan_free;

  assign plan_alloc = cmd_planned_i && (cmd_op_i == DZ_MSHR_CMD_ALLOC);
  assign plan_free  = cmd_planned_i && (cmd_op_i == DZ_MSHR_CMD_FREE);

  always_comb begin
    count_valid_d = valid_q;
    if (plan_alloc) begin
      count_valid_d[free_idx_q] = 1'b1;
    end else if (plan_free) begin
      count_valid_d[cmd_idx_i] = 1'b0;
    end
  end

  dz_find_first #(
      .N(Mshrs)
  ) u_free_first (
      .in_i    (~count_valid_d),
      .onehot_o(),
      .index_o (free_first_idx),
      .valid_o (free_any)
  );

  always_comb begin
    free_count_d = '0;
    for (int entry = 0; entry < Mshrs; entry++) begin
      free_count_d += CountBits'(!count_valid_d[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b1;
      free_idx_q   <= '0;
      free_count_q <= CountBits'(Mshrs);
    end else begin
      free_valid_q <= free_any;
      free_idx_q   <= free_first_idx;
      free_count_q <= free_count_d;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = free_idx_q;
  assign free_count_o = free_count_q;

  // AR REQUESTS
  for (genvar entry = 0; entry < Mshrs; entry++) begin : gen_ar_request
    assign ar_request[entry] = valid_q[entry] && (phase_q[entry] == DZ_MSHR_AR_PENDING);
  end

  dz_rr_arb #(
      .N(Mshrs)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_request),
      .hold_i     (ar_hold_q),
      .advance_i  (1'b1),
      .gnt_o      (ar_grant),
      .gnt_index_o(ar_idx_o),
      .gnt_valid_o(ar_valid_o)
  );

  assign ar_fire   = ar_valid_o && ar_ready_i;
  assign ar_line_o = line_q[ar_idx_o];
  assign ar_op_o   = op_q[ar_idx_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= 1'b0;
    end else begin
      ar_hold_q <= ar_valid_o && !ar_ready_i;
    end
  end

  // FILL
  dz_mshr_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ent_set_i        (ent_set),
      .ent_way_i        (way_q),
      .ent_dataless_i   (ent_dataless),
      .r_valid_i        (r_valid_i),
      .r_ready_o        (r_ready_o),
      .r_idx_i          (r_idx_i),
      .r_data_i         (r_data_i),
      .r_resp_i         (r_resp_i),
      .r_last_i         (r_last_i),
      .beat_valid_o     (beat_valid),
      .beat_idx_o       (beat_idx),
      .beat_resp_o      (beat_resp),
      .beat_last_o      (beat_last),
      .written_valid_o  (written_valid),
      .written_idx_o    (written_idx),
      .written_last_o   (written_last),
      .fl_wr_valid_o    (fl_wr_valid_o),
      .fl_wr_ready_i    (fl_wr_ready_i),
      .fl_wr_set_o      (fl_wr_set_o),
      .fl_wr_way_o      (fl_wr_way_o),
      .fl_wr_bank_mask_o(fl_wr_bank_mask_o),
      .fl_wr_data_o     (fl_wr_data_o),
      .fl_wr_poison_o   (fl_wr_poison_o)
  );

  // INSTALL REQUESTS
  for (genvar entry = 0; entry < Mshrs; entry++) begin : gen_inst_request
    assign inst_request[entry] = valid_q[entry] && (phase_q[entry] == DZ_MSHR_DATA_DONE)
                              && !inst_sent_q[entry];
  end

  dz_rr_arb #(
      .N(Mshrs)
  ) u_inst_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (inst_request),
      .hold_i     (inst_hold_q),
      .advance_i  (1'b1),
      .gnt_o      (inst_grant),
      .gnt_index_o(inst_idx_o),
      .gnt_valid_o(inst_valid_o)
  );

  assign inst_fire   = inst_valid_o && inst_ready_i;
  assign inst_wake_o = inst_fire;
  assign inst_line_o = line_q[inst_idx_o];
  assign inst_way_o  = way_q[inst_idx_o];
  assign inst_err_o  = err_q[inst_idx_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_hold_q <= 1'b0;
    end else begin
      inst_hold_q <= inst_valid_o && !inst_ready_i;
    end
  end

  // Install state from the transaction and RRESP. An error with PassDirty installs the
  // line poisoned, because the dirty data has no other owner. A ReadShared answered with
  // IsShared keeps it in the poisoned Shared state, since other caches may hold it clean.
  always_comb begin
    logic pass_dirty;
    logic shared;
    pass_dirty = pass_dirty_q[inst_idx_o];
    shared     = shared_q[inst_idx_o] && (op_q[inst_idx_o] == DZ_MSHR_READ_SHARED);
    if (err_q[inst_idx_o]) begin
      if (!pass_dirty) begin
        inst_state_o = DZ_STATE_I;
      end else if (shared) begin
        inst_state_o = DZ_STATE_PS;
      end else begin
        inst_state_o = DZ_STATE_PD;
      end
    end else begin
      unique case (op_q[inst_idx_o])
        DZ_MSHR_READ_SHARED: begin
          if (shared) begin
            inst_state_o = pass_dirty ? DZ_STATE_SD : DZ_STATE_SC;
          end else begin
            inst_state_o = pass_dirty ? DZ_STATE_UD : DZ_STATE_UC;
          end
        end
        DZ_MSHR_READ_UNIQUE:  inst_state_o = pass_dirty ? DZ_STATE_UD : DZ_STATE_UC;
        DZ_MSHR_CLEAN_UNIQUE: inst_state_o = DZ_STATE_UC;
        default:              inst_state_o = DZ_STATE_UD;
      endcase
    end
  end

  // STATUS EXPORT
  assign ent_valid_o    = valid_q;
  assign ent_line_o     = line_q;
  assign ent_way_o      = way_q;
  assign ent_op_o       = op_q;
  assign ent_phase_o    = phase_q;
  assign ent_upgrade_o  = upgrade_q;
  assign ent_lost_o     = lost_q;
  assign ent_store_o    = store_q;
  assign ent_prefetch_o = prefetch_q;
  assign ent_err_o      = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (dz_cfg_legal(Cfg))
    else $fatal(1, "dz_mshr_file: illegal configuration");
  end

  logic [CountBits-1:0] valid_count;
  always_comb begin
    valid_count = '0;
    for (int entry = 0; entry < Mshrs; entry++) begin
      valid_count += CountBits'(valid_q[entry]);
    end
  end

  // At most one entry per line
  logic mp_match_any_alloc;
  logic duplicate_line;
  always_comb begin
    mp_match_any_alloc = 1'b0;
    duplicate_line     = 1'b0;
    for (int entry = 0; entry < Mshrs; entry++) begin
      if (valid_q[entry] && (line_q[entry] == cmd_line_i)) begin
        mp_match_any_alloc = 1'b1;
      end
      for (int other = entry + 1; other < Mshrs; other++) begin
        if (valid_q[entry] && valid_q[other] && (line_q[entry] == line_q[other])) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_alloc |-> free_valid_q && !valid_q[free_idx_q])
  else $error("dz_mshr_file: allocation into a valid entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_alloc |-> !mp_match_any_alloc)
  else $error("dz_mshr_file: allocation of a line that already has an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_alloc |-> valid_q[cmd_idx_i])
  else $error("dz_mshr_file: command to a free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cmd_free || cmd_reissue) |-> inst_sent_q[cmd_idx_i])
  else $error("dz_mshr_file: entry freed or reissued before its install");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_mark_lost |-> dz_mshr_op_dataless(
      op_q[cmd_idx_i]
  ))
  else $error("dz_mshr_file: lost line marked on a read with data");

  // An allocation planned and withheld last cycle still counts as taken in the free registers
  logic             withheld_q;
  logic [Mshrs-1:0] withheld_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withheld_q      <= 1'b0;
      withheld_mask_q <= '0;
    end else begin
      withheld_q      <= plan_alloc && !cmd_alloc && free_valid_q;
      withheld_mask_q <= (plan_alloc && !cmd_alloc && free_valid_q) ?
                         (Mshrs'(1) << free_idx_q) : '0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_count_q == CountBits'(Mshrs) - valid_count - CountBits'(withheld_q))
  else $error("dz_mshr_file: free count out of step with the entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_q == ((valid_q | withheld_mask_q) != '1))
  else $error("dz_mshr_file: free flag out of step with the entries");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> cmd_planned_i)
  else $error("dz_mshr_file: command that was not planned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_free |-> cmd_free)
  else $error("dz_mshr_file: planned FREE withheld");

  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_alloc |-> free_valid_q)
  else $error("dz_mshr_file: allocation planned with no free entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_q |-> !valid_q[free_idx_q])
  else $error("dz_mshr_file: free index names a valid entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_idx_o
  ) && $stable(
      ar_line_o
  ) && $stable(
      ar_op_o
  ))
  else $error("dz_mshr_file: AR request changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inst_valid_o && !inst_ready_i |=> inst_valid_o && $stable(
      inst_idx_o
  ) && $stable(
      inst_state_o
  ))
  else $error("dz_mshr_file: install request changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid |-> valid_q[beat_idx] && ((phase_q[beat_idx] == DZ_MSHR_AR_SENT)
                   || (phase_q[beat_idx] == DZ_MSHR_FIRST_BEAT)))
  else $error("dz_mshr_file: R beat for an entry that has no read in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   written_valid |-> valid_q[written_idx]
                   && ((phase_q[written_idx] == DZ_MSHR_AR_SENT)
                   || (phase_q[written_idx] == DZ_MSHR_FIRST_BEAT)))
  else $error("dz_mshr_file: fill word for an entry that is not receiving data");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_line)
  else $error("dz_mshr_file: two entries hold one line");

  // Retirement bound: the install frees or reissues its entry in its own stage 3
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inst_fire |-> ##3 (cmd_free || cmd_reissue) && (cmd_idx_i == $past(
      inst_idx_o, 3
  )))
  else $error("dz_mshr_file: entry not retired in the install's stage 3");

  // An entry asks for its install in the cycle after its last word is written
  for (genvar entry = 0; entry < Mshrs; entry++) begin : gen_install_asked
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gen_entry[entry].done_here |=> inst_request[entry])
    else $error("dz_mshr_file: entry %0d did not ask for its install", entry);
  end
`endif

endmodule
