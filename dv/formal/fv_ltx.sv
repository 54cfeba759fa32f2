// The transmitter frees ring slots only up to an Ack or Nak it received, and
// ACKD_SEQ moves only forward inside the sent range
module fv_ltx
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_ring_write_t [SprayLanes-1:0] ring_write_i,
    input logic pcs_tx_strobe_i,
    input aln_rx_to_tx_t rx_to_tx_i,
    input aln_lmgr_to_tx_t lmgr_i
);

  // Eight ring slots
  function automatic aln_cfg_t formal_cfg();
    aln_cfg_t cfg;
    cfg = AlnCfgReduced;
    cfg.ring_slots = 8;
    return cfg;
  endfunction

  localparam aln_cfg_t Cfg = formal_cfg();

  aln_word_t pcs_tx_word;
  aln_tx_to_rx_t tx_to_rx;
  aln_tx_to_lmgr_t lmgr;
  aln_tx_status_t status;
  aln_ltx_events_t events;
  aln_ltx_detail_t detail;

  aln_ltx #(
      .Cfg(Cfg)
  ) u_ltx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs_i),
      .ring_write_i   (ring_write_i),
      .pcs_tx_strobe_i(pcs_tx_strobe_i),
      .pcs_tx_word_o  (pcs_tx_word),
      .rx_to_tx_i     (rx_to_tx_i),
      .tx_to_rx_o     (tx_to_rx),
      .lmgr_i         (lmgr_i),
      .lmgr_o         (lmgr),
      .status_o       (status),
      .events_o       (events),
      .detail_o       (detail)
  );

  // Reset in the first cycle, Acks and Naks come from one control word
  // decoder and never meet
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    assume (!(rx_to_tx_i.peer_ack.valid && rx_to_tx_i.peer_nak.valid));
  end

  // Last cycle's answer, ACKD_SEQ and highest sequence sent
  // The transmitter's own pointer past the highest cell sent is the one
  // internal signal used.
  aln_link_seq_t sent_next;
  logic answer_q;
  aln_link_seq_t answer_seq_q;
  aln_link_seq_t ackd_q;
  aln_link_seq_t sent_next_q;
  logic restart_q;

  assign sent_next = u_ltx.u_retry.new_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= 1'b0;
      answer_seq_q <= '0;
      ackd_q <= '1;
      sent_next_q <= '0;
      restart_q <= 1'b1;
    end else begin
      answer_q <= rx_to_tx_i.peer_ack.valid || rx_to_tx_i.peer_nak.valid;
      answer_seq_q <= rx_to_tx_i.peer_nak.valid ? rx_to_tx_i.peer_nak.seq : rx_to_tx_i.peer_ack.seq;
      ackd_q <= lmgr.acked_seq;
      sent_next_q <= sent_next;
      restart_q <= lmgr_i.reset_sequence;
    end
  end

  // A fresh bring-up empties the ring after its rescue and sets ACKD_SEQ
  // back to 4095, the only move not made by an answer
  logic moved;
  logic freed_by_answer;
  logic forward_in_sent;

  assign moved = lmgr.acked_seq != ackd_q && !restart_q;
  assign freed_by_answer = answer_q && lmgr.acked_seq == answer_seq_q;
  assign forward_in_sent = lmgr.acked_seq - ackd_q <= sent_next_q - 1'b1 - ackd_q;

  // Checks
  tx_frees_only_acknowledged :
  assert property (@(posedge clk_i) !(started && rst_ni && moved) || freed_by_answer);

  tx_ackd_forward_in_window :
  assert property (@(posedge clk_i) !(started && rst_ni && moved) || forward_in_sent);

endmodule
