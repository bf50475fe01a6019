// Hsiao SECDED decoder that corrects one bit and flags two.
module dz_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = dz_secded_check_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [ CodeWidth-1:0] code_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  single_error_o,
    output logic                  double_error_o
);

  `include "dz_secded.svh"

  // H MATRIX
  typedef logic [CheckWidth-1:0][DataWidth-1:0] row_masks_t;
  typedef logic [DataWidth-1:0][CheckWidth-1:0] columns_t;

  function automatic columns_t build_columns();
    columns_t columns;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      columns[bit_index] = CheckWidth'(dz_secded_column(CheckWidth, bit_index));
    end
    return columns;
  endfunction

  function automatic row_masks_t build_row_masks();
    row_masks_t masks;
    columns_t   columns;
    columns = build_columns();
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      for (int unsigned row = 0; row < CheckWidth; row++) begin
        masks[row][bit_index] = columns[bit_index][row];
      end
    end
    return masks;
  endfunction

  localparam columns_t Columns = build_columns();
  localparam row_masks_t RowMasks = build_row_masks();

  logic [ DataWidth-1:0] data;
  logic [CheckWidth-1:0] check;
  logic [ DataWidth-1:0] data_flip;
  logic [CheckWidth-1:0] check_flip;
  logic                  syndrome_zero;

  assign data  = code_i[DataWidth-1:0];
  assign check = code_i[CodeWidth-1:DataWidth];

  // SYNDROME
  for (genvar row = 0; row < CheckWidth; row++) begin : gen_syndrome
    assign syndrome_o[row] = ^(data & RowMasks[row]) ^ check[row];
  end

  // ERROR LOCATION
  // The loops are kept rolled in simulation, because every word of every way has a decoder and
  // the unrolled compares make up a large share of the generated model.
  always_comb begin
    data_flip = '0;
    /* verilator unroll_disable */
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      data_flip[bit_index] = (syndrome_o == Columns[bit_index]);
    end
  end

  always_comb begin
    check_flip = '0;
    /* verilator unroll_disable */
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      check_flip[row] = (syndrome_o == CheckWidth'(1 << row));
    end
  end

  assign data_o = data ^ data_flip;

  // An odd-weight syndrome that names no column comes from three or more flips,
  // so it is reported as uncorrectable rather than as a single error.
  assign syndrome_zero = (syndrome_o == '0);
  assign single_error_o = |{data_flip, check_flip};
  assign double_error_o = !syndrome_zero && !single_error_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      assert ($onehot0(data_flip))
      else $error("dz_secded_dec: more than one data bit selected for correction");
      assert (!(single_error_o && double_error_o))
      else $error("dz_secded_dec: single and double error flags both set");
    end
  end
`endif

endmodule
