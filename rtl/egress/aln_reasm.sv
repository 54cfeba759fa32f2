module aln_reasm
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_release_cell_t [1:0] release_i,
    output logic release_ready_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [BeatBits-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic m_axis_tlast_o,
    output aln_egress_user_t m_axis_tuser_o,
    output aln_reasm_events_t events_o
);

endmodule
