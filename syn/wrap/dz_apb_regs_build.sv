// Layout wrapper of dz_apb_regs at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_apb_regs_build (
    clk_i,
    rst_ni,
    apb_req_i,
    apb_rsp_o,
    prefetch_enable_o,
    scrub_enable_o,
    ecc_correct_enable_o,
    evict_notify_enable_o,
    scrub_interval_o,
    pf_streams_o,
    pf_degree_o,
    pf_distance_o,
    lr_window_o,
    flush_start_o,
    flush_invalidate_o,
    init_done_i,
    flush_busy_i,
    err_valid_i,
    err_class_i,
    err_source_i,
    err_addr_i,
    err_syndrome_i,
    irq_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam int unsigned NumErrors = 7;
  localparam int unsigned PaBits = Cfg.pa_bits;

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input b_apb_req_t apb_req_i;
  output b_apb_rsp_t apb_rsp_o;
  output logic prefetch_enable_o;
  output logic scrub_enable_o;
  output logic ecc_correct_enable_o;
  output logic evict_notify_enable_o;
  output logic [23:0] scrub_interval_o;
  output logic [4:0] pf_streams_o;
  output logic [3:0] pf_degree_o;
  output logic [7:0] pf_distance_o;
  output logic [7:0] lr_window_o;
  output logic flush_start_o;
  output logic flush_invalidate_o;
  input logic init_done_i;
  input logic flush_busy_i;
  input logic [NumErrors-1:0] err_valid_i;
  input logic [NumErrors-1:0][2:0] err_class_i;
  input logic [NumErrors-1:0][2:0] err_source_i;
  input logic [NumErrors-1:0][PaBits-1:0] err_addr_i;
  input logic [NumErrors-1:0][15:0] err_syndrome_i;
  output logic irq_o;

  dz_apb_regs #(
      .Cfg(Cfg),
      .apb_req_t(b_apb_req_t),
      .apb_rsp_t(b_apb_rsp_t),
      .NumErrors(NumErrors)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .prefetch_enable_o(prefetch_enable_o),
      .scrub_enable_o(scrub_enable_o),
      .ecc_correct_enable_o(ecc_correct_enable_o),
      .evict_notify_enable_o(evict_notify_enable_o),
      .scrub_interval_o(scrub_interval_o),
      .pf_streams_o(pf_streams_o),
      .pf_degree_o(pf_degree_o),
      .pf_distance_o(pf_distance_o),
      .lr_window_o(lr_window_o),
      .flush_start_o(flush_start_o),
      .flush_invalidate_o(flush_invalidate_o),
      .init_done_i(init_done_i),
      .flush_busy_i(flush_busy_i),
      .err_valid_i(err_valid_i),
      .err_class_i(err_class_i),
      .err_source_i(err_source_i),
      .err_addr_i(err_addr_i),
      .err_syndrome_i(err_syndrome_i),
      .irq_o(irq_o)
  );

endmodule
