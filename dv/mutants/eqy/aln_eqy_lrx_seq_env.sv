// Receive sequence state with the link manager's guarantee at reset: the
// manager leaves reset in DOWN, so reset_sequence_i is high in the first
// cycle after reset.
module aln_eqy_lrx_seq_env
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic reset_sequence_i,
    input logic [15:0] ack_latency_i,
    input logic [15:0] flow_refresh_i,
    input logic cell_done_i,
    input logic cell_crc_ok_i,
    input aln_link_seq_t cell_seq_i,
    input logic cell_malformed_i,
    input logic cell_null_i,
    input logic overrun_i,
    input logic xoff_i,
    input logic framing_error_i,
    input logic crc16_error_i,
    output logic accept_o,
    output logic ack_pending_o,
    output logic nak_pending_o,
    output logic nak_overrun_o,
    output aln_link_seq_t ack_nak_seq_o,
    output logic flow_pending_o,
    output logic flow_xoff_o,
    input logic ack_sent_i,
    input logic nak_sent_i,
    input logic flow_sent_i,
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

  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  aln_lrx_seq u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .reset_sequence_i(reset_sequence_i || fresh_q),
      .ack_latency_i(ack_latency_i),
      .flow_refresh_i(flow_refresh_i),
      .cell_done_i(cell_done_i),
      .cell_crc_ok_i(cell_crc_ok_i),
      .cell_seq_i(cell_seq_i),
      .cell_malformed_i(cell_malformed_i),
      .cell_null_i(cell_null_i),
      .overrun_i(overrun_i),
      .xoff_i(xoff_i),
      .framing_error_i(framing_error_i),
      .crc16_error_i(crc16_error_i),
      .accept_o(accept_o),
      .ack_pending_o(ack_pending_o),
      .nak_pending_o(nak_pending_o),
      .nak_overrun_o(nak_overrun_o),
      .ack_nak_seq_o(ack_nak_seq_o),
      .flow_pending_o(flow_pending_o),
      .flow_xoff_o(flow_xoff_o),
      .ack_sent_i(ack_sent_i),
      .nak_sent_i(nak_sent_i),
      .flow_sent_i(flow_sent_i),
      .next_rcv_seq_o(next_rcv_seq_o),
      .cell_received_o(cell_received_o),
      .crc32_error_o(crc32_error_o),
      .sequence_gap_o(sequence_gap_o),
      .duplicate_o(duplicate_o),
      .overrun_o(overrun_o),
      .malformed_o(malformed_o),
      .null_cell_o(null_cell_o),
      .nak_sent_o(nak_sent_o),
      .nak_sent_overrun_o(nak_sent_overrun_o)
  );

endmodule
