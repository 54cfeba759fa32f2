module aln_lrx
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    parameter int unsigned LinkIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic pcs_rx_valid_i,
    input aln_word_t pcs_rx_word_i,
    output aln_rx_to_tx_t rx_to_tx_o,
    input aln_tx_to_rx_t tx_to_rx_i,
    output aln_rx_to_lmgr_t lmgr_o,
    input aln_lmgr_to_rx_t lmgr_i,
    output aln_rx_cell_t cell_o,
    input logic cell_pop_i,
    output aln_lrx_events_t events_o
);

endmodule
