// Random testbench of the eviction buffer against a reference model of its contract.
`timescale 1ns / 1ps

module tb_evict #(
    parameter int unsigned Build  = 0,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Allocs = 2000
);

  import dz_pkg::*;
  import dz_evict_pkg::*;

  // CONFIGURATION
  localparam dz_cfg_t Cfg = dz_build_cfg(Build);
  localparam int unsigned Entries = Cfg.evict_entries;
  localparam int unsigned IdxBits = dz_log2(Cfg.evict_entries);
  localparam int unsigned CountBits = $clog2(Cfg.evict_entries + 1);
  localparam int unsigned LineAddrBits = dz_line_addr_bits(Cfg);
  localparam int unsigned LineBits = dz_line_bits(Cfg);
  localparam int unsigned PoisonBits = LineBits / 64;
  localparam int unsigned AceBits = Cfg.ace_data_bits;
  localparam int unsigned StrbBits = AceBits / 8;
  localparam int unsigned Beats = dz_beats(Cfg);
  localparam int unsigned Stages = 3;
  localparam int unsigned QueueSnoops = Cfg.snoop_entries + 1;
  localparam int unsigned CancelReportLimit = 2 * Entries + 4;
  localparam int unsigned TimeoutCycles = 400000;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Flops start from random values, so the checks wait for the first reset edge
  initial $assertoff;

  logic evict_notify;
  logic alloc_valid;
  logic [LineAddrBits-1:0] alloc_line;
  dz_state_e alloc_state;
  dz_evict_op_e alloc_op;
  logic [LineBits-1:0] alloc_data;
  logic [PoisonBits-1:0] alloc_poison;
  logic alloc_keep;
  logic [IdxBits-1:0] alloc_idx;
  logic [CountBits-1:0] free_count;
  logic [LineAddrBits-1:0] lk_line;
  logic lk_hit;
  logic [IdxBits-1:0] lk_idx;
  dz_state_e lk_state;
  logic lk_committed;
  logic [Entries-1:0] ent_valid;
  logic [Entries-1:0][LineAddrBits-1:0] ent_line;
  logic [Entries-1:0] ent_keep;
  logic snp_valid;
  logic [IdxBits-1:0] snp_idx;
  dz_evict_snp_e snp_cmd;
  logic [LineBits-1:0] snp_data;
  logic [PoisonBits-1:0] snp_poison;
  logic [Stages-1:0] pipe_snoop_valid;
  logic [Stages-1:0][LineAddrBits-1:0] pipe_snoop_line;
  logic [QueueSnoops-1:0] queue_snoop_valid;
  logic [QueueSnoops-1:0][LineAddrBits-1:0] queue_snoop_line;
  logic [QueueSnoops-1:0] queue_snoop_decided;
  logic hold_valid;
  logic [LineAddrBits-1:0] hold_line;
  logic ac_stall;
  logic aw_valid;
  logic aw_ready;
  logic aw_offer_missed;  // an AW was offered and not taken in the previous cycle
  logic [IdxBits-1:0] aw_idx;
  logic [LineAddrBits-1:0] aw_line;
  dz_evict_op_e aw_op;
  logic aw_unique;
  logic w_valid;
  logic w_ready;
  logic [AceBits-1:0] w_data;
  logic [StrbBits-1:0] w_strb;
  logic w_last;
  logic b_valid;
  logic [IdxBits-1:0] b_idx;
  logic [1:0] b_resp;
  logic done_valid;
  logic [IdxBits-1:0] done_idx;
  logic [LineAddrBits-1:0] done_line;
  dz_evict_op_e done_op;
  logic done_err;
  logic done_cancel;

  dz_evict_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .evict_notify_i    (evict_notify),
      .alloc_valid_i     (alloc_valid),
      .alloc_line_i      (alloc_line),
      .alloc_state_i     (alloc_state),
      .alloc_op_i        (alloc_op),
      .alloc_data_i      (alloc_data),
      .alloc_poison_i    (alloc_poison),
      .alloc_keep_i      (alloc_keep),
      .alloc_idx_o       (alloc_idx),
      .free_count_o      (free_count),
      .lk_line_i         (lk_line),
      .lk_hit_o          (lk_hit),
      .lk_idx_o          (lk_idx),
      .lk_state_o        (lk_state),
      .lk_committed_o    (lk_committed),
      .ent_valid_o       (ent_valid),
      .ent_line_o        (ent_line),
      .ent_keep_o        (ent_keep),
      .snp_valid_i       (snp_valid),
      .snp_idx_i         (snp_idx),
      .snp_cmd_i         (snp_cmd),
      .snp_data_o        (snp_data),
      .snp_poison_o      (snp_poison),
      .pipe_snoop_valid_i(pipe_snoop_valid),
      .pipe_snoop_line_i (pipe_snoop_line),
      .queue_snoop_valid_i(queue_snoop_valid),
      .queue_snoop_line_i (queue_snoop_line),
      .queue_snoop_decided_i(queue_snoop_decided),
      .hold_valid_o       (hold_valid),
      .hold_line_o        (hold_line),
      .ac_stall_o        (ac_stall),
      .aw_valid_o        (aw_valid),
      .aw_ready_i        (aw_ready),
      .aw_idx_o          (aw_idx),
      .aw_line_o         (aw_line),
      .aw_op_o           (aw_op),
      .aw_unique_o       (aw_unique),
      .w_valid_o         (w_valid),
      .w_ready_i         (w_ready),
      .w_data_o          (w_data),
      .w_strb_o          (w_strb),
      .w_last_o          (w_last),
      .b_valid_i         (b_valid),
      .b_idx_i           (b_idx),
      .b_resp_i          (b_resp),
      .done_valid_o      (done_valid),
      .done_idx_o        (done_idx),
      .done_line_o       (done_line),
      .done_op_o         (done_op),
      .done_err_o        (done_err),
      .done_cancel_o     (done_cancel)
  );

  always #5 clk = ~clk;

  // REFERENCE MODEL
  bit m_valid[Entries];  // occupied until its completion is reported
  bit m_live[Entries];  // holds a line
  logic [LineAddrBits-1:0] m_line[Entries];
  dz_state_e m_state[Entries];
  dz_evict_op_e m_op[Entries];
  bit m_keep[Entries];
  logic [LineBits-1:0] m_data[Entries];
  bit m_committed[Entries];
  bit m_aw_done[Entries];
  bit m_w_done[Entries];
  bit m_b_sent[Entries];
  int m_w_beat[Entries];
  // Expected completion
  bit m_done_due[Entries];
  bit m_done_err[Entries];
  bit m_done_cancel[Entries];
  int m_done_cycle[Entries];

  int w_order[$];

  // Snoops in stages 1 to 3
  bit s_valid[Stages];
  logic [LineAddrBits-1:0] s_line[Stages];
  bit s_hit[Stages];
  int s_idx[Stages];
  bit s_committed[Stages];
  bit prev_stage_valid[Stages];
  logic [LineAddrBits-1:0] prev_stage_line[Stages];
  // Snoops past stage 3 whose CR has not been taken
  bit q_valid[QueueSnoops];
  logic [LineAddrBits-1:0] q_line[QueueSnoops];
  int q_left[QueueSnoops];
  bit prev_q_valid[QueueSnoops];
  logic [LineAddrBits-1:0] prev_q_line[QueueSnoops];
  int queue_holds = 0;
  int hold_cycles = 0;
  int held_snoops = 0;

  bit debug = $test$plusargs("debug");
  int cycle = 0;
  bit reset_done = 1'b0;
  int errors = 0;
  int allocs = 0;
  int drops = 0;
  int writes = 0;
  int b_errors = 0;
  int cancels = 0;
  int snoop_updates[4];
  int snoop_retries = 0;
  int dones = 0;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL tb_evict: too many errors");
      $fatal(1);
    end
  endtask

  function automatic int ref_valid_count();
    int count = 0;
    for (int i = 0; i < Entries; i++) count += m_valid[i];
    return count;
  endfunction

  function automatic bit line_live(logic [LineAddrBits-1:0] line);
    for (int i = 0; i < Entries; i++) if (m_live[i] && m_line[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [LineAddrBits-1:0] pick_line();
    logic [LineAddrBits-1:0] line;
    line = LineAddrBits'($urandom_range(0, 11));
    if ($urandom_range(0, 1) == 0) begin
      int idx = $urandom_range(0, Entries - 1);
      if (m_live[idx]) line = m_line[idx];
    end
    return line;
  endfunction

  function automatic bit line_in_pipe(logic [LineAddrBits-1:0] line);
    for (int s = 0; s < Stages; s++) if (s_valid[s] && s_line[s] == line) return 1'b1;
    return 1'b0;
  endfunction

  // MAIN LOOP
  initial begin
    int unused_seed;
    unused_seed = $urandom(Seed);
    evict_notify = 1'b1;
    alloc_valid = 1'b0;
    alloc_line = '0;
    alloc_state = DZ_STATE_I;
    alloc_op = DZ_EVICT_EVICT;
    alloc_data = '0;
    alloc_poison = '0;
    alloc_keep = 1'b0;
    lk_line = '0;
    snp_valid = 1'b0;
    snp_idx = '0;
    snp_cmd = DZ_EVICT_SNP_CANCEL;
    pipe_snoop_valid = '0;
    pipe_snoop_line = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    b_idx = '0;
    b_resp = '0;
    for (int i = 0; i < Entries; i++) begin
      m_valid[i] = 1'b0;
      m_live[i] = 1'b0;
      m_done_due[i] = 1'b0;
    end
    for (int s = 0; s < Stages; s++) begin
      s_valid[s] = 1'b0;
      prev_stage_valid[s] = 1'b0;
    end
    queue_snoop_valid = '0;
    queue_snoop_line = '0;
    for (int q = 0; q < QueueSnoops; q++) begin
      q_valid[q] = 1'b0;
      prev_q_valid[q] = 1'b0;
    end
    @(posedge clk);
    $asserton;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      @(posedge clk);
      #1;
      cycle++;
      if (!reset_done && allocs >= Allocs / 2 && ref_valid_count() >= 2) begin
        reset_under_traffic();
      end
      drive_inputs();
      #1;
      check_and_update();
      if (allocs >= Allocs && ref_valid_count() == 0) break;
      if (cycle > TimeoutCycles) begin
        fail("time-out: entries never completed");
        break;
      end
    end

    $display(
        "tb_evict build %0d: %0d allocations, %0d silent drops, %0d writes, %0d B errors, %0d cancels, %0d completions, %0d cycles",
        Build, allocs, drops, writes, b_errors, cancels, dones, cycle);
    $display(
        "tb_evict build %0d: snoop updates cancel %0d clean %0d shared %0d shared-clean %0d, %0d snoops found the entry committed",
        Build, snoop_updates[0], snoop_updates[1], snoop_updates[2], snoop_updates[3],
        snoop_retries);
    for (int i = 0; i < 4; i++)
    if (snoop_updates[i] == 0) fail($sformatf("snoop update %0d never exercised", i));
    if (snoop_retries == 0) fail("no snoop met a committed entry");
    $display("tb_evict build %0d: %0d cycles with an entry held by a snoop awaiting its CR", Build,
             queue_holds);
    if (queue_holds == 0) fail("no entry waited for the CR of a snoop to its line");
    $display("tb_evict build %0d: %0d cycles with a line held at the snoop queue, %0d snoops held",
             Build, hold_cycles, held_snoops);
    if (held_snoops == 0) fail("no snoop was held back for a waiting entry");
    if (b_errors == 0) fail("no B error was exercised");
    if (drops == 0) fail("no silent drop was exercised");
    if (!reset_done) fail("no reset under traffic");
    if (errors == 0) begin
      $display("PASS tb_evict build %0d", Build);
      $finish;
    end else begin
      $display("FAIL tb_evict build %0d: %0d errors", Build, errors);
      $fatal(1);
    end
  end

  // RESET UNDER TRAFFIC
  // Every write is dropped; no request may show while reset is low, and every entry is free after
  task automatic reset_under_traffic();
    int in_flight;
    in_flight = ref_valid_count();
    alloc_valid = 1'b0;
    snp_valid = 1'b0;
    b_valid = 1'b0;
    rst_n = 1'b0;
    for (int k = 0; k < 3; k++) begin
      #1;
      if (aw_valid || w_valid || done_valid) fail("request while in reset");
      @(posedge clk);
      #1;
      cycle++;
    end
    rst_n = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      m_valid[i] = 1'b0;
      m_live[i] = 1'b0;
      m_done_due[i] = 1'b0;
    end
    for (int s = 0; s < Stages; s++) s_valid[s] = 1'b0;
    for (int q = 0; q < QueueSnoops; q++) q_valid[q] = 1'b0;
    w_order.delete();
    aw_offer_missed = 1'b0;
    reset_done = 1'b1;
    $display("tb_evict build %0d: reset at cycle %0d with %0d entries in use", Build, cycle,
             in_flight);
  endtask

  // INPUTS FOR THE CURRENT CYCLE
  task automatic drive_inputs();
    // Notification enable flips now and then
    if (cycle % 1500 == 0) evict_notify = !evict_notify;

    // Slow AW phases leave entries uncommitted for long, so snoops meet them before commit
    aw_ready = ((cycle / 400) % 2 == 0) ? ($urandom_range(0, 2) != 0) : ($urandom_range(0, 7) == 0);
    w_ready = ($urandom_range(0, 3) != 0);

    // Snoop pipeline advances; a new snoop keeps out of a line already in stages 2 and 3,
    // as the same-set interlock does
    for (int s = 0; s < Stages; s++) begin
      prev_stage_valid[s] = s_valid[s];
      prev_stage_line[s]  = s_line[s];
    end

    // A snoop leaving stage 3 waits a few cycles for its CR handshake
    for (int q = 0; q < QueueSnoops; q++) begin
      prev_q_valid[q] = q_valid[q];
      prev_q_line[q]  = q_line[q];
      if (q_valid[q]) begin
        if (q_left[q] == 0) q_valid[q] = 1'b0;
        else q_left[q]--;
      end
    end
    if (s_valid[Stages-1]) begin
      for (int q = 0; q < QueueSnoops; q++) begin
        if (!q_valid[q]) begin
          q_valid[q] = 1'b1;
          q_line[q]  = s_line[Stages-1];
          q_left[q]  = ($urandom_range(0, 1) != 0) ? 0 : $urandom_range(1, 12);
          break;
        end
      end
    end
    for (int q = 0; q < QueueSnoops; q++) begin
      queue_snoop_valid[q] = q_valid[q];
      queue_snoop_line[q]  = q_valid[q] ? q_line[q] : LineAddrBits'($urandom);
      queue_snoop_decided[q] = ($urandom_range(0, 1) != 0);
      for (int i = 0; i < Entries; i++) begin
        if (q_valid[q] && m_live[i] && !m_committed[i] && (m_line[i] == q_line[q])) queue_holds++;
      end
    end
    for (int s = Stages - 1; s > 0; s--) begin
      s_valid[s] = s_valid[s-1];
      s_line[s] = s_line[s-1];
      s_hit[s] = s_hit[s-1];
      s_idx[s] = s_idx[s-1];
      s_committed[s] = s_committed[s-1];
    end
    s_valid[0] = 1'b0;
    if ($urandom_range(0, 2) == 0) begin
      logic [LineAddrBits-1:0] line;
      line = pick_line();
      if (hold_valid && (line == hold_line)) begin
        held_snoops++;
      end else if (!((s_valid[1] && s_line[1] == line) || (s_valid[2] && s_line[2] == line))) begin
        s_valid[0] = 1'b1;
        s_line[0]  = line;
      end
    end
    for (int s = 0; s < Stages; s++) begin
      pipe_snoop_valid[s] = s_valid[s];
      pipe_snoop_line[s]  = s_valid[s] ? s_line[s] : LineAddrBits'($urandom);
    end
    lk_line   = s_valid[0] ? s_line[0] : pick_line();

    // Snoop update in stage 3
    snp_valid = 1'b0;
    if (s_valid[2] && s_hit[2] && !s_committed[2]) begin
      int idx = s_idx[2];
      bit dirty = dz_state_dirty(m_state[idx]);
      int choice = $urandom_range(0, 3);
      if (!dirty && (choice == 1 || choice == 3)) choice = 2 * $urandom_range(0, 1);
      snp_valid = 1'b1;
      snp_idx   = IdxBits'(idx);
      snp_cmd   = dz_evict_snp_e'(choice);
    end

    // Allocation in stage 3, never together with a snoop update
    alloc_valid = 1'b0;
    if (!snp_valid && allocs < Allocs && free_count != 0 && $urandom_range(0, 2) == 0) begin
      logic [LineAddrBits-1:0] line;
      line = LineAddrBits'($urandom_range(0, 11));
      if (!line_live(line) && !line_in_pipe(line)) begin
        int kind = $urandom_range(0, 2);
        alloc_valid = 1'b1;
        alloc_line = line;
        alloc_op = dz_evict_op_e'(kind);
        alloc_keep = (kind == DZ_EVICT_WRITE_CLEAN);
        if (kind == DZ_EVICT_EVICT)
          alloc_state = ($urandom_range(0, 1) != 0) ? DZ_STATE_UC : DZ_STATE_SC;
        else alloc_state = ($urandom_range(0, 1) != 0) ? DZ_STATE_UD : DZ_STATE_SD;
        for (int w = 0; w < LineBits / 32; w++) alloc_data[w*32+:32] = $urandom;
        alloc_poison = '0;
      end
    end

    // B for a finished write, in any order across entries
    b_valid = 1'b0;
    if ($urandom_range(0, 2) == 0) begin
      int ready[$];
      for (int i = 0; i < Entries; i++) begin
        if (m_live[i] && m_aw_done[i] && !m_b_sent[i] && (m_w_done[i] || !dz_evict_op_has_data(
                m_op[i]
            )))
          ready.push_back(i);
      end
      if (ready.size() != 0) begin
        b_valid = 1'b1;
        b_idx   = IdxBits'(ready[$urandom_range(0, ready.size()-1)]);
        b_resp  = ($urandom_range(0, 9) == 0) ? RespSlvErr : RespOkay;
      end
    end
  endtask

  // OBSERVATION OF THE CURRENT CYCLE
  task automatic check_and_update();
    int aw_taken_idx = -1;
    // A held line belongs to an entry that has not raised AWVALID
    if (hold_valid) begin
      bit found = 1'b0;
      hold_cycles++;
      for (int i = 0; i < Entries; i++) begin
        if (m_live[i] && !m_committed[i] && (m_line[i] == hold_line)) found = 1'b1;
      end
      if (!found) fail($sformatf("line %0h held for no waiting entry", hold_line));
    end

    // Completion: a B is reported the next cycle, a cancel within a few cycles
    if (done_valid) begin
      int idx = int'(done_idx);
      if (!m_done_due[idx]) fail($sformatf("completion of entry %0d that was not due", idx));
      else begin
        if (done_line != m_line[idx]) fail("completion line");
        if (done_op != m_op[idx]) fail("completion op");
        if (done_err != m_done_err[idx]) fail("completion error flag");
        if (done_cancel != m_done_cancel[idx]) fail("completion cancel flag");
        if (!m_done_cancel[idx] && cycle != m_done_cycle[idx] + 1)
          fail("B completion not in the next cycle");
        m_done_due[idx] = 1'b0;
        m_valid[idx] = 1'b0;
        dones++;
      end
    end
    for (int i = 0; i < Entries; i++) begin
      if (m_done_due[i] && cycle > m_done_cycle[i] + CancelReportLimit) begin
        fail($sformatf("completion of entry %0d overdue", i));
        m_done_due[i] = 1'b0;
      end
    end

    // Status
    if (free_count != CountBits'(Entries - ref_valid_count()))
      fail($sformatf("free_count %0d, model %0d", free_count, Entries - ref_valid_count()));
    if (free_count != 0 && m_valid[alloc_idx]) fail("alloc_idx names an occupied entry");
    for (int i = 0; i < Entries; i++) begin
      if (ent_valid[i] != m_live[i])
        fail($sformatf("entry %0d valid %0d, model %0d", i, ent_valid[i], m_live[i]));
      if (m_live[i] && ent_line[i] != m_line[i]) fail($sformatf("entry %0d line", i));
      if (ent_keep[i] != (m_live[i] && m_keep[i]))
        fail($sformatf("entry %0d WriteClean flag %0d, model %0d", i, ent_keep[i],
                       m_live[i] && m_keep[i]));
    end

    // AW: an offer is made only with AC closed, and commits the entry when it is taken. Every
    // offer, taken or not, comes with no snoop of its line in this cycle or the last.
    if (aw_valid) begin
      int idx = int'(aw_idx);
      if (!ac_stall) fail("AW offered in a cycle with AC open");
      if (aw_offer_missed) fail("AW offered again right after an offer that was not taken");
      if (!m_live[idx]) fail($sformatf("AW for entry %0d that holds no line", idx));
      else if (m_committed[idx]) fail($sformatf("AW offered again for entry %0d", idx));
      else begin
        for (int s = 0; s < Stages; s++) begin
          if ((prev_stage_valid[s] && prev_stage_line[s] == m_line[idx]) ||
              (s_valid[s] && s_line[s] == m_line[idx]))
            fail($sformatf("AW offered for a line whose snoop was in stage %0d", s + 1));
        end
        for (int q = 0; q < QueueSnoops; q++) begin
          if ((prev_q_valid[q] && prev_q_line[q] == m_line[idx]) ||
              (q_valid[q] && q_line[q] == m_line[idx]))
            fail("AW offered for a line whose snoop had not had its CR taken");
        end
        if (aw_line != m_line[idx]) fail("AW line");
        if (aw_op != m_op[idx]) fail($sformatf("AW op %0d, model %0d", aw_op, m_op[idx]));
        if (aw_unique != dz_state_unique(m_state[idx])) fail("AW unique");
        if (aw_ready) begin
          aw_taken_idx = idx;
          m_aw_done[idx] = 1'b1;
          if (dz_evict_op_has_data(m_op[idx])) w_order.push_back(idx);
          writes++;
        end
      end
    end

    // W in AW order
    if (w_valid && w_ready) begin
      if (w_order.size() == 0) fail("W beat with no write awaiting data");
      else begin
        int idx = w_order[0];
        int beat = m_w_beat[idx];
        if (w_data != m_data[idx][beat*AceBits+:AceBits])
          fail($sformatf("entry %0d W beat %0d data", idx, beat));
        if (w_strb != '1) fail("W strobes");
        if (w_last != (beat == Beats - 1)) fail("W last");
        m_w_beat[idx]++;
        if (beat == Beats - 1) begin
          m_w_done[idx] = 1'b1;
          void'(w_order.pop_front());
        end
      end
    end

    // Stage-1 lookup
    begin
      int found = -1;
      for (int i = 0; i < Entries; i++) if (m_live[i] && m_line[i] == lk_line) found = i;
      if (lk_hit != (found >= 0)) fail($sformatf("lookup hit %0d, model %0d", lk_hit, found >= 0));
      else if (found >= 0) begin
        if (int'(lk_idx) != found) fail("lookup index");
        if (lk_state != m_state[found])
          fail($sformatf("lookup state %0d, model %0d", lk_state, m_state[found]));
        if (lk_committed != m_committed[found]) fail("lookup committed");
      end
      if (s_valid[0]) begin
        s_hit[0] = (found >= 0);
        s_idx[0] = found;
        s_committed[0] = (found >= 0) && m_committed[found];
        if (s_committed[0]) snoop_retries++;
      end
    end

    // The entry taken in this cycle looks committed to lookups from the next cycle
    if (aw_taken_idx >= 0) m_committed[aw_taken_idx] = 1'b1;
    aw_offer_missed = aw_valid && !aw_ready;

    // B
    if (b_valid) begin
      int idx = int'(b_idx);
      m_b_sent[idx] = 1'b1;
      m_live[idx] = 1'b0;
      m_done_due[idx] = 1'b1;
      m_done_err[idx] = (b_resp == RespSlvErr);
      m_done_cancel[idx] = 1'b0;
      m_done_cycle[idx] = cycle;
      if (b_resp == RespSlvErr) b_errors++;
    end

    // Stage-3 snoop update
    if (snp_valid) begin
      int idx = int'(snp_idx);
      bit drop;
      if (snp_data != m_data[idx]) fail("snoop data");
      if (snp_poison != '0) fail("snoop poison");
      snoop_updates[snp_cmd]++;
      drop = (snp_cmd == DZ_EVICT_SNP_CANCEL)
          || ((snp_cmd == DZ_EVICT_SNP_TO_CLEAN || snp_cmd == DZ_EVICT_SNP_TO_SHARED_CLEAN)
              && (m_keep[idx] || !evict_notify));
      if (drop) begin
        m_live[idx] = 1'b0;
        m_done_due[idx] = 1'b1;
        m_done_err[idx] = 1'b0;
        m_done_cancel[idx] = 1'b1;
        m_done_cycle[idx] = cycle;
        cancels++;
      end else begin
        case (snp_cmd)
          DZ_EVICT_SNP_TO_CLEAN: begin
            m_op[idx] = DZ_EVICT_EVICT;
            m_state[idx] = dz_state_unique(m_state[idx]) ? DZ_STATE_UC : DZ_STATE_SC;
          end
          DZ_EVICT_SNP_TO_SHARED:
          m_state[idx] = dz_state_dirty(m_state[idx]) ? DZ_STATE_SD : DZ_STATE_SC;
          default: begin
            m_op[idx] = DZ_EVICT_EVICT;
            m_state[idx] = DZ_STATE_SC;
          end
        endcase
      end
    end

    // Allocation
    if (alloc_valid) begin
      if (!evict_notify && alloc_op == DZ_EVICT_EVICT) begin
        drops++;
      end else begin
        int idx = int'(alloc_idx);
        if (m_valid[idx]) fail("allocation index is occupied");
        m_valid[idx] = 1'b1;
        m_live[idx] = 1'b1;
        m_line[idx] = alloc_line;
        m_state[idx] = alloc_state;
        m_op[idx] = alloc_op;
        m_keep[idx] = alloc_keep;
        m_data[idx] = alloc_data;
        m_committed[idx] = 1'b0;
        m_aw_done[idx] = 1'b0;
        m_w_done[idx] = 1'b0;
        m_b_sent[idx] = 1'b0;
        m_w_beat[idx] = 0;
      end
      allocs++;
    end

    if (debug) begin
      if (alloc_valid)
        $display("%0d ALLOC idx %0d line %0h op %0d", cycle, alloc_idx, alloc_line, alloc_op);
      if (snp_valid) $display("%0d SNP idx %0d cmd %0d", cycle, snp_idx, snp_cmd);
      if (aw_valid && aw_ready) $display("%0d AW idx %0d op %0d", cycle, aw_idx, aw_op);
      if (b_valid) $display("%0d B idx %0d", cycle, b_idx);
      if (done_valid) $display("%0d DONE idx %0d cancel %0d", cycle, done_idx, done_cancel);
    end
  endtask

endmodule
