// VOQ-state cells wait in a 64-cell queue and are checked against the
// session we own for their source. The check picks what the cell does (open
// a session, sync, re-announce, apply or drop). The entries of applied cells
// go to a window of two cells, from which each entry lane takes the oldest
// entry of its own flows every cycle. A session step is a barrier: it waits
// until the window is empty, goes out alone, and only then are the entries of
// its cell handed on. Sources that stay unreachable are closed from
// per-source timers between cells.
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
    output logic step_valid_o,
    output op_t step_o,
    output logic [EntryLanes-1:0] op_valid_o,
    output op_t [EntryLanes-1:0] op_o,
    output source_event_t resend_o,
    output logic wrong_session_o,
    output aln_credit_detail_t wrong_session_detail_o,
    output logic state_dropped_o,
    output aln_credit_detail_t state_dropped_detail_o,
    output logic report_valid_o,
    output source_t report_source_o,
    output aln_context_report_t report_o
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

  // Only the source and session of a dropped cell are read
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
      state_dropped_detail_o <= '0;
    end else begin
      resend_o.valid <= overflow && 32'(arriving_header.src_card) < Sources;
      resend_o.source <= source_t'(arriving_header.src_card);
      state_dropped_o <= overflow;
      state_dropped_detail_o <= cell_detail(arriving_header.src_card, arriving_header.session);
    end
  end

  // Session state per source
  aln_session_t [Sources-1:0] session_q;
  logic [Sources-1:0] known_q;
  logic [Sources-1:0] synced_q;
  logic [Sources-1:0] hold_done;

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

  // Window
  // Slot 0 holds the older cell. A lane takes the first pending entry of its
  // flows from slot 0, or from slot 1 once slot 0 has none left for it, so
  // the entries of one flow leave in arrival order. Entries for ports we do
  // not have are never marked pending.
  localparam int unsigned Slots = 2;

  typedef logic [EntriesPerCell-1:0] entry_bits_t;

  typedef struct packed {
    source_t                                      source;
    aln_session_t                                 session;
    logic                                         blocked;
    entry_bits_t                                  pending;
    logic [EntriesPerCell-1:0][EntryLaneBits-1:0] lane;
    aln_voq_state_entry_t [EntriesPerCell-1:0]    entries;
  } slot_t;

  slot_t [Slots-1:0] slot_q;
  entry_bits_t [Slots-1:0] taken;
  entry_bits_t [Slots-1:0] left;
  logic [EntryLanes-1:0] lane_found;
  logic [EntryLanes-1:0] lane_slot;
  logic [EntryLanes-1:0][$clog2(EntriesPerCell)-1:0] lane_index;

  for (genvar lane = 0; lane < EntryLanes; lane++) begin : g_pick
    logic [Slots*EntriesPerCell-1:0] candidates;
    // The index is enough, the one-hot form is left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Slots*EntriesPerCell-1:0] first;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [$clog2(Slots*EntriesPerCell)-1:0] first_index;

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      for (genvar entry = 0; entry < EntriesPerCell; entry++) begin : g_entry
        assign candidates[slot*EntriesPerCell+entry] = slot_q[slot].pending[entry] &&
            !slot_q[slot].blocked && slot_q[slot].lane[entry] == lane_t'(lane);
      end
    end

    aln_ffs #(
        .Width(Slots * EntriesPerCell)
    ) u_first (
        .vec_i   (candidates),
        .valid_o (lane_found[lane]),
        .index_o (first_index),
        .onehot_o(first)
    );

    assign lane_slot[lane] = first_index >= ($clog2(Slots * EntriesPerCell))'(EntriesPerCell);
    assign lane_index[lane] = lane_slot[lane] ? ($clog2(
        EntriesPerCell
    ))'(first_index - ($clog2(
        Slots * EntriesPerCell
    ))'(EntriesPerCell)) : ($clog2(
        EntriesPerCell
    ))'(first_index);

    always_comb begin
      op_o[lane] = '0;
      op_o[lane].kind = OpEntry;
      op_o[lane].flow = flow_of(slot_q[lane_slot[lane]].source,
                                slot_q[lane_slot[lane]].entries[lane_index[lane]]);
      op_o[lane].session = slot_q[lane_slot[lane]].session;
      op_o[lane].level = slot_q[lane_slot[lane]].entries[lane_index[lane]].level;
      op_o[lane].need = slot_q[lane_slot[lane]].entries[lane_index[lane]].need;
      op_o[lane].stamp = slot_q[lane_slot[lane]].entries[lane_index[lane]].stamp;
      op_o[lane].received = slot_q[lane_slot[lane]].entries[lane_index[lane]].received;
      op_o[lane].returned = slot_q[lane_slot[lane]].entries[lane_index[lane]].returned_bytes;
    end

    assign op_valid_o[lane] = lane_found[lane];
  end

  always_comb begin
    taken = '0;
    for (int lane = 0; lane < EntryLanes; lane++) begin
      if (lane_found[lane]) taken[lane_slot[lane]][lane_index[lane]] = 1'b1;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      left[slot] = slot_q[slot].pending & ~taken[slot];
    end
  end

  // Loading
  // A cell with a session step, and a lost timer, enter only an empty window,
  // and the step goes out in the next cycle ahead of the cell's entries.
  logic step_pending_q;
  op_kind_e step_kind_q;
  aln_session_t step_session_q;
  logic step_answer_q;
  source_t step_source_q;
  logic window_empty;
  logic slot_free;
  logic cell_needs_step;
  logic cell_has_entries;

  assign window_empty = left[0] == '0 && left[1] == '0;
  assign slot_free = left[0] == '0 || left[1] == '0;
  assign cell_needs_step = action == ActionSession;
  assign cell_has_entries = action_entries && cell_entries != '0;
  assign timer_take = init_done_i && !step_pending_q && window_empty && timer_valid;
  assign cell_pop = init_done_i && !step_pending_q && !timer_valid && cell_valid &&
      (cell_needs_step ? window_empty : slot_free);

  // A lost source is closed with the next number, so that the reorder unit
  // refuses any late data of the old session
  aln_session_t timer_session;

  assign timer_session = session_q[timer_source] + 1'b1;

  // The cell as it enters the window
  slot_t arriving;

  always_comb begin
    arriving = '0;
    arriving.source = cell_source;
    arriving.session = header.session;
    arriving.blocked = cell_needs_step;
    for (int index = 0; index < EntriesPerCell; index++) begin
      arriving.entries[index] = aln_voq_state_entry_t'(head_cell[index+1]);
      arriving.lane[index] = lane_of(flow_of(cell_source, arriving.entries[index]));
      arriving.pending[index] = cell_has_entries && 32'(index) < 32'(cell_entries) &&
          32'(arriving.entries[index].port) < NumPorts;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      step_pending_q <= 1'b0;
      step_kind_q <= OpAnnounce;
      step_session_q <= '0;
      step_answer_q <= 1'b0;
      step_source_q <= '0;
    end else begin
      // Hand over, move up and load into the first free slot
      if (left[0] != '0) begin
        slot_q[0].pending <= left[0];
        slot_q[1].pending <= left[1];
        if (cell_pop) slot_q[1] <= arriving;
      end else if (left[1] != '0) begin
        slot_q[0] <= slot_q[1];
        slot_q[0].pending <= left[1];
        slot_q[1].pending <= '0;
        if (cell_pop) slot_q[1] <= arriving;
      end else begin
        slot_q[0].pending <= '0;
        slot_q[1].pending <= '0;
        if (cell_pop) slot_q[0] <= arriving;
      end

      // The step goes out, then its cell's entries
      if (step_pending_q) begin
        step_pending_q <= 1'b0;
        slot_q[0].blocked <= 1'b0;
        slot_q[1].blocked <= 1'b0;
      end

      if (timer_take) begin
        step_pending_q <= 1'b1;
        step_kind_q <= OpLost;
        step_session_q <= timer_session;
        step_answer_q <= 1'b0;
        step_source_q <= timer_source;
      end else if (cell_pop && cell_needs_step) begin
        step_pending_q <= 1'b1;
        step_kind_q <= action_kind;
        step_session_q <= action_session;
        step_answer_q <= action_answer;
        step_source_q <= cell_source;
      end
    end
  end

  assign step_valid_o = step_pending_q;

  always_comb begin
    step_o = '0;
    step_o.kind = step_kind_q;
    step_o.flow.source = step_source_q;
    step_o.session = step_session_q;
    step_o.answer = step_answer_q;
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

  // Context report
  // Only a cell applied in our session from a synchronized source carries a
  // report we can use, never one that opens, synchronizes or is dropped. It
  // sits in the spare bytes of the cell's last word.
  logic [LenWordsBits-1:0] last_word;

  assign last_word = (header.len_words > LenWordsBits'(CellWords) ||
                      header.len_words == '0) ? LenWordsBits'(CellWords - 1) :
      header.len_words - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_o  <= 1'b0;
      report_source_o <= '0;
      report_o        <= '0;
    end else begin
      report_valid_o  <= cell_pop && action == ActionApply;
      report_source_o <= cell_source;
      report_o        <= aln_context_report_t'(head_cell[last_word][$bits(aln_context_report_t)-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrong_session_o <= 1'b0;
      wrong_session_detail_o <= '0;
    end else begin
      wrong_session_o <= cell_pop && action_counted;
      wrong_session_detail_o <= cell_detail(header.src_card, header.session);
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  cell_is_voq_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid |-> header.unit == UnitVoqState)
  else $error("aln_csched_session: cell of type %0h on the VOQ-state input", header.unit);

  step_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_o |-> op_valid_o == '0)
  else $error("aln_csched_session: entries handed on beside a session step");

  window_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_q[1].pending != '0 |-> slot_q[0].pending != '0)
  else $error("aln_csched_session: newer cell in the window ahead of an older one");

  no_input_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !voq_state_ready_o)
  else $error("aln_csched_session: ready before the flow table was cleared");

  report_from_applied_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_pop && action == ActionApply |-> !flags.fresh && cell_known && cell_synced &&
      header.session == cell_session)
  else $error("aln_csched_session: context report taken from a cell that was not applied");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
