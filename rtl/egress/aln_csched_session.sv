// VOQ-state cells wait in a 64-cell queue and are checked against the
// session we own for their source. The check picks what the cell does (open
// a session, sync, re-announce, apply or drop), and we hand the entry path
// one operation a cycle: at most one session step, then the entries. A
// session step is a single operation, so a cell of n entries takes at most
// n + 1 cycles whatever its session does. Sources that stay unreachable are
// closed from per-source timers between cells.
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
    output source_event_t resend_o,
    output logic wrong_session_o,
    output logic state_dropped_o
);

  localparam int unsigned EntriesPerCell = VoqStateEntriesPerCell;
  localparam int unsigned EntryCountBits = $clog2(EntriesPerCell + 1);
  localparam int unsigned LostBits = $bits(regs_i.source_lost_timeout);
  localparam int unsigned HoldBits = $bits(regs_i.reorder_timeout);
  localparam int unsigned QueueCells = 64;

  // A session this far ahead of the source's own can be adopted by it
  localparam int unsigned AdoptAhead = 7;

  typedef enum logic [1:0] {
    ActionDrop,
    ActionApply,
    ActionSession
  } action_e;

  // Input queue
  // A cell that finds the queue full is dropped here rather than refused,
  // so the merge never waits for us. Its source is asked to send the state
  // of all its backlogged VOQs again.
  logic cell_valid;
  logic cell_pop;
  aln_cell_t head_cell;
  logic queue_ready;
  // Occupancy is only of interest to a waveform viewer
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueCells+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  aln_csched_cells #(
      .Depth(QueueCells)
  ) u_cells (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (voq_state_valid_i && init_done_i && queue_ready),
      .in_ready_o (queue_ready),
      .in_cell_i  (voq_state_cell_i),
      .out_valid_o(cell_valid),
      .out_ready_i(cell_pop),
      .out_cell_o (head_cell),
      .count_o    (queue_count)
  );

  assign voq_state_ready_o = init_done_i;

  // Only the source of a dropped cell is read
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t arriving_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic overflow;

  assign arriving_header = cell_header(voq_state_cell_i[0]);
  assign overflow = voq_state_valid_i && init_done_i && !queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_o <= '0;
      state_dropped_o <= 1'b0;
    end else begin
      resend_o.valid  <= overflow && 32'(arriving_header.src_card) < Sources;
      resend_o.source <= source_t'(arriving_header.src_card);
      state_dropped_o <= overflow;
    end
  end

  // Session state per source
  aln_session_t [Sources-1:0] session_q;
  logic [Sources-1:0] known_q;
  logic [Sources-1:0] synced_q;
  logic [Sources-1:0] hold_done;

  // Sequencer state
  logic control_pending_q;
  op_kind_e control_kind_q;
  aln_session_t control_session_q;
  logic control_answer_q;
  source_t source_q;
  aln_voq_state_entry_t [EntriesPerCell-1:0] entries_q;
  logic [EntryCountBits-1:0] entries_left_q;

  logic last_op;
  logic busy;
  logic load;
  logic entry_skip;
  logic advance;

  // Header of the cell at the queue head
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
  logic cell_hold_done;
  aln_session_t cell_session;
  aln_session_t session_ahead;
  logic adoptable;

  assign header = cell_header(head_cell[0]);
  assign flags = aln_voq_state_flags_t'(head_cell[0][WordBits-1-:32]);
  assign cell_source = source_t'(header.src_card);
  assign source_in_range = 32'(header.src_card) < Sources;
  assign cell_entries = (flags.num_entries > 8'(EntriesPerCell)) ?
      EntryCountBits'(EntriesPerCell) : EntryCountBits'(flags.num_entries);
  assign cell_known = known_q[cell_source];
  assign cell_synced = synced_q[cell_source];
  assign cell_hold_done = hold_done[cell_source];
  assign cell_session = session_q[cell_source];
  assign session_ahead = cell_session - header.session;
  assign adoptable = session_ahead != '0 && 32'(session_ahead) <= AdoptAhead;

  // What the cell does
  // Entries of fresh cells are from before the source adopted anything, so
  // only the flag counts. While the hold-off since the last opening runs,
  // a fresh cell from a synchronized source is a late one and is dropped.
  action_e action;
  op_kind_e action_kind;
  aln_session_t action_session;
  logic action_answer;
  logic action_entries;
  logic action_syncs;
  logic action_opens;
  logic action_counted;

  always_comb begin
    action = ActionDrop;
    action_kind = OpAnnounce;
    action_session = cell_session;
    action_answer = 1'b0;
    action_entries = 1'b0;
    action_syncs = 1'b0;
    action_opens = 1'b0;
    action_counted = 1'b0;

    if (!source_in_range) begin
      action_counted = 1'b1;
    end else if (flags.fresh) begin
      action_answer = 1'b1;
      if (!cell_known) begin
        action = ActionSession;
        action_opens = 1'b1;
        action_session = aln_session_t'(1);
      end else if (!cell_synced) begin
        action = ActionSession;
      end else if (cell_hold_done) begin
        action = ActionSession;
        action_opens = 1'b1;
        action_session = cell_session + 1'b1;
      end else begin
        action_counted = 1'b1;
      end
    end else if (!cell_known) begin
      // After our reset we learn the source's session and open the next one
      action = ActionSession;
      action_opens = 1'b1;
      action_session = header.session + 1'b1;
    end else if (header.session == cell_session) begin
      action_entries = 1'b1;
      if (cell_synced) begin
        action = ActionApply;
      end else begin
        action = ActionSession;
        action_kind = OpSync;
        action_syncs = 1'b1;
      end
    end else if (adoptable) begin
      // The source has not adopted our session yet, so it is told again
      action_counted = 1'b1;
      if (!cell_synced) action = ActionSession;
    end else if (cell_hold_done) begin
      // The source can never adopt our number, so we move to one it can
      action = ActionSession;
      action_opens = 1'b1;
      action_session = header.session + 1'b1;
    end else begin
      action_counted = 1'b1;
    end

    if (action_opens) action_kind = OpOpen;
  end

  // Per-source timers
  logic [Sources-1:0][LostBits-1:0] lost_count_q;
  logic [Sources-1:0] lost_pending_q;
  logic [Sources-1:0][HoldBits-1:0] hold_count_q;
  logic timer_take;
  logic timer_valid;
  logic [Sources-1:0] timer_grant;
  source_t timer_source;
  logic session_started;
  source_t started_source;

  assign session_started = timer_take || (cell_pop && action_opens);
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

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lost_count_q[source]   <= '0;
        lost_pending_q[source] <= 1'b0;
        hold_count_q[source]   <= '0;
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
      end
    end
  end

  aln_rr_arb #(
      .NumReq(Sources)
  ) u_timer_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lost_pending_q),
      .advance_i    (timer_take),
      .grant_valid_o(timer_valid),
      .grant_o      (timer_grant),
      .grant_index_o(timer_source)
  );

  // Sequencer
  // A new job is loaded in the cycle the previous one hands over its last
  // operation, so cells follow each other without a bubble. Entries for
  // ports we do not have are stepped over without an operation.
  assign busy = control_pending_q || entries_left_q != '0;
  assign entry_skip = !control_pending_q && 32'(entries_q[0].port) >= NumPorts;
  assign op_valid_o = busy && !entry_skip;
  assign advance = busy && (op_ready_i || entry_skip);
  assign last_op = advance &&
      ((control_pending_q && entries_left_q == '0) ||
       (!control_pending_q && entries_left_q == EntryCountBits'(1)));
  assign load = init_done_i && (!busy || last_op);
  assign timer_take = load && timer_valid;
  assign cell_pop = load && !timer_valid && cell_valid;

  // A lost source is closed with the next number, so that the reorder unit
  // refuses any late data of the old session
  aln_session_t timer_session;

  assign timer_session = session_q[timer_source] + 1'b1;

  always_comb begin
    op_o = '0;
    op_o.flow.source = source_q;
    op_o.session = control_session_q;
    op_o.answer = control_answer_q;
    if (control_pending_q) begin
      op_o.kind = control_kind_q;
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
      source_q <= '0;
      entries_q <= '0;
      entries_left_q <= '0;
    end else begin
      // Hand over one operation
      if (advance) begin
        if (control_pending_q) begin
          control_pending_q <= 1'b0;
        end else begin
          entries_q <= entries_q >> $bits(aln_voq_state_entry_t);
          entries_left_q <= entries_left_q - 1'b1;
        end
      end

      // Load the next job
      if (timer_take) begin
        control_pending_q <= 1'b1;
        control_kind_q <= OpLost;
        control_session_q <= timer_session;
        control_answer_q <= 1'b0;
        source_q <= timer_source;
        entries_left_q <= '0;
      end else if (cell_pop) begin
        control_pending_q <= action == ActionSession;
        control_kind_q <= action_kind;
        control_session_q <= action_session;
        control_answer_q <= action_answer;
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
      known_q[timer_source]   <= 1'b0;
      synced_q[timer_source]  <= 1'b0;
    end else if (cell_pop && action == ActionSession) begin
      if (action_opens) begin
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
