// Core port front end and atomics unit: NC and device atomics against earlier stores.
`include "dz_typedef.svh"

module tb_core_order #(
    parameter int unsigned Build = 0
);

  import dz_pkg::*;
  import dz_pipe_pkg::*;

  localparam dz_cfg_t Cfg = dz_build_cfg(Build);
  `DZ_TYPEDEF_ALL(dz, Cfg)

  localparam int unsigned PaBits = Cfg.pa_bits;
  localparam int unsigned LineAddr = dz_line_addr_bits(Cfg);
  localparam int unsigned WordBits = Cfg.core_data_bits;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned BankBits = dz_bank_bits(Cfg);
  localparam int unsigned MshrBits = dz_mshr_bits(Cfg);
  localparam int unsigned CoreTag = Cfg.core_tag_bits;
  localparam int unsigned WaitLimit = 4;  // cycles to an answer that needs no ordering

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR t=%0d: %s", cycle, message);
  endtask

  always @(negedge clk) cycle++;

  // STIMULUS AND ENVIRONMENT
  dz_core_req_t               core_req = '0;
  dz_core_rsp_t               core_rsp;
  logic                       smb_empty = 1'b1;
  logic                       stores_done = 1'b1;
  logic                       store_error = 1'b0;
  logic                       byp_st_ready = 1'b1;

  // CORE PORT FRONT END
  logic                       lp_valid;
  logic                       smb_valid;
  logic                       lr_valid;
  logic                       lr_ready;
  dz_core_ld_req_t            lr_req;
  logic                       at_valid;
  logic                       at_ready;
  dz_core_st_req_t            at_req;
  logic                       at_busy;
  logic                       at_byp_valid;
  logic                       at_byp_ready;
  dz_core_st_req_t            at_byp_req;
  logic                       mt_valid;
  logic                       byp_ld_valid;
  dz_core_ld_req_t            byp_ld_req;
  logic                       byp_st_valid;
  dz_core_st_req_t            byp_st_req;
  logic                       byp_resv_clear;
  logic                       at_ld_rsp_valid;
  logic                       at_ld_rsp_ready;
  dz_core_ld_rsp_t            at_ld_rsp;
  logic                       at_st_rsp_valid;
  logic                       at_st_rsp_ready;
  dz_core_st_rsp_t            at_st_rsp;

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
      .lp_tag_o          (),
      .lp_addr_o         (),
      .lp_size_o         (),
      .rq_lp_pending_i   (1'b0),
      .rq_space_i        (1'b1),
      .ld_stop_i         (1'b0),
      .bubble_o          (),
      .smb_valid_o       (smb_valid),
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
      .at_byp_valid_i    (at_byp_valid),
      .at_byp_ready_o    (at_byp_ready),
      .at_byp_req_i      (at_byp_req),
      .at_busy_i         (at_busy),
      .mt_busy_i         (1'b0),
      .mt_valid_o        (mt_valid),
      .mt_ready_i        (1'b1),
      .mt_req_o          (),
      .zero_valid_o      (),
      .zero_line_o       (),
      .byp_ld_valid_o    (byp_ld_valid),
      .byp_ld_ready_i    (1'b1),
      .byp_ld_req_o      (byp_ld_req),
      .byp_st_valid_o    (byp_st_valid),
      .byp_st_ready_i    (byp_st_ready),
      .byp_st_req_o      (byp_st_req),
      .byp_resv_clear_o  (byp_resv_clear),
      .lp_rsp_valid_i    (1'b0),
      .lp_rsp_i          ('0),
      .byp_ld_rsp_valid_i(1'b0),
      .byp_ld_rsp_i      ('0),
      .at_ld_rsp_valid_i (at_ld_rsp_valid),
      .at_ld_rsp_ready_o (at_ld_rsp_ready),
      .at_ld_rsp_i       (at_ld_rsp),
      .byp_st_rsp_valid_i(1'b0),
      .byp_st_rsp_i      ('0),
      .at_st_rsp_valid_i (at_st_rsp_valid),
      .at_st_rsp_ready_o (at_st_rsp_ready),
      .at_st_rsp_i       (at_st_rsp),
      .mt_st_rsp_valid_i (1'b0),
      .mt_st_rsp_ready_o (),
      .mt_st_rsp_i       ('0)
  );

  // ATOMICS UNIT
  logic mp_valid;
  logic store_error_take;

  dz_amo_unit #(
      .Cfg     (Cfg),
      .ld_req_t(dz_core_ld_req_t),
      .st_req_t(dz_core_st_req_t),
      .ld_rsp_t(dz_core_ld_rsp_t),
      .st_rsp_t(dz_core_st_rsp_t)
  ) u_amo (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lr_valid_i        (lr_valid),
      .lr_ready_o        (lr_ready),
      .lr_req_i          (lr_req),
      .at_valid_i        (at_valid),
      .at_ready_o        (at_ready),
      .at_req_i          (at_req),
      .busy_o            (at_busy),
      .byp_valid_o       (at_byp_valid),
      .byp_ready_i       (at_byp_ready),
      .byp_req_o         (at_byp_req),
      .smb_empty_i       (smb_empty),
      .stores_done_i     (stores_done),
      .older_load_i      (1'b0),
      .store_error_i     (store_error),
      .store_error_take_o(store_error_take),
      .drain_all_o       (),
      .mp_valid_o        (mp_valid),
      .mp_ready_i        (1'b0),
      .mp_write_o        (),
      .mp_kind_o         (),
      .mp_line_o         (),
      .mp_bank_o         (),
      .mp_data_o         (),
      .mp_mask_o         (),
      .mp_rsp_valid_i    (1'b0),
      .mp_rsp_kind_i     (DZ_SR_DONE),
      .mp_rsp_mshr_i     ('0),
      .mp_rsp_gen_i      (1'b0),
      .mp_rsp_fail_i     (1'b0),
      .mp_rsp_data_i     ('0),
      .mp_rsp_poison_i   (1'b0),
      .mshr_done_valid_i (1'b0),
      .mshr_done_idx_i   ('0),
      .mshr_done_gen_i   (1'b0),
      .mshr_done_err_i   (1'b0),
      .resv_valid_o      (),
      .resv_line_o       (),
      .resv_clear_i      (1'b0),
      .byp_resv_clear_i  (byp_resv_clear),
      .lock_valid_o      (),
      .lock_line_o       (),
      .window_valid_o    (),
      .window_line_o     (),
      .window_held_i     (1'b0),
      .lr_window_i       (16'd16),
      .ld_rsp_valid_o    (at_ld_rsp_valid),
      .ld_rsp_ready_i    (at_ld_rsp_ready),
      .ld_rsp_o          (at_ld_rsp),
      .st_rsp_valid_o    (at_st_rsp_valid),
      .st_rsp_ready_i    (at_st_rsp_ready),
      .st_rsp_o          (at_st_rsp)
  );

  // MONITORS
  typedef struct {
    int unsigned     time_stamp;
    dz_core_st_req_t req;
  } st_seen_t;

  typedef struct {
    int unsigned     time_stamp;
    dz_core_ld_req_t req;
  } ld_seen_t;

  typedef struct {
    int unsigned     time_stamp;
    dz_core_st_rsp_t rsp;
  } rsp_seen_t;

  st_seen_t  byp_st_seen[$];
  ld_seen_t  byp_ld_seen[$];
  rsp_seen_t st_rsp_seen[$];
  int unsigned error_takes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (byp_st_valid && byp_st_ready) byp_st_seen.push_back('{cycle, byp_st_req});
      if (byp_ld_valid) byp_ld_seen.push_back('{cycle, byp_ld_req});
      if (core_rsp.st_rsp_valid) st_rsp_seen.push_back('{cycle, core_rsp.st_rsp});
      // The failure report stays open until a fence or release atomic takes it
      if (store_error_take) begin
        error_takes++;
        store_error <= 1'b0;
      end
      if (mp_valid) fail("an NC or device atomic reached the main pipe");
      if (lp_valid || smb_valid || mt_valid) fail("an NC or device request went to a cacheable path");
    end
  end

  // DRIVERS
  function automatic dz_core_st_req_t st_op(dz_st_op_e op, dz_mem_e mem, logic rl,
                                            logic [CoreTag-1:0] tag, logic [PaBits-1:0] addr);
    dz_core_st_req_t req;
    req       = '0;
    req.op    = op;
    req.mem   = mem;
    req.rl    = rl;
    req.tag   = tag;
    req.addr  = addr;
    req.size  = DzSizeDouble;
    req.data  = {(WordBits / 32) {32'h5a5a_0000 | 32'(tag)}};
    req.order = '0;
    return req;
  endfunction

  function automatic dz_core_ld_req_t ld_op(dz_mem_e mem, logic [CoreTag-1:0] tag,
                                            logic [PaBits-1:0] addr);
    dz_core_ld_req_t req;
    req      = '0;
    req.op   = DZ_LD_LOAD;
    req.mem  = mem;
    req.tag  = tag;
    req.addr = addr;
    req.size = DzSizeDouble;
    return req;
  endfunction

  // One store-channel request, with an optional load in the same cycle; returns the handshake cycle
  task automatic send(input dz_core_st_req_t st, input logic with_load,
                      input dz_core_ld_req_t ld, output int unsigned taken);
    @(negedge clk);
    core_req.st       = st;
    core_req.st_valid = 1'b1;
    core_req.ld       = ld;
    core_req.ld_valid = with_load;
    while (!(core_rsp.st_ready && (!with_load || core_rsp.ld_ready))) begin
      @(negedge clk);
    end
    @(posedge clk);
    taken = cycle;
    #1;
    core_req.st_valid = 1'b0;
    core_req.ld_valid = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic clear_seen();
    byp_st_seen.delete();
    byp_ld_seen.delete();
    st_rsp_seen.delete();
    error_takes = 0;
  endtask

  // CASES
  // An AMO outside the cache without rl is refused at once, also with stores outstanding
  task automatic case_uncached_amo(dz_mem_e mem);
    int unsigned taken;
    clear_seen();
    stores_done = 1'b0;
    smb_empty   = 1'b0;
    send(st_op(DZ_ST_AMO_ADD, mem, 1'b0, CoreTag'(3), PaBits'('h1000)), 1'b0, '0, taken);
    idle(WaitLimit + 2);
    if (st_rsp_seen.size() != 1) begin
      fail($sformatf("AMO to memory type %0d: %0d responses, expected 1", mem, st_rsp_seen.size()));
    end else begin
      if (st_rsp_seen[0].rsp.err != DZ_ERR_BUS) fail("AMO outside the cache not answered DZ_ERR_BUS");
      if (st_rsp_seen[0].rsp.tag != CoreTag'(3)) fail("AMO answer with the wrong tag");
      if (st_rsp_seen[0].time_stamp - taken > WaitLimit) fail("AMO outside the cache answered late");
    end
    if (byp_st_seen.size() != 0) fail("AMO outside the cache issued on the bypass");
    if (error_takes != 0) fail("AMO outside the cache took the failure report");
    stores_done = 1'b1;
    smb_empty   = 1'b1;
  endtask

  // A release AMO outside the cache waits for earlier stores, takes an open failure report and is
  // refused with a bus error
  task automatic case_release_amo(dz_mem_e mem, logic with_error);
    int unsigned taken;
    int unsigned released;
    clear_seen();
    stores_done = 1'b0;
    store_error = with_error;
    send(st_op(DZ_ST_AMO_SWAP, mem, 1'b1, CoreTag'(4), PaBits'('h1800)), 1'b0, '0, taken);
    idle(12);
    if (st_rsp_seen.size() != 0) fail("release AMO answered before earlier stores were performed");
    @(negedge clk);
    stores_done = 1'b1;
    released = cycle;
    idle(WaitLimit + 2);
    if (st_rsp_seen.size() != 1) begin
      fail($sformatf("release AMO: %0d responses, expected 1", st_rsp_seen.size()));
    end else begin
      if (st_rsp_seen[0].rsp.err != DZ_ERR_BUS) fail("release AMO outside the cache not refused");
      if (st_rsp_seen[0].time_stamp - released > WaitLimit) fail("release AMO answered late");
    end
    if (byp_st_seen.size() != 0) fail("release AMO outside the cache issued on the bypass");
    if (error_takes != (with_error ? 1 : 0)) fail("release AMO did not take the failure report once");
    store_error = 1'b0;
  endtask

  // A release SC waits for earlier stores, and a load taken with it enters the bypass behind it
  task automatic case_release_sc(dz_mem_e mem);
    int unsigned taken;
    int unsigned released;
    dz_core_st_req_t sc;
    clear_seen();
    stores_done = 1'b0;
    smb_empty   = 1'b0;
    sc = st_op(DZ_ST_SC, mem, 1'b1, CoreTag'(5), PaBits'('h2008));
    send(sc, 1'b1, ld_op(mem, CoreTag'(6), PaBits'('h3000)), taken);
    idle(6);
    smb_empty = 1'b1;
    idle(6);
    if (byp_st_seen.size() != 0) fail("release SC issued before earlier stores were performed");
    if (byp_ld_seen.size() != 0) fail("load overtook the release SC taken with it");
    if (core_rsp.st_ready) fail("store channel ready while a release SC waits");
    @(negedge clk);
    stores_done = 1'b1;
    released = cycle;
    idle(WaitLimit + 2);
    if (byp_st_seen.size() != 1) begin
      fail($sformatf("release SC: %0d bypass requests, expected 1", byp_st_seen.size()));
    end else begin
      if (byp_st_seen[0].req != sc) fail("release SC reached the bypass changed");
      if (byp_st_seen[0].time_stamp - released > WaitLimit) fail("release SC held after its order");
    end
    if (byp_ld_seen.size() != 1) begin
      fail($sformatf("load behind the SC: %0d bypass requests, expected 1", byp_ld_seen.size()));
    end else if ((byp_st_seen.size() == 1) &&
                 (byp_ld_seen[0].time_stamp <= byp_st_seen[0].time_stamp)) begin
      fail("load entered the bypass before the release SC taken with it");
    end
    if (st_rsp_seen.size() != 0) fail("release SC answered by the atomics unit, not the bypass");
  endtask

  // A release SC after a failed posted store reports the failure and is not issued
  task automatic case_release_sc_error(dz_mem_e mem);
    int unsigned taken;
    clear_seen();
    store_error = 1'b1;
    send(st_op(DZ_ST_SC, mem, 1'b1, CoreTag'(7), PaBits'('h4000)), 1'b0, '0, taken);
    idle(WaitLimit + 2);
    if (st_rsp_seen.size() != 1) begin
      fail($sformatf("failed release SC: %0d responses, expected 1", st_rsp_seen.size()));
    end else begin
      if (st_rsp_seen[0].rsp.err != DZ_ERR_BUS) fail("release SC did not report the failed store");
      if (st_rsp_seen[0].rsp.data != 64'd1) fail("release SC that reported a failure did not fail");
    end
    if (byp_st_seen.size() != 0) fail("release SC issued although it reported a failure");
    if (error_takes != 1) fail("failure report not taken exactly once");
  endtask

  // Without rl an SC goes to the bypass in the cycle it is taken
  task automatic case_plain_sc(dz_mem_e mem);
    int unsigned taken;
    dz_core_st_req_t sc;
    clear_seen();
    stores_done = 1'b0;
    sc = st_op(DZ_ST_SC, mem, 1'b0, CoreTag'(9), PaBits'('h5000));
    send(sc, 1'b0, '0, taken);
    idle(2);
    if (byp_st_seen.size() != 1) fail("SC without rl held back");
    else if (byp_st_seen[0].time_stamp != taken) fail("SC without rl not passed on at once");
    stores_done = 1'b1;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    case_uncached_amo(DZ_MEM_NC);
    case_uncached_amo(DZ_MEM_DEVICE);
    case_release_amo(DZ_MEM_NC, 1'b0);
    case_release_amo(DZ_MEM_DEVICE, 1'b1);
    case_release_sc(DZ_MEM_NC);
    case_release_sc(DZ_MEM_DEVICE);
    case_release_sc_error(DZ_MEM_NC);
    case_plain_sc(DZ_MEM_DEVICE);
    case_uncached_amo(DZ_MEM_NC);
    idle(4);
    if (errors == 0) $display("PASS tb_core_order build %0d", Build);
    else $display("FAIL tb_core_order build %0d: %0d errors", Build, errors);
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL tb_core_order: timeout");
    $finish;
  end

endmodule
