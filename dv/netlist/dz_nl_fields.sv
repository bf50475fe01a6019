// Prints the port widths and handshake bit positions of a build top for the netlist reset check.
`include "dz_typedef.svh"

module dz_nl_fields #(
  parameter int unsigned Build = 0
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::dz_build_cfg(Build);
  localparam int unsigned Ports = (Cfg.inner_ports > 0) ? Cfg.inner_ports : 1;

  `DZ_TYPEDEF_ALL(b, Cfg)

  b_core_req_t                    core_req;
  b_core_rsp_t                    core_rsp;
  b_inner_req_t                   inner_req;  // one L1's struct, repeated Ports times
  b_inner_rsp_t                   inner_rsp;
  b_ace_req_t                     ace_req;
  b_ace_rsp_t                     ace_rsp;
  b_apb_req_t                     apb_req;
  b_apb_rsp_t                     apb_rsp;

  // The bit of a field is found by setting the field alone, so the lines follow the struct
  // declarations as the compiler packs them. Each line starts with the file it goes to.
  // A port of Ports structs holds struct p at bits p * $bits(struct) and up.
`define DZ_NL_IDLE(__signal, __var, __field, __base = 0) \
  __var = '0; \
  __field = 1'b1; \
  for (int i = 0; i < $bits(__var); i++) begin \
    if (__var[i]) begin \
      $display("idle %s[%0d] = 1'b0;", __signal, __base + i); \
    end \
  end

`define DZ_NL_CHECK(__signal, __label, __var, __field, __base = 0) \
  __var = '0; \
  __field = 1'b1; \
  for (int i = 0; i < $bits(__var); i++) begin \
    if (__var[i]) begin \
      $display("check expect_known(%s[%0d], \"%s\");", __signal, __base + i, __label); \
    end \
  end

  initial begin
    $display("width localparam int AceReqBits = %0d;", $bits(ace_req));
    $display("width localparam int AceRspBits = %0d;", $bits(ace_rsp));
    $display("width localparam int ApbReqBits = %0d;", $bits(apb_req));
    $display("width localparam int ApbRspBits = %0d;", $bits(apb_rsp));
    $display("width localparam int TlbmBits = %0d;", $bits(b_dvm_msg_t));

    // CORE OR INNER PORT
    if (Cfg.variant == dz_pkg::DZ_VARIANT_L2) begin
      $display("width localparam int InnerReqBits = %0d;", Ports * $bits(inner_req));
      $display("width localparam int InnerRspBits = %0d;", Ports * $bits(inner_rsp));
      for (int p = 0; p < int'(Ports); p++) begin
        int req_base;
        int rsp_base;
        req_base = p * $bits(inner_req);
        rsp_base = p * $bits(inner_rsp);
        `DZ_NL_IDLE("inner_req", inner_req, inner_req.acq_valid, req_base)
        `DZ_NL_IDLE("inner_req", inner_req, inner_req.rel_valid, req_base)
        `DZ_NL_IDLE("inner_req", inner_req, inner_req.gnt_ack, req_base)
        `DZ_NL_IDLE("inner_req", inner_req, inner_req.prb_ready, req_base)
        `DZ_NL_CHECK("inner_rsp", $sformatf("inner_rsp_o[%0d].acq_ready", p), inner_rsp,
                     inner_rsp.acq_ready, rsp_base)
        `DZ_NL_CHECK("inner_rsp", $sformatf("inner_rsp_o[%0d].gnt_valid", p), inner_rsp,
                     inner_rsp.gnt_valid, rsp_base)
        `DZ_NL_CHECK("inner_rsp", $sformatf("inner_rsp_o[%0d].prb_valid", p), inner_rsp,
                     inner_rsp.prb_valid, rsp_base)
        `DZ_NL_CHECK("inner_rsp", $sformatf("inner_rsp_o[%0d].rel_ready", p), inner_rsp,
                     inner_rsp.rel_ready, rsp_base)
      end
    end else begin
      $display("width localparam int CoreReqBits = %0d;", $bits(core_req));
      $display("width localparam int CoreRspBits = %0d;", $bits(core_rsp));
      `DZ_NL_IDLE("core_req", core_req, core_req.ld_valid)
      `DZ_NL_IDLE("core_req", core_req, core_req.st_valid)
      `DZ_NL_CHECK("core_rsp", "core_rsp_o.ld_ready", core_rsp, core_rsp.ld_ready)
      `DZ_NL_CHECK("core_rsp", "core_rsp_o.st_ready", core_rsp, core_rsp.st_ready)
      `DZ_NL_CHECK("core_rsp", "core_rsp_o.ld_rsp_valid", core_rsp, core_rsp.ld_rsp_valid)
      `DZ_NL_CHECK("core_rsp", "core_rsp_o.st_rsp_valid", core_rsp, core_rsp.st_rsp_valid)
    end

    // ACE AND APB INPUTS HELD IDLE
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.aw_ready)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.w_ready)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.b_valid)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.ar_ready)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.r_valid)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.ac_valid)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.cr_ready)
    `DZ_NL_IDLE("ace_rsp", ace_rsp, ace_rsp.cd_ready)
    `DZ_NL_IDLE("apb_req", apb_req, apb_req.psel)
    `DZ_NL_IDLE("apb_req", apb_req, apb_req.penable)

    // ACE AND APB CONTROL OUTPUTS
    `DZ_NL_CHECK("ace_req", "ace_req_o.aw_valid", ace_req, ace_req.aw_valid)
    `DZ_NL_CHECK("ace_req", "ace_req_o.w_valid", ace_req, ace_req.w_valid)
    `DZ_NL_CHECK("ace_req", "ace_req_o.b_ready", ace_req, ace_req.b_ready)
    `DZ_NL_CHECK("ace_req", "ace_req_o.ar_valid", ace_req, ace_req.ar_valid)
    `DZ_NL_CHECK("ace_req", "ace_req_o.r_ready", ace_req, ace_req.r_ready)
    `DZ_NL_CHECK("ace_req", "ace_req_o.ac_ready", ace_req, ace_req.ac_ready)
    `DZ_NL_CHECK("ace_req", "ace_req_o.cr_valid", ace_req, ace_req.cr_valid)
    `DZ_NL_CHECK("ace_req", "ace_req_o.cd_valid", ace_req, ace_req.cd_valid)
    `DZ_NL_CHECK("ace_req", "ace_req_o.rack", ace_req, ace_req.rack)
    `DZ_NL_CHECK("ace_req", "ace_req_o.wack", ace_req, ace_req.wack)
    `DZ_NL_CHECK("apb_rsp", "apb_rsp_o.pready", apb_rsp, apb_rsp.pready)
    $finish;
  end

endmodule
