module aln_lmgr
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_tx_to_lmgr_t [NumLinks-1:0] tx_i,
    output aln_lmgr_to_tx_t [NumLinks-1:0] tx_o,
    input aln_rx_to_lmgr_t [NumLinks-1:0] rx_i,
    output aln_lmgr_to_rx_t [NumLinks-1:0] rx_o,
    output aln_link_state_e [NumLinks-1:0] link_state_o,
    output aln_link_mask_t link_up_o,
    input aln_link_mask_t spray_drained_i,
    output logic rescue_valid_o,
    input logic rescue_ready_i,
    output aln_cell_t rescue_cell_o,
    output aln_lmgr_events_t [NumLinks-1:0] events_o
);

endmodule
