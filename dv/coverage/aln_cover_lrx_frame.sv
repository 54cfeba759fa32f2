// Cover points of one receiver's framing: cell lengths and control word kinds
module aln_cover_lrx_frame (
    input logic clk_i,
    input logic rst_ni,
    input logic cell_last,
    input logic cell_crc_ok,
    input logic [4:0] cell_len,
    input logic word,
    input logic hunting,
    input logic in_cell,
    input logic [7:0] unit,
    input logic ack_valid,
    input logic nak_valid,
    input logic nak_overrun,
    input logic flow_valid,
    input logic flow_xoff,
    input logic lm_valid,
    input logic [1:0] lm_step,
    input logic align_seen
);

  logic good_cell;

  assign good_cell = cell_last && cell_crc_ok;

  // Good cells of every length
  cell_words_4 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd4);
  cell_words_5 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd5);
  cell_words_6 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd6);
  cell_words_7 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd7);
  cell_words_8 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd8);
  cell_words_9 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd9);
  cell_words_10 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd10);
  cell_words_11 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd11);
  cell_words_12 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd12);
  cell_words_13 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd13);
  cell_words_14 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd14);
  cell_words_15 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd15);
  cell_words_16 : cover property (@(posedge clk_i) disable iff (!rst_ni) good_cell && cell_len == 5'd16);

  // Control words with a good CRC-16, and the two words without one
  control_idle : cover property (@(posedge clk_i) disable iff (!rst_ni)
      word && !hunting && !in_cell && unit == 8'h00);
  control_align : cover property (@(posedge clk_i) disable iff (!rst_ni) align_seen);
  control_ack : cover property (@(posedge clk_i) disable iff (!rst_ni) ack_valid);
  control_nak_error : cover property (@(posedge clk_i) disable iff (!rst_ni) nak_valid && !nak_overrun);
  control_nak_overrun : cover property (@(posedge clk_i) disable iff (!rst_ni) nak_valid && nak_overrun);
  control_flow_xon : cover property (@(posedge clk_i) disable iff (!rst_ni) flow_valid && !flow_xoff);
  control_flow_xoff : cover property (@(posedge clk_i) disable iff (!rst_ni) flow_valid && flow_xoff);
  control_lm_train : cover property (@(posedge clk_i) disable iff (!rst_ni) lm_valid && lm_step == 2'd0);
  control_lm_train_ack : cover property (@(posedge clk_i) disable iff (!rst_ni)
      lm_valid && lm_step == 2'd1);
  control_lm_confirm : cover property (@(posedge clk_i) disable iff (!rst_ni)
      lm_valid && lm_step == 2'd2);

endmodule

bind aln_lrx_frame aln_cover_lrx_frame u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cell_last  (cell_last),
    .cell_crc_ok(cell_crc_ok_o),
    .cell_len   (5'(cell_len_q)),
    .word       (word),
    .hunting    (hunting_q),
    .in_cell    (in_cell_q),
    .unit       (unit),
    .ack_valid  (peer_ack_o.valid),
    .nak_valid  (peer_nak_o.valid),
    .nak_overrun(peer_nak_overrun_o),
    .flow_valid (flow_valid_o),
    .flow_xoff  (flow_xoff_o),
    .lm_valid   (lm_valid_o),
    .lm_step    (lm_word_o[9:8]),
    .align_seen (align_seen_o)
);
