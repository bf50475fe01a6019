// Exhaustive check of the directory helper against L1 states derived from the inclusion rules.
`timescale 1ns / 1ps

module tb_inner_dir #(
    parameter int unsigned Build = 1,
    parameter int unsigned L1s   = 0   // overrides inner_ports when nonzero
);

  import dz_pkg::*;
  import dz_inner_pkg::*;

  function automatic dz_cfg_t test_cfg();
    dz_cfg_t cfg;
    cfg = dz_build_cfg(Build);
    if (L1s != 0) cfg.inner_ports = L1s;
    return cfg;
  endfunction

  localparam dz_cfg_t Cfg = test_cfg();
  localparam int unsigned Ports = Cfg.inner_ports;
  localparam int unsigned PortBits = dz_log2(Cfg.inner_ports);
  localparam int unsigned DirBits = Cfg.inner_ports + 1;

  // L1 states as the directory bits describe them
  typedef enum int {
    L1_I,
    L1_S,
    L1_U
  } l1_state_e;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       valid;
  logic        [ DirBits-1:0] dir;
  dz_dir_req_e                req;
  logic        [PortBits-1:0] src;
  logic                       l2_unique;
  logic        [   Ports-1:0] probe_mask;
  dz_prb_op_e                 probe_op;
  logic        [ DirBits-1:0] dir_next;
  dz_grant_e                  grant;
  logic                       grant_data;
  logic                       need_unique;
  logic                       wait_put;

  dz_inner_dir #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (valid),
      .dir_i        (dir),
      .req_i        (req),
      .src_i        (src),
      .l2_unique_i  (l2_unique),
      .probe_mask_o (probe_mask),
      .probe_op_o   (probe_op),
      .dir_o        (dir_next),
      .grant_o      (grant),
      .grant_data_o (grant_data),
      .need_unique_o(need_unique),
      .wait_o       (wait_put)
  );

  always #1 clk = ~clk;

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display(
          "ERROR dir=%b req=%s src=%0d l2u=%0d: %s (mask=%b op=%s next=%b grant=%s data=%0d nu=%0d wait=%0d)",
          dir, req.name(), src, l2_unique, what, probe_mask, probe_op.name(), dir_next,
          grant.name(), grant_data, need_unique, wait_put);
    end
  endtask

  function automatic l1_state_e state_of(logic [DirBits-1:0] bits, int unsigned port);
    if (!bits[port]) return L1_I;
    return bits[Ports] ? L1_U : L1_S;
  endfunction

  // The rules, from the inner port specification, applied to one request
  task automatic check_one();
    l1_state_e   prior       [Ports];
    l1_state_e   final_state [Ports];
    l1_state_e   stated      [Ports];
    int unsigned uniques;
    int unsigned holders;
    bit          is_get;
    bit          src_present;

    checks++;
    for (int unsigned port = 0; port < Ports; port++) begin
      prior[port] = state_of(dir, port);
    end
    src_present = prior[src] != L1_I;
    is_get      = (req == DZ_DIR_GET_SHARED) || (req == DZ_DIR_GET_UNIQUE);

    // Only listed L1s are probed, and never the L1 whose Get waits for its own Put
    for (int unsigned port = 0; port < Ports; port++) begin
      if (probe_mask[port] && prior[port] == L1_I)
        fail("probe of an L1 that does not hold the line");
    end

    if (is_get && src_present) begin
      if (!wait_put) fail("Get from an L1 still listed must wait for its Put");
      if (probe_mask != '0) fail("a waiting Get sends probes");
      return;
    end
    if (wait_put) fail("request waits without a Put in flight");

    // Apply the probes
    for (int unsigned port = 0; port < Ports; port++) begin
      final_state[port] = prior[port];
      if (probe_mask[port]) begin
        case (probe_op)
          DZ_PRB_INVAL:  final_state[port] = L1_I;
          DZ_PRB_SHARED: final_state[port] = L1_S;
          default:       ;
        endcase
      end
    end

    // Apply the grant or the Put
    case (req)
      DZ_DIR_GET_SHARED: final_state[src] = (grant == DZ_GRANT_SHARED) ? L1_S : L1_U;
      DZ_DIR_GET_UNIQUE, DZ_DIR_UPGRADE, DZ_DIR_ZERO: final_state[src] = L1_U;
      DZ_DIR_PUT: final_state[src] = L1_I;
      default: ;
    endcase

    // New directory bits describe the L1s after the operation
    for (int unsigned port = 0; port < Ports; port++) begin
      stated[port] = state_of(dir_next, port);
      if (stated[port] != final_state[port])
        fail($sformatf("L1 %0d state after the operation differs", port));
    end
    if (dir_next[Ports] && (dir_next[Ports-1:0] == '0)) fail("Unique bit with no holder");

    // Coherence: one Unique holder at most, and none beside a Shared one
    uniques = 0;
    holders = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      uniques += (final_state[port] == L1_U);
      holders += (final_state[port] != L1_I);
    end
    if (uniques > 1 || (uniques == 1 && holders > 1)) fail("Unique holder beside another holder");

    // Required outcome of each request
    case (req)
      DZ_DIR_GET_SHARED: begin
        if (!grant_data) fail("GetShared must carry the line");
        if (need_unique) fail("GetShared needs no Unique line on ACE");
        if (grant == DZ_GRANT_UNIQUE && !(l2_unique && holders == 1))
          fail("GetShared granted Unique while others hold the line or the L2 is Shared");
        if (grant == DZ_GRANT_DIRTY) fail("GetShared granted dirty");
        // Probes only to a Unique holder, to Shared
        for (int unsigned port = 0; port < Ports; port++) begin
          if (probe_mask[port] && (prior[port] != L1_U || probe_op != DZ_PRB_SHARED))
            fail("GetShared probes other than the Unique holder to Shared");
          if (prior[port] == L1_U && !probe_mask[port]) fail("Unique holder not probed");
        end
      end
      DZ_DIR_GET_UNIQUE, DZ_DIR_UPGRADE, DZ_DIR_ZERO: begin
        if (!need_unique) fail("Unique grant without a Unique L2 line");
        if (grant != DZ_GRANT_UNIQUE) fail("grant is not Unique");
        if (probe_mask != '0 && probe_op != DZ_PRB_INVAL) fail("probe is not an invalidation");
        if (req == DZ_DIR_GET_UNIQUE && !grant_data) fail("GetUnique must carry the line");
        if (req == DZ_DIR_ZERO && grant_data) fail("Zero carries no line");
        if (req == DZ_DIR_UPGRADE && grant_data == src_present)
          fail("Upgrade carries the line exactly when the Shared copy was lost");
        if (probe_mask[src]) fail("source L1 probed");
      end
      DZ_DIR_CLEAN, DZ_DIR_SNP_CLEAN: begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (probe_mask[port] != (prior[port] == L1_U))
            fail("clean must probe exactly the Unique holder");
        end
        if (probe_mask != '0 && probe_op != ((req == DZ_DIR_CLEAN) ? DZ_PRB_SHARED : DZ_PRB_CLEAN))
          fail("clean probe op");
        if (req == DZ_DIR_CLEAN && uniques != 0) fail("Unique L1 left after a CBO clean");
      end
      DZ_DIR_FLUSH, DZ_DIR_VICTIM, DZ_DIR_SNP_INVAL: begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (probe_mask[port] != (prior[port] != L1_I)) fail("every holder must be probed");
        end
      end
      DZ_DIR_SNP_SHARED: begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (probe_mask[port] != (prior[port] == L1_U))
            fail("snoop must probe exactly the Unique holder");
        end
        if (uniques != 0) fail("Unique L1 left after a sharing snoop");
      end
      DZ_DIR_PUT, DZ_DIR_NONE: begin
        if (probe_mask != '0) fail("probe for a Put or uncached access");
      end
      default: fail("unknown request");
    endcase
  endtask

  initial begin
    valid     = 1'b0;
    dir       = '0;
    req       = DZ_DIR_NONE;
    src       = '0;
    l2_unique = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    for (int unsigned bits = 0; bits < (1 << DirBits); bits++) begin
      // Directory states with the Unique bit need exactly one holder
      if (bits[Ports] && !$onehot(bits[Ports-1:0])) continue;
      for (int kind = 0; kind <= int'(DZ_DIR_NONE); kind++) begin
        for (int unsigned port = 0; port < Ports; port++) begin
          for (int unique_l2 = 0; unique_l2 < 2; unique_l2++) begin
            @(negedge clk);
            valid     = 1'b1;
            dir       = DirBits'(bits);
            req       = dz_dir_req_e'(kind);
            src       = PortBits'(port);
            l2_unique = unique_l2[0];
            #0.1;
            check_one();
          end
        end
      end
    end
    @(negedge clk);
    valid = 1'b0;
    @(posedge clk);

    // Snoop kinds
    if (dz_dir_snoop_kind(
            AcSnoopReadUnique
        ) != DZ_DIR_SNP_INVAL || dz_dir_snoop_kind(
            AcSnoopMakeInvalid
        ) != DZ_DIR_SNP_INVAL || dz_dir_snoop_kind(
            AcSnoopCleanInvalid
        ) != DZ_DIR_SNP_INVAL || dz_dir_snoop_kind(
            AcSnoopReadShared
        ) != DZ_DIR_SNP_SHARED || dz_dir_snoop_kind(
            AcSnoopReadClean
        ) != DZ_DIR_SNP_SHARED || dz_dir_snoop_kind(
            AcSnoopReadNotSharedDirty
        ) != DZ_DIR_SNP_SHARED || dz_dir_snoop_kind(
            AcSnoopReadOnce
        ) != DZ_DIR_SNP_CLEAN || dz_dir_snoop_kind(
            AcSnoopCleanShared
        ) != DZ_DIR_SNP_CLEAN || dz_dir_snoop_kind(
            AcSnoopDvmMessage
        ) != DZ_DIR_NONE) begin
      errors++;
      $display("ERROR snoop kind table");
    end

    if (errors == 0 && checks > 0)
      $display("PASS tb_inner_dir build %0d, %0d L1s: %0d cases", Build, Ports, checks);
    else $display("FAIL tb_inner_dir build %0d: %0d errors in %0d cases", Build, errors, checks);
    $finish;
  end

endmodule
