// Decision issue stage as the VOQ unit sees it. The pending bitmap is read
// combinationally at pending_voq_o, so any bitmap is a free input here, and
// each qualified output is read by its consumer only with its valid.
module aln_eqy_voq_issue_env
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic candidate_valid_i,
    input aln_voq_index_t candidate_voq_i,
    output logic side_read_o,
    output aln_voq_index_t side_voq_o,
    input aln_voq_issue_entry_t side_entry_i,
    input aln_epoch_t [    NumCards-1:0] epoch_i,
    input logic [    NumCards-1:0] card_open_i,
    output aln_voq_index_t early_voq_o,
    input logic early_pending_i,
    input logic [NumVoqs-1:0] pending_map_i,
    output aln_ctx_index_t window_context_o,
    input logic [  CtxSeqBits-1:0] window_inflight_i,
    input aln_window_count_t window_reserved_i,
    input logic [CommandSlots-1:0] slot_free_i,
    output logic alloc_valid_o,
    output aln_voq_reservation_t alloc_o,
    output logic reserve_valid_o,
    output aln_ctx_index_t reserve_context_o,
    output aln_window_count_t reserve_cells_o,
    output logic pending_set_o,
    output aln_voq_index_t pending_set_voq_o,
    output logic hold_o,
    output logic tm_dequeue_valid_o,
    input logic tm_dequeue_ready_i,
    output aln_dequeue_cmd_t tm_dequeue_o
);

  aln_voq_index_t pending_voq;
  aln_voq_reservation_t alloc_raw;
  aln_voq_index_t pending_set_voq_raw;
  aln_ctx_index_t reserve_context_raw;
  aln_window_count_t reserve_cells_raw;

  aln_voq_issue u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .candidate_valid_i(candidate_valid_i),
      .candidate_voq_i(candidate_voq_i),
      .side_read_o(side_read_o),
      .side_voq_o(side_voq_o),
      .side_entry_i(side_entry_i),
      .epoch_i(epoch_i),
      .card_open_i(card_open_i),
      .early_voq_o(early_voq_o),
      .early_pending_i(early_pending_i),
      .pending_voq_o(pending_voq),
      .pending_i(pending_map_i[pending_voq]),
      .window_context_o(window_context_o),
      .window_inflight_i(window_inflight_i),
      .window_reserved_i(window_reserved_i),
      .slot_free_i(slot_free_i),
      .alloc_valid_o(alloc_valid_o),
      .alloc_o(alloc_raw),
      .reserve_valid_o(reserve_valid_o),
      .reserve_context_o(reserve_context_raw),
      .reserve_cells_o(reserve_cells_raw),
      .pending_set_o(pending_set_o),
      .pending_set_voq_o(pending_set_voq_raw),
      .hold_o(hold_o),
      .tm_dequeue_valid_o(tm_dequeue_valid_o),
      .tm_dequeue_ready_i(tm_dequeue_ready_i),
      .tm_dequeue_o(tm_dequeue_o)
  );

  assign alloc_o = alloc_valid_o ? alloc_raw : '0;
  assign reserve_context_o = reserve_valid_o ? reserve_context_raw : '0;
  assign reserve_cells_o = reserve_valid_o ? reserve_cells_raw : '0;
  assign pending_set_voq_o = pending_set_o ? pending_set_voq_raw : '0;

endmodule
