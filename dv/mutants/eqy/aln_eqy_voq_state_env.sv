// VOQ-state packer with the entry fields of its items tied to zero and only
// word 0 of its cell at the ports. The packer steers by the card and epoch
// of an item only. It keeps the entries in the position RAMs, black boxes in
// the proofs, and reads them into words 1 to 15 under selects worked out from
// the same count and ring start as the read, so those words are left out to
// keep the cell path from splitting into thousands of partitions. The read
// of a flush is shown a cycle late from a flop, so that no port shares the
// flush net and a proof can keep the flush inside its own partition.
module aln_eqy_voq_state_env
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  aln_regs_t                               regs_i,
    input  logic                [DecisionBanks-1:0] item_valid_i,
    output logic                [DecisionBanks-1:0] item_ready_o,
    input  aln_card_index_t     [DecisionBanks-1:0] item_card_i,
    input  aln_epoch_t          [DecisionBanks-1:0] item_epoch_i,
    input  aln_session_t        [     NumCards-1:0] session_i,
    input  logic                [     NumCards-1:0] adopted_i,
    input  aln_epoch_t          [     NumCards-1:0] epoch_i,
    input  logic                                    adopt_valid_i,
    input  aln_card_index_t                         adopt_card_i,
    output logic                                    report_read_o,
    output aln_card_index_t                         report_card_o,
    input  aln_context_report_t                     report_i,
    output logic                                    cell_valid_o,
    input  logic                                    cell_ready_i,
    output aln_word_t                               cell_header_o
);

  aln_voq_state_item_t [DecisionBanks-1:0] item;
  aln_cell_t packed_cell;
  logic report_read;

  always_comb begin
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      item[bank] = '{card: item_card_i[bank], epoch: item_epoch_i[bank], entry: '0};
    end
  end

  aln_voq_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .regs_i       (regs_i),
      .item_valid_i (item_valid_i),
      .item_ready_o (item_ready_o),
      .item_i       (item),
      .session_i    (session_i),
      .adopted_i    (adopted_i),
      .epoch_i      (epoch_i),
      .adopt_valid_i(adopt_valid_i),
      .adopt_card_i (adopt_card_i),
      .report_read_o(report_read),
      .report_card_o(report_card_o),
      .report_i     (report_i),
      .cell_valid_o (cell_valid_o),
      .cell_ready_i (cell_ready_i),
      .cell_o       (packed_cell)
  );

  assign cell_header_o = packed_cell[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_read_o <= 1'b0;
    end else begin
      report_read_o <= report_read;
    end
  end

endmodule
