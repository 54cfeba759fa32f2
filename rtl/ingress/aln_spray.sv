module aln_spray
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_cell_req_t [1:0] data_cells_i,
    output logic data_cells_ready_o,
    input logic voq_state_valid_i,
    output logic voq_state_ready_o,
    input aln_cell_t voq_state_cell_i,
    input logic credit_valid_i,
    output logic credit_ready_o,
    input aln_cell_t credit_cell_i,
    input logic rescue_valid_i,
    output logic rescue_ready_o,
    input aln_cell_t rescue_cell_i,
    input aln_link_mask_t [NumCards-1:0] dst_link_mask_i,
    input aln_link_mask_t link_up_i,
    input aln_tx_status_t [NumLinks-1:0] tx_status_i,
    output aln_ring_write_t [SprayLanes-1:0] ring_write_o,
    output aln_link_mask_t drained_o,
    output aln_spray_events_t events_o
);

endmodule
