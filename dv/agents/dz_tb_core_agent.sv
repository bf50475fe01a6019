// Core port driver and monitor of one cache, fed from the request queues of its port.
module dz_tb_core_agent #(
  parameter dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default,
  parameter int unsigned Index = 0,
  parameter type core_req_t = logic,
  parameter type core_rsp_t = logic
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  output core_req_t core_req_o,
  input  core_rsp_t core_rsp_i
);

  import dz_pkg::*;
  import dz_tb_pkg::*;

  localparam int unsigned Tags = 1 << Cfg.core_tag_bits;
  localparam int unsigned CoreBits = Cfg.core_data_bits;

  dz_tb_txn ld_cur;
  dz_tb_txn st_cur;
  dz_tb_txn ld_out[Tags];
  dz_tb_txn st_out[Tags];
  int       ld_busy;
  int       st_busy;
  int       ld_wait;
  int       st_wait;
  bit       was_ready;   // a ready was high in the previous cycle since reset

  initial begin
    if (Index == 0) begin
      cover_define("store_merged_into_pending_read_shared");
      cover_define("load_channel_held_off");
      cover_define("store_channel_held_off");
      cover_define("access_in_first_ready_cycle_after_reset");
    end
  end

  // TAGS
  function automatic int free_tag(bit is_ld);
    int start;
    start = $urandom_range(Tags - 1);
    for (int k = 0; k < Tags; k++) begin
      int t;
      t = (start + k) % Tags;
      if (is_ld && ld_out[t] == null) begin
        return t;
      end
      if (!is_ld && st_out[t] == null) begin
        return t;
      end
    end
    return -1;
  endfunction

  // Drop everything in flight; the queues stay for the test to decide
  function automatic void drop_all();
    dz_tb_port port;
    port = ports[Index];
    for (int t = 0; t < Tags; t++) begin
      if (ld_out[t] != null) begin
        model.on_drop(ld_out[t]);
        ld_out[t] = null;
      end
      if (st_out[t] != null) begin
        model.on_drop(st_out[t]);
        st_out[t] = null;
      end
    end
    if (ld_cur != null) begin
      model.on_drop(ld_cur);
      ld_cur = null;
    end
    if (st_cur != null) begin
      model.on_drop(st_cur);
      st_cur = null;
    end
    ld_busy = 0;
    st_busy = 0;
    if (port != null) begin
      port.outstanding = 0;
    end
  endfunction

  function automatic void update_outstanding();
    ports[Index].outstanding = ld_busy + st_busy + (ld_cur != null) + (st_cur != null);
  endfunction

  // RESPONSES
  function automatic void take_ld_rsp();
    dz_tb_txn t;
    int tag;
    tag = int'(core_rsp_i.ld_rsp.tag);
    t = ld_out[tag];
    if (t == null) begin
      fail($sformatf("core %0d: load response with tag %0d that is not outstanding", Index, tag));
      return;
    end
    ld_out[tag] = null;
    ld_busy--;
    t.rsp_data = data_t'(core_rsp_i.ld_rsp.data);
    t.rsp_err = core_rsp_i.ld_rsp.err;
    model.on_response(t);
  endfunction

  function automatic void take_st_rsp();
    dz_tb_txn t;
    int tag;
    tag = int'(core_rsp_i.st_rsp.tag);
    t = st_out[tag];
    if (t == null) begin
      fail($sformatf("core %0d: store response with tag %0d that is not outstanding", Index, tag));
      return;
    end
    st_out[tag] = null;
    st_busy--;
    t.rsp_data = data_t'(core_rsp_i.st_rsp.data);
    t.rsp_err = core_rsp_i.st_rsp.err;
    model.on_response(t);
  endfunction

  // DRIVE
  function automatic bit gap(dz_tb_port port);
    return (port.valid_gap_pct != 0) && ($urandom_range(99) < port.valid_gap_pct);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    dz_tb_port port;
    port = ports[Index];
    if (!rst_ni) begin
      core_req_o <= '0;
      drop_all();
      was_ready = 0;
    end else if (port != null) begin
      // COVER POINTS
      if (core_req_o.ld_valid && !core_rsp_i.ld_ready && was_ready) begin
        cover_hit("load_channel_held_off");
      end
      if (core_req_o.st_valid && !core_rsp_i.st_ready && was_ready) begin
        cover_hit("store_channel_held_off");
      end
      if (!was_ready && ((core_req_o.ld_valid && core_rsp_i.ld_ready) ||
                         (core_req_o.st_valid && core_rsp_i.st_ready))) begin
        cover_hit("access_in_first_ready_cycle_after_reset");
      end
      if (core_rsp_i.ld_ready || core_rsp_i.st_ready) begin
        was_ready = 1;
      end
      if (core_req_o.st_valid && core_rsp_i.st_ready && core_req_o.st.op == DZ_ST_STORE &&
          core_req_o.st.mem == DZ_MEM_WB &&
          pending_read_shared[Index].exists(64'(core_req_o.st.addr) &
                                            ~64'(Cfg.line_bytes - 1))) begin
        cover_hit("store_merged_into_pending_read_shared");
      end

      // a store and a load accepted together: the store is older
      if (core_req_o.st_valid && core_rsp_i.st_ready) begin
        model.on_issue(st_cur);
        port.st_count++;
        if (st_cur.responds()) begin
          st_out[st_cur.tag] = st_cur;
          st_busy++;
        end else begin
          st_cur.done = 1;
        end
        st_cur = null;
      end
      if (core_req_o.ld_valid && core_rsp_i.ld_ready) begin
        model.on_issue(ld_cur);
        port.ld_count++;
        ld_out[ld_cur.tag] = ld_cur;
        ld_busy++;
        ld_cur = null;
      end

      if (core_rsp_i.ld_rsp_valid) begin
        take_ld_rsp();
      end
      if (core_rsp_i.st_rsp_valid) begin
        take_st_rsp();
      end

      // next load
      if (ld_cur == null && port.ld_q.size() != 0) begin
        if (port.ld_q[0].delay > ld_wait || gap(port)) begin
          ld_wait++;
        end else begin
          int tag;
          tag = free_tag(1'b1);
          if (tag >= 0) begin
            ld_cur = port.ld_q.pop_front();
            ld_cur.tag = tag;
            ld_wait = 0;
          end
        end
      end
      if (ld_cur != null) begin
        core_req_o.ld_valid <= 1'b1;
        core_req_o.ld.tag <= ld_cur.tag;
        core_req_o.ld.op <= ld_cur.ld_op;
        core_req_o.ld.addr <= ld_cur.addr[Cfg.pa_bits-1:0];
        core_req_o.ld.size <= 3'(ld_cur.size);
        core_req_o.ld.mem <= ld_cur.mem;
        core_req_o.ld.order <= ld_cur.order;
      end else begin
        core_req_o.ld_valid <= 1'b0;
        core_req_o.ld <= '0;
      end

      // next store-channel operation
      if (st_cur == null && port.st_q.size() != 0) begin
        if (port.st_q[0].delay > st_wait || gap(port)) begin
          st_wait++;
        end else begin
          int tag;
          tag = port.st_q[0].responds() ? free_tag(1'b0) : $urandom_range(Tags - 1);
          if (tag >= 0) begin
            st_cur = port.st_q.pop_front();
            st_cur.tag = tag;
            st_wait = 0;
          end
        end
      end
      if (st_cur != null) begin
        core_req_o.st_valid <= 1'b1;
        core_req_o.st.tag <= st_cur.tag;
        core_req_o.st.op <= st_cur.st_op;
        core_req_o.st.addr <= st_cur.addr[Cfg.pa_bits-1:0];
        core_req_o.st.size <= 3'(st_cur.size);
        core_req_o.st.data <= st_cur.data[CoreBits-1:0];
        core_req_o.st.aq <= st_cur.aq;
        core_req_o.st.rl <= st_cur.rl;
        core_req_o.st.mem <= st_cur.mem;
        core_req_o.st.order <= st_cur.order;
      end else begin
        core_req_o.st_valid <= 1'b0;
        core_req_o.st <= '0;
      end
      update_outstanding();
    end
  end

  // PORT RULES
  // Nothing may be offered to the core while the cache is in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (core_rsp_i.ld_ready !== 1'b0 || core_rsp_i.st_ready !== 1'b0 ||
          core_rsp_i.ld_rsp_valid !== 1'b0 || core_rsp_i.st_rsp_valid !== 1'b0) begin
        fail($sformatf("core %0d: ready or response valid not low during reset", Index));
      end
    end
  end

endmodule
