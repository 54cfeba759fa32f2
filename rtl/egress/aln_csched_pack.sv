// Credit cells per source card. Grants queue as credit entries in a per-source
// region of one RAM, and a source gets a cell when it has a session to
// announce, when a cell's worth of entries waits, when its oldest entry has
// waited the packing timer, or when the refresh interval has passed since
// its last cell. One builder assembles a cell a time, one entry a cycle, and
// every cell carries the session, the answer flag until the source is
// synchronized, and the window row of the source's eight contexts as we last
// heard it from the reorder unit.
module aln_csched_pack
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the card id and the packing timers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input credit_push_t push_i,
    input pack_control_t control_i,
    input source_event_t resend_i,
    input aln_rob_window_t window_i,
    output logic [Sources-1:0] queue_room_o,
    output logic credit_valid_o,
    input logic credit_ready_i,
    output aln_cell_t credit_cell_o
);

  localparam int unsigned QueueDepth = 64;
  localparam int unsigned SlotBits = $clog2(QueueDepth);
  localparam int unsigned CountBits = SlotBits + 1;
  localparam int unsigned EntriesPerCell = CreditEntriesPerCell;
  localparam int unsigned EntriesPerWord = WordBits / CreditEntryBits;
  localparam int unsigned FirstEntryWord = 2;
  localparam int unsigned EntryIndexBits = $clog2(EntriesPerCell);
  localparam int unsigned LaneBits = $clog2(EntriesPerWord);
  localparam int unsigned TimerBits = 16;
  localparam int unsigned WindowEntryBits = $bits(aln_window_entry_t);

  // Window reports for a source are ignored for this many cycles after its
  // session opens or closes. Reports the reorder unit produced before it saw
  // the flush still belong to the old session, and its pipeline is far
  // shorter than this.
  localparam int unsigned GuardCycles = 63;
  localparam int unsigned GuardBits = $clog2(GuardCycles + 1);

  // Fixed payload: flags word part (4 bytes) and window row (16 bytes)
  localparam int unsigned FixedPayloadBytes = 20;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [TimerBits-1:0] timer_t;
  typedef logic [$clog2(Sources*QueueDepth)-1:0] queue_addr_t;

  typedef enum logic [1:0] {
    BuildIdle,
    BuildRead,
    BuildWait,
    BuildDone
  } build_state_e;

  // Per-source state
  slot_t [Sources-1:0] head_q;
  count_t [Sources-1:0] count_q;
  timer_t [Sources-1:0] age_q;
  timer_t [Sources-1:0] since_q;
  logic [Sources-1:0] announce_q;
  logic [Sources-1:0] answer_q;
  logic [Sources-1:0] resend_q;
  logic resend_token_q;
  logic [Sources-1:0] resend_due;
  logic [Sources-1:0] active_q;
  aln_session_t [Sources-1:0] session_q;
  logic [Sources-1:0][GuardBits-1:0] guard_q;
  logic [Sources-1:0][NumClasses-1:0] window_valid_q;

  // Builder state
  build_state_e build_state_q;
  source_t build_source_q;
  slot_t read_slot_q;
  count_t reads_left_q;
  logic entry_arriving_q;
  logic [EntryIndexBits-1:0] entry_index_q;
  logic window_arriving_q;
  logic [NumClasses-1:0] window_valid_seen_q;
  aln_cell_t build_q;
  logic out_valid_q;
  aln_cell_t out_cell_q;

  logic start;
  logic move;
  source_t start_source;
  count_t start_count;
  logic abort;
  logic flush_any;

  assign flush_any = control_i.valid && (control_i.kind == PackOpen || control_i.kind == PackLost);
  assign abort = flush_any && control_i.source == build_source_q && build_state_q != BuildIdle;

  // Window rows
  source_t window_source;
  logic window_accept;
  aln_ctx_seq_t [NumClasses-1:0] window_read;

  assign window_source = source_t'(window_i.ctx.card);
  assign window_accept = window_i.valid && 32'(window_i.ctx.card) < Sources &&
      guard_q[window_source] == '0 &&
      !(flush_any && control_i.source == window_source);

  for (genvar tclass = 0; tclass < NumClasses; tclass++) begin : g_window
    aln_ram_1r1w #(
        .Depth (Sources),
        .data_t(aln_ctx_seq_t)
    ) u_window (
        .clk_i    (clk_i),
        .wr_en_i  (window_accept && 32'(window_i.ctx.tclass) == tclass),
        .wr_addr_i(window_source),
        .wr_data_i(window_i.receive_point),
        .rd_en_i  (start),
        .rd_addr_i(start_source),
        .rd_data_o(window_read[tclass])
    );
  end

  // Entry queues
  queue_addr_t push_addr;
  queue_addr_t read_addr;
  aln_credit_entry_t queue_read;

  assign push_addr = {push_i.source, head_q[push_i.source] + slot_t'(count_q[push_i.source])};
  assign read_addr = {build_source_q, read_slot_q};

  aln_ram_1r1w #(
      .Depth (Sources * QueueDepth),
      .data_t(aln_credit_entry_t)
  ) u_queue (
      .clk_i    (clk_i),
      .wr_en_i  (push_i.valid),
      .wr_addr_i(push_addr),
      .wr_data_i(push_i.entry),
      .rd_en_i  (build_state_q == BuildRead),
      .rd_addr_i(read_addr),
      .rd_data_o(queue_read)
  );

  // Resend requests
  // One resend request goes out per refresh interval over all sources,
  // because each can bring back up to 128 entries and several at once would
  // feed the overflow they answer. Requests that have to wait are kept.
  timer_t resend_epoch_q;
  logic   resend_epoch_end;

  assign resend_epoch_end = resend_epoch_q >= regs_i.credit_refresh;
  assign resend_due = resend_token_q ? resend_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_epoch_q <= '0;
      resend_token_q <= 1'b1;
    end else begin
      if (resend_epoch_end) begin
        resend_epoch_q <= '0;
      end else begin
        resend_epoch_q <= resend_epoch_q + 1'b1;
      end
      if (resend_epoch_end) begin
        resend_token_q <= 1'b1;
      end else if (start && resend_due[start_source]) begin
        resend_token_q <= 1'b0;
      end
    end
  end

  // Source choice
  // Announcements go ahead of everything else. The request vectors are one
  // cycle old, which is safe because a build takes at least three cycles.
  logic [Sources-1:0] want_announce_q;
  logic [Sources-1:0] want_other_q;
  logic [Sources-1:0] request;
  logic request_valid;
  logic [Sources-1:0] request_grant;

  for (genvar source = 0; source < Sources; source++) begin : g_want
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        want_announce_q[source] <= 1'b0;
        want_other_q[source] <= 1'b0;
      end else begin
        want_announce_q[source] <= active_q[source] && (announce_q[source] || resend_due[source]);
        want_other_q[source] <= active_q[source] &&
            (count_q[source] >= count_t'(EntriesPerCell) ||
             (count_q[source] != '0 && age_q[source] >= regs_i.credit_pack_timer) ||
             since_q[source] >= regs_i.credit_refresh);
      end
    end
  end

  assign request = ((want_announce_q != '0) ? want_announce_q : want_other_q) & active_q;

  aln_rr_arb #(
      .NumReq(Sources)
  ) u_source_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request),
      .advance_i    (start),
      .grant_valid_o(request_valid),
      .grant_o      (request_grant),
      .grant_index_o(start_source)
  );

  assign start = build_state_q == BuildIdle && request_valid && !flush_any;
  assign start_count = (count_q[start_source] > count_t'(EntriesPerCell)) ?
      count_t'(EntriesPerCell) : count_q[start_source];

  // Per-source updates
  for (genvar source = 0; source < Sources; source++) begin : g_source
    logic   push_here;
    logic   start_here;
    logic   control_here;
    logic   flush_here;
    logic   window_here;
    logic   resend_here;
    count_t count_next;

    assign push_here = push_i.valid && push_i.source == source_t'(source);
    assign start_here = start && request_grant[source];
    assign control_here = control_i.valid && control_i.source == source_t'(source);
    assign flush_here = control_here && (control_i.kind == PackOpen || control_i.kind == PackLost);
    assign window_here = window_accept && window_source == source_t'(source);
    assign resend_here = resend_i.valid && resend_i.source == source_t'(source) && active_q[source];
    assign count_next = count_q[source] + count_t'(push_here) -
        (start_here ? start_count : count_t'(0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[source] <= '0;
        count_q[source] <= '0;
        age_q[source] <= '0;
        since_q[source] <= '0;
        announce_q[source] <= 1'b0;
        answer_q[source] <= 1'b0;
        resend_q[source] <= 1'b0;
        active_q[source] <= 1'b0;
        session_q[source] <= '0;
        guard_q[source] <= '0;
        window_valid_q[source] <= '0;
      end else begin
        // Queue and packing timer
        if (flush_here) begin
          head_q[source]  <= '0;
          count_q[source] <= '0;
          age_q[source]   <= '0;
        end else begin
          count_q[source] <= count_next;
          if (start_here) begin
            head_q[source] <= head_q[source] + slot_t'(start_count);
          end
          if (count_next == '0 || start_here) begin
            age_q[source] <= '0;
          end else if (age_q[source] != '1) begin
            age_q[source] <= age_q[source] + 1'b1;
          end
        end

        // Refresh timer and window rows
        if (start_here || flush_here) begin
          since_q[source] <= '0;
        end else if (since_q[source] != '1) begin
          since_q[source] <= since_q[source] + 1'b1;
        end
        if (window_here) begin
          window_valid_q[source][window_i.ctx.tclass] <= 1'b1;
        end
        if (flush_here) begin
          guard_q[source] <= GuardBits'(GuardCycles);
          window_valid_q[source] <= '0;
        end else if (guard_q[source] != '0) begin
          guard_q[source] <= guard_q[source] - 1'b1;
        end

        // Session and announcements
        // The answer flag stays on every cell until the source is
        // synchronized, so a lost answer is repeated by the refresh.
        if (start_here) begin
          announce_q[source] <= 1'b0;
        end

        // Resend requests
        if (flush_here) begin
          resend_q[source] <= 1'b0;
        end else if (resend_here) begin
          resend_q[source] <= 1'b1;
        end else if (start_here && resend_due[source]) begin
          resend_q[source] <= 1'b0;
        end
        if (control_here) begin
          unique case (control_i.kind)
            PackOpen: begin
              active_q[source]   <= 1'b1;
              session_q[source]  <= control_i.session;
              announce_q[source] <= 1'b1;
              answer_q[source]   <= control_i.answer;
            end
            PackLost: begin
              active_q[source]   <= 1'b0;
              announce_q[source] <= 1'b0;
              answer_q[source]   <= 1'b0;
            end
            PackSync: begin
              answer_q[source] <= 1'b0;
            end
            default: begin
              announce_q[source] <= 1'b1;
              answer_q[source]   <= control_i.answer || answer_q[source];
            end
          endcase
        end
      end
    end
  end

  assign queue_room_o = queue_room(count_q);

  function automatic logic [Sources-1:0] queue_room(count_t [Sources-1:0] counts);
    logic [Sources-1:0] room;
    for (int source = 0; source < Sources; source++) begin
      room[source] = counts[source] < count_t'(QueueDepth);
    end
    return room;
  endfunction

  // Cell header of a new build
  aln_cell_t start_cell;

  always_comb begin
    aln_cell_hdr_t header;
    aln_ctrl_cell_flags_t flags;
    logic [7:0] payload_bytes;
    payload_bytes = 8'(FixedPayloadBytes) + 8'(start_count << 2);
    header = '0;
    header.unit = UnitCredit;
    header.len_words = cell_words(payload_bytes);
    header.session = session_q[start_source];
    header.src_card = regs_i.card_id;
    header.dst_card = aln_card_t'(start_source);
    header.payload_bytes = payload_bytes;
    flags = '0;
    flags.num_entries = 8'(start_count);
    flags.session_answer = answer_q[start_source];
    flags.resend = resend_due[start_source];
    start_cell = '0;
    start_cell[0] = {flags, header};
  end

  // Builder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_state_q <= BuildIdle;
      build_source_q <= '0;
      read_slot_q <= '0;
      reads_left_q <= '0;
      entry_arriving_q <= 1'b0;
      entry_index_q <= '0;
      window_arriving_q <= 1'b0;
      window_valid_seen_q <= '0;
      build_q <= '0;
      out_valid_q <= 1'b0;
      out_cell_q <= '0;
    end else begin
      entry_arriving_q  <= build_state_q == BuildRead;
      window_arriving_q <= start;

      // Arriving window row and entries
      if (window_arriving_q) begin
        for (int tclass = 0; tclass < NumClasses; tclass++) begin
          build_q[1][tclass*WindowEntryBits+:WindowEntryBits] <= aln_window_entry_t'{
              valid: window_valid_seen_q[tclass],
              reserved: 1'b0,
              receive_point: window_read[tclass]
          };
        end
      end
      if (entry_arriving_q) begin
        build_q[FirstEntryWord+32'(entry_index_q>>LaneBits)]
            [32'(entry_index_q[LaneBits-1:0])*CreditEntryBits+:CreditEntryBits] <= queue_read;
        entry_index_q <= entry_index_q + 1'b1;
      end

      // Steps
      unique case (build_state_q)
        BuildIdle: begin
          if (start) begin
            build_q <= start_cell;
            build_source_q <= start_source;
            read_slot_q <= head_q[start_source];
            reads_left_q <= start_count;
            entry_index_q <= '0;
            window_valid_seen_q <= window_valid_q[start_source];
            build_state_q <= (start_count != '0) ? BuildRead : BuildWait;
          end
        end
        BuildRead: begin
          read_slot_q  <= read_slot_q + 1'b1;
          reads_left_q <= reads_left_q - 1'b1;
          if (reads_left_q == count_t'(1)) build_state_q <= BuildWait;
        end
        BuildWait: build_state_q <= BuildDone;
        default:   if (move) build_state_q <= BuildIdle;
      endcase

      if (abort) begin
        build_state_q <= BuildIdle;
      end

      // Output register
      if (move) begin
        out_valid_q <= 1'b1;
        out_cell_q  <= build_q;
      end else if (credit_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign move = build_state_q == BuildDone && !abort && (!out_valid_q || credit_ready_i);
  assign credit_valid_o = out_valid_q;
  assign credit_cell_o = out_cell_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  no_push_into_full_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i.valid |-> count_q[push_i.source] < count_t'(QueueDepth))
  else $error("aln_csched_pack: credit queue of source %0d overflows", push_i.source);

  push_only_to_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i.valid |-> active_q[push_i.source])
  else $error("aln_csched_pack: credit entry for source %0d without a session", push_i.source);

  credit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid_o && !credit_ready_i |=> credit_valid_o && $stable(
      credit_cell_o
  ))
  else $error("aln_csched_pack: credit cell changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
