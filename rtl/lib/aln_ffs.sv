// Find first set bit, lowest index first
module aln_ffs #(
    parameter int unsigned Width = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] vec_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o,
    output logic [     Width-1:0] onehot_o
);

  logic [Width-1:0] seen;

  // Prefix OR in log steps
  always_comb begin
    seen = vec_i;
    for (int span = 1; span < Width; span *= 2) begin
      seen |= seen << span;
    end
  end

  if (Width > 1) begin : g_wide
    assign onehot_o = vec_i & ~{seen[Width-2:0], 1'b0};
  end else begin : g_single
    assign onehot_o = vec_i;
  end
  assign valid_o = seen[Width-1];

  // One-hot to index
  typedef logic [IndexWidth-1:0][Width-1:0] index_masks_t;

  function automatic index_masks_t index_masks();
    index_masks_t masks;
    for (int index_bit = 0; index_bit < IndexWidth; index_bit++) begin
      for (int position = 0; position < Width; position++) begin
        masks[index_bit][position] = ((position >> index_bit) & 1) == 1;
      end
    end
    return masks;
  endfunction

  localparam index_masks_t IndexMasks = index_masks();

  always_comb begin
    for (int index_bit = 0; index_bit < IndexWidth; index_bit++) begin
      index_o[index_bit] = |(onehot_o & IndexMasks[index_bit]);
    end
  end

endmodule
