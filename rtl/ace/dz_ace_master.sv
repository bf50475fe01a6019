// ACE master: read and write channel arbitration, ID steering, RACK and WACK.
module dz_ace_master #(
    parameter  dz_pkg::dz_cfg_t Cfg       = dz_pkg::DzL1Default,
    parameter  type             ace_req_t = logic,
    parameter  type             ace_rsp_t = logic,
    parameter  type             ar_chan_t = logic,
    parameter  type             aw_chan_t = logic,
    parameter  type             w_chan_t  = logic,
    parameter  type             r_chan_t  = logic,
    parameter  type             b_chan_t  = logic,
    localparam int unsigned     LineBits  = dz_pkg::dz_line_addr_bits(Cfg),
    localparam int unsigned     MshrBits  = dz_pkg::dz_mshr_bits(Cfg),
    localparam int unsigned     EvictBits = dz_pkg::dz_log2(Cfg.evict_entries),
    localparam int unsigned     OrderBits = Cfg.order_id_bits,
    localparam int unsigned     AddrBits  = Cfg.pa_bits,
    localparam int unsigned     DataBits  = Cfg.ace_data_bits,
    localparam int unsigned     StrbBits  = Cfg.ace_data_bits / 8
) (
    input logic clk_i,
    input logic rst_ni,
    // ACE port (the AC, CR and CD fields are driven by the snoop unit)
    output ace_req_t ace_req_o,
    input ace_rsp_t ace_rsp_i,
    // MSHR reads
    input logic mshr_ar_valid_i,
    output logic mshr_ar_ready_o,
    input logic [MshrBits-1:0] mshr_ar_idx_i,
    input logic [LineBits-1:0] mshr_ar_line_i,
    input dz_mshr_pkg::dz_mshr_op_e mshr_ar_op_i,
    output logic mshr_r_valid_o,
    input logic mshr_r_ready_i,
    output logic [MshrBits-1:0] mshr_r_idx_o,
    output logic [DataBits-1:0] mshr_r_data_o,
    output logic [3:0] mshr_r_resp_o,
    output logic mshr_r_last_o,
    // Eviction writes
    input logic evict_aw_valid_i,
    output logic evict_aw_ready_o,
    input logic [EvictBits-1:0] evict_aw_idx_i,
    input logic [LineBits-1:0] evict_aw_line_i,
    input dz_evict_pkg::dz_evict_op_e evict_aw_op_i,
    input logic evict_w_valid_i,
    output logic evict_w_ready_o,
    input logic [DataBits-1:0] evict_w_data_i,
    input logic [StrbBits-1:0] evict_w_strb_i,
    input logic evict_w_last_i,
    output logic evict_b_valid_o,
    output logic [EvictBits-1:0] evict_b_idx_o,
    output logic [1:0] evict_b_resp_o,
    // Cache maintenance broadcasts
    input logic cmo_ar_valid_i,
    output logic cmo_ar_ready_o,
    input logic [LineBits-1:0] cmo_ar_line_i,
    input dz_pkg::dz_cmo_op_e cmo_ar_op_i,
    output logic cmo_done_o,
    output logic cmo_err_o,
    // DVM Complete
    input logic dvm_cmp_valid_i,
    output logic dvm_cmp_ready_o,
    // Uncached reads
    input logic byp_ar_valid_i,
    output logic byp_ar_ready_o,
    input logic [AddrBits-1:0] byp_ar_addr_i,
    input logic [2:0] byp_ar_size_i,
    input logic byp_ar_lock_i,
    input logic [3:0] byp_ar_cache_i,
    input logic [1:0] byp_ar_domain_i,
    input logic [OrderBits-1:0] byp_ar_order_i,
    output logic byp_r_valid_o,
    output logic [OrderBits-1:0] byp_r_order_o,
    output logic [DataBits-1:0] byp_r_data_o,
    output logic [1:0] byp_r_resp_o,
    // Uncached writes
    input logic byp_aw_valid_i,
    output logic byp_aw_ready_o,
    input logic [AddrBits-1:0] byp_aw_addr_i,
    input logic [2:0] byp_aw_size_i,
    input logic byp_aw_lock_i,
    input logic [3:0] byp_aw_cache_i,
    input logic [1:0] byp_aw_domain_i,
    input logic [OrderBits-1:0] byp_aw_order_i,
    input logic byp_w_valid_i,
    output logic byp_w_ready_o,
    input logic [DataBits-1:0] byp_w_data_i,
    input logic [StrbBits-1:0] byp_w_strb_i,
    output logic byp_b_valid_o,
    output logic [OrderBits-1:0] byp_b_order_o,
    output logic [1:0] byp_b_resp_o,
    // RACK queue
    input logic rack_push_i,
    input logic [MshrBits-1:0] rack_idx_i,
    input logic [LineBits-1:0] rack_line_i,
    input logic [LineBits-1:0] rack_pend_line_i,
    output logic rack_pend_hit_o
);

  import dz_pkg::*;
  import dz_mshr_pkg::*;
  import dz_evict_pkg::*;

  localparam int unsigned IdBits = Cfg.ace_id_bits;
  localparam int unsigned OffsetBits = dz_offset_bits(Cfg);
  localparam int unsigned Beats = dz_beats(Cfg);
  localparam logic [2:0] BeatSize = 3'($clog2(StrbBits));
  localparam logic [7:0] LineLen = 8'(Beats - 1);
  // One-beat lines can end a read every cycle, and each MSHR slot waits about six for its install
  localparam int unsigned RackDepth = (Beats >= 4) ? 4 : 8;
  localparam int unsigned RackPtrBits = $clog2(RackDepth);
  localparam int unsigned MaintDepth = 4;
  localparam int unsigned WOrderDepth = 4;

  typedef logic [IdBits-1:0] id_t;

  // Maintenance reads (CMO and DVM Complete) share one ID with the top bit and every other bit set
  localparam id_t MaintId = '1;

  // AR source order for the arbiter
  localparam int unsigned ArSources = 4;
  localparam int unsigned ArMshr = 0;
  localparam int unsigned ArCmo = 1;
  localparam int unsigned ArBypass = 2;
  localparam int unsigned ArDvm = 3;

  localparam int unsigned AwSources = 2;
  localparam int unsigned AwEvict = 0;
  localparam int unsigned AwBypass = 1;

  // ID MAPPING
  function automatic id_t mshr_id(logic [MshrBits-1:0] index);
    return id_t'(index);
  endfunction

  function automatic id_t evict_id(logic [EvictBits-1:0] index);
    return id_t'(index);
  endfunction

  function automatic id_t bypass_id(logic [OrderBits-1:0] order);
    id_t id;
    id = id_t'(order);
    id[IdBits-1] = 1'b1;
    return id;
  endfunction

  function automatic logic id_is_bypass(id_t id);
    return id[IdBits-1] && (id[IdBits-2:0] >> OrderBits) == '0;
  endfunction

  function automatic logic [AddrBits-1:0] line_addr(logic [LineBits-1:0] line);
    return {line, OffsetBits'(0)};
  endfunction

  // RESET RELEASE
  // Readies come up one cycle after reset so that nothing is accepted while in reset.
  logic ready_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // RACK ORDER
  // RACKs leave in the order of the reads' last R beats, so every last beat takes a slot. Other
  // reads' slots are ready at once. An MSHR read's slot waits for the install of that MSHR,
  // which pushes the RACK, and holds back the RACKs behind it meanwhile.
  logic [  RackDepth-1:0] rack_valid_q;
  logic [  RackDepth-1:0] rack_ready_q;
  logic [  RackDepth-1:0] rack_coherent_q;  // slot holds a line that holds later AR
  logic [   LineBits-1:0] rack_line_q                                                [RackDepth];
  logic [   MshrBits-1:0] rack_mshr_q                                                [RackDepth];
  logic [RackPtrBits-1:0] rack_wr_ptr_q;
  logic [RackPtrBits-1:0] rack_rd_ptr_q;
  logic                   rack_q;
  logic                   rack_take;
  logic                   rack_take_mshr;
  logic                   rack_take_coherent;
  logic [   LineBits-1:0] rack_take_line;
  logic [   MshrBits-1:0] rack_take_idx;
  logic [  RackDepth-1:0] rack_mark;
  logic                   rack_room;
  logic                   rack_pop;

  assign rack_room = ready_en_q && !rack_valid_q[rack_wr_ptr_q];
  assign rack_pop  = rack_valid_q[rack_rd_ptr_q] && rack_ready_q[rack_rd_ptr_q];

  for (genvar slot = 0; slot < RackDepth; slot++) begin : gen_rack_mark
    assign rack_mark[slot] = rack_push_i && rack_valid_q[slot] && !rack_ready_q[slot] &&
                             (rack_mshr_q[slot] == rack_idx_i);
  end

  function automatic logic rack_hit(logic [LineBits-1:0] line);
    logic hit;
    hit = rack_push_i && (rack_line_i == line);
    for (int unsigned slot = 0; slot < RackDepth; slot++) begin
      hit |= rack_valid_q[slot] && rack_ready_q[slot] && rack_coherent_q[slot] &&
             (rack_line_q[slot] == line);
    end
    return hit;
  endfunction

  assign rack_pend_hit_o = rack_hit(rack_pend_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rack_valid_q  <= '0;
      rack_ready_q  <= '0;
      rack_wr_ptr_q <= '0;
      rack_rd_ptr_q <= '0;
      rack_q        <= 1'b0;
    end else begin
      logic [RackDepth-1:0] valid;
      logic [RackDepth-1:0] ready;
      valid = rack_valid_q;
      ready = rack_ready_q | rack_mark;
      if (rack_pop) begin
        valid[rack_rd_ptr_q] = 1'b0;
      end
      if (rack_take) begin
        valid[rack_wr_ptr_q] = 1'b1;
        ready[rack_wr_ptr_q] = !rack_take_mshr;
      end
      rack_valid_q  <= valid;
      rack_ready_q  <= ready;
      rack_wr_ptr_q <= rack_wr_ptr_q + RackPtrBits'(rack_take);
      rack_rd_ptr_q <= rack_rd_ptr_q + RackPtrBits'(rack_pop);
      rack_q        <= rack_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rack_take) begin
      rack_line_q[rack_wr_ptr_q]     <= rack_take_line;
      rack_coherent_q[rack_wr_ptr_q] <= rack_take_coherent;
      rack_mshr_q[rack_wr_ptr_q]     <= rack_take_idx;
    end
    for (int unsigned slot = 0; slot < RackDepth; slot++) begin
      if (rack_mark[slot]) begin
        rack_line_q[slot]     <= rack_line_i;
        rack_coherent_q[slot] <= 1'b1;
      end
    end
  end

  // MAINTENANCE READ ORDER
  // One ID carries CMOs and DVM Completes, so their R beats return in issue order.
  logic maint_push;
  logic maint_push_cmo;
  logic maint_pop;
  logic maint_space;
  logic maint_head_cmo;
  logic maint_head_valid;
  logic [LineBits-1:0] maint_push_line;
  logic [LineBits-1:0] maint_head_line;

  typedef struct packed {
    logic                cmo;
    logic [LineBits-1:0] line;
  } maint_entry_t;

  maint_entry_t maint_head;

  dz_fifo #(
      .Depth(MaintDepth),
      .T    (maint_entry_t)
  ) u_maint_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (maint_push),
      .in_ready_o (maint_space),
      .in_data_i  (maint_entry_t'{cmo: maint_push_cmo, line: maint_push_line}),
      .out_valid_o(maint_head_valid),
      .out_ready_i(maint_pop),
      .out_data_o (maint_head),
      .count_o    ()
  );

  assign maint_head_cmo  = maint_head.cmo;
  assign maint_head_line = maint_head.line;

  // AR ARBITRATION
  logic                     ar_valid_q;
  logic                     ar_load;
  logic     [ArSources-1:0] ar_req;
  logic     [ArSources-1:0] ar_gnt;
  logic                     ar_gnt_valid;
  ar_chan_t                 ar_next;
  ar_chan_t                 ar_q;

  assign ar_load = ready_en_q && (!ar_valid_q || ace_rsp_i.ar_ready);

  // A read of a line whose RACK is still queued is held until the RACK has been sent
  assign ar_req[ArMshr]   = mshr_ar_valid_i && !rack_hit(mshr_ar_line_i);
  assign ar_req[ArCmo]    = cmo_ar_valid_i && maint_space && !rack_hit(cmo_ar_line_i);
  assign ar_req[ArBypass] = byp_ar_valid_i;
  assign ar_req[ArDvm]    = dvm_cmp_valid_i && maint_space;

  dz_rr_arb #(
      .N(ArSources)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_req & {ArSources{ar_load}}),
      .hold_i     (1'b0),
      .advance_i  (1'b1),
      .gnt_o      (ar_gnt),
      .gnt_index_o(),
      .gnt_valid_o(ar_gnt_valid)
  );

  assign mshr_ar_ready_o = ar_gnt[ArMshr];
  assign cmo_ar_ready_o  = ar_gnt[ArCmo];
  assign byp_ar_ready_o  = ar_gnt[ArBypass];
  assign dvm_cmp_ready_o = ar_gnt[ArDvm];

  assign maint_push      = ar_gnt[ArCmo] || ar_gnt[ArDvm];
  assign maint_push_cmo  = ar_gnt[ArCmo];
  assign maint_push_line = cmo_ar_line_i;

  always_comb begin
    ar_next        = '0;
    ar_next.len    = LineLen;
    ar_next.size   = BeatSize;
    ar_next.burst  = AxBurstIncr;
    ar_next.cache  = AxCacheWriteBack;
    ar_next.domain = AxDomainInner;
    ar_next.bar    = AxBarNormal;
    unique case (1'b1)
      ar_gnt[ArMshr]: begin
        ar_next.id   = mshr_id(mshr_ar_idx_i);
        ar_next.addr = line_addr(mshr_ar_line_i);
        unique case (mshr_ar_op_i)
          DZ_MSHR_READ_SHARED:  ar_next.snoop = ArSnoopReadShared;
          DZ_MSHR_READ_UNIQUE:  ar_next.snoop = ArSnoopReadUnique;
          DZ_MSHR_CLEAN_UNIQUE: ar_next.snoop = ArSnoopCleanUnique;
          default:              ar_next.snoop = ArSnoopMakeUnique;
        endcase
      end
      ar_gnt[ArCmo]: begin
        ar_next.id   = MaintId;
        ar_next.addr = line_addr(cmo_ar_line_i);
        unique case (cmo_ar_op_i)
          DZ_CMO_CLEAN_SHARED:  ar_next.snoop = ArSnoopCleanShared;
          DZ_CMO_CLEAN_INVALID: ar_next.snoop = ArSnoopCleanInvalid;
          default:              ar_next.snoop = ArSnoopMakeInvalid;
        endcase
      end
      ar_gnt[ArBypass]: begin
        ar_next.id     = bypass_id(byp_ar_order_i);
        ar_next.addr   = byp_ar_addr_i;
        ar_next.len    = AxLenSingle;
        ar_next.size   = byp_ar_size_i;
        ar_next.lock   = byp_ar_lock_i;
        ar_next.cache  = byp_ar_cache_i;
        ar_next.domain = byp_ar_domain_i;
        ar_next.snoop  = ArSnoopReadNoSnoop;
      end
      ar_gnt[ArDvm]: begin
        ar_next.id    = MaintId;
        ar_next.len   = AxLenSingle;
        ar_next.cache = AxCacheDvm;
        ar_next.snoop = ArSnoopDvmComplete;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load && ar_gnt_valid) begin
      ar_q <= ar_next;
    end
  end

  // AW ARBITRATION
  logic                     aw_valid_q;
  logic                     aw_load;
  logic     [AwSources-1:0] aw_req;
  logic     [AwSources-1:0] aw_gnt;
  logic                     aw_gnt_valid;
  aw_chan_t                 aw_next;
  aw_chan_t                 aw_q;
  logic                     worder_space;
  logic                     worder_push;
  logic                     worder_push_bypass;
  logic                     worder_valid;
  logic                     worder_bypass;
  logic                     worder_pop;

  assign aw_load = ready_en_q && (!aw_valid_q || ace_rsp_i.aw_ready) && worder_space;

  // A write of a line whose read still owes its RACK waits, like a read of it
  assign aw_req[AwEvict] = evict_aw_valid_i && !rack_hit(evict_aw_line_i);
  assign aw_req[AwBypass] = byp_aw_valid_i;

  dz_rr_arb #(
      .N(AwSources)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (aw_req & {AwSources{aw_load}}),
      .hold_i     (1'b0),
      .advance_i  (1'b1),
      .gnt_o      (aw_gnt),
      .gnt_index_o(),
      .gnt_valid_o(aw_gnt_valid)
  );

  assign evict_aw_ready_o   = aw_gnt[AwEvict];
  assign byp_aw_ready_o     = aw_gnt[AwBypass];

  // Evict carries no W beats, so it takes no W order slot
  assign worder_push        = aw_gnt[AwBypass] || (aw_gnt[AwEvict] && dz_evict_op_has_data(evict_aw_op_i));
  assign worder_push_bypass = aw_gnt[AwBypass];

  always_comb begin
    aw_next        = '0;
    aw_next.len    = LineLen;
    aw_next.size   = BeatSize;
    aw_next.burst  = AxBurstIncr;
    aw_next.cache  = AxCacheWriteBack;
    aw_next.domain = AxDomainInner;
    aw_next.bar    = AxBarNormal;
    if (aw_gnt[AwBypass]) begin
      aw_next.id     = bypass_id(byp_aw_order_i);
      aw_next.addr   = byp_aw_addr_i;
      aw_next.len    = AxLenSingle;
      aw_next.size   = byp_aw_size_i;
      aw_next.lock   = byp_aw_lock_i;
      aw_next.cache  = byp_aw_cache_i;
      aw_next.domain = byp_aw_domain_i;
      aw_next.snoop  = AwSnoopWriteNoSnoop;
    end else begin
      aw_next.id   = evict_id(evict_aw_idx_i);
      aw_next.addr = line_addr(evict_aw_line_i);
      unique case (evict_aw_op_i)
        DZ_EVICT_WRITE_BACK:  aw_next.snoop = AwSnoopWriteBack;
        DZ_EVICT_WRITE_CLEAN: aw_next.snoop = AwSnoopWriteClean;
        default:              aw_next.snoop = AwSnoopEvict;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (ready_en_q && (!aw_valid_q || ace_rsp_i.aw_ready)) begin
      aw_valid_q <= aw_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load && aw_gnt_valid) begin
      aw_q <= aw_next;
    end
  end

  // W ORDER
  dz_fifo #(
      .Depth(WOrderDepth),
      .T    (logic)
  ) u_w_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (worder_push),
      .in_ready_o (worder_space),
      .in_data_i  (worder_push_bypass),
      .out_valid_o(worder_valid),
      .out_ready_i(worder_pop),
      .out_data_o (worder_bypass),
      .count_o    ()
  );

  // W BEATS
  logic    w_valid_q;
  logic    w_load;
  logic    w_take;
  w_chan_t w_next;
  w_chan_t w_q;

  assign w_load = ready_en_q && (!w_valid_q || ace_rsp_i.w_ready);
  assign evict_w_ready_o = w_load && worder_valid && !worder_bypass;
  assign byp_w_ready_o = w_load && worder_valid && worder_bypass;
  assign w_take = (evict_w_valid_i && evict_w_ready_o) || (byp_w_valid_i && byp_w_ready_o);
  assign worder_pop      = (byp_w_valid_i && byp_w_ready_o)
                           || (evict_w_valid_i && evict_w_ready_o && evict_w_last_i);

  always_comb begin
    w_next = '0;
    if (worder_bypass) begin
      w_next.data = byp_w_data_i;
      w_next.strb = byp_w_strb_i;
      w_next.last = 1'b1;
    end else begin
      w_next.data = evict_w_data_i;
      w_next.strb = evict_w_strb_i;
      w_next.last = evict_w_last_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= w_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_q <= w_next;
    end
  end

  // R INPUT BUFFER
  // R and B are registered on the way in so that RREADY and BREADY come from flops.
  logic    r_in_ready;
  logic    r_head_valid;
  logic    r_head_pop;
  r_chan_t r_head;
  logic    r_head_mshr;
  logic    r_head_bypass;
  logic    r_head_maint;

  dz_fifo #(
      .Depth(2),
      .T    (r_chan_t)
  ) u_r_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (ace_rsp_i.r_valid && ready_en_q),
      .in_ready_o (r_in_ready),
      .in_data_i  (ace_rsp_i.r),
      .out_valid_o(r_head_valid),
      .out_ready_i(r_head_pop),
      .out_data_o (r_head),
      .count_o    ()
  );

  assign r_head_mshr = !r_head.id[IdBits-1];
  assign r_head_bypass = id_is_bypass(r_head.id);
  assign r_head_maint = r_head.id == MaintId;

  // R STEERING
  assign mshr_r_valid_o = r_head_valid && r_head_mshr && (!r_head.last || rack_room);
  assign mshr_r_idx_o = MshrBits'(r_head.id);
  assign mshr_r_data_o = r_head.data;
  assign mshr_r_resp_o = r_head.resp;
  assign mshr_r_last_o = r_head.last;

  assign byp_r_valid_o = r_head_valid && r_head_bypass && rack_room;
  assign byp_r_order_o = OrderBits'(r_head.id);
  assign byp_r_data_o = r_head.data;
  assign byp_r_resp_o = r_head.resp[1:0];

  // Every last beat takes a RACK slot, so R waits at a last beat while the slots are full
  always_comb begin
    r_head_pop         = 1'b0;
    maint_pop          = 1'b0;
    rack_take_mshr     = r_head_mshr;
    rack_take_coherent = r_head_maint && maint_head_cmo;
    rack_take_line     = maint_head_line;
    rack_take_idx      = MshrBits'(r_head.id);
    if (r_head_valid) begin
      if (r_head_mshr) begin
        r_head_pop = mshr_r_valid_o && mshr_r_ready_i;
      end else if (!r_head.last || rack_room) begin
        r_head_pop = 1'b1;
        maint_pop  = r_head_maint && r_head.last;
      end
    end
  end

  assign rack_take = r_head_pop && r_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmo_done_o <= 1'b0;
      cmo_err_o  <= 1'b0;
    end else begin
      cmo_done_o <= maint_pop && maint_head_cmo;
      cmo_err_o  <= maint_pop && maint_head_cmo && dz_resp_err(r_head.resp[1:0]);
    end
  end

  // B INPUT BUFFER AND STEERING
  logic    b_in_ready;
  logic    b_head_valid;
  b_chan_t b_head;
  logic    wack_q;

  dz_fifo #(
      .Depth(2),
      .T    (b_chan_t)
  ) u_b_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (ace_rsp_i.b_valid && ready_en_q),
      .in_ready_o (b_in_ready),
      .in_data_i  (ace_rsp_i.b),
      .out_valid_o(b_head_valid),
      .out_ready_i(1'b1),
      .out_data_o (b_head),
      .count_o    ()
  );

  assign evict_b_valid_o = b_head_valid && !b_head.id[IdBits-1];
  assign evict_b_idx_o   = EvictBits'(b_head.id);
  assign evict_b_resp_o  = b_head.resp;
  assign byp_b_valid_o   = b_head_valid && b_head.id[IdBits-1];
  assign byp_b_order_o   = OrderBits'(b_head.id);
  assign byp_b_resp_o    = b_head.resp;

  // WACK follows the delivery of each B by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wack_q <= 1'b0;
    end else begin
      wack_q <= b_head_valid;
    end
  end

  // ACE OUTPUTS
  always_comb begin
    ace_req_o          = '0;
    ace_req_o.ar       = ar_q;
    ace_req_o.ar_valid = ar_valid_q;
    ace_req_o.aw       = aw_q;
    ace_req_o.aw_valid = aw_valid_q;
    ace_req_o.w        = w_q;
    ace_req_o.w_valid  = w_valid_q;
    ace_req_o.r_ready  = ready_en_q && r_in_ready;
    ace_req_o.b_ready  = ready_en_q && b_in_ready;
    ace_req_o.rack     = rack_q;
    ace_req_o.wack     = wack_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (IdBits < OrderBits + 2) begin : gen_id_too_narrow
    $error(
        "dz_ace_master: ace_id_bits must leave room for the maintenance ID above the ordering IDs"
    );
  end
  if (IdBits - 1 < EvictBits) begin : gen_evict_id_too_narrow
    $error("dz_ace_master: ace_id_bits too narrow for the eviction entry index");
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); ar_stable :
  assert property (ace_req_o.ar_valid && !ace_rsp_i.ar_ready |=> ace_req_o.ar_valid && $stable(
      ace_req_o.ar
  ))
  else $error("dz_ace_master: AR changed while stalled");

  aw_stable :
  assert property (ace_req_o.aw_valid && !ace_rsp_i.aw_ready |=> ace_req_o.aw_valid && $stable(
      ace_req_o.aw
  ))
  else $error("dz_ace_master: AW changed while stalled");

  w_stable :
  assert property (ace_req_o.w_valid && !ace_rsp_i.w_ready |=> ace_req_o.w_valid && $stable(
      ace_req_o.w
  ))
  else $error("dz_ace_master: W changed while stalled");

  mshr_r_stable :
  assert property (mshr_r_valid_o && !mshr_r_ready_i |=> mshr_r_valid_o && $stable(
      {mshr_r_idx_o, mshr_r_data_o, mshr_r_resp_o, mshr_r_last_o}
  ))
  else $error("dz_ace_master: R beat to the MSHR file changed while stalled");

  // Outstanding transactions by ID class
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned Evicts = Cfg.evict_entries;
  localparam int unsigned Orders = 1 << OrderBits;

  logic [Mshrs-1:0] mshr_out_q;
  logic [Evicts-1:0] evict_out_q;
  int unsigned bypass_reads_q[Orders];
  int unsigned bypass_writes_q[Orders];
  int unsigned maint_reads_q;
  longint unsigned reads_done_q;
  longint unsigned racks_q;
  longint unsigned writes_done_q;
  longint unsigned wacks_q;
  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;
  id_t ar_fire_id;
  id_t aw_fire_id;

  assign ar_fire    = ace_req_o.ar_valid && ace_rsp_i.ar_ready;
  assign aw_fire    = ace_req_o.aw_valid && ace_rsp_i.aw_ready;
  assign r_fire     = ace_rsp_i.r_valid && ace_req_o.r_ready;
  assign b_fire     = ace_rsp_i.b_valid && ace_req_o.b_ready;
  assign ar_fire_id = ace_req_o.ar.id;
  assign aw_fire_id = ace_req_o.aw.id;

  function automatic logic read_known(id_t id);
    if (!id[IdBits-1]) begin
      return (int'(id) < Mshrs) && mshr_out_q[int'(id)];
    end else if (id == MaintId) begin
      return maint_reads_q != 0;
    end else if (id_is_bypass(id)) begin
      return bypass_reads_q[int'(id[OrderBits-1:0])] != 0;
    end
    return 1'b0;
  endfunction

  function automatic logic write_known(id_t id);
    if (!id[IdBits-1]) begin
      return (int'(id) < Evicts) && evict_out_q[int'(id)];
    end else if (id_is_bypass(id)) begin
      return bypass_writes_q[int'(id[OrderBits-1:0])] != 0;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_out_q    <= '0;
      evict_out_q   <= '0;
      maint_reads_q <= 0;
      reads_done_q  <= 0;
      racks_q       <= 0;
      writes_done_q <= 0;
      wacks_q       <= 0;
      for (int unsigned order = 0; order < Orders; order++) begin
        bypass_reads_q[order]  <= 0;
        bypass_writes_q[order] <= 0;
      end
    end else begin
      if (ar_fire) begin
        if (!ar_fire_id[IdBits-1]) begin
          mshr_out_q[int'(ar_fire_id)] <= 1'b1;
        end else if (ar_fire_id == MaintId) begin
          maint_reads_q <= maint_reads_q + 1 - ((r_fire && ace_rsp_i.r.last
                                                 && ace_rsp_i.r.id == MaintId) ? 1 : 0);
        end else begin
          bypass_reads_q[int'(ar_fire_id[OrderBits-1:0])] <=
              bypass_reads_q[int'(ar_fire_id[OrderBits-1:0])] + 1
              - ((r_fire && ace_rsp_i.r.id == ar_fire_id) ? 1 : 0);
        end
      end
      if (r_fire && ace_rsp_i.r.last) begin
        reads_done_q <= reads_done_q + 1;
        if (!ace_rsp_i.r.id[IdBits-1]) begin
          mshr_out_q[int'(ace_rsp_i.r.id)] <= 1'b0;
        end else if (!(ar_fire && ar_fire_id == ace_rsp_i.r.id)) begin
          if (ace_rsp_i.r.id == MaintId) begin
            maint_reads_q <= maint_reads_q - 1;
          end else if (id_is_bypass(ace_rsp_i.r.id)) begin
            bypass_reads_q[int'(ace_rsp_i.r.id[OrderBits-1:0])] <=
                bypass_reads_q[int'(ace_rsp_i.r.id[OrderBits-1:0])] - 1;
          end
        end
      end
      if (aw_fire) begin
        if (!aw_fire_id[IdBits-1]) begin
          evict_out_q[int'(aw_fire_id)] <= 1'b1;
        end else begin
          bypass_writes_q[int'(aw_fire_id[OrderBits-1:0])] <=
              bypass_writes_q[int'(aw_fire_id[OrderBits-1:0])] + 1
              - ((b_fire && ace_rsp_i.b.id == aw_fire_id) ? 1 : 0);
        end
      end
      if (b_fire) begin
        writes_done_q <= writes_done_q + 1;
        if (!ace_rsp_i.b.id[IdBits-1]) begin
          evict_out_q[int'(ace_rsp_i.b.id)] <= 1'b0;
        end else if (!(aw_fire && aw_fire_id == ace_rsp_i.b.id)) begin
          bypass_writes_q[int'(ace_rsp_i.b.id[OrderBits-1:0])] <=
              bypass_writes_q[int'(ace_rsp_i.b.id[OrderBits-1:0])] - 1;
        end
      end
      if (ace_req_o.rack) begin
        racks_q <= racks_q + 1;
      end
      if (ace_req_o.wack) begin
        wacks_q <= wacks_q + 1;
      end
    end
  end

  r_id_known :
  assert property (r_fire |-> read_known(ace_rsp_i.r.id))
  else $error("dz_ace_master: R beat for ID %0h with no read outstanding", ace_rsp_i.r.id);

  b_id_known :
  assert property (b_fire |-> write_known(ace_rsp_i.b.id))
  else $error("dz_ace_master: B for ID %0h with no write outstanding", ace_rsp_i.b.id);

  mshr_id_reuse :
  assert property (ar_fire && !ar_fire_id[IdBits-1] |-> !mshr_out_q[int'(ar_fire_id)])
  else $error("dz_ace_master: second read on a busy MSHR ID");

  evict_id_reuse :
  assert property (aw_fire && !aw_fire_id[IdBits-1] |-> !evict_out_q[int'(aw_fire_id)])
  else $error("dz_ace_master: second write on a busy eviction ID");

  rack_count :
  assert property (racks_q <= reads_done_q)
  else $error("dz_ace_master: more RACKs than completed reads");

  wack_count :
  assert property (wacks_q <= writes_done_q)
  else $error("dz_ace_master: more WACKs than completed writes");

  rack_push_finds_slot :
  assert property (rack_push_i |-> $onehot(rack_mark))
  else $error("dz_ace_master: RACK push for MSHR %0d, whose read has no waiting slot", rack_idx_i);

  rack_take_room :
  assert property (rack_take |-> rack_room)
  else $error("dz_ace_master: last R beat taken with every RACK slot in use");

  // One coherent transaction a line, from AR to RACK and from AW to B, tracked from the port
  localparam int unsigned OwedDepth = 64;
  localparam int unsigned MaintOpen = 8;

  typedef logic [LineBits-1:0] port_line_t;

  port_line_t        mshr_line_q           [  Mshrs];
  port_line_t        evict_line_q          [ Evicts];
  port_line_t        maint_line_q          [MaintOpen];
  logic              maint_coherent_q      [MaintOpen];
  int unsigned       maint_head_q;
  int unsigned       maint_count_q;
  port_line_t        owed_line_q           [OwedDepth];
  logic              owed_coherent_q       [OwedDepth];
  longint unsigned   owed_time_q           [OwedDepth];  // cycle of the last R handshake
  longint unsigned   cycle_q;
  int unsigned       owed_head_q;
  int unsigned       owed_count_q;
  logic              ar_coherent;
  logic              aw_coherent;
  port_line_t        ar_fire_line;
  port_line_t        aw_fire_line;
  port_line_t        r_fire_line;
  logic              r_fire_coherent;
  logic              ar_line_open;
  logic              aw_line_open;

  assign ar_coherent  = !ar_fire_id[IdBits-1] ||
                        ((ar_fire_id == MaintId) && (ace_req_o.ar.snoop != ArSnoopDvmComplete));
  assign aw_coherent  = !aw_fire_id[IdBits-1];
  assign ar_fire_line = ace_req_o.ar.addr[AddrBits-1:OffsetBits];
  assign aw_fire_line = ace_req_o.aw.addr[AddrBits-1:OffsetBits];

  always_comb begin
    r_fire_line     = '0;
    r_fire_coherent = 1'b0;
    if (!ace_rsp_i.r.id[IdBits-1]) begin
      r_fire_line     = mshr_line_q[int'(MshrBits'(ace_rsp_i.r.id))];
      r_fire_coherent = 1'b1;
    end else if (ace_rsp_i.r.id == MaintId) begin
      r_fire_line     = maint_line_q[maint_head_q];
      r_fire_coherent = maint_coherent_q[maint_head_q];
    end
  end

  // A RACK in this cycle closes its read first, so the next AR of the line may go with it
  function automatic logic line_open(port_line_t line);
    logic open;
    open = 1'b0;
    for (int unsigned index = 0; index < Mshrs; index++) begin
      open |= mshr_out_q[index] && (mshr_line_q[index] == line);
    end
    for (int unsigned index = 0; index < Evicts; index++) begin
      open |= evict_out_q[index] && (evict_line_q[index] == line);
    end
    for (int unsigned count = 0; count < MaintOpen; count++) begin
      open |= (count < maint_count_q) && maint_coherent_q[(maint_head_q + count) % MaintOpen] &&
              (maint_line_q[(maint_head_q + count) % MaintOpen] == line);
    end
    for (int unsigned count = 0; count < OwedDepth; count++) begin
      open |= (count < owed_count_q) && !(count == 0 && ace_req_o.rack) &&
              owed_coherent_q[(owed_head_q + count) % OwedDepth] &&
              (owed_line_q[(owed_head_q + count) % OwedDepth] == line);
    end
    return open;
  endfunction

  assign ar_line_open = line_open(ar_fire_line);
  assign aw_line_open = line_open(aw_fire_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_head_q  <= 0;
      maint_count_q <= 0;
      owed_head_q   <= 0;
      owed_count_q  <= 0;
      cycle_q       <= 0;
    end else begin
      int unsigned maint_count;
      int unsigned owed_count;
      cycle_q <= cycle_q + 1;
      maint_count = maint_count_q;
      owed_count  = owed_count_q;
      if (ar_fire && !ar_fire_id[IdBits-1]) begin
        mshr_line_q[int'(MshrBits'(ar_fire_id))] <= ar_fire_line;
      end
      if (aw_fire && aw_coherent) begin
        evict_line_q[int'(EvictBits'(aw_fire_id))] <= aw_fire_line;
      end
      if (ace_req_o.rack) begin
        owed_head_q <= (owed_head_q + 1) % OwedDepth;
        owed_count--;
      end
      if (r_fire && ace_rsp_i.r.last) begin
        owed_line_q[(owed_head_q + owed_count_q) % OwedDepth]     <= r_fire_line;
        owed_coherent_q[(owed_head_q + owed_count_q) % OwedDepth] <= r_fire_coherent;
        owed_time_q[(owed_head_q + owed_count_q) % OwedDepth]     <= cycle_q;
        owed_count++;
        if (ace_rsp_i.r.id == MaintId) begin
          maint_head_q <= (maint_head_q + 1) % MaintOpen;
          maint_count--;
        end
      end
      if (ar_fire && (ar_fire_id == MaintId)) begin
        maint_line_q[(maint_head_q + maint_count_q) % MaintOpen]     <= ar_fire_line;
        maint_coherent_q[(maint_head_q + maint_count_q) % MaintOpen] <= ar_coherent;
        maint_count++;
      end
      maint_count_q <= maint_count;
      owed_count_q  <= owed_count;
    end
  end

  one_transaction_per_line_ar :
  assert property (ar_fire && ar_coherent |-> !ar_line_open)
  else $error("dz_ace_master: AR to line %0h while a transaction to it is outstanding",
              ar_fire_line);

  one_transaction_per_line_aw :
  assert property (aw_fire && aw_coherent |-> !aw_line_open)
  else $error("dz_ace_master: AW to line %0h while a transaction to it is outstanding",
              aw_fire_line);

  owed_rack_bound :
  assert property (owed_count_q < OwedDepth && maint_count_q < MaintOpen)
  else $error("dz_ace_master: more reads open than the line check can track");

  // RACK bound of the L1: a read waits for at most RackDepth installs before it takes a slot
  // and RackDepth more before its own, each within 3 cycles of the one before, and RACK comes
  // 5 cycles after its install enters the main pipe.
  localparam int unsigned RackBound = 6 * RackDepth + 13;

  logic rack_late;

  // The oldest read still owing its RACK after this cycle's RACK
  always_comb begin
    int unsigned owing;
    owing     = ace_req_o.rack ? 1 : 0;
    rack_late = (owed_count_q > owing) &&
                (cycle_q - owed_time_q[(owed_head_q + owing) % OwedDepth] >= 64'(RackBound));
  end

  rack_within_bound :
  assert property (Cfg.variant != DZ_VARIANT_L1 || !rack_late)
  else $error("dz_ace_master: RACK not sent within %0d cycles of the last R handshake", RackBound);

`endif

  // UNUSED INPUTS
  logic unused;
  assign unused = ^{ace_rsp_i.ac, ace_rsp_i.ac_valid, ace_rsp_i.cr_ready, ace_rsp_i.cd_ready,
                    maint_head_valid};

endmodule
