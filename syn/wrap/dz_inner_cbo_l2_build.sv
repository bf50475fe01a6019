// Layout wrapper of dz_inner_cbo at DzL2Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_inner_cbo_l2_build (
    clk_i,
    rst_ni,
    start_valid_i,
    start_src_i,
    start_tag_i,
    start_line_i,
    start_flush_i,
    start_write_i,
    start_bcast_i,
    busy_o,
    line_o,
    ev_alloc_valid_i,
    ev_alloc_idx_i,
    ev_skip_i,
    ev_restore_i,
    ev_done_valid_i,
    ev_done_idx_i,
    ev_done_err_i,
    ev_done_cancel_i,
    cmo_valid_o,
    cmo_ready_i,
    cmo_line_o,
    cmo_op_o,
    cmo_done_i,
    cmo_err_i,
    gnt_valid_o,
    gnt_ready_i,
    gnt_tag_o,
    gnt_err_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL2Default;
  localparam int unsigned Ports = Cfg.inner_ports;
  localparam int unsigned PortBits = dz_pkg::dz_log2(Cfg.inner_ports);
  localparam int unsigned TagBits = Cfg.core_tag_bits;
  localparam int unsigned LineAddr = dz_pkg::dz_line_addr_bits(Cfg);
  localparam int unsigned EvictBits = dz_pkg::dz_log2(Cfg.evict_entries);

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic start_valid_i;
  input logic [PortBits-1:0] start_src_i;
  input logic [TagBits-1:0] start_tag_i;
  input logic [LineAddr-1:0] start_line_i;
  input logic start_flush_i;
  input logic start_write_i;
  input logic start_bcast_i;
  output logic busy_o;
  output logic [LineAddr-1:0] line_o;
  input logic ev_alloc_valid_i;
  input logic [EvictBits-1:0] ev_alloc_idx_i;
  input logic ev_skip_i;
  input logic ev_restore_i;
  input logic ev_done_valid_i;
  input logic [EvictBits-1:0] ev_done_idx_i;
  input logic ev_done_err_i;
  input logic ev_done_cancel_i;
  output logic cmo_valid_o;
  input logic cmo_ready_i;
  output logic [LineAddr-1:0] cmo_line_o;
  output dz_pkg::dz_cmo_op_e cmo_op_o;
  input logic cmo_done_i;
  input logic cmo_err_i;
  output logic [Ports-1:0] gnt_valid_o;
  input logic [Ports-1:0] gnt_ready_i;
  output logic [TagBits-1:0] gnt_tag_o;
  output dz_pkg::dz_err_e gnt_err_o;

  dz_inner_cbo #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_valid_i(start_valid_i),
      .start_src_i(start_src_i),
      .start_tag_i(start_tag_i),
      .start_line_i(start_line_i),
      .start_flush_i(start_flush_i),
      .start_write_i(start_write_i),
      .start_bcast_i(start_bcast_i),
      .busy_o(busy_o),
      .line_o(line_o),
      .ev_alloc_valid_i(ev_alloc_valid_i),
      .ev_alloc_idx_i(ev_alloc_idx_i),
      .ev_skip_i(ev_skip_i),
      .ev_restore_i(ev_restore_i),
      .ev_done_valid_i(ev_done_valid_i),
      .ev_done_idx_i(ev_done_idx_i),
      .ev_done_err_i(ev_done_err_i),
      .ev_done_cancel_i(ev_done_cancel_i),
      .cmo_valid_o(cmo_valid_o),
      .cmo_ready_i(cmo_ready_i),
      .cmo_line_o(cmo_line_o),
      .cmo_op_o(cmo_op_o),
      .cmo_done_i(cmo_done_i),
      .cmo_err_i(cmo_err_i),
      .gnt_valid_o(gnt_valid_o),
      .gnt_ready_i(gnt_ready_i),
      .gnt_tag_o(gnt_tag_o),
      .gnt_err_o(gnt_err_o)
  );

endmodule
