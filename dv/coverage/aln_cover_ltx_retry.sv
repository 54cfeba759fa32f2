// Cover points of one transmitter's replay state
module aln_cover_ltx_retry (
    input logic clk_i,
    input logic rst_ni,
    input logic reset_sequence,
    input logic nak_valid,
    input logic replay_start,
    input logic replaying,
    input logic timer_due,
    input logic progress,
    input logic ack_valid,
    input logic [11:0] acked_seq,
    input logic [11:0] new_seq
);

  corner_nak_during_replay : cover property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_sequence && nak_valid && replay_start && replaying);

  // The Ack that arrives as REPLAY_TIMER expires wins
  timer_meets_ack : cover property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_sequence && timer_due && ack_valid && progress);

  // An Ack frees cells while the sent range runs across 4095
  sent_range_wrap : cover property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_sequence && progress && new_seq < acked_seq);

endmodule

bind aln_ltx_retry aln_cover_ltx_retry u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reset_sequence(reset_sequence_i),
    .nak_valid     (peer_nak_i.valid),
    .replay_start  (replay_start),
    .replaying     (send_seq_q != new_seq_q),
    .timer_due     (counting && timer_run_q && timer_q >= replay_timeout_i),
    .progress      (progress),
    .ack_valid     (peer_ack_i.valid),
    .acked_seq     (ackd_q),
    .new_seq       (new_seq_q)
);
