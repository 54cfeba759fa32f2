// Reorder unit: merge, per-context reorder windows, cell buffer and release.
// The merge takes up to two data cells a cycle for two different context
// banks, plus one control cell for its route queue. A data cell is checked
// against its context's E, window and session in its bank, stored in the
// buffer, and whole packets at E leave for reassembly up to two cells a cycle.
// A session open empties the source's contexts at once by generation.
module aln_rob
  import aln_pkg::*;
  import aln_rob_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_rx_cell_t [NumLinks-1:0] rx_cells_i,
    output aln_link_mask_t rx_pop_o,
    output logic credit_cell_valid_o,
    input logic credit_cell_ready_i,
    output aln_cell_t credit_cell_o,
    output logic voq_state_valid_o,
    input logic voq_state_ready_i,
    output aln_cell_t voq_state_cell_o,
    output aln_reach_cell_t reach_cell_o,
    input logic reach_ready_i,
    output aln_release_cell_t [1:0] release_o,
    input logic release_ready_i,
    output aln_rob_window_t window_o,
    output aln_pool_release_t pool_release_o,
    output aln_pool_release_t pool_drop_o,
    input aln_seen_query_t seen_query_i,
    output aln_rob_seen_t seen_o,
    input aln_session_open_t session_open_i,
    output logic init_done_o,
    output aln_rob_events_t events_o,
    output aln_rob_detail_t detail_o
);

  // Initialization
  logic [RowBanks-1:0] window_init_done;
  logic buffer_init_done;
  logic enable;
  rob_wait_t now;

  assign init_done_o = enable;

  // Merge
  logic [RowBanks-1:0] bank_block;
  logic [1:0] lane_open;
  rob_lane_t [1:0] lanes;
  logic control_dropped;
  aln_control_detail_t control_detail;

  aln_rob_merge u_merge (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable),
      .rx_cells_i         (rx_cells_i),
      .rx_pop_o           (rx_pop_o),
      .bank_block_i       (bank_block),
      .lane_open_i        (lane_open),
      .lanes_o            (lanes),
      .credit_cell_valid_o(credit_cell_valid_o),
      .credit_cell_ready_i(credit_cell_ready_i),
      .credit_cell_o      (credit_cell_o),
      .voq_state_valid_o  (voq_state_valid_o),
      .voq_state_ready_i  (voq_state_ready_i),
      .voq_state_cell_o   (voq_state_cell_o),
      .reach_cell_o       (reach_cell_o),
      .reach_ready_i      (reach_ready_i),
      .control_dropped_o  (control_dropped),
      .control_detail_o   (control_detail)
  );

  // Inserts at B0
  aln_session_t [NumCards-1:0] session;
  logic [NumCards-1:0] opened;
  rob_generation_t [NumCards-1:0] generation;
  logic renew_valid;
  logic [CardIndexBits-1:0] renew_card;
  rob_insert_t [RowBanks-1:0][1:0] bank_insert;
  rob_op_t [RowBanks-1:0] bank_op;
  aln_session_t [1:0] lane_session;
  aln_ctx_index_t [1:0] lane_ctx;

  // Context banks
  rob_op_t op;
  rob_pointer_t [1:0] alloc_pointer;
  logic [1:0] alloc_valid;
  logic [RowBanks-1:0][1:0] accept;
  aln_rob_cell_e [RowBanks-1:0][1:0] cell_event;
  rob_entry_t [RowBanks-1:0] cell_entry;
  aln_drop_detail_t [RowBanks-1:0][1:0] cell_detail;
  logic [RowBanks-1:0] window_valid;
  rob_entry_t [RowBanks-1:0] window_entry;
  aln_ctx_seq_t [RowBanks-1:0] window_point;
  logic [RowBanks-1:0] drop_valid;
  rob_drop_t [RowBanks-1:0] drop;
  logic [RowBanks-1:0][1:0] pointer_read;
  logic [1:0][EntryBits+SlotBits-2:0] pointer_address;
  rob_pointer_t [RowBanks-1:0][1:0] pointer_data;
  logic [RowBanks-1:0] ready_valid;
  rob_ready_t [RowBanks-1:0] ready;
  logic [RowBanks-1:0] ready_held;
  rob_wait_t [RowBanks-1:0] ready_stamp;
  logic [RowBanks-1:0] ready_pop;
  logic [RowBanks-1:0] owner_op_valid;
  rob_owner_op_t [RowBanks-1:0] owner_op;
  logic [RowBanks-1:0] owner_room;
  logic [RowBanks-1:0] restart;
  rob_entry_t [RowBanks-1:0] restart_entry;
  logic [RowBanks-1:0] timeout;
  logic [RowBanks-1:0] packet_lost;
  logic [RowBanks-1:0] tail_discard;
  aln_timeout_detail_t [RowBanks-1:0] timeout_detail;
  logic [RowBanks-1:0] timeout_done;
  logic armed;
  logic [RowBanks-1:0][BankContexts-1:0] listed;
  logic [RowBanks-1:0][BankContexts-1:0] nonempty;

  for (genvar bank = 0; bank < RowBanks; bank++) begin : g_bank
    aln_rob_window #(
        .Bank(rob_bank_t'(bank))
    ) u_window (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .window_cells_i   (regs_i.window_cells),
        .now_i            (now),
        .generation_i     (generation),
        .renew_valid_i    (renew_valid),
        .renew_card_i     (renew_card),
        .init_done_o      (window_init_done[bank]),
        .insert_i         (bank_insert[bank]),
        .insert_session_i (lane_session),
        .op_i             (bank_op[bank]),
        .alloc_pointer_i  (alloc_pointer),
        .alloc_valid_i    (alloc_valid),
        .accept_o         (accept[bank]),
        .cell_event_o     (cell_event[bank]),
        .cell_entry_o     (cell_entry[bank]),
        .cell_detail_o    (cell_detail[bank]),
        .window_valid_o   (window_valid[bank]),
        .window_entry_o   (window_entry[bank]),
        .window_point_o   (window_point[bank]),
        .drop_valid_o     (drop_valid[bank]),
        .drop_o           (drop[bank]),
        .pointer_read_i   (pointer_read[bank]),
        .pointer_address_i(pointer_address),
        .pointer_data_o   (pointer_data[bank]),
        .ready_valid_o    (ready_valid[bank]),
        .ready_o          (ready[bank]),
        .ready_held_o     (ready_held[bank]),
        .ready_stamp_o    (ready_stamp[bank]),
        .ready_pop_i      (ready_pop[bank]),
        .owner_op_valid_o (owner_op_valid[bank]),
        .owner_op_o       (owner_op[bank]),
        .owner_room_i     (owner_room[bank]),
        .restart_o        (restart[bank]),
        .restart_entry_o  (restart_entry[bank]),
        .timeout_o        (timeout[bank]),
        .packet_lost_o    (packet_lost[bank]),
        .tail_discard_o   (tail_discard[bank]),
        .timeout_detail_o (timeout_detail[bank]),
        .timeout_done_o   (timeout_done[bank]),
        .armed_i          (armed),
        .listed_o         (listed[bank]),
        .nonempty_o       (nonempty[bank])
    );
  end

  // Cell buffer
  logic [1:0] lane_accept;
  logic buffer_hold;
  logic [1:0] buffer_read;
  rob_pointer_t [1:0] buffer_read_pointer;
  aln_cell_t [1:0] buffer_read_data;
  logic [1:0] buffer_corrected;
  logic [1:0] buffer_uncorrectable;
  aln_ecc_detail_t [1:0] buffer_detail;
  logic [1:0] buffer_free;
  rob_pointer_t [1:0] buffer_free_pointer;
  logic [1:0] buffer_claim;
  rob_pointer_t [1:0] buffer_claim_pointer;
  logic [FreeCountBits-1:0] free_count;
  rob_tag_t [1:0] accept_tag;

  aln_rob_buffer u_buffer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_o         (buffer_init_done),
      .generation_i        (generation),
      .lanes_i             (lanes),
      .lane_open_o         (lane_open),
      .alloc_valid_o       (alloc_valid),
      .alloc_pointer_o     (alloc_pointer),
      .accept_i            (lane_accept),
      .accept_tag_i        (accept_tag),
      .hold_i              (buffer_hold),
      .read_i              (buffer_read),
      .read_pointer_i      (buffer_read_pointer),
      .read_data_o         (buffer_read_data),
      .read_corrected_o    (buffer_corrected),
      .read_uncorrectable_o(buffer_uncorrectable),
      .read_detail_o       (buffer_detail),
      .inject_i            (regs_i.ecc_inject),
      .claim_i             (buffer_claim),
      .claim_pointer_i     (buffer_claim_pointer),
      .free_i              (buffer_free),
      .free_pointer_i      (buffer_free_pointer),
      .free_count_o        (free_count)
  );

  // Release
  logic drop_job_valid;
  rob_drop_t drop_job;
  logic drop_job_pop;
  logic drop_done;
  logic update_valid;
  logic update_ready;
  rob_release_update_t update;
  logic [1:0] ecc_corrected;
  logic [1:0] ecc_uncorrectable;
  aln_ctx_index_t released_ctx;
  rob_job_t job;
  aln_pool_release_t engine_release;
  aln_pool_release_t engine_drop;

  aln_rob_release u_release (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .generation_i        (generation),
      .ready_valid_i       (ready_valid),
      .ready_i             (ready),
      .ready_held_i        (ready_held),
      .ready_stamp_i       (ready_stamp),
      .now_i               (now),
      .ready_pop_o         (ready_pop),
      .drop_valid_i        (drop_job_valid),
      .drop_i              (drop_job),
      .drop_pop_o          (drop_job_pop),
      .drop_done_o         (drop_done),
      .pointer_read_o      (pointer_read),
      .pointer_address_o   (pointer_address),
      .pointer_data_i      (pointer_data),
      .claim_o             (buffer_claim),
      .claim_pointer_o     (buffer_claim_pointer),
      .read_hold_o         (buffer_hold),
      .read_o              (buffer_read),
      .read_pointer_o      (buffer_read_pointer),
      .read_data_i         (buffer_read_data),
      .read_corrected_i    (buffer_corrected),
      .read_uncorrectable_i(buffer_uncorrectable),
      .free_o              (buffer_free),
      .free_pointer_o      (buffer_free_pointer),
      .update_valid_o      (update_valid),
      .update_ready_i      (update_ready),
      .update_o            (update),
      .release_o           (release_o),
      .release_ready_i     (release_ready_i),
      .pool_release_o      (engine_release),
      .pool_drop_o         (engine_drop),
      .released_ctx_o      (released_ctx),
      .job_o               (job),
      .ecc_corrected_o     (ecc_corrected),
      .ecc_uncorrectable_o (ecc_uncorrectable)
  );

  // Dispatch and sessions
  logic probe_valid;
  logic probe_ready;
  rob_bank_t probe_bank;
  rob_entry_t probe_entry;

  aln_rob_control u_control (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable),
      .owner_op_valid_i(owner_op_valid),
      .owner_op_i      (owner_op),
      .owner_room_o    (owner_room),
      .update_valid_i  (update_valid),
      .update_ready_o  (update_ready),
      .update_i        (update),
      .probe_valid_i   (probe_valid),
      .probe_ready_o   (probe_ready),
      .probe_bank_i    (probe_bank),
      .probe_entry_i   (probe_entry),
      .bank_block_o    (bank_block),
      .op_o            (op),
      .drop_valid_i    (drop_valid),
      .drop_i          (drop),
      .drop_valid_o    (drop_job_valid),
      .drop_o          (drop_job),
      .drop_pop_i      (drop_job_pop),
      .drop_done_i     (drop_done),
      .session_open_i  (session_open_i),
      .session_o       (session),
      .opened_o        (opened),
      .generation_o    (generation),
      .renew_valid_o   (renew_valid),
      .renew_card_o    (renew_card)
  );

  // Timeouts
  aln_rob_timeout u_timeout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .timeout_i      (regs_i.reorder_timeout),
      .restart_i      (restart),
      .restart_entry_i(restart_entry),
      .listed_i       (listed),
      .nonempty_i     (nonempty),
      .probe_valid_o  (probe_valid),
      .probe_ready_i  (probe_ready),
      .probe_bank_o   (probe_bank),
      .probe_entry_o  (probe_entry),
      .armed_o        (armed),
      .timeout_done_i (timeout_done)
  );

  // Seen bytes for the pool audit
  aln_rob_seen u_seen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .generation_i(generation),
      .insert_ctx_i(lane_ctx),
      .accept_i    (lane_accept),
      .job_i       (job),
      .query_i     (seen_query_i),
      .seen_o      (seen_o)
  );

  // Steering, tags, reports and events
  aln_rob_hub u_hub (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .window_init_done_i (window_init_done),
      .buffer_init_done_i (buffer_init_done),
      .enable_o           (enable),
      .now_o              (now),
      .lanes_i            (lanes),
      .session_i          (session),
      .opened_i           (opened),
      .generation_i       (generation),
      .op_i               (op),
      .insert_o           (bank_insert),
      .op_o               (bank_op),
      .lane_session_o     (lane_session),
      .lane_ctx_o         (lane_ctx),
      .accept_i           (accept),
      .lane_accept_o      (lane_accept),
      .accept_tag_o       (accept_tag),
      .job_card_i         (job.ctx[CtxIndexBits-1:ClassBits]),
      .job_generation_i   (job.generation),
      .engine_release_i   (engine_release),
      .engine_drop_i      (engine_drop),
      .pool_release_o     (pool_release_o),
      .pool_drop_o        (pool_drop_o),
      .window_valid_i     (window_valid),
      .window_entry_i     (window_entry),
      .window_point_i     (window_point),
      .window_o           (window_o),
      .cell_event_i       (cell_event),
      .cell_entry_i       (cell_entry),
      .cell_detail_i      (cell_detail),
      .timeout_i          (timeout),
      .packet_lost_i      (packet_lost),
      .tail_discard_i     (tail_discard),
      .restart_entry_i    (restart_entry),
      .timeout_detail_i   (timeout_detail),
      .released_ctx_i     (released_ctx),
      .ecc_corrected_i    (ecc_corrected),
      .ecc_uncorrectable_i(ecc_uncorrectable),
      .ecc_detail_i       (buffer_detail),
      .control_dropped_i  (control_dropped),
      .control_detail_i   (control_detail),
      .session_reset_i    (renew_valid),
      .events_o           (events_o),
      .detail_o           (detail_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{free_count, regs_i};

`ifndef SYNTHESIS
  initial begin
    configuration_matches :
    assert (Cfg.num_cards == NumCards && Cfg.num_classes == NumClasses &&
            Cfg.buf_cells == BufCells && Cfg.buf_banks == BufBanks &&
            Cfg.rob_window == RobWindow && Cfg.num_links == NumLinks)
    else $fatal(1, "aln_rob: sizes differ from the package configuration");
  end

  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  nothing_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enable |-> rx_pop_o == '0 && !release_o[0].valid)
  else $error("aln_rob: traffic before the initialization sweep ended");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
