// Context reports as the VOQ unit drives them at reset: the adopted flags
// come from registers that reset to 0 and are set only by a credit cell, so
// no card is adopted in the first cycle after reset.
module aln_eqy_voq_report_env
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic seg_valid_i,
    input aln_seg_report_t seg_i,
    input aln_session_t [NumCards-1:0] session_i,
    input logic [NumCards-1:0] adopted_i,
    input logic adopt_valid_i,
    input aln_card_index_t adopt_card_i,
    input logic read_i,
    input aln_card_index_t read_card_i,
    output aln_context_report_t report_o
);

  logic fresh_q;
  logic [NumCards-1:0] adopted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  assign adopted = fresh_q ? '0 : adopted_i;

  aln_voq_report u_report (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_valid_i  (seg_valid_i),
      .seg_i        (seg_i),
      .session_i    (session_i),
      .adopted_i    (adopted),
      .adopt_valid_i(adopt_valid_i),
      .adopt_card_i (adopt_card_i),
      .read_i       (read_i),
      .read_card_i  (read_card_i),
      .report_o     (report_o)
  );

endmodule
