module aln_seg
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic s_axis_tvalid_i,
    output logic s_axis_tready_o,
    input logic [BeatBits-1:0] s_axis_tdata_i,
    input logic [BeatBytes-1:0] s_axis_tkeep_i,
    input logic s_axis_tlast_i,
    input aln_ingress_user_t s_axis_tuser_i,
    input logic restart_valid_i,
    input aln_seg_restart_t restart_i,
    output aln_cell_req_t [1:0] cells_o,
    input logic cells_ready_i,
    output logic report_valid_o,
    output aln_seg_report_t report_o,
    output logic init_done_o
);

endmodule
