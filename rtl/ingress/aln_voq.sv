// VOQ unit: VOQ state, credit, dequeue commands and VOQ-state messages
//
// The VOQ table takes depth reports, credit entries and retirements every
// cycle, and four decision banks decide each changed VOQ's balance, need and
// readiness. Dequeue
// candidates come from the eligibility bitmap and are checked against the
// published decision, the context window and the outstanding commands before
// a command goes to the TM. Credit cells and segmenter reports feed the table
// and the windows, and VOQ-state entries are packed per destination.
module aln_voq
  import aln_pkg::*;
  import aln_voq_pkg::*;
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
    input aln_voq_id_t seg_old_voq_i,
    output logic seg_old_o,
    input logic credit_cell_valid_i,
    output logic credit_cell_ready_o,
    input aln_cell_t credit_cell_i,
    input aln_card_mask_t dst_reachable_i,
    output logic voq_state_valid_o,
    input logic voq_state_ready_i,
    output aln_cell_t voq_state_cell_o,
    output logic init_done_o,
    output aln_voq_events_t events_o,
    output aln_voq_detail_t detail_o
);

  logic init_done;

  // Sessions
  aln_session_t [NumCards-1:0] session;
  logic [NumCards-1:0] adopted;
  aln_epoch_t [NumCards-1:0] epoch;
  logic [NumCards-1:0] card_open;
  logic adopted_event;
  logic resend;
  logic refused_event;
  aln_credit_detail_t refused_detail;

  // Table operations
  logic credit_op_valid;
  logic credit_op_ready;
  aln_voq_op_t credit_op;
  logic retire_valid;
  logic retire_ready;
  aln_voq_op_t retire_op;
  logic charge_valid;
  logic charge_ready;
  aln_voq_op_t charge_op;

  // Table results, one of each per decision bank
  aln_voq_index_t [DecisionBanks-1:0] table_pending_voq;
  logic [DecisionBanks-1:0] table_pending;
  logic [DecisionBanks-1:0] ready_valid;
  aln_voq_index_t [DecisionBanks-1:0] ready_voq;
  logic [DecisionBanks-1:0] ready;
  logic [DecisionBanks-1:0] nonempty;
  logic [VoqsPerCardCount-1:0] nonempty_row;
  logic [DecisionBanks-1:0] pending_clear;
  logic close_valid;
  aln_voq_close_t close;
  logic [DecisionBanks-1:0] state_valid;
  logic [DecisionBanks-1:0] state_ready;
  aln_voq_state_item_t [DecisionBanks-1:0] state_item;
  logic credit_stale;
  aln_voq_index_t credit_stale_voq;
  logic credit_added;
  aln_bytes_t credit_added_bytes;
  logic returned;
  aln_bytes_t returned_bytes;
  aln_voq_index_t early_voq;
  logic early_pending;

  // Dequeue path
  logic candidate_valid;
  aln_voq_index_t candidate_voq;
  logic side_read;
  aln_voq_index_t side_voq;
  aln_voq_issue_entry_t side_entry;
  aln_voq_index_t issue_pending_voq;
  logic issue_pending;
  aln_ctx_index_t window_context;
  logic [CtxSeqBits-1:0] window_inflight;
  aln_window_count_t window_reserved;
  logic [CommandSlots-1:0] slot_free;
  logic alloc_valid;
  aln_voq_reservation_t alloc;
  logic reserve_valid;
  aln_ctx_index_t reserve_context;
  aln_window_count_t reserve_cells;
  logic pending_set;
  aln_voq_index_t pending_set_voq;
  logic hold;
  logic [NumContexts-1:0] context_open;

  // Windows and slots
  logic release_valid;
  aln_ctx_index_t release_context;
  aln_window_count_t release_cells;
  logic row_valid;
  aln_card_index_t row_card;
  logic row_restart;
  aln_window_entry_t [NumClasses-1:0] row;
  logic mismatch_event;
  logic no_command_event;
  aln_voq_id_t tm_event_voq;
  logic adopt_valid;
  logic rebase_valid;

  aln_voq_table u_table (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regs_i              (regs_i),
      .init_done_o         (init_done),
      .report_valid_i      (tm_report_valid_i),
      .report_ready_o      (tm_report_ready_o),
      .report_i            (tm_report_i),
      .credit_valid_i      (credit_op_valid),
      .credit_ready_o      (credit_op_ready),
      .credit_i            (credit_op),
      .retire_valid_i      (retire_valid),
      .retire_ready_o      (retire_ready),
      .retire_i            (retire_op),
      .charge_valid_i      (charge_valid),
      .charge_ready_o      (charge_ready),
      .charge_i            (charge_op),
      .epoch_i             (epoch),
      .rebase_valid_i      (rebase_valid),
      .rebase_card_i       (row_card),
      .rebase_row_i        (nonempty_row),
      .pending_voq_o       (table_pending_voq),
      .pending_i           (table_pending),
      .ready_valid_o       (ready_valid),
      .ready_voq_o         (ready_voq),
      .ready_o             (ready),
      .nonempty_o          (nonempty),
      .pending_clear_o     (pending_clear),
      .close_valid_o       (close_valid),
      .close_o             (close),
      .state_valid_o       (state_valid),
      .state_ready_i       (state_ready),
      .state_o             (state_item),
      .credit_stale_o      (credit_stale),
      .credit_stale_voq_o  (credit_stale_voq),
      .credit_added_o      (credit_added),
      .credit_added_bytes_o(credit_added_bytes),
      .returned_o          (returned),
      .returned_bytes_o    (returned_bytes),
      .issue_read_i        (side_read),
      .issue_voq_i         (side_voq),
      .issue_entry_o       (side_entry)
  );

  aln_voq_sched u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ready_valid_i      (ready_valid),
      .ready_voq_i        (ready_voq),
      .ready_i            (ready),
      .nonempty_i         (nonempty),
      .row_card_i         (row_card),
      .nonempty_row_o     (nonempty_row),
      .pending_set_i      (pending_set),
      .pending_set_voq_i  (pending_set_voq),
      .pending_clear_i    (pending_clear),
      .pending_clear_voq_i(ready_voq),
      .table_pending_voq_i(table_pending_voq),
      .table_pending_o    (table_pending),
      .issue_pending_voq_i(issue_pending_voq),
      .issue_pending_o    (issue_pending),
      .early_voq_i        (early_voq),
      .early_pending_o    (early_pending),
      .old_set_i          (adopt_valid),
      .old_card_i         (row_card),
      .old_voq_i          (voq_index(seg_old_voq_i)),
      .old_o              (seg_old_o),
      .context_open_i     (context_open),
      .card_open_i        (card_open),
      .hold_i             (hold),
      .candidate_valid_o  (candidate_valid),
      .candidate_voq_o    (candidate_voq)
  );

  aln_voq_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs_i),
      .candidate_valid_i (candidate_valid),
      .candidate_voq_i   (candidate_voq),
      .side_read_o       (side_read),
      .side_voq_o        (side_voq),
      .side_entry_i      (side_entry),
      .epoch_i           (epoch),
      .card_open_i       (card_open),
      .early_voq_o       (early_voq),
      .early_pending_i   (early_pending),
      .pending_voq_o     (issue_pending_voq),
      .pending_i         (issue_pending),
      .window_context_o  (window_context),
      .window_inflight_i (window_inflight),
      .window_reserved_i (window_reserved),
      .slot_free_i       (slot_free),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc),
      .reserve_valid_o   (reserve_valid),
      .reserve_context_o (reserve_context),
      .reserve_cells_o   (reserve_cells),
      .pending_set_o     (pending_set),
      .pending_set_voq_o (pending_set_voq),
      .hold_o            (hold),
      .tm_dequeue_valid_o(tm_dequeue_valid_o),
      .tm_dequeue_ready_i(tm_dequeue_ready_i),
      .tm_dequeue_o      (tm_dequeue_o)
  );

  aln_voq_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid),
      .alloc_i          (alloc),
      .free_o           (slot_free),
      .close_valid_i    (close_valid),
      .close_i          (close),
      .seg_valid_i      (seg_report_valid_i),
      .seg_i            (seg_report_i),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (retire_ready),
      .retire_o         (retire_op),
      .charge_valid_o   (charge_valid),
      .charge_ready_i   (charge_ready),
      .charge_o         (charge_op),
      .release_valid_o  (release_valid),
      .release_context_o(release_context),
      .release_cells_o  (release_cells),
      .mismatch_o       (mismatch_event),
      .no_command_o     (no_command_event),
      .tm_voq_o         (tm_event_voq)
  );

  aln_voq_window u_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .regs_i           (regs_i),
      .read_context_i   (window_context),
      .read_inflight_o  (window_inflight),
      .read_reserved_o  (window_reserved),
      .reserve_valid_i  (reserve_valid),
      .reserve_context_i(reserve_context),
      .reserve_cells_i  (reserve_cells),
      .release_valid_i  (release_valid),
      .release_context_i(release_context),
      .release_cells_i  (release_cells),
      .sent_valid_i     (seg_report_valid_i),
      .sent_i           (seg_report_i),
      .session_i        (session),
      .adopted_i        (adopted),
      .row_valid_i      (row_valid),
      .row_card_i       (row_card),
      .row_restart_i    (row_restart),
      .row_i            (row),
      .open_o           (context_open)
  );

  aln_voq_credit u_credit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .cell_valid_i    (credit_cell_valid_i),
      .cell_ready_o    (credit_cell_ready_o),
      .cell_i          (credit_cell_i),
      .op_valid_o      (credit_op_valid),
      .op_ready_i      (credit_op_ready),
      .op_o            (credit_op),
      .row_valid_o     (row_valid),
      .row_card_o      (row_card),
      .row_restart_o   (row_restart),
      .row_o           (row),
      .restart_valid_o (seg_restart_valid_o),
      .restart_o       (seg_restart_o),
      .session_o       (session),
      .adopted_o       (adopted),
      .epoch_o         (epoch),
      .resend_o        (resend),
      .adopted_event_o (adopted_event),
      .refused_event_o (refused_event),
      .refused_detail_o(refused_detail)
  );

  logic report_read;
  aln_card_index_t report_card;
  aln_context_report_t context_report;

  aln_voq_report u_report (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .seg_valid_i  (seg_report_valid_i),
      .seg_i        (seg_report_i),
      .session_i    (session),
      .adopted_i    (adopted),
      .adopt_valid_i(adopt_valid),
      .adopt_card_i (row_card),
      .read_i       (report_read),
      .read_card_i  (report_card),
      .report_o     (context_report)
  );

  aln_voq_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .regs_i       (regs_i),
      .item_valid_i (state_valid),
      .item_ready_o (state_ready),
      .item_i       (state_item),
      .session_i    (session),
      .adopted_i    (adopted),
      .epoch_i      (epoch),
      .adopt_valid_i(adopt_valid),
      .adopt_card_i (row_card),
      .report_read_o(report_read),
      .report_card_o(report_card),
      .report_i     (context_report),
      .cell_valid_o (voq_state_valid_o),
      .cell_ready_i (voq_state_ready_i),
      .cell_o       (voq_state_cell_o)
  );

  aln_voq_status u_status (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reachable_i         (dst_reachable_i[NumCards-1:0]),
      .adopted_i           (adopted),
      .card_open_o         (card_open),
      .row_valid_i         (row_valid),
      .row_restart_i       (row_restart),
      .resend_i            (resend),
      .adopt_valid_o       (adopt_valid),
      .rebase_valid_o      (rebase_valid),
      .dequeue_valid_i     (tm_dequeue_valid_o),
      .dequeue_ready_i     (tm_dequeue_ready_i),
      .credit_added_i      (credit_added),
      .credit_added_bytes_i(credit_added_bytes),
      .returned_i          (returned),
      .returned_bytes_i    (returned_bytes),
      .mismatch_i          (mismatch_event),
      .no_command_i        (no_command_event),
      .tm_voq_i            (tm_event_voq),
      .credit_stale_i      (credit_stale),
      .credit_stale_voq_i  (credit_stale_voq),
      .session_i           (session),
      .adopted_event_i     (adopted_event),
      .refused_event_i     (refused_event),
      .refused_detail_i    (refused_detail),
      .events_o            (events_o),
      .detail_o            (detail_o)
  );

  assign init_done_o = init_done;

`ifndef SYNTHESIS
  initial begin
    sized_by_package :
    assert (Cfg == AlnCfg)
    else $fatal(1, "aln_voq: tables are sized by the package configuration");
  end

  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  nothing_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done |-> !tm_report_ready_o && !credit_cell_ready_o && !tm_dequeue_valid_o)
  else $error("aln_voq: a port moved before the table was initialized");

  command_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tm_dequeue_valid_o && !tm_dequeue_ready_i |=> tm_dequeue_valid_o && $stable(
      tm_dequeue_o
  ))
  else $error("aln_voq: dequeue command withdrawn before it was taken");

  command_only_when_usable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> card_open[voq_card(
      alloc.voq
  )])
  else $error("aln_voq: command toward a card that is unreachable or not adopted");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
