// Receive sequence state of one link: NEXT_RCV_SEQ, NAK_SCHEDULED, the
// AckNak latency timer and the flow-control requests.
// Every completed cell gets its verdict in the cycle of its last word. A good
// cell at NEXT_RCV_SEQ is passed up (or, if malformed or null, only counted)
// and advances it, a duplicate asks for an Ack at once, and anything else
// asks for one Nak until the next good cell.
module aln_lrx_seq
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic reset_sequence_i,
    input logic [15:0] ack_latency_i,
    input logic [15:0] flow_refresh_i,

    // Verdict inputs
    input  logic          cell_done_i,
    input  logic          cell_crc_ok_i,
    input  aln_link_seq_t cell_seq_i,
    input  logic          cell_malformed_i,
    input  logic          cell_null_i,
    input  logic          overrun_i,
    input  logic          xoff_i,
    input  logic          framing_error_i,
    input  logic          crc16_error_i,
    output logic          accept_o,

    // Requests to this link's transmitter
    output logic          ack_pending_o,
    output logic          nak_pending_o,
    output logic          nak_overrun_o,
    output aln_link_seq_t ack_nak_seq_o,
    output logic          flow_pending_o,
    output logic          flow_xoff_o,
    input  logic          ack_sent_i,
    input  logic          nak_sent_i,
    input  logic          flow_sent_i,

    output aln_link_seq_t next_rcv_seq_o,

    output logic cell_received_o,
    output logic crc32_error_o,
    output logic sequence_gap_o,
    output logic duplicate_o,
    output logic overrun_o,
    output logic malformed_o,
    output logic null_cell_o,
    output logic nak_sent_o,
    output logic nak_sent_overrun_o
);

  localparam aln_link_seq_t DuplicateWindow = aln_link_seq_t'(2048);

  aln_link_seq_t nrs_q;
  logic nak_scheduled_q;
  logic ack_pending_q;
  logic nak_pending_q;
  logic nak_overrun_q;
  logic ack_timer_run_q;
  logic [15:0] ack_timer_q;
  logic flow_pending_q;
  logic flow_sent_xoff_q;
  logic [15:0] flow_timer_q;
  logic enable_q;

  logic verdict;
  logic in_order;
  logic duplicate;
  logic advance;
  logic nak_cause;
  logic ack_expired;
  logic flow_expired;
  aln_link_seq_t behind;

  // Verdict
  assign verdict = cell_done_i && enable_i && !reset_sequence_i;
  assign behind = nrs_q - cell_seq_i;
  assign in_order = behind == '0;
  assign duplicate = !in_order && behind <= DuplicateWindow;

  assign advance = verdict && cell_crc_ok_i && in_order && (cell_malformed_i || cell_null_i ||
      !overrun_i);
  assign accept_o = advance && !cell_malformed_i && !cell_null_i;

  assign cell_received_o = accept_o;
  assign crc32_error_o = verdict && !cell_crc_ok_i;
  assign sequence_gap_o = verdict && cell_crc_ok_i && !in_order && !duplicate;
  assign duplicate_o = verdict && cell_crc_ok_i && duplicate;
  assign overrun_o = verdict && cell_crc_ok_i && in_order && !cell_malformed_i && !cell_null_i &&
      overrun_i;
  assign malformed_o = advance && cell_malformed_i && !cell_null_i;
  assign null_cell_o = advance && cell_null_i;

  // A received word that cannot be trusted might have been a cell, so a bad
  // CRC-16 and a framing error also ask for a Nak.
  assign nak_cause = crc32_error_o || sequence_gap_o || overrun_o ||
      (enable_i && !reset_sequence_i && (framing_error_i || crc16_error_i));

  // Ack and Nak requests
  // A Nak carries the same NEXT_RCV_SEQ - 1 as an Ack would, so sending
  // either settles a pending Ack. A cell accepted in the same cycle is not
  // covered by that word and keeps the timer going.
  assign ack_expired = ack_timer_run_q && ack_timer_q >= ack_latency_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nrs_q           <= '0;
      nak_scheduled_q <= 1'b0;
      ack_pending_q   <= 1'b0;
      nak_pending_q   <= 1'b0;
      nak_overrun_q   <= 1'b0;
      ack_timer_run_q <= 1'b0;
      ack_timer_q     <= '0;
    end else if (reset_sequence_i || !enable_i) begin
      nrs_q           <= reset_sequence_i ? '0 : nrs_q;
      nak_scheduled_q <= 1'b0;
      ack_pending_q   <= 1'b0;
      nak_pending_q   <= 1'b0;
      nak_overrun_q   <= 1'b0;
      ack_timer_run_q <= 1'b0;
      ack_timer_q     <= '0;
    end else begin
      if (advance) begin
        nrs_q <= nrs_q + 1'b1;
      end

      if (advance) begin
        nak_scheduled_q <= 1'b0;
      end else if (nak_cause) begin
        nak_scheduled_q <= 1'b1;
      end

      // The Nak reports the cause that scheduled it
      if (nak_cause && !nak_scheduled_q) begin
        nak_pending_q <= 1'b1;
        nak_overrun_q <= overrun_o;
      end else if (nak_sent_i) begin
        nak_pending_q <= 1'b0;
      end

      if (duplicate_o || ack_expired) begin
        ack_pending_q <= 1'b1;
      end else if (ack_sent_i || nak_sent_i) begin
        ack_pending_q <= 1'b0;
      end

      if (ack_sent_i || nak_sent_i || ack_expired) begin
        ack_timer_run_q <= advance;
        ack_timer_q     <= '0;
      end else if (advance && !ack_timer_run_q) begin
        ack_timer_run_q <= 1'b1;
        ack_timer_q     <= '0;
      end else if (ack_timer_run_q) begin
        ack_timer_q <= ack_timer_q + 1'b1;
      end
    end
  end

  // Flow control
  // XOFF as the receive FIFO asks. The state is sent when it changes, again
  // every flow_refresh cycles and right after we enter UP, because flow words
  // are not retried. XOFF is repeated every XoffRepeat cycles, so a lost XOFF
  // word still stops the peer before the FIFO fills.
  localparam int unsigned XoffRepeat = AlnCfg.rx_xoff_repeat;

  assign flow_expired = flow_timer_q >= ((xoff_i && 32'(flow_refresh_i) > XoffRepeat) ?
      16'(XoffRepeat) : flow_refresh_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flow_pending_q   <= 1'b0;
      flow_sent_xoff_q <= 1'b0;
      flow_timer_q     <= '0;
      enable_q         <= 1'b0;
    end else if (flow_sent_i) begin
      enable_q         <= enable_i;
      flow_pending_q   <= 1'b0;
      flow_sent_xoff_q <= xoff_i;
      flow_timer_q     <= '0;
    end else begin
      enable_q <= enable_i;
      if (flow_expired || xoff_i != flow_sent_xoff_q || (enable_i && !enable_q)) begin
        flow_pending_q <= 1'b1;
      end
      if (flow_expired) begin
        flow_timer_q <= '0;
      end else begin
        flow_timer_q <= flow_timer_q + 1'b1;
      end
    end
  end

  assign ack_pending_o = ack_pending_q;
  assign nak_pending_o = nak_pending_q;
  assign nak_overrun_o = nak_overrun_q;
  assign nak_sent_o = nak_sent_i;
  assign nak_sent_overrun_o = nak_sent_i && nak_overrun_q;
  assign ack_nak_seq_o = nrs_q - 1'b1;
  assign flow_pending_o = flow_pending_q;
  assign flow_xoff_o = xoff_i;
  assign next_rcv_seq_o = nrs_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {accept_o, crc32_error_o, sequence_gap_o, duplicate_o, overrun_o, malformed_o, null_cell_o}
  ))
  else $error("aln_lrx_seq: a cell got two verdicts");

  no_accept_on_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_o |-> !overrun_i)
  else $error("aln_lrx_seq: cell accepted after a word of it was lost");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
