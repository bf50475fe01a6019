// One-port RAM with registered read, tiled onto ASAP7 macros when large.
module dz_sram_sp #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,     // whole-word write, no read data
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o   // valid the cycle after a read
);

  // MACRO SHAPES
  // Depth, width and LEF footprint (units of 0.1 um, rounded up) of the one-port fakeram macros
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } shape_t;

  localparam int unsigned NumShapes = 15;
  localparam int unsigned MacroHalo = 20;

  function automatic shape_t shape(int unsigned index);
    case (index)
      0:       return '{depth: 256, width: 256, size_x: 333, size_y: 840};
      1:       return '{depth: 64, width: 256, size_x: 333, size_y: 468};
      2:       return '{depth: 256, width: 128, size_x: 168, size_y: 840};
      3:       return '{depth: 256, width: 64, size_x: 168, size_y: 420};
      4:       return '{depth: 128, width: 64, size_x: 168, size_y: 216};
      5:       return '{depth: 256, width: 32, size_x: 84, size_y: 420};
      6:       return '{depth: 256, width: 34, size_x: 90, size_y: 420};
      7:       return '{depth: 2048, width: 39, size_x: 204, size_y: 1666};
      8:       return '{depth: 512, width: 8, size_x: 42, size_y: 420};
      9:       return '{depth: 64, width: 28, size_x: 147, size_y: 60};
      10:      return '{depth: 64, width: 25, size_x: 132, size_y: 60};
      11:      return '{depth: 64, width: 22, size_x: 59, size_y: 112};
      12:      return '{depth: 64, width: 21, size_x: 56, size_y: 112};
      13:      return '{depth: 64, width: 20, size_x: 54, size_y: 112};
      default: return '{depth: 32, width: 46, size_x: 61, size_y: 112};
    endcase
  endfunction

  // Footprint of the tiling with the placement halo around every macro
  function automatic int unsigned tiling_cost(int unsigned index);
    shape_t candidate;
    candidate = shape(index);
    return ((Depth + candidate.depth - 1) / candidate.depth) *
           ((Width + candidate.width - 1) / candidate.width) *
           (candidate.size_x + 2 * MacroHalo) * (candidate.size_y + 2 * MacroHalo);
  endfunction

  // Smallest footprint, ties to the lower index
  function automatic int unsigned best_shape();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < NumShapes; index++) begin
      if (tiling_cost(index) < tiling_cost(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

  // Arrays up to this size stay in flops
  localparam int unsigned FlopMaxBits = 4096;

`ifdef DZ_ASAP7_MACROS
  localparam bit UseMacros = (Depth * Width > FlopMaxBits);
`else
  localparam bit UseMacros = (Depth * Width > FlopMaxBits) && 1'b0;
`endif

  if (UseMacros) begin : gen_macros
    localparam int unsigned ShapeIndex = best_shape();
    localparam shape_t Shape = shape(ShapeIndex);
    localparam int unsigned TilesDeep = (Depth + Shape.depth - 1) / Shape.depth;
    localparam int unsigned TilesWide = (Width + Shape.width - 1) / Shape.width;
    localparam int unsigned MacroAddrWidth = $clog2(Shape.depth);
    localparam int unsigned SelectWidth = (TilesDeep > 1) ? $clog2(TilesDeep) : 1;
    localparam int unsigned PaddedWidth = TilesWide * Shape.width;

    logic [MacroAddrWidth-1:0]                  macro_addr;
    logic [   SelectWidth-1:0]                  select;
    logic [   SelectWidth-1:0]                  select_q;
    logic [   PaddedWidth-1:0]                  wdata_padded;
    logic [     TilesDeep-1:0][PaddedWidth-1:0] tile_rdata;

    // ADDRESS SPLIT
    if (AddrWidth > MacroAddrWidth) begin : gen_deep
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign select     = SelectWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : gen_shallow
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign select     = '0;
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // TILES
    for (genvar row = 0; row < TilesDeep; row++) begin : gen_row
      for (genvar column = 0; column < TilesWide; column++) begin : gen_column
        dz_sram_sp_macro #(
            .Shape    (ShapeIndex),
            .AddrWidth(MacroAddrWidth),
            .Width    (Shape.width)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (req_i && (select == SelectWidth'(row))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_padded[column*Shape.width+:Shape.width]),
            .rdata_o(tile_rdata[row][column*Shape.width+:Shape.width])
        );
      end
    end

    // READ SELECT
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        select_q <= select;
      end
    end

    assign rdata_o = tile_rdata[select_q][Width-1:0];

  end else begin : gen_flops
    logic [Width-1:0] storage [Depth];
    logic [Width-1:0] rdata_q;

`ifndef SYNTHESIS
    // Random contents at time zero, because simulators leave unpacked arrays unrandomized
    initial begin
      logic [Width-1:0] random_word;
      // Kept as a loop, because an unrolled fill of every RAM swamps the simulator build
      /* verilator unroll_disable */
      for (int unsigned word = 0; word < Depth; word++) begin
        /* verilator unroll_disable */
        for (int unsigned chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
          random_word = Width'({random_word, 32'($urandom)});
        end
        storage[word] = random_word;
      end
    end
`endif

    // Plain always: the initial block above also writes this array
    always @(posedge clk_i) begin
      if (req_i && we_i) begin
        storage[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= storage[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("dz_sram_sp: unknown request");

  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}) && (32'(addr_i) < Depth))
  else $error("dz_sram_sp: address out of range or unknown");
`endif

endmodule
