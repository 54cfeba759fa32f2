// Sequence and replay state of one transmitter.
// Cells get NEXT_TRANSMIT_SEQ when they are written into the ring and leave in
// sequence order. The send pointer walks from ACKD_SEQ + 1 to the written
// pointer, and a replay (Nak, REPLAY_TIMER expiry or the end of a retrain)
// rewinds it to ACKD_SEQ + 1 (go-back-N). Acks free the ring up to their
// sequence, and the fourth replay without progress asks for a retrain.
module aln_ltx_retry
  import aln_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotBits = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [15:0] replay_timeout_i,
    input logic reset_sequence_i,
    input logic running_i,
    input logic peer_xoff_i,

    // Ring writes
    input logic                    write_i,
    input logic [LenWordsBits-1:0] write_len_i,

    // Transmitter
    input  logic                             start_i,
    output aln_link_seq_t                    send_seq_o,
    output logic          [LenWordsBits-1:0] send_len_o,
    output logic                             replay_ready_o,
    output logic                             new_ready_o,
    output logic                             replay_align_o,

    // Peer's answers
    input aln_seq_msg_t peer_ack_i,
    input aln_seq_msg_t peer_nak_i,

    // Link manager
    input  logic                             replay_request_i,
    output logic                             retrain_request_o,
    output aln_link_seq_t                    acked_seq_o,
    output aln_link_seq_t                    next_transmit_seq_o,
    // Only the slot bits of the rescue sequence select a length
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_link_seq_t                    rescue_seq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [LenWordsBits-1:0] rescue_len_o,

    output logic        full_o,
    output logic [15:0] queued_bytes_o,

    output logic ack_out_of_range_o,
    output logic nak_received_o,
    output logic replay_started_o,
    output logic retrain_event_o
);

  localparam aln_link_seq_t SeqMax = '1;
  localparam aln_link_seq_t FullLevel = aln_link_seq_t'(Slots - 4);
  localparam logic [LenWordsBits-1:0] LenReset = LenWordsBits'(MinCellWords);

  aln_link_seq_t nts_q;
  aln_link_seq_t ackd_q;
  aln_link_seq_t new_seq_q;
  aln_link_seq_t send_seq_q;
  logic [1:0] replay_num_q;
  logic retrain_hold_q;
  logic timer_run_q;
  logic [15:0] timer_q;
  logic [15:0] queued_bytes_q;
  logic [LenWordsBits-1:0] lengths_q[Slots];

  aln_link_seq_t nts_d;
  aln_link_seq_t ackd_d;
  aln_link_seq_t new_seq_d;
  aln_link_seq_t send_seq_d;
  logic [1:0] replay_num_d;
  logic retrain_hold_d;
  logic timer_run_d;
  logic [15:0] timer_d;

  aln_seq_msg_t answer;
  aln_link_seq_t outstanding;
  aln_link_seq_t answer_offset;
  aln_link_seq_t send_offset;
  logic answer_in_range;
  logic progress;
  logic starts_new;
  aln_link_seq_t send_after_start;
  aln_link_seq_t new_after_start;
  logic counting;
  logic timer_expired;
  logic replay_wanted;
  logic replay_start;
  logic rollover;
  logic outstanding_after;

  // Answer from the peer
  // Ack and Nak never arrive in the same cycle, they come from one control
  // word decoder.
  assign answer.valid = peer_ack_i.valid || peer_nak_i.valid;
  assign answer.seq = peer_nak_i.valid ? peer_nak_i.seq : peer_ack_i.seq;
  assign outstanding = new_seq_q - ackd_q - 1'b1;
  assign answer_offset = answer.seq - ackd_q;
  assign answer_in_range = answer.valid && answer_offset <= outstanding;
  assign progress = answer_in_range && answer_offset != '0;

  // Cell leaving this cycle
  assign starts_new = start_i && send_seq_q == new_seq_q;
  assign send_after_start = start_i ? send_seq_q + 1'b1 : send_seq_q;
  assign new_after_start = starts_new ? new_seq_q + 1'b1 : new_seq_q;
  assign send_offset = send_after_start - ackd_q - 1'b1;

  // Replay decision
  // An Ack that makes progress in the cycle the timer expires restarts the
  // timer instead, because the late Ack shows the link is alive. A Nak that
  // makes progress clears REPLAY_NUM before its replay counts, and the
  // replay that ends a retrain does not count at all.
  assign counting = running_i && !peer_xoff_i;
  assign timer_expired = counting && timer_run_q && timer_q >= replay_timeout_i && !progress;
  assign replay_wanted = !retrain_hold_q && !replay_request_i && ((peer_nak_i.valid &&
      answer_in_range && new_seq_q != ackd_d + 1'b1) || timer_expired);
  assign rollover = replay_wanted && replay_num_q == 2'd3 && !progress;
  assign replay_start = (replay_wanted && !rollover) || replay_request_i;

  always_comb begin
    nts_d = nts_q;
    ackd_d = ackd_q;
    new_seq_d = new_after_start;
    send_seq_d = send_after_start;
    replay_num_d = replay_num_q;
    retrain_hold_d = retrain_hold_q;

    if (write_i) begin
      nts_d = nts_q + 1'b1;
    end

    // Free up to the answer
    if (progress) begin
      ackd_d = answer.seq;
      replay_num_d = '0;
      if (send_offset < answer_offset) begin
        send_seq_d = answer.seq + 1'b1;
      end
    end

    // Rewind
    if (replay_wanted) begin
      replay_num_d = replay_num_d + 1'b1;
    end
    if (rollover) begin
      retrain_hold_d = 1'b1;
    end
    if (replay_start) begin
      send_seq_d = ackd_d + 1'b1;
      retrain_hold_d = 1'b0;
    end
  end

  // REPLAY_TIMER
  // It runs while cells are outstanding and restarts on progress and on every
  // replay. It holds while the link is not up or the peer signals XOFF, so a
  // long XOFF never turns into replays and a retrain. A retrain stops it, and
  // the first cell of the replay that follows starts it again.
  assign outstanding_after = new_after_start != ackd_d + 1'b1;

  always_comb begin
    timer_run_d = timer_run_q;
    timer_d = timer_q + 1'b1;
    if (retrain_hold_d || replay_request_i) begin
      timer_run_d = 1'b0;
    end else if (replay_start || progress) begin
      timer_run_d = outstanding_after;
      timer_d = '0;
    end else if (start_i && !timer_run_q) begin
      timer_run_d = 1'b1;
      timer_d = '0;
    end else if (!counting) begin
      timer_d = timer_q;
    end
    if (!timer_run_d) begin
      timer_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nts_q          <= '0;
      ackd_q         <= SeqMax;
      new_seq_q      <= '0;
      send_seq_q     <= '0;
      replay_num_q   <= '0;
      retrain_hold_q <= 1'b0;
      timer_run_q    <= 1'b0;
      timer_q        <= '0;
    end else if (reset_sequence_i) begin
      nts_q          <= '0;
      ackd_q         <= SeqMax;
      new_seq_q      <= '0;
      send_seq_q     <= '0;
      replay_num_q   <= '0;
      retrain_hold_q <= 1'b0;
      timer_run_q    <= 1'b0;
      timer_q        <= '0;
    end else begin
      nts_q          <= nts_d;
      ackd_q         <= ackd_d;
      new_seq_q      <= new_seq_d;
      send_seq_q     <= send_seq_d;
      replay_num_q   <= replay_num_d;
      retrain_hold_q <= retrain_hold_d;
      timer_run_q    <= timer_run_d;
      timer_q        <= timer_d;
    end
  end

  // Cell lengths and unsent bytes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        lengths_q[slot] <= LenReset;
      end
      queued_bytes_q <= '0;
    end else if (reset_sequence_i) begin
      queued_bytes_q <= '0;
    end else begin
      if (write_i) begin
        lengths_q[nts_q[SlotBits-1:0]] <= write_len_i;
      end
      queued_bytes_q <= queued_bytes_q + (write_i ? {7'd0, write_len_i, 4'd0} : 16'd0) -
          (starts_new ? {7'd0, send_len_o, 4'd0} : 16'd0);
    end
  end

  assign send_seq_o = send_seq_q;
  assign send_len_o = lengths_q[send_seq_q[SlotBits-1:0]];
  assign rescue_len_o = lengths_q[rescue_seq_i[SlotBits-1:0]];
  assign replay_ready_o = !retrain_hold_q && send_seq_q != new_seq_q;
  assign new_ready_o = !retrain_hold_q && send_seq_q == new_seq_q && new_seq_q != nts_q;
  assign replay_align_o = replay_start && !reset_sequence_i;

  assign retrain_request_o = retrain_hold_q;
  assign acked_seq_o = ackd_q;
  assign next_transmit_seq_o = nts_q;
  assign full_o = nts_q - ackd_q - 1'b1 > FullLevel;
  assign queued_bytes_o = queued_bytes_q;

  assign ack_out_of_range_o = answer.valid && !answer_in_range && !reset_sequence_i;
  assign nak_received_o = peer_nak_i.valid && !reset_sequence_i;
  assign replay_started_o = replay_start && !reset_sequence_i;
  assign retrain_event_o = rollover && !reset_sequence_i;

`ifndef SYNTHESIS
  // Ownership: the ring never holds more than its slots, the send pointer
  // stays between ACKD_SEQ + 1 and the highest sequence sent, and that stays
  // at or below the written pointer.
  ring_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && !reset_sequence_i |-> nts_q - ackd_q - 1'b1 < aln_link_seq_t'(Slots))
  else $error("aln_ltx_retry: ring write with every slot holding an unacknowledged cell");

  send_inside_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_seq_q - ackd_q - 1'b1 <= new_seq_q - ackd_q - 1'b1)
  else $error("aln_ltx_retry: send pointer outside ACKD_SEQ + 1 .. highest sent + 1");

  sent_inside_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      new_seq_q - ackd_q - 1'b1 <= nts_q - ackd_q - 1'b1)
  else $error("aln_ltx_retry: a cell was sent before it was written");

  // An Ack or Nak in the cycle of the replay request that ends a retrain
  // joins that replay, so a held retrain request never meets a new rollover
  no_rollover_at_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_request_i |-> !rollover)
  else $error("aln_ltx_retry: REPLAY_NUM rolled over in the cycle of a replay request");

  start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> replay_ready_o || new_ready_o)
  else $error("aln_ltx_retry: cell started with nothing to send");
`endif

`ifndef SYNTHESIS
  // Formal properties, also proved by fv_ltx. Apart from a fresh bring-up,
  // ACKD_SEQ moves only to the sequence of the Ack or Nak just received,
  // forward and inside the sent range.
  aln_link_seq_t ackd_last_q;
  aln_link_seq_t new_seq_last_q;
  aln_seq_msg_t answer_last_q;
  logic restart_last_q;
  logic ackd_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ackd_last_q    <= SeqMax;
      new_seq_last_q <= '0;
      answer_last_q  <= '0;
      restart_last_q <= 1'b0;
    end else begin
      ackd_last_q    <= ackd_q;
      new_seq_last_q <= new_seq_q;
      answer_last_q  <= answer;
      restart_last_q <= reset_sequence_i;
    end
  end

  assign ackd_moved = ackd_q != ackd_last_q && !restart_last_q;

  tx_frees_only_acknowledged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ackd_moved |-> answer_last_q.valid && ackd_q == answer_last_q.seq)
  else $error("aln_ltx_retry: ACKD_SEQ moved to %0d without an answer of that sequence", ackd_q);

  tx_ackd_forward_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ackd_moved |-> ackd_q - ackd_last_q <= new_seq_last_q - 1'b1 - ackd_last_q)
  else $error("aln_ltx_retry: ACKD_SEQ moved to %0d, outside the sent range", ackd_q);
`endif

endmodule
