// Random testbench of one L1's acquire and grant channels and its unacknowledged-grant table.
`timescale 1ns / 1ps
`include "dz_typedef.svh"

module tb_inner_port #(
    parameter int unsigned Build  = 1,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Cycles = 40000
);

  import dz_pkg::*;

  localparam dz_cfg_t Cfg = dz_build_cfg(Build);
  `DZ_TYPEDEF_ALL(l2, Cfg)

  localparam int unsigned Port = Cfg.inner_ports - 1;
  localparam int unsigned PortBits = dz_log2(Cfg.inner_ports);
  localparam int unsigned LineAddrBits = dz_line_addr_bits(Cfg);
  localparam int unsigned LineBits = dz_line_bits(Cfg);
  localparam int unsigned CoreBits = Cfg.core_data_bits;
  localparam int unsigned TagBits = Cfg.core_tag_bits;
  localparam int unsigned Beats = dz_banks(Cfg);
  localparam int unsigned AcqDepth = 2;
  localparam int unsigned GntDepth = 2;
  localparam int unsigned UnackedDepth = 8;
  localparam int unsigned TrackReserve = 4;

  typedef logic [LineAddrBits-1:0] line_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial $assertoff;

  logic                             enable;
  logic                             acq_valid;
  logic                             acq_ready;
  l2_inner_acq_t                    acq;
  logic                             req_valid;
  logic                             req_ready;
  l2_inner_acq_t                    req;
  logic          [    PortBits-1:0] req_src;
  logic                             uc_valid;
  logic                             uc_ready;
  logic                             gnt_done;
  logic                             uc_gnt_valid;
  logic                             uc_gnt_ready;
  logic          [     TagBits-1:0] uc_gnt_tag;
  dz_gnt_op_e                       uc_gnt_op;
  dz_err_e                          uc_gnt_err;
  logic                             uc_gnt_exokay;
  logic          [    CoreBits-1:0] uc_gnt_data;
  logic                             gnt_in_valid;
  logic                             gnt_in_ready;
  logic          [     TagBits-1:0] gnt_in_tag;
  dz_gnt_op_e                       gnt_in_op;
  dz_grant_e                        gnt_in_grant;
  dz_err_e                          gnt_in_err;
  logic                             gnt_in_exokay;
  logic                             gnt_in_track;
  logic          [    LineBits-1:0] gnt_in_data;
  logic                             gnt_valid;
  l2_inner_gnt_t                    gnt;
  logic                             gnt_ack;
  logic                             track_valid;
  line_t                            track_line;
  logic                             track_ready;
  line_t                            lk_line;
  logic                             lk_hit;
  logic          [UnackedDepth-1:0] unacked_valid;
  line_t                            unacked_line  [UnackedDepth];

  dz_inner_port #(
      .Cfg         (Cfg),
      .acq_t       (l2_inner_acq_t),
      .gnt_t       (l2_inner_gnt_t),
      .Port        (Port),
      .AcqDepth    (AcqDepth),
      .GntDepth    (GntDepth),
      .UnackedDepth(UnackedDepth),
      .TrackReserve(TrackReserve)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .acq_valid_i    (acq_valid),
      .acq_ready_o    (acq_ready),
      .acq_i          (acq),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req),
      .req_src_o      (req_src),
      .uc_valid_o     (uc_valid),
      .uc_ready_i     (uc_ready),
      .gnt_in_valid_i (gnt_in_valid),
      .gnt_in_ready_o (gnt_in_ready),
      .gnt_in_tag_i   (gnt_in_tag),
      .gnt_in_op_i    (gnt_in_op),
      .gnt_in_grant_i (gnt_in_grant),
      .gnt_in_err_i   (gnt_in_err),
      .gnt_in_exokay_i(gnt_in_exokay),
      .gnt_in_track_i (gnt_in_track),
      .gnt_in_data_i  (gnt_in_data),
      .gnt_done_o     (gnt_done),
      .uc_gnt_valid_i (uc_gnt_valid),
      .uc_gnt_ready_o (uc_gnt_ready),
      .uc_gnt_tag_i   (uc_gnt_tag),
      .uc_gnt_op_i    (uc_gnt_op),
      .uc_gnt_err_i   (uc_gnt_err),
      .uc_gnt_exokay_i(uc_gnt_exokay),
      .uc_gnt_data_i  (uc_gnt_data),
      .gnt_valid_o    (gnt_valid),
      .gnt_o          (gnt),
      .gnt_ack_i      (gnt_ack),
      .track_valid_i  (track_valid),
      .track_line_i   (track_line),
      .track_ready_o  (track_ready),
      .lk_line_i      (lk_line),
      .lk_hit_o       (lk_hit),
      .unacked_valid_o(unacked_valid),
      .unacked_line_o (unacked_line)
  );

  always #1 clk = ~clk;

  // REFERENCE STATE
  typedef struct {
    logic [TagBits-1:0]  tag;
    dz_gnt_op_e          op;
    dz_grant_e           grant;
    dz_err_e             err;
    logic                exokay;
    logic                track;
    logic [LineBits-1:0] data;
    int unsigned         handed;  // cycle of the hand-over
  } grant_t;

  l2_inner_acq_t acq_queue[$];  // accepted, not yet taken by the main pipe
  grant_t grant_queue[$];  // handed over, beats not all seen
  line_t decided[$];  // decisions whose grant is not handed over yet
  logic decided_track[$];
  line_t unacked[$];  // decided tracked grants not yet acknowledged
  int unsigned ack_due[$];  // acknowledge times of tracked grants whose last beat has left
  int unsigned acq_count;
  int unsigned req_count;
  int unsigned grant_count;
  int unsigned beat_count;
  int unsigned ack_count;
  int unsigned lookup_hits;
  int unsigned uc_acq_count;
  int unsigned uc_gnt_count;
  int unsigned main_done_count;
  int unsigned first_beat_checks;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned beat_index;
  int unsigned pressure;  // percent of cycles the main pipe refuses acquires
  logic in_reset;
  logic acq_ready_prev;
  int unsigned acq_level;  // accepted entries the model expects in the queue
  line_t pool[8];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic l2_inner_acq_t random_acq();
    l2_inner_acq_t value;
    value       = '0;
    value.tag   = TagBits'($urandom);
    value.op    = dz_acq_op_e'($urandom_range(0, 8));
    value.addr  = {$urandom, $urandom};
    value.size  = 3'($urandom_range(0, 3));
    value.data  = {(CoreBits / 32) {$urandom}};
    value.lock  = 1'($urandom);
    value.mem   = dz_mem_e'($urandom_range(0, 2));
    value.order = '1 & $urandom;
    return value;
  endfunction

  // Drives every input at the negative edge and checks outputs before the positive edge
  task automatic drive_idle();
    acq_valid     = 1'b0;
    acq           = '0;
    req_ready     = 1'b0;
    gnt_in_valid  = 1'b0;
    gnt_in_tag    = '0;
    gnt_in_op     = DZ_GNT_ACK;
    gnt_in_grant  = DZ_GRANT_SHARED;
    gnt_in_err    = DZ_ERR_NONE;
    gnt_in_exokay = 1'b0;
    gnt_in_track  = 1'b0;
    gnt_in_data   = '0;
    gnt_ack       = 1'b0;
    uc_ready      = 1'b0;
    uc_gnt_valid  = 1'b0;
    uc_gnt_tag    = '0;
    uc_gnt_op     = DZ_GNT_ACK;
    uc_gnt_err    = DZ_ERR_NONE;
    uc_gnt_exokay = 1'b0;
    uc_gnt_data   = '0;
    track_valid   = 1'b0;
    track_line    = '0;
    lk_line       = '0;
  endtask

  task automatic model_reset();
    acq_queue.delete();
    grant_queue.delete();
    decided.delete();
    decided_track.delete();
    unacked.delete();
    ack_due.delete();
    beat_index = 0;
    acq_level  = 0;
  endtask

  // One cycle of stimulus and checks
  task automatic step(bit allow_enable);
    l2_inner_acq_t next_acq;
    bit            acq_fire;
    bit            req_fire;
    bit            uc_fire;
    bit            head_uc;
    bit            uc_beat;
    bit            hand_over;
    bit            decide;
    bit            ack_now;
    bit            expect_hit;
    grant_t        head;

    @(negedge clk);
    cycle++;
    enable = allow_enable;

    // Acquire channel: valid holds its payload until accepted
    if (!acq_valid || acq_ready_prev) begin
      acq_valid = ($urandom_range(0, 99) < 60);
      acq       = random_acq();
    end
    req_ready   = ($urandom_range(0, 99) >= pressure);
    uc_ready    = ($urandom_range(0, 99) >= pressure);

    // Uncached grants: an offer holds its fields until taken
    if (!uc_gnt_valid || uc_gnt_taken_prev) begin
      uc_gnt_valid  = ($urandom_range(0, 99) < 15);
      uc_gnt_tag    = TagBits'($urandom);
      uc_gnt_op     = $urandom_range(0, 1) ? DZ_GNT_UDATA : DZ_GNT_ACK;
      uc_gnt_err    = $urandom_range(0, 1) ? DZ_ERR_BUS : DZ_ERR_NONE;
      uc_gnt_exokay = 1'($urandom);
      for (int unsigned word = 0; word < CoreBits / 32; word++) begin
        uc_gnt_data[word*32+:32] = $urandom;
      end
    end

    // Grant decisions and hand-overs, in the same order
    decide      = track_ready && ($urandom_range(0, 99) < 30);
    track_valid = 1'b0;
    if (decide) begin
      logic track;
      track       = ($urandom_range(0, 99) < 70);
      track_valid = track;
      track_line  = pool[$urandom_range(0, 7)];
      decided.push_back(track_line);
      decided_track.push_back(track);
    end

    hand_over    = gnt_in_ready && (decided.size() != 0) && ($urandom_range(0, 99) < 70);
    gnt_in_valid = hand_over;
    if (hand_over) begin
      gnt_in_tag    = TagBits'($urandom);
      gnt_in_track  = decided_track[0];
      gnt_in_op     = gnt_in_track ? DZ_GNT_DATA : dz_gnt_op_e'($urandom_range(0, 2));
      gnt_in_grant  = dz_grant_e'($urandom_range(0, 2));
      gnt_in_err    = dz_err_e'($urandom_range(0, 2));
      gnt_in_exokay = 1'($urandom);
      for (int unsigned word = 0; word < LineBits / 32; word++) begin
        gnt_in_data[word*32+:32] = $urandom;
      end
    end

    // The L1 acknowledges a tracked grant a few cycles after its last beat
    ack_now = (ack_due.size() != 0) && (ack_due[0] <= cycle);
    gnt_ack = ack_now;

    // Lookup of a line from the pool
    lk_line = pool[$urandom_range(0, 7)];

    #0.1;
    // READY AND LOOKUP CHECKS
    expect_hit = 1'b0;
    foreach (unacked[index]) expect_hit |= (unacked[index] == lk_line);
    if (lk_hit !== expect_hit) fail($sformatf("lookup of %h gives %0d", lk_line, lk_hit));
    lookup_hits += expect_hit;
    if (acq_ready && !enable_q_model) fail("acquire ready while the port is disabled");
    if (acq_ready && acq_level >= AcqDepth) fail("acquire ready with the queue full");
    if (!acq_ready && enable_q_model && acq_level < AcqDepth) fail("acquire not ready with room");
    if (track_ready != (enable_qq_model && unacked.size() + TrackReserve <= UnackedDepth))
      fail("track ready does not match the table occupancy");
    begin
      int unsigned listed;
      listed = 0;
      for (int unsigned slot = 0; slot < UnackedDepth; slot++) begin
        if (unacked_valid[slot]) begin
          bit found;
          found = 0;
          listed++;
          foreach (unacked[index]) found |= (unacked[index] == unacked_line[slot]);
          if (!found) fail("table lists a line that is not unacknowledged");
        end
      end
      if (listed != unacked.size()) fail("table size differs");
    end

    // Main-pipe and uncached sides of the acquire queue
    req_fire = req_valid && req_ready;
    uc_fire  = uc_valid && uc_ready;
    head_uc  = (acq_queue.size() != 0) &&
               (acq_queue[0].op inside {DZ_ACQ_UC_READ, DZ_ACQ_UC_WRITE});
    if (req_valid && uc_valid) fail("acquire offered on both paths");
    if (req_valid || uc_valid) begin
      if (acq_queue.size() == 0) fail("acquire offered that was never accepted");
      else if (req !== acq_queue[0] || req_src != PortBits'(Port))
        fail("acquire out of order or changed");
      else if (uc_valid != head_uc) fail("acquire sent down the wrong path");
    end else if (acq_queue.size() != 0) begin
      fail("accepted acquire not presented");
    end

    // An uncached grant goes at a line boundary, ahead of the next line grant
    uc_beat = uc_gnt_valid && (beat_index == 0);
    if (uc_gnt_ready != uc_beat) fail("uncached grant taken at the wrong time");
    if (gnt_done != (gnt_valid && !uc_beat && gnt.last)) fail("main-pipe grant done flag");
    main_done_count += gnt_done;
    if (uc_beat) begin
      if (!gnt_valid || gnt.tag != uc_gnt_tag || gnt.op != uc_gnt_op || gnt.err != uc_gnt_err ||
          gnt.exokay != uc_gnt_exokay || gnt.data != uc_gnt_data || !gnt.last)
        fail("uncached grant beat differs");
      uc_gnt_count++;
    end else if (gnt_valid) begin
      if (grant_queue.size() == 0) begin
        fail("grant beat with no grant handed over");
      end else begin
        head = grant_queue[0];
        if (beat_index == 0 && head.handed + 1 == cycle) first_beat_checks++;
        if (gnt.tag != head.tag || gnt.op != head.op || gnt.grant != head.grant ||
            gnt.err != head.err || gnt.exokay != head.exokay)
          fail("grant beat fields differ");
        if (head.op == DZ_GNT_DATA) begin
          if (gnt.data != head.data[beat_index*CoreBits+:CoreBits]) fail("grant data beat differs");
          if (gnt.last != (beat_index == Beats - 1)) fail("grant last flag");
        end else begin
          if (gnt.data != head.data[CoreBits-1:0]) fail("single-beat grant data differs");
          if (!gnt.last) fail("single-beat grant without last");
        end
        beat_count++;
        if (gnt.last) begin
          if (head.track) ack_due.push_back(cycle + $urandom_range(1, 6));
          void'(grant_queue.pop_front());
          grant_count++;
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end else if (grant_queue.size() != 0 && grant_queue[0].handed < cycle) begin
      fail("grant waiting but no beat sent");
    end
    uc_gnt_taken_prev = uc_beat;

    // MODEL UPDATE AT THE EDGE
    acq_fire = acq_valid && acq_ready;
    if (acq_fire) begin
      acq_queue.push_back(acq);
      acq_count++;
    end
    if (req_fire || uc_fire) begin
      void'(acq_queue.pop_front());
      req_count++;
      uc_acq_count += uc_fire;
    end
    acq_level      = acq_level + acq_fire - req_fire - uc_fire;
    acq_ready_prev = acq_ready;
    if (track_valid) unacked.push_back(track_line);
    if (hand_over) begin
      grant_t entry;
      entry.tag    = gnt_in_tag;
      entry.op     = gnt_in_op;
      entry.grant  = gnt_in_grant;
      entry.err    = gnt_in_err;
      entry.exokay = gnt_in_exokay;
      entry.track  = gnt_in_track;
      entry.data   = gnt_in_data;
      entry.handed = cycle;
      grant_queue.push_back(entry);
      void'(decided.pop_front());
      void'(decided_track.pop_front());
    end
    if (ack_now) begin
      void'(ack_due.pop_front());
      void'(unacked.pop_front());
      ack_count++;
    end
    enable_qq_model = enable_q_model;
    enable_q_model  = enable;
  endtask

  // The port enable is registered once for the acquire ready and twice for the track ready
  logic uc_gnt_taken_prev;
  logic enable_q_model;
  logic enable_qq_model;

  initial begin
    int unsigned seed;
    seed = Seed;
    void'($urandom(seed));
    for (int index = 0; index < 8; index++) pool[index] = {$urandom, $urandom};
    drive_idle();
    enable          = 1'b0;
    enable_q_model  = 1'b0;
    enable_qq_model = 1'b0;
    acq_ready_prev  = 1'b0;
    uc_gnt_taken_prev = 1'b0;
    pressure        = 30;
    model_reset();

    repeat (4) @(posedge clk);
    $asserton;
    @(negedge clk);
    rst_n = 1'b1;

    // Disabled port: no acquire is accepted
    for (int index = 0; index < 20; index++) begin
      step(1'b0);
    end

    for (int unsigned phase = 0; phase < 4; phase++) begin
      pressure = (phase == 1) ? 90 : (phase == 2) ? 0 : 30;
      for (int unsigned index = 0; index < Cycles / 4; index++) begin
        step(1'b1);
      end
      if (phase == 2) begin
        // Reset in mid-traffic, then an acquire in the first enabled cycle
        @(negedge clk);
        rst_n = 1'b0;
        drive_idle();
        enable = 1'b0;
        #0.1;
        if (acq_ready || gnt_valid || req_valid || track_ready) fail("output active in reset");
        @(negedge clk);
        rst_n = 1'b1;
        model_reset();
        enable_q_model  = 1'b0;
        enable_qq_model = 1'b0;
        acq_ready_prev  = 1'b0;
        uc_gnt_taken_prev = 1'b0;
        acq_valid       = 1'b0;
      end
    end

    // Drain: stop new work and let every grant be acknowledged
    for (int index = 0; index < 200; index++) begin
      @(negedge clk);
      cycle++;
      acq_valid    = 1'b0;
      gnt_in_valid = 1'b0;
      track_valid  = 1'b0;
      req_ready    = 1'b1;
      uc_ready     = 1'b1;
      uc_gnt_valid = 1'b0;
      if (decided.size() != 0 && gnt_in_ready) begin
        gnt_in_valid = 1'b1;
        gnt_in_track = decided_track[0];
        gnt_in_op    = gnt_in_track ? DZ_GNT_DATA : DZ_GNT_ACK;
        grant_queue.push_back('{tag: gnt_in_tag, op: gnt_in_op, grant: gnt_in_grant,
                              err: gnt_in_err, exokay: gnt_in_exokay, track: gnt_in_track,
                              data: gnt_in_data, handed: cycle});
        void'(decided.pop_front());
        void'(decided_track.pop_front());
      end
      gnt_ack = (ack_due.size() != 0) && (ack_due[0] <= cycle);
      #0.1;
      if (gnt_valid && gnt.last && grant_queue.size() != 0) begin
        if (grant_queue[0].track) ack_due.push_back(cycle + 2);
        void'(grant_queue.pop_front());
        beat_index = 0;
      end else if (gnt_valid) begin
        beat_index++;
      end
      if (gnt_ack) begin
        void'(ack_due.pop_front());
        void'(unacked.pop_front());
        ack_count++;
      end
    end
    #0.1;
    if (unacked_valid != '0 || unacked.size() != 0)
      fail("grants left unacknowledged after the drain");

    $display(
        "acquires %0d/%0d (%0d uncached), grants %0d (%0d uncached, %0d main done), beats %0d, acks %0d, lookup hits %0d, next-cycle first beats %0d",
        acq_count, req_count, uc_acq_count, grant_count, uc_gnt_count, main_done_count,
        beat_count, ack_count, lookup_hits, first_beat_checks);
    if (acq_count < Cycles / 10 || grant_count < Cycles / 20 || ack_count < Cycles / 40 ||
        first_beat_checks == 0 || uc_acq_count < Cycles / 100 || uc_gnt_count < Cycles / 100)
      fail("too little traffic");
    if (errors == 0) $display("PASS tb_inner_port build %0d", Build);
    else $display("FAIL tb_inner_port build %0d: %0d errors", Build, errors);
    $finish;
  end

endmodule
