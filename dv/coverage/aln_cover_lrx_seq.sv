// Cover points of one receiver's sequence checks
module aln_cover_lrx_seq (
    input logic clk_i,
    input logic rst_ni,
    input logic reset_sequence,
    input logic advance,
    input logic [11:0] next_rcv_seq,
    input logic [11:0] behind,
    input logic duplicate,
    input logic sequence_gap
);

  logic wrapped_q;

  // NEXT_RCV_SEQ has passed from 4095 to 0 since the last fresh bring-up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q <= 1'b0;
    end else if (reset_sequence) begin
      wrapped_q <= 1'b0;
    end else if (advance && next_rcv_seq == 12'd4095) begin
      wrapped_q <= 1'b1;
    end
  end

  sequence_wrap : cover property (@(posedge clk_i) disable iff (!rst_ni)
      advance && next_rcv_seq == 12'd4095);

  // The oldest sequence still taken as a duplicate, with the window across
  // the wrap, and the first one past it
  corner_wrap_duplicate : cover property (@(posedge clk_i) disable iff (!rst_ni)
      wrapped_q && duplicate && behind == 12'd2048 && next_rcv_seq < 12'd2048);
  window_edge_gap : cover property (@(posedge clk_i) disable iff (!rst_ni)
      sequence_gap && behind == 12'd2049);

endmodule

bind aln_lrx_seq aln_cover_lrx_seq u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reset_sequence(reset_sequence_i),
    .advance       (advance),
    .next_rcv_seq  (nrs_q),
    .behind        (behind),
    .duplicate     (duplicate_o),
    .sequence_gap  (sequence_gap_o)
);
