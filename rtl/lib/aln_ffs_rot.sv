// Find first set bit at or after a start index, wrapping to bit 0
module aln_ffs_rot #(
    parameter int unsigned Width = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] vec_i,
    input  logic [IndexWidth-1:0] start_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o,
    output logic [     Width-1:0] onehot_o
);

  logic [Width-1:0] at_or_after_start;
  logic upper_valid;
  logic [IndexWidth-1:0] upper_index;
  logic [Width-1:0] upper_onehot;
  logic [IndexWidth-1:0] lower_index;
  logic [Width-1:0] lower_onehot;

  always_comb begin
    for (int position = 0; position < Width; position++) begin
      at_or_after_start[position] = IndexWidth'(position) >= start_i;
    end
  end

  // Search from the start, then from bit 0
  aln_ffs #(
      .Width(Width)
  ) u_upper_ffs (
      .vec_i   (vec_i & at_or_after_start),
      .valid_o (upper_valid),
      .index_o (upper_index),
      .onehot_o(upper_onehot)
  );

  aln_ffs #(
      .Width(Width)
  ) u_lower_ffs (
      .vec_i   (vec_i),
      .valid_o (valid_o),
      .index_o (lower_index),
      .onehot_o(lower_onehot)
  );

  assign index_o  = upper_valid ? upper_index : lower_index;
  assign onehot_o = upper_valid ? upper_onehot : lower_onehot;

endmodule
