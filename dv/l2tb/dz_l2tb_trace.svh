    // LINE TRACE
    // With +trace_line=ADDR every port event and main-pipe decision of that line is printed,
    // and with +trace_all those of every line. Only for reading a failing run.
    function automatic bit traced(logic [Cfg.pa_bits-1:0] addr);
      return trace_on && (trace_all || line_of(addr_t'(addr)) == trace_line);
    endfunction

    always @(posedge clk) begin
      if (trace_on && rst_n) begin
        for (int unsigned p = 0; p < Ports; p++) begin
          if (inner_req[k][p].acq_valid && inner_rsp[k][p].acq_ready &&
              traced(inner_req[k][p].acq.addr)) begin
            $display("[%0d] T L2 %0d L1 %0d acq %s %h tag %0d", cycle, k, p,
                     inner_req[k][p].acq.op.name(), inner_req[k][p].acq.addr,
                     inner_req[k][p].acq.tag);
          end
          if (inner_rsp[k][p].gnt_valid && trace_all) begin
            $display("[%0d] T L2 %0d L1 %0d gnt %s %s %s tag %0d last %0b data %h", cycle, k, p,
                     inner_rsp[k][p].gnt.op.name(), inner_rsp[k][p].gnt.grant.name(),
                     inner_rsp[k][p].gnt.err.name(), inner_rsp[k][p].gnt.tag,
                     inner_rsp[k][p].gnt.last, inner_rsp[k][p].gnt.data[63:0]);
          end
          if (inner_rsp[k][p].prb_valid && inner_req[k][p].prb_ready &&
              traced(inner_rsp[k][p].prb.addr)) begin
            $display("[%0d] T L2 %0d L1 %0d prb %s %h", cycle, k, p,
                     inner_rsp[k][p].prb.op.name(), inner_rsp[k][p].prb.addr);
          end
          if (inner_req[k][p].rel_valid && inner_rsp[k][p].rel_ready &&
              traced(inner_req[k][p].rel.addr)) begin
            $display("[%0d] T L2 %0d L1 %0d rel %s %h last %0b poison %0b data %h", cycle, k, p,
                     inner_req[k][p].rel.op.name(), inner_req[k][p].rel.addr,
                     inner_req[k][p].rel.last, inner_req[k][p].rel.poison,
                     inner_req[k][p].rel.data[63:0]);
          end
          if (inner_req[k][p].gnt_ack && trace_all) begin
            $display("[%0d] T L2 %0d L1 %0d gnt_ack", cycle, k, p);
          end
        end
        if (ace_rsp[k].ac_valid && ace_req[k].ac_ready && traced(ace_rsp[k].ac.addr)) begin
          $display("[%0d] T L2 %0d AC %h snoop %h", cycle, k, ace_rsp[k].ac.addr,
                   ace_rsp[k].ac.snoop);
        end
        if (ace_req[k].cr_valid && ace_rsp[k].cr_ready && trace_all) begin
          $display("[%0d] T L2 %0d CR %b", cycle, k, ace_req[k].cr.resp);
        end
        if (ace_req[k].cd_valid && ace_rsp[k].cd_ready && trace_all) begin
          $display("[%0d] T L2 %0d CD last %0b data %h", cycle, k, ace_req[k].cd.last,
                   ace_req[k].cd.data[63:0]);
        end
        if (ace_req[k].ar_valid && ace_rsp[k].ar_ready && traced(ace_req[k].ar.addr)) begin
          $display("[%0d] T L2 %0d AR %h snoop %h id %0d", cycle, k, ace_req[k].ar.addr,
                   ace_req[k].ar.snoop, ace_req[k].ar.id);
        end
        if (ace_rsp[k].r_valid && ace_req[k].r_ready && trace_all) begin
          $display("[%0d] T L2 %0d R id %0d resp %b last %0b data %h", cycle, k, ace_rsp[k].r.id,
                   ace_rsp[k].r.resp, ace_rsp[k].r.last, ace_rsp[k].r.data[63:0]);
        end
        if (ace_req[k].aw_valid && ace_rsp[k].aw_ready && traced(ace_req[k].aw.addr)) begin
          $display("[%0d] T L2 %0d AW %h snoop %h id %0d", cycle, k, ace_req[k].aw.addr,
                   ace_req[k].aw.snoop, ace_req[k].aw.id);
        end
        if (ace_req[k].w_valid && ace_rsp[k].w_ready && trace_all) begin
          $display("[%0d] T L2 %0d W last %0b data %h", cycle, k, ace_req[k].w.last,
                   ace_req[k].w.data[63:0]);
        end
        if (ace_rsp[k].b_valid && ace_req[k].b_ready && trace_all) begin
          $display("[%0d] T L2 %0d B id %0d resp %b", cycle, k, ace_rsp[k].b.id,
                   ace_rsp[k].b.resp);
        end

        // Internal names, which a netlist does not keep
`ifndef DZ_TB_NETLIST
        // Main pipe stage 2
        if (u_cache.u_main.s2_valid &&
            traced({u_cache.u_main.s2_op.line, {dz_offset_bits(Cfg) {1'b0}}})) begin
          $display("[%0d] T L2 %0d S2 %s %h idx %0d src %0d %s %s snoop %h hit %0b %s dir %b | retry %0b park %0b/%0b/%0b wait %0b close %0b merge %0b prb %0b %b %s grant %0b %s %s %s tag %0b %s dir %b done %0b cond %0d data %0b/%0b victim %0b evsnp %0b cr %b mshr %0b %s %s cbo %0b",
                   cycle, k,
                   u_cache.u_main.s2_op.kind.name(),
                   {u_cache.u_main.s2_op.line, {dz_offset_bits(Cfg) {1'b0}}},
                   u_cache.u_main.s2_op.idx, u_cache.u_main.s2_op.src,
                   u_cache.u_main.s2_op.acq_op.name(), u_cache.u_main.s2_op.rel_op.name(),
                   u_cache.u_main.s2_op.snoop, u_cache.u_main.u_decide.s2_hit,
                   u_cache.u_main.u_decide.s2_hit_state.name(), u_cache.u_main.u_decide.s2_hit_dir,
                   u_cache.u_main.s2_dec.retry, u_cache.u_main.s2_dec.snp_park,
                   u_cache.u_main.s2_dec.snp_park_ev, u_cache.u_main.s2_dec.snp_park_any,
                   u_cache.u_main.s2_dec.snp_wait, u_cache.u_main.s2_dec.snp_close,
                   u_cache.u_main.s2_dec.snp_merge, u_cache.u_main.s2_dec.prb_alloc,
                   u_cache.u_main.s2_dec.prb_mask, u_cache.u_main.s2_dec.prb_op.name(),
                   u_cache.u_main.s2_dec.grant, u_cache.u_main.s2_dec.gnt_op.name(),
                   u_cache.u_main.s2_dec.gnt_grant.name(), u_cache.u_main.s2_dec.gnt_err.name(),
                   u_cache.u_main.s2_dec.tag_wr, u_cache.u_main.s2_dec.tag_state.name(),
                   u_cache.u_main.s2_dec.tag_dir, u_cache.u_main.s2_dec.rq_done,
                   u_cache.u_main.s2_dec.rq_cond, u_cache.u_main.s2_dec.data_rd,
                   u_cache.u_main.s2_dec.data_wr, u_cache.u_main.s2_dec.victim,
                   u_cache.u_main.s2_dec.ev_snp, u_cache.u_main.s2_dec.snp_cr,
                   u_cache.u_main.s2_dec.mshr_cmd, u_cache.u_main.s2_dec.mshr_op.name(),
                   u_cache.u_main.s2_dec.mshr_req.name(), u_cache.u_main.s2_dec.cbo_start);
        end

        // Probe table
        if (u_cache.u_probe.early_valid_i &&
            traced({u_cache.u_probe.early_line_i, {dz_offset_bits(Cfg) {1'b0}}})) begin
          $display("[%0d] T L2 %0d PT early %s slot %0d taken %0b idx %0d direct %b", cycle, k,
                   u_cache.u_probe.early_op_i.name(), u_cache.u_probe.early_owner_i,
                   u_cache.u_probe.early_alloc, u_cache.u_probe.early_idx_o,
                   u_cache.u_probe.early_direct);
        end
        if (u_cache.u_probe.pipe_alloc &&
            traced({u_cache.u_probe.pipe_line_i, {dz_offset_bits(Cfg) {1'b0}}})) begin
          $display("[%0d] T L2 %0d PT pipe %s idx %0d mask %b snoop %0b owner %0d", cycle, k,
                   u_cache.u_probe.pipe_op_i.name(), u_cache.u_probe.pipe_idx_o,
                   u_cache.u_probe.pipe_mask_i, u_cache.u_probe.pipe_snoop_i,
                   u_cache.u_probe.pipe_owner_i);
        end
        if (u_cache.u_probe.done_fire &&
            traced({u_cache.u_probe.done_line_o, {dz_offset_bits(Cfg) {1'b0}}})) begin
          $display("[%0d] T L2 %0d PT done idx %0d early %0b silent %0b merge %0b data %0b %h",
                   cycle, k, u_cache.u_probe.done_idx_o, u_cache.u_probe.done_early_o,
                   u_cache.u_probe.done_silent_o, u_cache.u_probe.done_merge_o,
                   u_cache.u_probe.done_has_data_o, u_cache.u_probe.done_data_o[63:0]);
        end
        if (u_cache.u_probe.close_valid_i) begin
          for (int e = 0; e < int'(u_cache.ProbeEntries); e++) begin
            if (u_cache.u_probe.close_hit[e] &&
                traced({u_cache.u_probe.line_q[e], {dz_offset_bits(Cfg) {1'b0}}})) begin
              $display("[%0d] T L2 %0d PT close idx %0d mask %b silent %0b merge %0b done %0b",
                       cycle, k, e, u_cache.u_probe.close_mask_i, u_cache.u_probe.close_silent_i,
                       u_cache.u_probe.close_merge_i, u_cache.u_probe.close_done_o);
            end
          end
        end
`endif
      end
    end

    // Internal names again, so a netlist is traced at its ports only
`ifndef DZ_TB_NETLIST
    // A dirty victim whose read found an uncorrectable word is put back into its way. The
    // message names the operation that chose the victim, one stage earlier.
    string victim_kind;

    always @(posedge clk) begin
      if (rst_n && u_cache.u_main.u_restore.fail_o) begin
        $display("[%0d] L2 %0d: victim of line %h from %s put back, its read found an uncorrectable word",
                 cycle, k, {u_cache.u_main.s4_victim_line, {dz_offset_bits(Cfg) {1'b0}}},
                 victim_kind);
      end
      victim_kind = u_cache.u_main.s3_op.kind.name();
    end

    // Flush walk position
    always @(posedge clk) begin
      flush_state[k] = int'(u_cache.u_flush.state_q);
      flush_set[k]   = int'(u_cache.u_flush.set_q);
      flush_way[k]   = int'(u_cache.u_flush.way_q);
      if (!rst_n || !u_cache.u_flush.busy_o) flush_ops[k] = 0;
      else if (u_cache.u_flush.req_valid_o && u_cache.u_flush.req_ready_i) flush_ops[k]++;
    end
`endif
