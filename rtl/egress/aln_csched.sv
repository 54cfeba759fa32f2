module aln_csched
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic voq_state_valid_i,
    output logic voq_state_ready_o,
    input aln_cell_t voq_state_cell_i,
    input aln_rob_window_t window_i,
    input aln_pool_release_t pool_release_i,
    input aln_pool_release_t pool_drop_i,
    output aln_session_open_t session_open_o,
    output logic credit_valid_o,
    input logic credit_ready_i,
    output aln_cell_t credit_cell_o,
    input aln_card_mask_t src_reachable_i,
    output logic init_done_o,
    output aln_csched_events_t events_o
);

endmodule
