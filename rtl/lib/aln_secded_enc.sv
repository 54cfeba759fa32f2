// Hsiao SECDED encoder, (137,128) at the default width
module aln_secded_enc #(
    parameter  int unsigned DataWidth  = 128,
    localparam int unsigned CheckWidth = $clog2(DataWidth + $clog2(DataWidth) + 1) + 1,
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  // Check-bit equations
  // Every data bit gets its own odd-weight column of CheckWidth bits with at
  // least three ones, taken in order of weight and then of value (84 columns
  // of weight three and 44 of weight five at 128 bits). Check bit r is the XOR
  // of the data bits whose column has bit r set, and the check bits themselves
  // have the unit columns. The decoder builds the same table.
  typedef logic [CheckWidth-1:0][DataWidth-1:0] row_masks_t;

  function automatic row_masks_t hsiao_row_masks();
    row_masks_t  masks = '0;
    int unsigned column = 0;
    for (int weight = 3; weight <= CheckWidth; weight += 2) begin
      for (int value = 0; value < 2 ** CheckWidth; value++) begin
        if ($countones(value) == weight && column < DataWidth) begin
          for (int row = 0; row < CheckWidth; row++) begin
            masks[row][column] = value[row];
          end
          column++;
        end
      end
    end
    return masks;
  endfunction

  localparam row_masks_t RowMasks = hsiao_row_masks();

  logic [CheckWidth-1:0] check;

  always_comb begin
    for (int row = 0; row < CheckWidth; row++) begin
      check[row] = ^(data_i & RowMasks[row]);
    end
  end

  assign code_o = {check, data_i};

endmodule
