module aln_voq
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic tm_report_valid_i,
    output logic tm_report_ready_o,
    input aln_depth_report_t tm_report_i,
    output logic tm_dequeue_valid_o,
    input logic tm_dequeue_ready_i,
    output aln_dequeue_cmd_t tm_dequeue_o,
    input logic seg_report_valid_i,
    input aln_seg_report_t seg_report_i,
    output logic seg_restart_valid_o,
    output aln_seg_restart_t seg_restart_o,
    input logic credit_cell_valid_i,
    output logic credit_cell_ready_o,
    input aln_cell_t credit_cell_i,
    input aln_card_mask_t dst_reachable_i,
    output logic voq_state_valid_o,
    input logic voq_state_ready_i,
    output aln_cell_t voq_state_cell_o,
    output logic init_done_o,
    output aln_voq_events_t events_o
);

endmodule
