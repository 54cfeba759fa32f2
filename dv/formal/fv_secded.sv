// Any data word with up to two flipped code bits decodes as the code promises
module fv_secded #(
    parameter  int unsigned DataWidth  = 128,
    localparam int unsigned CheckWidth = $clog2(DataWidth + $clog2(DataWidth) + 1) + 1,
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input logic [DataWidth-1:0] data_i,
    input logic [          7:0] first_flip_i,
    input logic [          7:0] second_flip_i,
    input logic [          1:0] flips_i
);

  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] damage;
  logic [DataWidth-1:0] data;
  logic single_err;
  logic double_err;
  logic [CheckWidth-1:0] syndrome;

  aln_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  // Damage of zero, one or two distinct code bits
  always_comb begin
    damage = '0;
    if (flips_i >= 2'd1) begin
      damage[first_flip_i] = 1'b1;
    end
    if (flips_i == 2'd2) begin
      damage[second_flip_i] = 1'b1;
    end
  end

  aln_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i      (code ^ damage),
      .data_o      (data),
      .single_err_o(single_err),
      .double_err_o(double_err),
      .syndrome_o  (syndrome)
  );

  always_comb begin
    assume (first_flip_i < CodeWidth);
    assume (second_flip_i < CodeWidth);
    assume (flips_i != 2'd3);
    assume (flips_i != 2'd2 || first_flip_i != second_flip_i);

    if (flips_i == 2'd0) begin
      assert (data == data_i && !single_err && !double_err && syndrome == '0);
    end
    if (flips_i == 2'd1) begin
      assert (data == data_i && single_err && !double_err);
    end
    if (flips_i == 2'd2) begin
      assert (!single_err && double_err);
    end
  end

endmodule
