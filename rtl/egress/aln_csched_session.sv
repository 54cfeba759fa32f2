// VOQ-state cells arrive behind a two-cell FIFO and are checked against the
// session we own for their source. The check picks what the cell does (open
// a session, sync, re-announce, apply or drop), and we then hand the flow
// pipeline one operation a cycle: the session operation, a clear of every
// flow of the source when a session opens or closes, then the entries. Two
// kinds of work start from per-source timers instead of a cell: closing the
// session of a source that stays unreachable, and a new session that a fresh
// source asked for before the hold-off since its last one was over.
module aln_csched_session
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the lost timeout and the reorder timeout are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done_i,
    input logic voq_state_valid_i,
    output logic voq_state_ready_o,
    input aln_cell_t voq_state_cell_i,
    input aln_card_mask_t src_reachable_i,
    output logic op_valid_o,
    input logic op_ready_i,
    output op_t op_o,
    output logic wrong_session_o
);

  localparam int unsigned EntriesPerCell = VoqStateEntriesPerCell;
  localparam int unsigned EntryCountBits = $clog2(EntriesPerCell + 1);
  localparam int unsigned LostBits = $bits(regs_i.source_lost_timeout);
  localparam int unsigned HoldBits = $bits(regs_i.reorder_timeout);

  typedef enum logic [1:0] {
    ActionDrop,
    ActionApply,
    ActionSession
  } action_e;

  // Input FIFO
  logic fifo_ready;
  // The count is not needed, the FIFO's ready says enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cell_valid;
  logic cell_pop;
  aln_cell_t head_cell;

  aln_fifo #(
      .data_t(aln_cell_t),
      .Depth (2)
  ) u_cell_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (voq_state_valid_i && init_done_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (voq_state_cell_i),
      .out_valid_o(cell_valid),
      .out_ready_i(cell_pop),
      .out_data_o (head_cell),
      .count_o    (fifo_count)
  );

  assign voq_state_ready_o = fifo_ready && init_done_i;

  // Session state per source
  aln_session_t [Sources-1:0] session_q;
  logic [Sources-1:0] known_q;
  logic [Sources-1:0] synced_q;

  // Sequencer state
  logic control_pending_q;
  op_kind_e control_kind_q;
  aln_session_t control_session_q;
  logic control_answer_q;
  logic clear_pending_q;
  row_t clear_row_q;
  source_t source_q;
  aln_voq_state_entry_t [EntriesPerCell-1:0] entries_q;
  logic [EntryCountBits-1:0] entries_left_q;

  logic last_op;
  logic busy;
  logic load;
  logic entry_skip;
  logic advance;

  // Header decode of the cell at the FIFO head
  // Only the source, session and flag fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t header;
  aln_voq_state_flags_t flags;
  /* verilator lint_on UNUSEDSIGNAL */
  source_t cell_source;
  logic source_in_range;
  logic [EntryCountBits-1:0] cell_entries;
  logic cell_known;
  logic cell_synced;
  aln_session_t cell_session;

  assign header = cell_header(head_cell[0]);
  assign flags = aln_voq_state_flags_t'(head_cell[0][WordBits-1-:32]);
  assign cell_source = source_t'(header.src_card);
  assign source_in_range = 32'(header.src_card) < Sources;
  assign cell_entries = (flags.num_entries > 8'(EntriesPerCell)) ?
      EntryCountBits'(EntriesPerCell) : EntryCountBits'(flags.num_entries);
  assign cell_known = known_q[cell_source];
  assign cell_synced = synced_q[cell_source];
  assign cell_session = session_q[cell_source];

  // What the cell does
  // Fresh cells carry entries from before the source adopted anything, so
  // only their flag counts. A synced source that asks again too soon after
  // its last session is remembered and served by its hold-off timer.
  logic [Sources-1:0] hold_done;
  action_e action;
  op_kind_e action_kind;
  aln_session_t action_session;
  logic action_answer;
  logic action_clears;
  logic action_entries;
  logic action_syncs;
  logic action_defers;
  logic action_counted;

  always_comb begin
    action = ActionDrop;
    action_kind = OpAnnounce;
    action_session = cell_session;
    action_answer = 1'b0;
    action_clears = 1'b0;
    action_entries = 1'b0;
    action_syncs = 1'b0;
    action_defers = 1'b0;
    action_counted = 1'b0;

    if (!source_in_range) begin
      action_counted = 1'b1;
    end else if (flags.fresh) begin
      action_answer = 1'b1;
      if (!cell_known) begin
        action = ActionSession;
        action_kind = OpOpen;
        action_session = aln_session_t'(1);
        action_clears = 1'b1;
      end else if (!cell_synced) begin
        action = ActionSession;
      end else if (hold_done[cell_source]) begin
        action = ActionSession;
        action_kind = OpOpen;
        action_session = cell_session + 1'b1;
        action_clears = 1'b1;
      end else begin
        action_defers = 1'b1;
      end
    end else if (!cell_known) begin
      // After our reset we learn the source's session and open the next one
      action = ActionSession;
      action_kind = OpOpen;
      action_session = header.session + 1'b1;
      action_clears = 1'b1;
    end else if (header.session == cell_session) begin
      action_entries = 1'b1;
      if (cell_synced) begin
        action = ActionApply;
      end else begin
        action = ActionSession;
        action_kind = OpSync;
        action_syncs = 1'b1;
      end
    end else begin
      // A source that has not adopted our session yet is told again
      action_counted = 1'b1;
      if (!cell_synced) action = ActionSession;
    end
  end

  // Per-source timers
  logic [Sources-1:0][LostBits-1:0] lost_count_q;
  logic [Sources-1:0] lost_pending_q;
  logic [Sources-1:0][HoldBits-1:0] hold_count_q;
  logic [Sources-1:0] open_request_q;
  logic [Sources-1:0] timer_request;
  logic timer_take;
  logic timer_valid;
  logic [Sources-1:0] timer_grant;
  source_t timer_source;
  logic session_started;
  source_t started_source;

  assign session_started = (timer_take) || (cell_pop && action_clears);
  assign started_source  = timer_take ? timer_source : cell_source;

  for (genvar source = 0; source < Sources; source++) begin : g_timer
    logic [LostBits-1:0] lost_next;
    logic started_here;

    always_comb begin
      if (src_reachable_i[source]) begin
        lost_next = '0;
      end else if (lost_count_q[source] >= regs_i.source_lost_timeout) begin
        lost_next = lost_count_q[source];
      end else begin
        lost_next = lost_count_q[source] + 1'b1;
      end
    end

    assign started_here = session_started && started_source == source_t'(source);
    assign hold_done[source] = hold_count_q[source] >= regs_i.reorder_timeout;
    assign timer_request[source] = lost_pending_q[source] ||
        (open_request_q[source] && hold_done[source]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lost_count_q[source]   <= '0;
        lost_pending_q[source] <= 1'b0;
        hold_count_q[source]   <= '0;
        open_request_q[source] <= 1'b0;
      end else begin
        // Unreachable time
        lost_count_q[source] <= lost_next;
        if (timer_take && timer_grant[source]) begin
          lost_pending_q[source] <= 1'b0;
        end else if (known_q[source] && lost_next == regs_i.source_lost_timeout &&
                     lost_count_q[source] != regs_i.source_lost_timeout) begin
          lost_pending_q[source] <= 1'b1;
        end

        // Hold-off since the last opening or closing
        if (started_here) begin
          hold_count_q[source] <= '0;
        end else if (!hold_done[source]) begin
          hold_count_q[source] <= hold_count_q[source] + 1'b1;
        end
        if (started_here) begin
          open_request_q[source] <= 1'b0;
        end else if (cell_pop && action_defers && cell_source == source_t'(source)) begin
          open_request_q[source] <= 1'b1;
        end
      end
    end
  end

  aln_rr_arb #(
      .NumReq(Sources)
  ) u_timer_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (timer_request),
      .advance_i    (timer_take),
      .grant_valid_o(timer_valid),
      .grant_o      (timer_grant),
      .grant_index_o(timer_source)
  );

  // Sequencer
  // A new job is loaded in the cycle the previous one hands over its last
  // operation, so cells follow each other without a bubble. Entries for
  // ports we do not have are stepped over without an operation.
  assign busy = control_pending_q || clear_pending_q || entries_left_q != '0;
  assign entry_skip = !control_pending_q && !clear_pending_q && 32'(entries_q[0].port) >= NumPorts;
  assign op_valid_o = busy && !entry_skip;
  assign advance = busy && (op_ready_i || entry_skip);
  assign last_op = advance &&
      ((control_pending_q && !clear_pending_q && entries_left_q == '0) ||
       (!control_pending_q && clear_pending_q && clear_row_q == row_t'(RowsPerSource - 1) &&
        entries_left_q == '0) ||
       (!control_pending_q && !clear_pending_q && entries_left_q == EntryCountBits'(1)));
  assign load = init_done_i && (!busy || last_op);
  assign timer_take = load && timer_valid;
  assign cell_pop = load && !timer_valid && cell_valid;

  // A lost source is closed with the next number, so that the reorder unit
  // refuses any late data of the old session. A deferred opening answers
  // the fresh request it was held for.
  logic timer_lost;
  aln_session_t timer_session;

  assign timer_lost = lost_pending_q[timer_source];
  assign timer_session = known_q[timer_source] ? session_q[timer_source] + 1'b1 : aln_session_t'(1);

  always_comb begin
    op_o = '0;
    op_o.flow.source = source_q;
    op_o.session = control_session_q;
    op_o.answer = control_answer_q;
    if (control_pending_q) begin
      op_o.kind = control_kind_q;
    end else if (clear_pending_q) begin
      op_o.kind = OpClear;
      op_o.flow.row = clear_row_q;
    end else begin
      op_o.kind = OpEntry;
      op_o.flow.row = row_t'({entries_q[0].port[PortIndexBits-1:0], entries_q[0].tclass});
      op_o.level = entries_q[0].level;
      op_o.need = entries_q[0].need;
      op_o.stamp = entries_q[0].stamp;
      op_o.received = entries_q[0].received;
      op_o.returned = entries_q[0].returned_bytes;
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_pending_q <= 1'b0;
      control_kind_q <= OpAnnounce;
      control_session_q <= '0;
      control_answer_q <= 1'b0;
      clear_pending_q <= 1'b0;
      clear_row_q <= '0;
      source_q <= '0;
      entries_q <= '0;
      entries_left_q <= '0;
    end else begin
      // Hand over one operation
      if (advance) begin
        if (control_pending_q) begin
          control_pending_q <= 1'b0;
        end else if (clear_pending_q) begin
          clear_row_q <= clear_row_q + 1'b1;
          if (clear_row_q == row_t'(RowsPerSource - 1)) begin
            clear_pending_q <= 1'b0;
          end
        end else begin
          entries_q <= entries_q >> $bits(aln_voq_state_entry_t);
          entries_left_q <= entries_left_q - 1'b1;
        end
      end

      // Load the next job
      if (timer_take) begin
        control_pending_q <= 1'b1;
        control_kind_q <= timer_lost ? OpLost : OpOpen;
        control_session_q <= timer_session;
        control_answer_q <= !timer_lost;
        clear_pending_q <= 1'b1;
        clear_row_q <= '0;
        source_q <= timer_source;
        entries_left_q <= '0;
      end else if (cell_pop) begin
        control_pending_q <= action == ActionSession;
        control_kind_q <= action_kind;
        control_session_q <= action_session;
        control_answer_q <= action_answer;
        clear_pending_q <= action_clears;
        clear_row_q <= '0;
        source_q <= cell_source;
        entries_left_q <= '0;
        if (action_entries) begin
          for (int index = EntriesPerCell - 1; index >= 0; index--) begin
            if (32'(index) < 32'(cell_entries)) begin
              entries_q[index] <= aln_voq_state_entry_t'(head_cell[index+1]);
            end
          end
          entries_left_q <= cell_entries;
        end
      end
    end
  end

  // Session state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= '0;
      known_q   <= '0;
      synced_q  <= '0;
    end else if (timer_take) begin
      session_q[timer_source] <= timer_session;
      known_q[timer_source]   <= !timer_lost;
      synced_q[timer_source]  <= 1'b0;
    end else if (cell_pop && action == ActionSession) begin
      if (action_kind == OpOpen) begin
        session_q[cell_source] <= action_session;
        known_q[cell_source]   <= 1'b1;
        synced_q[cell_source]  <= 1'b0;
      end
      if (action_syncs) begin
        synced_q[cell_source] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrong_session_o <= 1'b0;
    end else begin
      wrong_session_o <= cell_pop && action_counted;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ))
  else $error("aln_csched_session: operation changed before it was taken");

  cell_is_voq_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid |-> header.unit == UnitVoqState)
  else $error("aln_csched_session: cell of type %0h on the VOQ-state input", header.unit);

  no_input_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !voq_state_ready_o)
  else $error("aln_csched_session: ready before the flow table was cleared");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
