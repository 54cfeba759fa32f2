// Link receiver: framing, CRC and sequence checks, Ack/Nak scheduling and
// control-word decode of one fabric link.
// Good cells in sequence order land in four held cells toward the egress
// merge, with a receive FIFO behind them that covers the XOFF round trip. The
// receiver asks its own transmitter for Acks, Naks and flow-control words, and
// hands the peer's Acks, Naks and flow control to it.
module aln_lrx
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    // Every link unit takes the same parameters, the receiver needs no index
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LinkIndex = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,
    // Each unit reads only its own fields of the register struct
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pcs_rx_valid_i,
    input aln_word_t pcs_rx_word_i,
    output aln_rx_to_tx_t rx_to_tx_o,
    input aln_tx_to_rx_t tx_to_rx_i,
    output aln_rx_to_lmgr_t lmgr_o,
    input aln_lmgr_to_rx_t lmgr_i,
    output aln_rx_cell_t cell_o,
    input logic cell_pop_i,
    output aln_lrx_events_t events_o,
    output aln_lrx_detail_t detail_o
);

  localparam int unsigned WordIndexBits = $clog2(CellWords);

  logic word_valid;
  logic [WordIndexBits-1:0] word_index;
  aln_word_t word;
  logic cell_done;
  logic cell_crc_ok;
  aln_link_seq_t cell_seq;
  logic cell_malformed;
  aln_malformed_t malformed_reason;
  logic cell_null;
  aln_hdr_detail_t received_header;
  logic [7:0] error_unit;
  aln_link_seq_t error_seq;
  logic flow_valid;
  logic flow_xoff;
  logic framing_error;
  logic crc16_error;
  logic accept;
  logic overrun;
  logic buffers_xoff;
  logic peer_xoff_q;
  aln_seq_msg_t peer_ack;
  aln_seq_msg_t peer_nak;
  logic peer_nak_overrun;

  aln_lrx_frame u_frame (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .restart_i              (lmgr_i.reset_sequence),
      .card_id_i              (regs_i.card_id),
      .pcs_valid_i            (pcs_rx_valid_i),
      .pcs_word_i             (pcs_rx_word_i),
      .word_valid_o           (word_valid),
      .word_index_o           (word_index),
      .word_o                 (word),
      .cell_done_o            (cell_done),
      .cell_crc_ok_o          (cell_crc_ok),
      .cell_seq_o             (cell_seq),
      .cell_malformed_o       (cell_malformed),
      .cell_malformed_reason_o(malformed_reason),
      .cell_null_o            (cell_null),
      .cell_header_o          (received_header),
      .peer_ack_o             (peer_ack),
      .peer_nak_o             (peer_nak),
      .peer_nak_overrun_o     (peer_nak_overrun),
      .flow_valid_o           (flow_valid),
      .flow_xoff_o            (flow_xoff),
      .lm_valid_o             (lmgr_o.lm_valid),
      .lm_word_o              (lmgr_o.lm_word),
      .word_seen_o            (lmgr_o.word_seen),
      .align_seen_o           (lmgr_o.align_seen),
      .framing_error_o        (framing_error),
      .crc16_error_o          (crc16_error),
      .error_unit_o           (error_unit),
      .error_seq_o            (error_seq),
      .word_received_o        (events_o.word_received)
  );

  aln_lrx_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (lmgr_i.enable),
      .reset_sequence_i  (lmgr_i.reset_sequence),
      .ack_latency_i     (regs_i.ack_latency),
      .flow_refresh_i    (regs_i.flow_refresh),
      .cell_done_i       (cell_done),
      .cell_crc_ok_i     (cell_crc_ok),
      .cell_seq_i        (cell_seq),
      .cell_malformed_i  (cell_malformed),
      .cell_null_i       (cell_null),
      .overrun_i         (overrun),
      .xoff_i            (buffers_xoff),
      .framing_error_i   (framing_error),
      .crc16_error_i     (crc16_error),
      .accept_o          (accept),
      .ack_pending_o     (rx_to_tx_o.ack_pending),
      .nak_pending_o     (rx_to_tx_o.nak_pending),
      .nak_overrun_o     (rx_to_tx_o.nak_overrun),
      .ack_nak_seq_o     (rx_to_tx_o.ack_nak_seq),
      .flow_pending_o    (rx_to_tx_o.flow_pending),
      .flow_xoff_o       (rx_to_tx_o.flow_xoff),
      .ack_sent_i        (tx_to_rx_i.ack_sent),
      .nak_sent_i        (tx_to_rx_i.nak_sent),
      .flow_sent_i       (tx_to_rx_i.flow_sent),
      .next_rcv_seq_o    (lmgr_o.next_rcv_seq),
      .cell_received_o   (events_o.cell_received),
      .crc32_error_o     (events_o.crc32_error),
      .sequence_gap_o    (events_o.sequence_gap),
      .duplicate_o       (events_o.duplicate),
      .overrun_o         (events_o.overrun),
      .malformed_o       (events_o.malformed),
      .null_cell_o       (events_o.null_cell),
      .nak_sent_o        (events_o.nak_sent),
      .nak_sent_overrun_o(events_o.nak_sent_overrun)
  );

  aln_lrx_buf #(
      .Cfg(Cfg)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (lmgr_i.reset_sequence),
      .word_valid_i(word_valid),
      .word_index_i(word_index),
      .word_i      (word),
      .cell_done_i (cell_done),
      .accept_i    (accept),
      .overrun_o   (overrun),
      .cell_o      (cell_o),
      .pop_i       (cell_pop_i),
      .xoff_o      (buffers_xoff)
  );

  // Peer's flow control
  // The peer's receive buffer keeps its cells through a retrain or a failure,
  // so its last state stays in force. After a reset we know nothing of it and
  // wait for its first flow-control word, which follows its LmConfirm.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_xoff_q <= 1'b1;
    end else if (flow_valid) begin
      peer_xoff_q <= flow_xoff;
    end
  end

  // The peer's answers count only while the link is up
  always_comb begin
    rx_to_tx_o.peer_ack = peer_ack;
    rx_to_tx_o.peer_nak = peer_nak;
    rx_to_tx_o.peer_ack.valid = peer_ack.valid && lmgr_i.enable;
    rx_to_tx_o.peer_nak.valid = peer_nak.valid && lmgr_i.enable;
    rx_to_tx_o.peer_nak_overrun = peer_nak_overrun;
  end

  assign rx_to_tx_o.peer_xoff = peer_xoff_q;
  assign lmgr_o.framing_error = framing_error;
  assign events_o.malformed_type = events_o.malformed && malformed_reason.unknown_type;
  assign events_o.malformed_destination = events_o.malformed && malformed_reason.destination;
  assign events_o.malformed_length = events_o.malformed && malformed_reason.length;
  assign lmgr_o.bad_word = events_o.crc32_error || crc16_error || framing_error;
  assign events_o.crc16_error = crc16_error;
  assign events_o.framing_error = framing_error;

  // Error details
  // A framing or CRC-16 error comes from a word that cannot be the last word
  // of a cell, so it never meets a cell verdict.
  always_comb begin
    detail_o = '0;
    detail_o.receive.local_seq = lmgr_o.next_rcv_seq;
    if (framing_error || crc16_error) begin
      detail_o.receive.unit    = error_unit;
      detail_o.receive.carried = error_seq;
    end else begin
      detail_o.receive.unit    = {UnitClassCell, received_header.unit_low};
      detail_o.receive.carried = cell_seq;
    end
    detail_o.header = received_header;
  end

`ifndef SYNTHESIS
  // Formal properties, also proved by fv_lrx. Verdicts that advance
  // NEXT_RCV_SEQ carry it, and cells leave in the order they were passed up.
  aln_link_seq_t expected_seq_q;
  aln_link_seq_t passed_up_q[$];
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t head_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic advance;
  logic head_pop;

  assign advance = events_o.cell_received || events_o.malformed || events_o.null_cell;
  assign head_header = aln_cell_hdr_t'(cell_o.data[0][HeaderBits-1:0]);
  assign head_pop = cell_pop_i && cell_o.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_seq_q <= '0;
      passed_up_q.delete();
    end else begin
      if (lmgr_i.reset_sequence) begin
        expected_seq_q <= '0;
      end else if (advance) begin
        expected_seq_q <= expected_seq_q + 1'b1;
      end
      if (head_pop && passed_up_q.size() != 0) begin
        void'(passed_up_q.pop_front());
      end
      if (events_o.cell_received) begin
        passed_up_q.push_back(detail_o.receive.carried);
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  rx_verdicts_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance |-> detail_o.receive.carried == expected_seq_q)
  else
    $error("aln_lrx: verdict on %0d at NEXT_RCV_SEQ %0d", detail_o.receive.carried, expected_seq_q);

  rx_cells_leave_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_pop |-> passed_up_q.size() != 0)
  else $error("aln_lrx: a cell left that was not passed up");

  rx_cells_leave_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_pop && passed_up_q.size() != 0 |-> head_header.link_seq == passed_up_q[0])
  else $error("aln_lrx: cell %0d left, cell %0d was next", head_header.link_seq, passed_up_q[0]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
