// Hsiao SECDED decoder, (137,128) at the default width
module aln_secded_dec #(
    parameter  int unsigned DataWidth  = 128,
    localparam int unsigned CheckWidth = $clog2(DataWidth + $clog2(DataWidth) + 1) + 1,
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [ CodeWidth-1:0] code_i,
    output logic [ DataWidth-1:0] data_o,
    output logic                  single_err_o,
    output logic                  double_err_o,
    output logic [CheckWidth-1:0] syndrome_o
);

  // Column table, same construction as aln_secded_enc
  typedef logic [DataWidth-1:0][CheckWidth-1:0] columns_t;

  function automatic columns_t hsiao_columns();
    columns_t columns = '0;
    int unsigned column = 0;
    for (int weight = 3; weight <= CheckWidth; weight += 2) begin
      for (int value = 0; value < 2 ** CheckWidth; value++) begin
        if ($countones(value) == weight && column < DataWidth) begin
          columns[column] = value[CheckWidth-1:0];
          column++;
        end
      end
    end
    return columns;
  endfunction

  typedef logic [CheckWidth-1:0][DataWidth-1:0] row_masks_t;

  function automatic row_masks_t transpose(columns_t columns);
    row_masks_t masks;
    for (int row = 0; row < CheckWidth; row++) begin
      for (int column = 0; column < DataWidth; column++) begin
        masks[row][column] = columns[column][row];
      end
    end
    return masks;
  endfunction

  localparam columns_t Columns = hsiao_columns();
  localparam row_masks_t RowMasks = transpose(Columns);

  logic [DataWidth-1:0] data;
  logic [CheckWidth-1:0] check;
  logic [CheckWidth-1:0] syndrome;
  logic [DataWidth-1:0] flip;
  logic data_hit;
  logic check_hit;

  assign data  = code_i[DataWidth-1:0];
  assign check = code_i[CodeWidth-1:DataWidth];

  // Syndrome
  always_comb begin
    for (int row = 0; row < CheckWidth; row++) begin
      syndrome[row] = check[row] ^ (^(data & RowMasks[row]));
    end
  end

  // Correction
  always_comb begin
    for (int bit_index = 0; bit_index < DataWidth; bit_index++) begin
      flip[bit_index] = syndrome == Columns[bit_index];
    end
  end

  assign data_o = data ^ flip;
  assign syndrome_o = syndrome;

  // Error flags
  // An odd syndrome that matches no column comes from three or more flipped
  // bits, so it is reported as uncorrectable rather than guessed at.
  always_comb begin
    check_hit = 1'b0;
    for (int row = 0; row < CheckWidth; row++) begin
      check_hit |= syndrome == CheckWidth'(1) << row;
    end
  end

  assign data_hit = |flip;
  assign single_err_o = data_hit | check_hit;
  assign double_err_o = (syndrome != '0) & ~single_err_o;

`ifndef SYNTHESIS
  initial begin
    enough_columns :
    assert (2 ** (CheckWidth - 1) - CheckWidth >= DataWidth)
    else
      $fatal(1, "aln_secded_dec: %0d check bits cannot cover %0d data bits", CheckWidth, DataWidth);
  end
`endif

endmodule
