// Egress credit scheduler. VOQ-state cells from the sources update a flow
// table of 8,192 (source, port, class) flows through a read-modify-write
// pipeline, flows that want credit are picked in rotation, and each grant
// covers the flow's whole need in quanta if the reservation pool has room.
// Grants are packed per source into credit cells together with the window
// row of the source's contexts. We own a session per source and open a new
// one when a source starts fresh, when we restart, or after it was lost.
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
  bit_update_t bit_update;
  source_event_t column_clear;
  grant_t grant;
  aln_pool_release_t returned;
  source_event_t share_clear;
  credit_push_t push;
  pack_control_t pack_control;
  logic wrong_session;
  logic stale_state;
  logic pool_full;
  logic session_opened;
  logic source_lost;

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
      .wrong_session_o  (wrong_session)
  );

  aln_csched_flow u_flow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regs_i          (regs_i),
      .init_done_o     (init_done),
      .op_valid_i      (op_valid),
      .op_ready_o      (op_ready),
      .op_i            (op),
      .pick_valid_i    (pick_valid),
      .pick_ready_o    (pick_ready),
      .pick_flow_i     (pick_flow),
      .room_i          (room),
      .queue_room_i    (queue_room),
      .enable_o        (enable),
      .bit_update_o    (bit_update),
      .column_clear_o  (column_clear),
      .grant_o         (grant),
      .returned_o      (returned),
      .share_clear_o   (share_clear),
      .push_o          (push),
      .pack_control_o  (pack_control),
      .session_open_o  (session_open_o),
      .stale_state_o   (stale_state),
      .pool_full_o     (pool_full),
      .session_opened_o(session_opened),
      .source_lost_o   (source_lost)
  );

  aln_csched_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs_i),
      .enable_i      (enable),
      .queue_room_i  (queue_room),
      .bit_update_i  (bit_update),
      .entry_update_i('0),
      .column_clear_i(column_clear),
      .grant_i       (grant),
      .refund_i      ('0),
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
      .window_i      (window_i),
      .queue_room_o  (queue_room),
      .credit_valid_o(credit_valid_o),
      .credit_ready_i(credit_ready_i),
      .credit_cell_o (credit_cell_o)
  );

  assign init_done_o = init_done;

  always_comb begin
    events_o = '0;
    events_o.session_opened = session_opened;
    events_o.stale_state = stale_state;
    events_o.wrong_session = wrong_session;
    events_o.pool_full = pool_full;
    events_o.source_lost = source_lost;
  end

endmodule
