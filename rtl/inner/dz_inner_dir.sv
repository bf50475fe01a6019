// Directory decision of one main-pipe operation: probes to send, grant, new directory bits.
module dz_inner_dir #(
    parameter  dz_pkg::dz_cfg_t Cfg      = dz_pkg::DzL2Default,
    localparam int unsigned     Ports    = Cfg.inner_ports,
    localparam int unsigned     PortBits = dz_pkg::dz_log2(Cfg.inner_ports),
    localparam int unsigned     DirBits  = Cfg.inner_ports + 1
) (
    input logic clk_i,  // assertions only
    input logic rst_ni,  // assertions only
    input logic valid_i,  // assertions only
    input logic [DirBits-1:0] dir_i,  // presence per L1, Unique bit on top
    input dz_inner_pkg::dz_dir_req_e req_i,
    input logic [PortBits-1:0] src_i,  // source L1 of acquires and Puts
    input logic l2_unique_i,  // the L2 holds the line Unique on ACE
    output logic [Ports-1:0] probe_mask_o,
    output dz_pkg::dz_prb_op_e probe_op_o,
    output logic [DirBits-1:0] dir_o,
    output dz_pkg::dz_grant_e grant_o,
    output logic grant_data_o,  // grant carries the line
    output logic need_unique_o,  // make the L2 line Unique on ACE first
    output logic wait_o  // a Put from the source is in flight
);

  import dz_pkg::*;
  import dz_inner_pkg::*;

  localparam int unsigned UniqueBit = Ports;

  logic [Ports-1:0] present;
  logic [Ports-1:0] source;
  logic [Ports-1:0] others;
  logic             unique_q;  // an L1 may hold the line Unique
  logic             source_present;
  logic [Ports-1:0] next_present;
  logic             next_unique;

  assign present        = dir_i[Ports-1:0];
  assign unique_q       = dir_i[UniqueBit];
  assign source         = Ports'(1) << src_i;
  assign others         = present & ~source;
  assign source_present = (present & source) != '0;

  // DECISION
  always_comb begin
    probe_mask_o  = '0;
    probe_op_o    = DZ_PRB_INVAL;
    next_present  = present;
    next_unique   = unique_q;
    grant_o       = DZ_GRANT_SHARED;
    grant_data_o  = 1'b0;
    need_unique_o = 1'b0;
    wait_o        = 1'b0;

    case (req_i)
      // A Get from an L1 the directory still lists waits, because that L1's Put is still in flight
      DZ_DIR_GET_SHARED: begin
        grant_data_o = 1'b1;
        if (source_present) begin
          wait_o = 1'b1;
        end else if (unique_q) begin
          probe_mask_o = others;
          probe_op_o   = DZ_PRB_SHARED;
          next_present = present | source;
          next_unique  = 1'b0;
        end else if (l2_unique_i && (others == '0)) begin
          grant_o      = DZ_GRANT_UNIQUE;
          next_present = source;
          next_unique  = 1'b1;
        end else begin
          next_present = present | source;
        end
      end

      DZ_DIR_GET_UNIQUE: begin
        grant_data_o  = 1'b1;
        need_unique_o = 1'b1;
        if (source_present) begin
          wait_o = 1'b1;
        end else begin
          probe_mask_o = others;
          grant_o      = DZ_GRANT_UNIQUE;
          next_present = source;
          next_unique  = 1'b1;
        end
      end

      // An Upgrade whose Shared copy was taken by a probe is answered with the line
      DZ_DIR_UPGRADE, DZ_DIR_ZERO: begin
        need_unique_o = 1'b1;
        grant_data_o  = (req_i == DZ_DIR_UPGRADE) && !source_present;
        probe_mask_o  = others;
        grant_o       = DZ_GRANT_UNIQUE;
        next_present  = source;
        next_unique   = 1'b1;
      end

      DZ_DIR_SNP_CLEAN: begin
        if (unique_q) begin
          probe_mask_o = present;
          probe_op_o   = DZ_PRB_CLEAN;
        end
      end

      // A CBO clean takes the Unique copy down to Shared, so the Unique bit tells the next pass
      // of the CBO that the dirty data is in the line already
      DZ_DIR_CLEAN: begin
        if (unique_q) begin
          probe_mask_o = present;
          probe_op_o   = DZ_PRB_SHARED;
          next_unique  = 1'b0;
        end
      end

      DZ_DIR_FLUSH, DZ_DIR_VICTIM, DZ_DIR_SNP_INVAL: begin
        probe_mask_o = present;
        next_present = '0;
        next_unique  = 1'b0;
      end

      DZ_DIR_PUT: begin
        next_present = others;
        next_unique  = unique_q && (others != '0);
      end

      DZ_DIR_SNP_SHARED: begin
        if (unique_q) begin
          probe_mask_o = present;
          probe_op_o   = DZ_PRB_SHARED;
          next_unique  = 1'b0;
        end
      end

      default: ;
    endcase
  end

  assign dir_o = {next_unique, next_present};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.inner_ports >= 1 && Cfg.inner_ports <= 4)
    else $fatal(1, "dz_inner_dir: inner_ports out of range");
  end

  // The Unique bit names exactly one holder
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && unique_q |-> $onehot(present))
  else $error("dz_inner_dir: Unique bit with other than one holder");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && dir_o[UniqueBit] |-> $onehot(
      dir_o[Ports-1:0]
  ))
  else $error("dz_inner_dir: new Unique bit with other than one holder");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> int'(src_i) < Ports)
  else $error("dz_inner_dir: source L1 out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> (probe_mask_o & ~present) == '0)
  else $error("dz_inner_dir: probe of an L1 the directory does not list");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && wait_o |-> probe_mask_o == '0)
  else $error("dz_inner_dir: probes for a request that waits");
`endif

endmodule
