// Core port front end: every load and store gets exactly one response under bursts of bypass answers.
`include "dz_typedef.svh"

module tb_core_rsp #(
    parameter int unsigned Build = 0
);

  import dz_pkg::*;

  localparam dz_cfg_t Cfg = dz_build_cfg(Build);
  `DZ_TYPEDEF_ALL(dz, Cfg)

  localparam int unsigned PaBits = Cfg.pa_bits;
  localparam int unsigned WordBits = Cfg.core_data_bits;
  localparam int unsigned CoreTag = Cfg.core_tag_bits;
  localparam int unsigned Tags = 1 << CoreTag;
  localparam int unsigned DrainLimit = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR t=%0d: %s", cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  dz_core_req_t                core_req = '0;
  dz_core_rsp_t                core_rsp;
  logic                        lp_valid;
  logic         [ CoreTag-1:0] lp_tag;
  logic                        rq_pending;
  logic                        bubble;
  logic                        lr_valid;
  logic                        lr_ready;
  dz_core_ld_req_t             lr_req;
  logic                        at_valid;
  logic                        at_ready;
  dz_core_st_req_t             at_req;
  logic                        at_busy_q = 1'b0;
  logic                        mt_valid;
  logic                        mt_ready;
  dz_core_st_req_t             mt_req;
  logic                        mt_busy_q = 1'b0;
  logic                        byp_ld_valid;
  logic                        byp_ld_ready = 1'b1;
  dz_core_ld_req_t             byp_ld_req;
  logic                        byp_st_valid;
  logic                        byp_st_ready = 1'b1;
  dz_core_st_req_t             byp_st_req;
  logic                        lp_rsp_valid_q = 1'b0;
  dz_core_ld_rsp_t             lp_rsp_q;
  logic                        byp_ld_rsp_valid_q = 1'b0;
  dz_core_ld_rsp_t             byp_ld_rsp_q;
  logic                        at_ld_rsp_valid_q = 1'b0;
  logic                        at_ld_rsp_ready;
  dz_core_ld_rsp_t             at_ld_rsp_q;
  logic                        byp_st_rsp_valid_q = 1'b0;
  dz_core_st_rsp_t             byp_st_rsp_q;
  logic                        at_st_rsp_valid_q = 1'b0;
  logic                        at_st_rsp_ready;
  dz_core_st_rsp_t             at_st_rsp_q;
  logic                        mt_st_rsp_valid_q = 1'b0;
  logic                        mt_st_rsp_ready;
  dz_core_st_rsp_t             mt_st_rsp_q;

  dz_pipe_core_if #(
      .Cfg       (Cfg),
      .core_req_t(dz_core_req_t),
      .core_rsp_t(dz_core_rsp_t),
      .ld_req_t  (dz_core_ld_req_t),
      .st_req_t  (dz_core_st_req_t),
      .ld_rsp_t  (dz_core_ld_rsp_t),
      .st_rsp_t  (dz_core_st_rsp_t)
  ) u_core_if (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_req_i        (core_req),
      .core_rsp_o        (core_rsp),
      .init_done_i       (1'b1),
      .lp_valid_o        (lp_valid),
      .lp_tag_o          (lp_tag),
      .lp_addr_o         (),
      .lp_size_o         (),
      .rq_lp_pending_i   (rq_pending),
      .rq_space_i        (1'b1),
      .ld_stop_i         (1'b0),
      .bubble_o          (bubble),
      .smb_valid_o       (),
      .smb_addr_o        (),
      .smb_size_o        (),
      .smb_data_o        (),
      .smb_has_free_i    (1'b1),
      .lr_valid_o        (lr_valid),
      .lr_ready_i        (lr_ready),
      .lr_req_o          (lr_req),
      .at_valid_o        (at_valid),
      .at_ready_i        (at_ready),
      .at_req_o          (at_req),
      .at_byp_valid_i    (1'b0),
      .at_byp_ready_o    (),
      .at_byp_req_i      ('0),
      .at_busy_i         (at_busy_q),
      .mt_busy_i         (mt_busy_q),
      .mt_valid_o        (mt_valid),
      .mt_ready_i        (mt_ready),
      .mt_req_o          (mt_req),
      .zero_valid_o      (),
      .zero_line_o       (),
      .byp_ld_valid_o    (byp_ld_valid),
      .byp_ld_ready_i    (byp_ld_ready),
      .byp_ld_req_o      (byp_ld_req),
      .byp_st_valid_o    (byp_st_valid),
      .byp_st_ready_i    (byp_st_ready),
      .byp_st_req_o      (byp_st_req),
      .byp_resv_clear_o  (),
      .lp_rsp_valid_i    (lp_rsp_valid_q),
      .lp_rsp_i          (lp_rsp_q),
      .byp_ld_rsp_valid_i(byp_ld_rsp_valid_q),
      .byp_ld_rsp_i      (byp_ld_rsp_q),
      .at_ld_rsp_valid_i (at_ld_rsp_valid_q),
      .at_ld_rsp_ready_o (at_ld_rsp_ready),
      .at_ld_rsp_i       (at_ld_rsp_q),
      .byp_st_rsp_valid_i(byp_st_rsp_valid_q),
      .byp_st_rsp_i      (byp_st_rsp_q),
      .at_st_rsp_valid_i (at_st_rsp_valid_q),
      .at_st_rsp_ready_o (at_st_rsp_ready),
      .at_st_rsp_i       (at_st_rsp_q),
      .mt_st_rsp_valid_i (mt_st_rsp_valid_q),
      .mt_st_rsp_ready_o (mt_st_rsp_ready),
      .mt_st_rsp_i       (mt_st_rsp_q)
  );

  // SCOREBOARD
  // Each tag in flight on a channel has the data its response must carry
  logic [Tags-1:0] ld_open = '0;
  logic [Tags-1:0] st_open = '0;
  logic [WordBits-1:0] ld_expect[Tags];
  logic [63:0] st_expect[Tags];
  int unsigned ld_answers = 0;
  int unsigned st_answers = 0;
  int unsigned byp_ld_answers = 0;
  int unsigned byp_ld_burst = 0;
  int unsigned byp_ld_burst_max = 0;
  int unsigned ld_fires = 0;
  int unsigned st_fires = 0;

  function automatic logic [WordBits-1:0] ld_word(logic [CoreTag-1:0] tag);
    return {(WordBits / 32) {$urandom()}} ^ WordBits'(tag);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (core_rsp.ld_rsp_valid) begin
        ld_answers++;
        if (!ld_open[core_rsp.ld_rsp.tag]) begin
          fail($sformatf("load response with tag %0d that is not in flight", core_rsp.ld_rsp.tag));
        end else if (core_rsp.ld_rsp.data != ld_expect[core_rsp.ld_rsp.tag]) begin
          fail($sformatf("load response with tag %0d carries the wrong data", core_rsp.ld_rsp.tag));
        end
        ld_open[core_rsp.ld_rsp.tag] <= 1'b0;
      end
      if (core_rsp.st_rsp_valid) begin
        st_answers++;
        if (!st_open[core_rsp.st_rsp.tag]) begin
          fail($sformatf("store response with tag %0d that is not in flight", core_rsp.st_rsp.tag));
        end else if (core_rsp.st_rsp.data != st_expect[core_rsp.st_rsp.tag]) begin
          fail($sformatf("store response with tag %0d carries the wrong data",
                         core_rsp.st_rsp.tag));
        end
        st_open[core_rsp.st_rsp.tag] <= 1'b0;
      end
      if (core_req.ld_valid && core_rsp.ld_ready) begin
        ld_open[core_req.ld.tag] <= 1'b1;
        ld_fires <= ld_fires + 1;
      end
      if (core_req.st_valid && core_rsp.st_ready) begin
        if (dz_st_op_responds(core_req.st.op)) st_open[core_req.st.tag] <= 1'b1;
        st_fires <= st_fires + 1;
      end
      if (lp_valid && bubble) fail("load pipe given a new load in a bubble cycle");
      if (lp_valid && rq_pending) fail("new load issued while a replay waits");
    end
  end

  // LOAD PIPE MODEL
  // Stage 0 takes a new load or a woken replay, never in a bubble; stage 3 answers or replays.
  typedef struct {
    logic [CoreTag-1:0] tag;
    int unsigned        wake;
  } replay_t;

  replay_t                   replays      [$];
  logic    [          3:1]   stage_valid_q = '0;
  logic    [  CoreTag-1:0]   stage_tag_q   [1:3];
  int unsigned               miss_percent = 0;
  logic                      replay_take;
  int unsigned               replay_index;

  always_comb begin
    rq_pending   = 1'b0;
    replay_index = 0;
    for (int unsigned index = 0; index < replays.size(); index++) begin
      if (!rq_pending && replays[index].wake <= cycle) begin
        rq_pending   = 1'b1;
        replay_index = index;
      end
    end
  end

  assign replay_take = rq_pending && !bubble;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q  <= '0;
      lp_rsp_valid_q <= 1'b0;
    end else begin
      stage_valid_q[1] <= lp_valid || replay_take;
      stage_tag_q[1]   <= replay_take ? replays[replay_index].tag : lp_tag;
      if (replay_take) replays.delete(replay_index);
      stage_valid_q[2] <= stage_valid_q[1];
      stage_tag_q[2]   <= stage_tag_q[1];
      lp_rsp_valid_q   <= 1'b0;
      if (stage_valid_q[2]) begin
        if ($urandom_range(99) < miss_percent) begin
          replays.push_back('{tag: stage_tag_q[2], wake: cycle + $urandom_range(30, 3)});
        end else begin
          lp_rsp_valid_q    <= 1'b1;
          lp_rsp_q          <= '0;
          lp_rsp_q.tag      <= stage_tag_q[2];
          lp_rsp_q.data     <= ld_expect[stage_tag_q[2]];
        end
      end
    end
  end

  // BYPASS MODEL
  // Loads are answered one a cycle with no ready. Answers are held back and then released
  // back to back, as R beats of several ordering IDs can arrive.
  logic [CoreTag-1:0] byp_ld_tags[$];
  logic [CoreTag-1:0] byp_st_tags[$];
  int unsigned        byp_hold_until = 0;
  int unsigned        byp_release_at = 0;  // directed: first answer no earlier than this
  logic               byp_burst_mode = 1'b0;
  int unsigned        byp_burst_size = 5;

  always @(posedge clk) begin
    if (!rst_n) begin
      byp_ld_rsp_valid_q <= 1'b0;
      byp_st_rsp_valid_q <= 1'b0;
    end else begin
      if (byp_ld_valid && byp_ld_ready) byp_ld_tags.push_back(byp_ld_req.tag);
      if (byp_st_valid && byp_st_ready && dz_st_op_responds(byp_st_req.op)) begin
        byp_st_tags.push_back(byp_st_req.tag);
      end

      byp_ld_rsp_valid_q <= 1'b0;
      if (byp_ld_tags.size() != 0 && cycle >= byp_release_at &&
          (!byp_burst_mode || cycle >= byp_hold_until || byp_ld_tags.size() >= byp_burst_size ||
           byp_ld_rsp_valid_q)) begin
        byp_ld_rsp_valid_q <= 1'b1;
        byp_ld_rsp_q       <= '0;
        byp_ld_rsp_q.tag   <= byp_ld_tags[0];
        byp_ld_rsp_q.data  <= ld_expect[byp_ld_tags[0]];
        void'(byp_ld_tags.pop_front());
      end

      byp_st_rsp_valid_q <= 1'b0;
      if (byp_st_tags.size() != 0 && $urandom_range(3) == 0) begin
        byp_st_rsp_valid_q <= 1'b1;
        byp_st_rsp_q       <= '0;
        byp_st_rsp_q.tag   <= byp_st_tags[0];
        byp_st_rsp_q.data  <= st_expect[byp_st_tags[0]];
        void'(byp_st_tags.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (byp_ld_rsp_valid_q) begin
        byp_ld_answers++;
        byp_ld_burst++;
        if (byp_ld_burst > byp_ld_burst_max) byp_ld_burst_max = byp_ld_burst;
      end else begin
        byp_ld_burst = 0;
      end
    end
  end

  // ATOMICS UNIT AND MAINTENANCE ENGINE MODELS
  // One operation at a time, busy from the handshake until its response is taken
  int unsigned at_due = 0;
  int unsigned mt_due = 0;
  logic        at_is_lr_q = 1'b0;
  logic [CoreTag-1:0] at_tag_q;
  logic [CoreTag-1:0] mt_tag_q;

  assign at_ready = !at_busy_q;
  assign lr_ready = !at_busy_q && !at_valid;
  assign mt_ready = !mt_busy_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      at_busy_q         <= 1'b0;
      mt_busy_q         <= 1'b0;
      at_ld_rsp_valid_q <= 1'b0;
      at_st_rsp_valid_q <= 1'b0;
      mt_st_rsp_valid_q <= 1'b0;
    end else begin
      if (at_valid && at_ready) begin
        at_busy_q  <= 1'b1;
        at_is_lr_q <= 1'b0;
        at_tag_q   <= at_req.tag;
        at_due     = cycle + $urandom_range(12, 2);
      end else if (lr_valid && lr_ready) begin
        at_busy_q  <= 1'b1;
        at_is_lr_q <= 1'b1;
        at_tag_q   <= lr_req.tag;
        at_due     = cycle + $urandom_range(12, 2);
      end
      if (at_busy_q && cycle == at_due) begin
        if (at_is_lr_q) begin
          at_ld_rsp_valid_q <= 1'b1;
          at_ld_rsp_q       <= '0;
          at_ld_rsp_q.tag   <= at_tag_q;
          at_ld_rsp_q.data  <= ld_expect[at_tag_q];
        end else begin
          at_st_rsp_valid_q <= 1'b1;
          at_st_rsp_q       <= '0;
          at_st_rsp_q.tag   <= at_tag_q;
          at_st_rsp_q.data  <= st_expect[at_tag_q];
        end
      end
      if (at_ld_rsp_valid_q && at_ld_rsp_ready) begin
        at_ld_rsp_valid_q <= 1'b0;
        at_busy_q         <= 1'b0;
      end
      if (at_st_rsp_valid_q && at_st_rsp_ready) begin
        at_st_rsp_valid_q <= 1'b0;
        at_busy_q         <= 1'b0;
      end

      if (mt_valid && mt_ready) begin
        mt_busy_q <= 1'b1;
        mt_tag_q  <= mt_req.tag;
        mt_due    = cycle + $urandom_range(12, 2);
      end
      if (mt_busy_q && cycle == mt_due) begin
        mt_st_rsp_valid_q <= 1'b1;
        mt_st_rsp_q       <= '0;
        mt_st_rsp_q.tag   <= mt_tag_q;
        mt_st_rsp_q.data  <= st_expect[mt_tag_q];
      end
      if (mt_st_rsp_valid_q && mt_st_rsp_ready) begin
        mt_st_rsp_valid_q <= 1'b0;
        mt_busy_q         <= 1'b0;
      end
    end
  end

  // DRIVERS
  function automatic int free_tag(logic [Tags-1:0] open);
    int unsigned start;
    start = $urandom_range(Tags - 1);
    for (int unsigned step = 0; step < Tags; step++) begin
      if (!open[(start+step)%Tags]) return int'((start + step) % Tags);
    end
    return -1;
  endfunction

  function automatic dz_core_ld_req_t ld_op(dz_ld_op_e op, dz_mem_e mem, logic [CoreTag-1:0] tag,
                                            logic [PaBits-1:0] addr, int unsigned order);
    dz_core_ld_req_t req;
    req       = '0;
    req.op    = op;
    req.mem   = mem;
    req.tag   = tag;
    req.addr  = addr;
    req.size  = DzSizeDouble;
    req.order = order;
    return req;
  endfunction

  // Offer one load and hold it until it is taken
  task automatic load(dz_ld_op_e op, dz_mem_e mem, logic [PaBits-1:0] addr, int unsigned order);
    int tag;
    int unsigned fires;
    do begin
      @(negedge clk);
      tag = free_tag(ld_open);
    end while (tag < 0);
    ld_expect[tag]    = ld_word(CoreTag'(tag));
    core_req.ld       = ld_op(op, mem, CoreTag'(tag), addr, order);
    core_req.ld_valid = 1'b1;
    fires             = ld_fires;
    do begin
      @(posedge clk);
      #1;
    end while (ld_fires == fires);
    core_req.ld_valid = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited;
    core_req.ld_valid = 1'b0;
    core_req.st_valid = 1'b0;
    byp_burst_mode    = 1'b0;
    waited            = 0;
    while ((ld_open != '0 || st_open != '0) && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    if (ld_open != '0) fail($sformatf("loads never answered, tags %b", ld_open));
    if (st_open != '0) fail($sformatf("stores never answered, tags %b", st_open));
  endtask

  // CASES
  // Five NC and device loads on three ordering IDs, then a hit every cycle while their five
  // answers arrive back to back
  task automatic case_burst_under_hits();
    int unsigned first;
    miss_percent   = 0;
    byp_release_at = cycle + 24;
    for (int unsigned index = 0; index < 5; index++) begin
      load(DZ_LD_LOAD, (index < 3) ? DZ_MEM_NC : DZ_MEM_DEVICE,
           PaBits'((index < 3) ? 'h4000_0800 + 'h10 * index : 'h5000_0808 + 'h10 * (index - 3)),
           index / 2);
    end
    first = cycle;
    while (cycle < byp_release_at + 12) begin
      load(DZ_LD_LOAD, DZ_MEM_WB, PaBits'('h1000 + 'h40 * ($urandom_range(3))), 0);
    end
    byp_release_at = 0;
    drain();
    if (byp_ld_burst_max < 5) fail("the five bypass answers did not arrive back to back");
  endtask

  task automatic random_loads(int unsigned operations);
    for (int unsigned count = 0; count < operations; count++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 65) begin
        load(DZ_LD_LOAD, DZ_MEM_WB, PaBits'('h1000 + 'h8 * $urandom_range(63)), 0);
      end else if (pick < 95) begin
        load(DZ_LD_LOAD, ($urandom_range(1) != 0) ? DZ_MEM_NC : DZ_MEM_DEVICE,
             PaBits'('h4000_0000 + 'h8 * $urandom_range(63)), $urandom_range(3));
      end else begin
        load(DZ_LD_LR, DZ_MEM_WB, PaBits'('h2000 + 'h8 * $urandom_range(7)), 0);
      end
      if ($urandom_range(3) == 0) @(negedge clk);
    end
  endtask

  task automatic random_stores(int unsigned operations);
    for (int unsigned count = 0; count < operations; count++) begin
      dz_core_st_req_t req;
      int              tag;
      int unsigned     pick;
      int unsigned     fires;
      do begin
        @(negedge clk);
        tag = free_tag(st_open);
      end while (tag < 0);
      pick      = $urandom_range(99);
      req       = '0;
      req.tag   = CoreTag'(tag);
      req.addr  = PaBits'('h3000 + 'h8 * $urandom_range(63));
      req.size  = DzSizeDouble;
      req.order = $urandom_range(3);
      req.mem   = DZ_MEM_WB;
      if (pick < 30) begin
        req.op = DZ_ST_STORE;
      end else if (pick < 45) begin
        req.op   = DZ_ST_STORE;
        req.mem  = DZ_MEM_NC;
        req.addr = PaBits'('h4000_1000 + 'h8 * $urandom_range(63));
      end else if (pick < 70) begin
        req.op   = DZ_ST_SC;
        req.mem  = ($urandom_range(1) != 0) ? DZ_MEM_NC : DZ_MEM_DEVICE;
        req.addr = PaBits'('h4000_2000);
      end else if (pick < 85) begin
        req.op = DZ_ST_AMO_ADD;
      end else begin
        req.op = DZ_ST_FENCE;
      end
      st_expect[tag]    = {$urandom(), $urandom()};
      core_req.st       = req;
      core_req.st_valid = 1'b1;
      fires             = st_fires;
      do begin
        @(posedge clk);
        #1;
      end while (st_fires == fires);
      core_req.st_valid = 1'b0;
      repeat ($urandom_range(6)) @(negedge clk);
    end
  endtask

  // Random bypass readies and bursts of held load answers
  task automatic random_bypass();
    forever begin
      @(negedge clk);
      byp_ld_ready = $urandom_range(7) != 0;
      byp_st_ready = $urandom_range(7) != 0;
      if (cycle >= byp_hold_until) begin
        byp_hold_until = cycle + $urandom_range(40, 4);
        byp_burst_size = $urandom_range(7, 1);
      end
    end
  endtask

  // Random loads and store-channel operations of every kind, with replays and held bursts
  task automatic case_random(int unsigned operations);
    miss_percent   = 20;
    byp_burst_mode = 1'b1;
    fork
      random_bypass();
    join_none
    fork
      random_loads(operations);
      random_stores(operations / 4);
    join
    disable fork;
    byp_ld_ready = 1'b1;
    byp_st_ready = 1'b1;
    drain();
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    case_burst_under_hits();
    $display("tb_core_rsp: burst case answered %0d loads, longest bypass run %0d", ld_answers,
             byp_ld_burst_max);
    byp_ld_burst_max = 0;
    case_random(3000);
    $display("tb_core_rsp: %0d load and %0d store responses, %0d from the bypass, longest run %0d",
             ld_answers, st_answers, byp_ld_answers, byp_ld_burst_max);
    if (byp_ld_burst_max < 5) fail("random traffic never sent five bypass answers back to back");
    if (errors == 0) $display("PASS tb_core_rsp build %0d", Build);
    else $display("FAIL tb_core_rsp build %0d: %0d errors", Build, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_core_rsp: timeout");
    $finish;
  end

endmodule
