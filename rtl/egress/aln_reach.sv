module aln_reach
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_reach_cell_t reach_cell_i,
    output logic reach_ready_o,
    input aln_link_mask_t link_up_i,
    output aln_link_mask_t [NumCards-1:0] dst_link_mask_o,
    output aln_card_mask_t dst_reachable_o
);

endmodule
