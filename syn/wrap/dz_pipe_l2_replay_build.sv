// Layout wrapper of dz_pipe_l2_replay at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_pipe_l2_replay_build (
    clk_i,
    rst_ni,
    acq_valid_i,
    acq_ready_o,
    acq_i,
    port_ok_i,
    issue_valid_o,
    issue_ready_i,
    issue_acq_o,
    issue_src_o,
    issue_idx_o,
    upd_valid_i,
    upd_idx_i,
    upd_done_i,
    upd_cond_i,
    upd_wait_i,
    mshr_done_valid_i,
    mshr_done_idx_i,
    mshr_valid_i,
    mshr_wake_any_i,
    mshr_avail_i,
    ev_done_valid_i,
    ev_done_idx_i,
    ev_valid_i,
    probe_done_valid_i,
    probe_done_idx_i,
    probe_valid_i,
    cbo_busy_i,
    flush_busy_i,
    put_done_i,
    empty_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned ProbeEntries = 4+Cfg.snoop_entries;
  localparam int unsigned Ports = Cfg.inner_ports;
  localparam int unsigned PortBits = dz_pkg::dz_log2(Cfg.inner_ports);
  localparam int unsigned EntryBits = dz_pkg::dz_log2(Cfg.replay_entries);
  localparam int unsigned Mshrs = Cfg.mshrs;
  localparam int unsigned MshrBits = dz_pkg::dz_mshr_bits(Cfg);
  localparam int unsigned Evicts = Cfg.evict_entries;
  localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries);
  localparam int unsigned ProbeBits = dz_pkg::dz_log2(ProbeEntries);
  localparam int unsigned WaitBits = 5;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic [Ports-1:0] acq_valid_i;
  output logic [Ports-1:0] acq_ready_o;
  input b_inner_acq_t acq_i [Ports];
  input logic [Ports-1:0] port_ok_i;
  output logic issue_valid_o;
  input logic issue_ready_i;
  output b_inner_acq_t issue_acq_o;
  output logic [PortBits-1:0] issue_src_o;
  output logic [EntryBits-1:0] issue_idx_o;
  input logic upd_valid_i;
  input logic [EntryBits-1:0] upd_idx_i;
  input logic upd_done_i;
  input logic [2:0] upd_cond_i;
  input logic [WaitBits-1:0] upd_wait_i;
  input logic mshr_done_valid_i;
  input logic [MshrBits-1:0] mshr_done_idx_i;
  input logic [Mshrs-1:0] mshr_valid_i;
  input logic mshr_wake_any_i;
  input logic mshr_avail_i;
  input logic ev_done_valid_i;
  input logic [EvictBits-1:0] ev_done_idx_i;
  input logic [Evicts-1:0] ev_valid_i;
  input logic probe_done_valid_i;
  input logic [ProbeBits-1:0] probe_done_idx_i;
  input logic [ProbeEntries-1:0] probe_valid_i;
  input logic cbo_busy_i;
  input logic flush_busy_i;
  input logic put_done_i;
  output logic empty_o;

  dz_pipe_l2_replay #(
      .Cfg(Cfg),
      .acq_t(b_inner_acq_t),
      .ProbeEntries(ProbeEntries)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .acq_valid_i(acq_valid_i),
      .acq_ready_o(acq_ready_o),
      .acq_i(acq_i),
      .port_ok_i(port_ok_i),
      .issue_valid_o(issue_valid_o),
      .issue_ready_i(issue_ready_i),
      .issue_acq_o(issue_acq_o),
      .issue_src_o(issue_src_o),
      .issue_idx_o(issue_idx_o),
      .upd_valid_i(upd_valid_i),
      .upd_idx_i(upd_idx_i),
      .upd_done_i(upd_done_i),
      .upd_cond_i(upd_cond_i),
      .upd_wait_i(upd_wait_i),
      .mshr_done_valid_i(mshr_done_valid_i),
      .mshr_done_idx_i(mshr_done_idx_i),
      .mshr_valid_i(mshr_valid_i),
      .mshr_wake_any_i(mshr_wake_any_i),
      .mshr_avail_i(mshr_avail_i),
      .ev_done_valid_i(ev_done_valid_i),
      .ev_done_idx_i(ev_done_idx_i),
      .ev_valid_i(ev_valid_i),
      .probe_done_valid_i(probe_done_valid_i),
      .probe_done_idx_i(probe_done_idx_i),
      .probe_valid_i(probe_valid_i),
      .cbo_busy_i(cbo_busy_i),
      .flush_busy_i(flush_busy_i),
      .put_done_i(put_done_i),
      .empty_o(empty_o)
  );

endmodule
