// Egress credit scheduler. VOQ-state cells from the sources update a table of
// 8,192 (source, port, class) flows, and the selection block picks flows that
// want credit. Entries and grants run in two pipelines of their own, so an
// entry is applied every cycle whatever the grants do. Each grant covers the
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
    output aln_session_open_t session_open_o,
    output logic credit_valid_o,
    input logic credit_ready_i,
    output aln_cell_t credit_cell_o,
    input aln_card_mask_t src_reachable_i,
    output logic init_done_o,
    output aln_csched_events_t events_o
);

  // The tables are sized by the package, so the configuration must match it
  if (Cfg.num_cards != NumCards || Cfg.num_ports != NumPorts || Cfg.num_classes != NumClasses)
  begin : g_config_check
    $error("aln_csched: configuration differs from the package build");
  end

  logic init_done;
  logic op_valid;
  logic op_ready;
  op_t op;
  logic pick_valid;
  logic pick_ready;
  flow_t pick_flow;
  aln_bytes_t room;
  logic [Sources-1:0] queue_room;
  logic [Sources-1:0] enable;
  session_step_t session_step;
  demand_write_t demand_write;
  issued_write_t issued_write;
  flow_t read_flow;
  logic demand_valid;
  logic issued_valid;
  bit_update_t bit_update;
  bit_update_t entry_update;
  source_event_t column_clear;
  grant_t grant;
  grant_t refund;
  aln_pool_release_t returned;
  source_event_t share_clear;
  credit_push_t push;
  pack_control_t pack_control;
  logic wrong_session;
  logic stale_state;
  logic pool_full;
  logic session_opened;
  logic source_lost;
  logic credit_returned;
  logic audit_repaired;
  source_event_t resend;
  logic state_dropped;

  aln_csched_session u_session (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .regs_i           (regs_i),
      .init_done_i      (init_done),
      .voq_state_valid_i(voq_state_valid_i),
      .voq_state_ready_o(voq_state_ready_o),
      .voq_state_cell_i (voq_state_cell_i),
      .src_reachable_i  (src_reachable_i),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready),
      .op_o             (op),
      .resend_o         (resend),
      .wrong_session_o  (wrong_session),
      .state_dropped_o  (state_dropped)
  );

  aln_csched_entry u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_i             (regs_i),
      .init_done_o        (init_done),
      .op_valid_i         (op_valid),
      .op_ready_o         (op_ready),
      .op_i               (op),
      .issued_write_i     (issued_write),
      .pick_read_flow_i   (read_flow),
      .pick_demand_valid_o(demand_valid),
      .pick_issued_valid_o(issued_valid),
      .session_step_o     (session_step),
      .demand_write_o     (demand_write),
      .entry_update_o     (entry_update),
      .returned_o         (returned),
      .refund_o           (refund),
      .column_clear_o     (column_clear),
      .share_clear_o      (share_clear),
      .pack_control_o     (pack_control),
      .session_open_o     (session_open_o),
      .stale_state_o      (stale_state),
      .credit_returned_o  (credit_returned),
      .session_opened_o   (session_opened),
      .source_lost_o      (source_lost)
  );

  aln_csched_flow u_flow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regs_i          (regs_i),
      .init_done_i     (init_done),
      .pick_valid_i    (pick_valid),
      .pick_ready_o    (pick_ready),
      .pick_flow_i     (pick_flow),
      .room_i          (room),
      .queue_room_i    (queue_room),
      .session_step_i  (session_step),
      .demand_write_i  (demand_write),
      .entry_update_i  (entry_update),
      .read_flow_o     (read_flow),
      .demand_valid_i  (demand_valid),
      .issued_valid_i  (issued_valid),
      .issued_write_o  (issued_write),
      .enable_o        (enable),
      .bit_update_o    (bit_update),
      .grant_o         (grant),
      .push_o          (push),
      .pool_full_o     (pool_full),
      .audit_repaired_o(audit_repaired)
  );

  aln_csched_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs_i),
      .enable_i      (enable),
      .queue_room_i  (queue_room),
      .bit_update_i  (bit_update),
      .entry_update_i(entry_update),
      .column_clear_i(column_clear),
      .grant_i       (grant),
      .refund_i      (refund),
      .pick_valid_o  (pick_valid),
      .pick_ready_i  (pick_ready),
      .pick_flow_o   (pick_flow)
  );

  aln_csched_pool u_pool (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .regs_i    (regs_i),
      .grant_i   (grant),
      .returned_i(returned),
      .clear_i   (share_clear),
      .release_i (pool_release_i),
      .drop_i    (pool_drop_i),
      .room_o    (room)
  );

  aln_csched_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs_i),
      .push_i        (push),
      .control_i     (pack_control),
      .resend_i      (resend),
      .window_i      (window_i),
      .queue_room_o  (queue_room),
      .credit_valid_o(credit_valid_o),
      .credit_ready_i(credit_ready_i),
      .credit_cell_o (credit_cell_o)
  );

  assign init_done_o = init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o.session_opened <= session_opened;
      events_o.stale_state <= stale_state;
      events_o.wrong_session <= wrong_session;
      events_o.pool_full <= pool_full;
      events_o.source_lost <= source_lost;
      events_o.credit_issued <= grant.valid;
      events_o.credit_returned <= credit_returned;
      events_o.audit_repaired <= audit_repaired;
      events_o.state_dropped <= state_dropped;
    end
  end

endmodule
