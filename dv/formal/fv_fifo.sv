// aln_fifo against a reference queue: order, flags, count and flush
module fv_fifo (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [7:0] in_data_i,
    input logic       out_ready_i
);

  localparam int unsigned Depth = 4;

  logic in_ready;
  logic out_valid;
  logic [7:0] out_data;
  logic [2:0] count;

  aln_fifo #(
      .data_t(logic [7:0]),
      .Depth (Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Reference queue
  // The model shifts toward entry 0 on every pop, so its head is always
  // entry 0 and it shares no pointer logic with the design.
  logic [7:0] entries[Depth];
  logic [2:0] used;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used <= '0;
    end else if (flush_i) begin
      used <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (pop) begin
          entries[slot] <= (slot + 1 < Depth) ? entries[slot+1] : entries[slot];
        end
      end
      if (push) begin
        entries[pop?used-3'd1 : used] <= in_data_i;
      end
      used <= used + 3'(push) - 3'(pop);
    end
  end

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Checks
  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      assert (count == used);
      assert (out_valid == (used != '0));
      assert (in_ready == (used != 3'(Depth) && !flush_i));
      if (out_valid) begin
        assert (out_data == entries[0]);
      end
    end
  end

endmodule
