// Egress credit scheduler. VOQ-state cells from the sources update a table of
// 8,192 (source, port, class) flows, and the selection block picks flows that
// want credit. Entries run in four lanes split by flow and grants in a
// pipeline of their own, so every lane applies an entry every cycle whatever
// the grants do. Each grant covers the
// flow's whole need in quanta if the reservation pool has room, and grants
// are packed per source into credit cells with the window row of the
// source's contexts. We own a session per source and open a new one when a
// source starts fresh, when we restart, or after it was lost.
module aln_csched
  import aln_pkg::*;
  import aln_csched_pkg::*;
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
    input aln_rob_seen_t seen_i,
    output aln_seen_query_t seen_query_o,
    output aln_session_open_t session_open_o,
    output logic credit_valid_o,
    input logic credit_ready_i,
    output aln_cell_t credit_cell_o,
    input aln_card_mask_t src_reachable_i,
    output logic init_done_o,
    output aln_bytes_t pool_held_o,
    output aln_csched_events_t events_o,
    output aln_csched_detail_t detail_o
);

  // The tables are sized by the package, so the configuration must match it
  if (Cfg.num_cards != NumCards || Cfg.num_ports != NumPorts || Cfg.num_classes != NumClasses)
  begin : g_config_check
    $error("aln_csched: configuration differs from the package build");
  end

  // Configuration as registered by u_report
  aln_regs_t regs;

  logic init_done;
  logic step_valid;
  op_t step;
  logic [EntryLanes-1:0] op_valid;
  op_t [EntryLanes-1:0] op;
  logic pick_valid;
  logic pick_ready;
  flow_t pick_flow;
  aln_bytes_t room;
  logic [Sources-1:0] queue_room;
  logic [Sources-1:0] enable;
  session_step_t session_step;
  demand_write_t [EntryLanes-1:0] demand_write;
  issued_write_t issued_write;
  flow_t read_flow;
  logic demand_valid;
  logic issued_valid;
  bit_update_t bit_update;
  claim_t claim;
  bit_update_t [EntryLanes-1:0] entry_update;
  source_event_t column_clear;
  grant_t grant;
  grant_t [EntryLanes-1:0] refund;
  grant_t tag_refund;
  aln_pool_release_t [EntryLanes-1:0] returned;
  source_event_t share_clear;
  credit_push_t push;
  pack_control_t pack_control;
  logic wrong_session;
  logic [EntryLanes-1:0] stale_state;
  aln_credit_detail_t [EntryLanes-1:0] stale_detail;
  aln_credit_detail_t wrong_session_detail;
  aln_credit_detail_t pool_full_detail;
  aln_credit_detail_t source_lost_detail;
  aln_credit_detail_t state_dropped_detail;
  logic pool_full;
  logic session_opened;
  logic source_lost;
  logic [EntryLanes-1:0] credit_returned;
  logic audit_repaired;
  source_event_t resend;
  logic state_dropped;
  logic report_valid;
  source_t report_source;
  aln_context_report_t report;
  aln_pool_release_t audit_release;

  aln_csched_session u_session (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .regs_i                (regs),
      .init_done_i           (init_done),
      .voq_state_valid_i     (voq_state_valid_i),
      .voq_state_ready_o     (voq_state_ready_o),
      .voq_state_cell_i      (voq_state_cell_i),
      .src_reachable_i       (src_reachable_i),
      .step_valid_o          (step_valid),
      .step_o                (step),
      .op_valid_o            (op_valid),
      .op_o                  (op),
      .resend_o              (resend),
      .wrong_session_o       (wrong_session),
      .wrong_session_detail_o(wrong_session_detail),
      .state_dropped_o       (state_dropped),
      .state_dropped_detail_o(state_dropped_detail),
      .report_valid_o        (report_valid),
      .report_source_o       (report_source),
      .report_o              (report)
  );

  aln_csched_entry u_entry (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regs_i              (regs),
      .init_done_o         (init_done),
      .step_valid_i        (step_valid),
      .step_i              (step),
      .op_valid_i          (op_valid),
      .op_i                (op),
      .issued_write_i      (issued_write),
      .pick_read_flow_i    (read_flow),
      .pick_demand_valid_o (demand_valid),
      .pick_issued_valid_o (issued_valid),
      .session_step_o      (session_step),
      .demand_write_o      (demand_write),
      .entry_update_o      (entry_update),
      .returned_o          (returned),
      .refund_o            (refund),
      .tag_refund_o        (tag_refund),
      .column_clear_o      (column_clear),
      .share_clear_o       (share_clear),
      .pack_control_o      (pack_control),
      .session_open_o      (session_open_o),
      .stale_state_o       (stale_state),
      .stale_detail_o      (stale_detail),
      .credit_returned_o   (credit_returned),
      .session_opened_o    (session_opened),
      .source_lost_o       (source_lost),
      .source_lost_detail_o(source_lost_detail)
  );

  aln_csched_flow u_flow (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs),
      .init_done_i       (init_done),
      .pick_valid_i      (pick_valid),
      .pick_ready_o      (pick_ready),
      .pick_flow_i       (pick_flow),
      .room_i            (room),
      .queue_room_i      (queue_room),
      .session_step_i    (session_step),
      .demand_write_i    (demand_write),
      .entry_update_i    (entry_update),
      .read_flow_o       (read_flow),
      .demand_valid_i    (demand_valid),
      .issued_valid_i    (issued_valid),
      .issued_write_o    (issued_write),
      .enable_o          (enable),
      .bit_update_o      (bit_update),
      .grant_o           (grant),
      .push_o            (push),
      .claim_o           (claim),
      .pool_full_o       (pool_full),
      .pool_full_detail_o(pool_full_detail),
      .audit_repaired_o  (audit_repaired)
  );

  aln_csched_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs),
      .enable_i      (enable),
      .queue_room_i  (queue_room),
      .bit_update_i  (bit_update),
      .entry_update_i(entry_update),
      .column_clear_i(column_clear),
      .grant_i       (grant),
      .refund_i      (refund),
      .tag_refund_i  (tag_refund),
      .claim_i       (claim),
      .pick_valid_o  (pick_valid),
      .pick_ready_i  (pick_ready),
      .pick_flow_o   (pick_flow)
  );

  aln_csched_audit u_audit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs),
      .report_valid_i (report_valid),
      .report_source_i(report_source),
      .report_i       (report),
      .seen_i         (seen_i),
      .clear_i        (share_clear),
      .query_o        (seen_query_o),
      .release_o      (audit_release)
  );

  aln_csched_pool u_pool (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .regs_i    (regs),
      .grant_i   (grant),
      .returned_i(returned),
      .clear_i   (share_clear),
      .release_i (pool_release_i),
      .drop_i    (pool_drop_i),
      .audit_i   (audit_release),
      .room_o    (room),
      .held_o    (pool_held_o)
  );

  aln_csched_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs),
      .push_i        (push),
      .control_i     (pack_control),
      .resend_i      (resend),
      .window_i      (window_i),
      .queue_room_o  (queue_room),
      .credit_valid_o(credit_valid_o),
      .credit_ready_i(credit_ready_i),
      .credit_cell_o (credit_cell_o)
  );

  aln_csched_report u_report (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .regs_i                (regs_i),
      .regs_o                (regs),
      .session_opened_i      (session_opened),
      .stale_state_i         (stale_state),
      .stale_detail_i        (stale_detail),
      .wrong_session_i       (wrong_session),
      .wrong_session_detail_i(wrong_session_detail),
      .pool_full_i           (pool_full),
      .pool_full_detail_i    (pool_full_detail),
      .source_lost_i         (source_lost),
      .source_lost_detail_i  (source_lost_detail),
      .credit_issued_i       (grant.valid),
      .credit_returned_i     (credit_returned),
      .audit_repaired_i      (audit_repaired),
      .state_dropped_i       (state_dropped),
      .state_dropped_detail_i(state_dropped_detail),
      .events_o              (events_o),
      .detail_o              (detail_o)
  );

  assign init_done_o = init_done;

endmodule
