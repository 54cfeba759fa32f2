module aln_rob
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_rx_cell_t [NumLinks-1:0] rx_cells_i,
    output aln_link_mask_t rx_pop_o,
    output logic credit_cell_valid_o,
    input logic credit_cell_ready_i,
    output aln_cell_t credit_cell_o,
    output logic voq_state_valid_o,
    input logic voq_state_ready_i,
    output aln_cell_t voq_state_cell_o,
    output aln_reach_cell_t reach_cell_o,
    input logic reach_ready_i,
    output aln_release_cell_t [1:0] release_o,
    input logic release_ready_i,
    output aln_rob_window_t window_o,
    output aln_pool_release_t pool_release_o,
    output aln_pool_release_t pool_drop_o,
    input aln_session_open_t session_open_i,
    output logic init_done_o,
    output aln_rob_events_t events_o
);

endmodule
