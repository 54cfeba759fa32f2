module aln_ltx
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    parameter int unsigned LinkIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_ring_write_t [SprayLanes-1:0] ring_write_i,
    input logic pcs_tx_strobe_i,
    output aln_word_t pcs_tx_word_o,
    input aln_rx_to_tx_t rx_to_tx_i,
    output aln_tx_to_rx_t tx_to_rx_o,
    input aln_lmgr_to_tx_t lmgr_i,
    output aln_tx_to_lmgr_t lmgr_o,
    output aln_tx_status_t status_o,
    output aln_ltx_events_t events_o
);

endmodule
