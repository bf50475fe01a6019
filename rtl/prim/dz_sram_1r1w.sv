// RAM with one read and one write port and registered read, tiled onto ASAP7 register files when large.
module dz_sram_1r1w #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,  // valid the cycle after a read
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  // MACRO SHAPES
  // Depth, width and LEF footprint (units of 0.1 um, rounded up) of the fakeregfile macros
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } shape_t;

  localparam int unsigned NumShapes = 3;
  localparam int unsigned MacroHalo = 20;

  function automatic shape_t shape(int unsigned index);
    case (index)
      0:       return '{depth: 128, width: 64, size_x: 84, size_y: 336};
      1:       return '{depth: 64, width: 64, size_x: 84, size_y: 280};
      default: return '{depth: 32, width: 46, size_x: 61, size_y: 168};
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

    logic [MacroAddrWidth-1:0]                  macro_raddr;
    logic [MacroAddrWidth-1:0]                  macro_waddr;
    logic [   SelectWidth-1:0]                  read_select;
    logic [   SelectWidth-1:0]                  read_select_q;
    logic [   SelectWidth-1:0]                  write_select;
    logic [   PaddedWidth-1:0]                  wdata_padded;
    logic [     TilesDeep-1:0][PaddedWidth-1:0] tile_rdata;

    // ADDRESS SPLIT
    if (AddrWidth > MacroAddrWidth) begin : gen_deep
      assign macro_raddr  = raddr_i[MacroAddrWidth-1:0];
      assign macro_waddr  = waddr_i[MacroAddrWidth-1:0];
      assign read_select  = SelectWidth'(raddr_i[AddrWidth-1:MacroAddrWidth]);
      assign write_select = SelectWidth'(waddr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : gen_shallow
      assign macro_raddr  = MacroAddrWidth'(raddr_i);
      assign macro_waddr  = MacroAddrWidth'(waddr_i);
      assign read_select  = '0;
      assign write_select = '0;
    end

    assign wdata_padded = PaddedWidth'(wdata_i);

    // TILES
    for (genvar row = 0; row < TilesDeep; row++) begin : gen_row
      for (genvar column = 0; column < TilesWide; column++) begin : gen_column
        dz_sram_1r1w_macro #(
            .Shape    (ShapeIndex),
            .AddrWidth(MacroAddrWidth),
            .Width    (Shape.width)
        ) u_macro (
            .clk_i  (clk_i),
            .re_i   (re_i && (read_select == SelectWidth'(row))),
            .raddr_i(macro_raddr),
            .rdata_o(tile_rdata[row][column*Shape.width+:Shape.width]),
            .we_i   (we_i && (write_select == SelectWidth'(row))),
            .waddr_i(macro_waddr),
            .wdata_i(wdata_padded[column*Shape.width+:Shape.width])
        );
      end
    end

    // READ SELECT
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_select_q <= read_select;
      end
    end

    assign rdata_o = tile_rdata[read_select_q][Width-1:0];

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
      if (we_i) begin
        storage[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= storage[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}))
  else $error("dz_sram_1r1w: unknown enable");

  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i) && (32'(raddr_i) < Depth))
  else $error("dz_sram_1r1w: read address out of range or unknown");

  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i) && (32'(waddr_i) < Depth))
  else $error("dz_sram_1r1w: write address out of range or unknown");
`endif

endmodule
