// Layout wrapper of dz_data_scrub at DzL1Default, written by syn/wrap/make_wrap.py.
`include "dz_typedef.svh"

module dz_data_scrub_build (
    clk_i,
    rst_ni,
    enable_i,
    interval_i,
    repair_valid_i,
    repair_set_i,
    repair_way_i,
    repair_source_i,
    req_valid_o,
    req_ready_i,
    req_set_o,
    req_way_o,
    req_demand_o,
    req_urgent_o,
    req_source_o
);

  localparam dz_pkg::dz_cfg_t Cfg = dz_pkg::DzL1Default;
  localparam int unsigned IntervalBits = 24;
  localparam int unsigned RepairPorts = 2;
  localparam int unsigned RepairDepth = 4;
  localparam int unsigned RepairBound = 95;
  localparam int unsigned IdxBits = dz_pkg::dz_index_bits(Cfg);
  localparam int unsigned WayBits = dz_pkg::dz_way_bits(Cfg);

  `DZ_TYPEDEF_ALL(b, Cfg)

  input logic clk_i;
  input logic rst_ni;
  input logic enable_i;
  input logic [IntervalBits-1:0] interval_i;
  input logic [RepairPorts-1:0] repair_valid_i;
  input logic [RepairPorts-1:0][IdxBits-1:0] repair_set_i;
  input logic [RepairPorts-1:0][WayBits-1:0] repair_way_i;
  input logic [RepairPorts-1:0][2:0] repair_source_i;
  output logic req_valid_o;
  input logic req_ready_i;
  output logic [IdxBits-1:0] req_set_o;
  output logic [WayBits-1:0] req_way_o;
  output logic req_demand_o;
  output logic req_urgent_o;
  output logic [2:0] req_source_o;

  dz_data_scrub #(
      .Cfg(Cfg),
      .IntervalBits(IntervalBits),
      .RepairPorts(RepairPorts),
      .RepairDepth(RepairDepth),
      .RepairBound(RepairBound)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .interval_i(interval_i),
      .repair_valid_i(repair_valid_i),
      .repair_set_i(repair_set_i),
      .repair_way_i(repair_way_i),
      .repair_source_i(repair_source_i),
      .req_valid_o(req_valid_o),
      .req_ready_i(req_ready_i),
      .req_set_o(req_set_o),
      .req_way_o(req_way_o),
      .req_demand_o(req_demand_o),
      .req_urgent_o(req_urgent_o),
      .req_source_o(req_source_o)
  );

endmodule
