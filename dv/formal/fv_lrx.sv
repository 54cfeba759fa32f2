// The receiver passes cells up in link sequence, none twice and none skipped
module fv_lrx
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic pcs_rx_valid_i,
    input aln_word_t pcs_rx_word_i,
    input aln_tx_to_rx_t tx_to_rx_i,
    input aln_lmgr_to_rx_t lmgr_i,
    input logic cell_pop_i,
    // Only the order checks read it
    input logic watch_i
);

  // A receive FIFO of 32 words, and two held cells for the order checks
  function automatic aln_cfg_t formal_cfg();
    aln_cfg_t cfg;
    cfg = AlnCfg;
    cfg.rx_fifo_words = 32;
    cfg.rx_xoff_words = 16;
    cfg.rx_xon_words = 8;
`ifdef LRX_ORDER
    cfg.rx_held_cells = 2;
`endif
    return cfg;
  endfunction

  localparam aln_cfg_t Cfg = formal_cfg();

  aln_rx_to_tx_t rx_to_tx;
  aln_rx_to_lmgr_t lmgr;
  aln_rx_cell_t rx_cell;
  aln_lrx_events_t events;
  aln_lrx_detail_t detail;

  aln_lrx #(
      .Cfg(Cfg)
  ) u_lrx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs_i),
      .pcs_rx_valid_i(pcs_rx_valid_i),
      .pcs_rx_word_i (pcs_rx_word_i),
      .rx_to_tx_o    (rx_to_tx),
      .tx_to_rx_i    (tx_to_rx_i),
      .lmgr_o        (lmgr),
      .lmgr_i        (lmgr_i),
      .cell_o        (rx_cell),
      .cell_pop_i    (cell_pop_i),
      .events_o      (events),
      .detail_o      (detail)
  );

  // Reset in the first cycle, the merge pops only a head it is offered
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    if (cell_pop_i) begin
      assume (rx_cell.valid);
    end
  end

  // Verdicts in link sequence
  // A good cell at NEXT_RCV_SEQ advances it, whether it is passed up or, being
  // malformed or null, only counted. A fresh bring-up starts again at 0.
  logic advance;
  aln_link_seq_t expected_q;

  assign advance = events.cell_received || events.malformed || events.null_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (lmgr_i.reset_sequence) begin
      expected_q <= '0;
    end else if (advance) begin
      expected_q <= expected_q + 1'b1;
    end
  end

`ifdef LRX_ORDER
  // One passed-up cell watched from its verdict to its pop
  // The cell is chosen by watch_i among those passed up. It must leave after
  // exactly the cells passed up before it, with its own sequence.
  aln_cell_hdr_t head;
  logic pop;
  logic [7:0] pending_q;
  logic watching_q;
  logic [7:0] ahead_q;
  aln_link_seq_t watched_seq_q;

  assign head = aln_cell_hdr_t'(rx_cell.data[0][HeaderBits-1:0]);
  assign pop  = cell_pop_i && rx_cell.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      watching_q <= 1'b0;
      ahead_q <= '0;
      watched_seq_q <= '0;
    end else begin
      pending_q <= pending_q + 8'(events.cell_received) - 8'(pop);
      if (!watching_q && watch_i && events.cell_received) begin
        watching_q <= 1'b1;
        ahead_q <= pending_q - 8'(pop);
        watched_seq_q <= detail.receive.carried;
      end else if (watching_q && pop) begin
        if (ahead_q == '0) begin
          watching_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end
`endif

  // Checks
  rx_verdicts_in_sequence :
  assert property (@(posedge clk_i)
      !(started && rst_ni && advance) || detail.receive.carried == expected_q);

  rx_nrs_follows_verdicts :
  assert property (@(posedge clk_i) !(started && rst_ni) || lmgr.next_rcv_seq == expected_q);

`ifdef LRX_ORDER
  rx_cells_leave_in_order :
  assert property (@(posedge clk_i)
      !(started && rst_ni && watching_q && pop && ahead_q == '0) ||
      head.link_seq == watched_seq_q);

  rx_cells_leave_once :
  assert property (@(posedge clk_i) !(started && rst_ni && pop) || pending_q != '0);
`endif

endmodule
