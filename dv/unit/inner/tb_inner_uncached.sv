// Random testbench of the NC and device path of the inner port: acquires to the bypass and grants back.
`timescale 1ns / 1ps
`include "dz_typedef.svh"

module tb_inner_uncached #(
    parameter int unsigned Build = 1,
    parameter int unsigned Seed  = 1,
    parameter int unsigned Ops   = 4000
);

  import dz_pkg::*;

  localparam dz_cfg_t Cfg = dz_build_cfg(Build);
  localparam int unsigned Ports = Cfg.inner_ports;
  localparam int unsigned PortBits = dz_log2(Cfg.inner_ports);
  localparam int unsigned TagBits = Cfg.core_tag_bits;
  localparam int unsigned CoreBits = Cfg.core_data_bits;
  localparam int unsigned Depth = 2;

  `DZ_TYPEDEF_ALL(t, Cfg)

  typedef logic [TagBits+PortBits-1:0] wide_tag_t;

  `DZ_TYPEDEF_CORE(t_uc, t_addr_t, t_core_data_t, wide_tag_t, t_order_t)

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic          [   Ports-1:0] acq_valid;
  logic          [   Ports-1:0] acq_ready;
  t_inner_acq_t                 acq          [Ports];
  logic                         ld_valid;
  logic                         ld_ready;
  t_uc_ld_req_t                 ld_req;
  logic                         st_valid;
  logic                         st_ready;
  t_uc_st_req_t                 st_req;
  logic                         ld_rsp_valid;
  t_uc_ld_rsp_t                 ld_rsp;
  logic                         st_rsp_valid;
  t_uc_st_rsp_t                 st_rsp;
  logic          [   Ports-1:0] gnt_valid;
  logic          [   Ports-1:0] gnt_ready;
  logic          [ TagBits-1:0] gnt_tag      [Ports];
  dz_gnt_op_e                   gnt_op       [Ports];
  dz_err_e                      gnt_err      [Ports];
  logic          [   Ports-1:0] gnt_exokay;
  logic          [CoreBits-1:0] gnt_data     [Ports];

  dz_inner_uncached #(
      .Cfg     (Cfg),
      .acq_t   (t_inner_acq_t),
      .ld_req_t(t_uc_ld_req_t),
      .st_req_t(t_uc_st_req_t),
      .ld_rsp_t(t_uc_ld_rsp_t),
      .st_rsp_t(t_uc_st_rsp_t),
      .Depth   (Depth)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .acq_valid_i   (acq_valid),
      .acq_ready_o   (acq_ready),
      .acq_i         (acq),
      .ld_valid_o    (ld_valid),
      .ld_ready_i    (ld_ready),
      .ld_req_o      (ld_req),
      .st_valid_o    (st_valid),
      .st_ready_i    (st_ready),
      .st_req_o      (st_req),
      .ld_rsp_valid_i(ld_rsp_valid),
      .ld_rsp_i      (ld_rsp),
      .st_rsp_valid_i(st_rsp_valid),
      .st_rsp_i      (st_rsp),
      .gnt_valid_o   (gnt_valid),
      .gnt_ready_i   (gnt_ready),
      .gnt_tag_o     (gnt_tag),
      .gnt_op_o      (gnt_op),
      .gnt_err_o     (gnt_err),
      .gnt_exokay_o  (gnt_exokay),
      .gnt_data_o    (gnt_data)
  );

  // EXPECTED GRANTS
  // Each acquire taken is remembered by source L1 and tag until its grant. The bypass model
  // answers in any order, with random data, errors and SC outcomes, and the expected grant is
  // written when the answer is given.
  typedef struct {
    bit                  write;
    bit                  answered;
    dz_err_e             err;
    logic                exokay;
    logic [CoreBits-1:0] data;
  } expect_t;

  expect_t     open_acq[Ports][int];
  int unsigned errors = 0;
  int unsigned issued = 0;
  int unsigned granted = 0;
  int unsigned reads = 0;
  int unsigned locked = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ACQUIRE DRIVERS
  // A request is held until its handshake. Tags in use by an open acquire of the same L1 are
  // not reused.
  bit stop_acq = 1'b0;

  function automatic t_inner_acq_t random_acq(int unsigned port);
    t_inner_acq_t a;
    int tag;
    a = '0;
    do tag = $urandom_range(0, (1 << TagBits) - 1); while (open_acq[port].exists(tag));
    a.tag   = TagBits'(tag);
    a.op    = ($urandom_range(0, 1) == 0) ? DZ_ACQ_UC_READ : DZ_ACQ_UC_WRITE;
    a.size  = 3'($urandom_range(0, 3));
    a.addr  = t_addr_t'({$urandom, $urandom}) & ~t_addr_t'((1 << a.size) - 1);
    a.data  = CoreBits'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                         $urandom});
    a.lock  = ($urandom_range(0, 5) == 0);
    a.mem   = dz_mem_e'($urandom_range(0, 2));
    a.order = t_order_t'($urandom);
    return a;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_valid <= '0;
      for (int unsigned port = 0; port < Ports; port++) acq[port] <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (acq_valid[port] && acq_ready[port]) begin
          expect_t e;
          e.write    = acq[port].op == DZ_ACQ_UC_WRITE;
          e.answered = 1'b0;
          e.err      = DZ_ERR_NONE;
          e.exokay   = 1'b0;
          e.data     = '0;
          open_acq[port][int'(acq[port].tag)] = e;
          if (open_acq[port].num() > Depth) begin
            fail($sformatf("L1 %0d: more than %0d acquires open", port, Depth));
          end
        end
        if ((!acq_valid[port] || acq_ready[port]) && !stop_acq && issued < Ops &&
            ($urandom_range(0, 3) != 0) && open_acq[port].num() < (1 << TagBits) - 1) begin
          acq[port]       <= random_acq(port);
          acq_valid[port] <= 1'b1;
          issued++;
        end else if (acq_valid[port] && acq_ready[port]) begin
          acq_valid[port] <= 1'b0;
        end
      end
    end
  end

  // BYPASS MODEL
  // Ready is registered and random. Requests are checked against the acquire taken in the same
  // cycle, then answered after a random delay, in random order.
  typedef struct {
    int unsigned due;
    bit          write;
    wide_tag_t   tag;
    logic        lock;
  } answer_t;

  answer_t pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_ready <= 1'b0;
      st_ready <= 1'b0;
    end else begin
      ld_ready <= ($urandom_range(0, 3) != 0);
      st_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Each bypass request must be the acquire taken in the same cycle, with its source L1 above
  // the tag and NC attributes for a cacheable one
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned takers;
      takers = 0;
      for (int unsigned port = 0; port < Ports; port++) begin
        if (acq_valid[port] && acq_ready[port]) begin
          t_inner_acq_t a;
          wide_tag_t tag;
          dz_mem_e mem;
          answer_t ans;
          takers++;
          a   = acq[port];
          tag = {PortBits'(port), a.tag};
          mem = (a.mem == DZ_MEM_DEVICE) ? DZ_MEM_DEVICE : DZ_MEM_NC;
          if (a.op == DZ_ACQ_UC_WRITE) begin
            if (!(st_valid && st_ready)) fail("write acquire taken without a store request");
            else if (st_req.tag != tag || st_req.addr != a.addr || st_req.size != a.size ||
                     st_req.data != a.data || st_req.mem != mem || st_req.order != a.order ||
                     st_req.op != (a.lock ? DZ_ST_SC : DZ_ST_STORE)) begin
              fail($sformatf("L1 %0d: store request differs from its acquire", port));
            end
          end else begin
            if (!(ld_valid && ld_ready)) fail("read acquire taken without a load request");
            else if (ld_req.tag != tag || ld_req.addr != a.addr || ld_req.size != a.size ||
                     ld_req.mem != mem || ld_req.order != a.order ||
                     ld_req.op != (a.lock ? DZ_LD_LR : DZ_LD_LOAD)) begin
              fail($sformatf("L1 %0d: load request differs from its acquire", port));
            end
          end
          ans.due   = cycle + $urandom_range(1, 30);
          ans.write = a.op == DZ_ACQ_UC_WRITE;
          ans.tag   = tag;
          ans.lock  = a.lock;
          pending.push_back(ans);
        end
      end
      if (takers > 1) fail("two acquires taken in one cycle");
      if ((ld_valid && ld_ready || st_valid && st_ready) && takers == 0) begin
        fail("bypass request without an acquire");
      end
      if (ld_valid && st_valid) fail("load and store request in one cycle");
    end
  end

  // At most one load and one store answer a cycle, the oldest due of each kind
  always @(negedge clk) begin
    int ld_pick;
    int st_pick;
    ld_rsp_valid = 1'b0;
    st_rsp_valid = 1'b0;
    ld_rsp       = '0;
    st_rsp       = '0;
    ld_pick      = -1;
    st_pick      = -1;
    if (rst_n) begin
      foreach (pending[i]) begin
        if (pending[i].due <= cycle && ($urandom_range(0, 2) != 0)) begin
          if (pending[i].write && st_pick < 0) st_pick = i;
          if (!pending[i].write && ld_pick < 0) ld_pick = i;
        end
      end
      if (ld_pick >= 0) begin
        answer_t a;
        int unsigned port;
        a = pending[ld_pick];
        port = int'(a.tag[TagBits+:PortBits]);
        ld_rsp_valid = 1'b1;
        ld_rsp.tag   = a.tag;
        ld_rsp.data  = CoreBits'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                  $urandom, $urandom});
        ld_rsp.err   = ($urandom_range(0, 7) == 0) ? DZ_ERR_BUS : DZ_ERR_NONE;
        if (!open_acq[port].exists(int'(a.tag[TagBits-1:0]))) fail("answer for no open acquire");
        else begin
          open_acq[port][int'(a.tag[TagBits-1:0])].answered = 1'b1;
          open_acq[port][int'(a.tag[TagBits-1:0])].err      = ld_rsp.err;
          open_acq[port][int'(a.tag[TagBits-1:0])].data     = ld_rsp.data;
          open_acq[port][int'(a.tag[TagBits-1:0])].exokay   = 1'b0;
        end
      end
      if (st_pick >= 0) begin
        answer_t a;
        int unsigned port;
        logic success;
        a = pending[st_pick];
        port = int'(a.tag[TagBits+:PortBits]);
        success = a.lock && ($urandom_range(0, 1) == 0);
        st_rsp_valid = 1'b1;
        st_rsp.tag   = a.tag;
        st_rsp.data  = success ? 64'd0 : 64'd1;
        st_rsp.err   = ($urandom_range(0, 7) == 0) ? DZ_ERR_BUS : DZ_ERR_NONE;
        if (!open_acq[port].exists(int'(a.tag[TagBits-1:0]))) fail("answer for no open acquire");
        else begin
          open_acq[port][int'(a.tag[TagBits-1:0])].answered = 1'b1;
          open_acq[port][int'(a.tag[TagBits-1:0])].err      = st_rsp.err;
          open_acq[port][int'(a.tag[TagBits-1:0])].exokay   = success;
          open_acq[port][int'(a.tag[TagBits-1:0])].data     = '0;
        end
        locked += success;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int ld_idx;
      int st_idx;
      ld_idx = -1;
      st_idx = -1;
      foreach (pending[i]) begin
        if (ld_rsp_valid && !pending[i].write && pending[i].tag == ld_rsp.tag) ld_idx = i;
        if (st_rsp_valid && pending[i].write && pending[i].tag == st_rsp.tag) st_idx = i;
      end
      if (ld_idx >= 0 && st_idx > ld_idx) st_idx--;
      if (ld_idx >= 0) pending.delete(ld_idx);
      if (st_idx >= 0) pending.delete(st_idx);
    end
  end

  // GRANT CHECKS
  // The L1 side takes grants with random backpressure. Every grant must match an answered acquire
  // of its L1 with the answer's error, data and SC outcome.
  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_ready <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (gnt_valid[port] && gnt_ready[port]) begin
          int tag;
          expect_t e;
          tag = int'(gnt_tag[port]);
          if (!open_acq[port].exists(tag)) begin
            fail($sformatf("L1 %0d: grant with tag %0d and no acquire open", port, tag));
          end else begin
            e = open_acq[port][tag];
            if (!e.answered) fail($sformatf("L1 %0d: grant of tag %0d before its answer", port, tag));
            if (gnt_op[port] != (e.write ? DZ_GNT_ACK : DZ_GNT_UDATA)) begin
              fail($sformatf("L1 %0d: grant of tag %0d has op %s", port, tag, gnt_op[port].name()));
            end
            if (gnt_err[port] != e.err) fail($sformatf("L1 %0d: grant of tag %0d error differs", port, tag));
            if (gnt_exokay[port] != e.exokay) begin
              fail($sformatf("L1 %0d: grant of tag %0d exokay %0b, expected %0b", port, tag,
                             gnt_exokay[port], e.exokay));
            end
            if (!e.write && gnt_data[port] != e.data) begin
              fail($sformatf("L1 %0d: grant of tag %0d data differs", port, tag));
            end
            reads += !e.write;
            open_acq[port].delete(tag);
            granted++;
          end
        end
        gnt_ready[port] <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  // SEQUENCE
  initial begin
    void'($urandom(Seed));
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait (issued >= Ops);
    stop_acq = 1'b1;
    repeat (200) @(posedge clk);
    for (int unsigned port = 0; port < Ports; port++) begin
      if (open_acq[port].num() != 0) fail($sformatf("L1 %0d: %0d acquires never granted", port,
                                                   open_acq[port].num()));
    end
    if (granted < Ops / 2) fail($sformatf("only %0d of %0d acquires granted", granted, Ops));
    $display("%0d acquires granted, %0d reads, %0d successful SCs", granted, reads, locked);
    if (errors == 0) $display("PASS tb_inner_uncached build %0d", Build);
    else $display("FAIL tb_inner_uncached build %0d: %0d errors", Build, errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_inner_uncached: watchdog");
    $finish;
  end

endmodule
