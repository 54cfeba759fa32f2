// Cells of one packet, ceil(length / 240)
module aln_voq_cells
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  aln_pkt_len_t      length_i,
    output aln_packet_cells_t cells_o
);

  // Reciprocal of 240 scaled by 2^22 and rounded up. The error stays below
  // the gap to the next multiple of 240 for every length up to 16,383.
  localparam int unsigned ScaleBits = 22;
  localparam logic [14:0] Reciprocal = 15'd17477;
  localparam logic [14:0] RoundUp = 15'd239;

  logic [14:0] padded;
  // The fraction below bit 22 is dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  logic [28:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign padded  = {1'b0, length_i} + RoundUp;
  assign product = 29'(padded) * 29'(Reciprocal);
  assign cells_o = product[ScaleBits+:PacketCellBits];

endmodule
