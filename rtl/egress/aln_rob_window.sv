// Reorder state of one context bank.
// Every insert, release, timeout and skip of the bank's contexts goes
// through one read-modify-write stage (B1) on the context word (E and the
// present, EOP and SOP rows), then through the readiness search, and ends in
// the owner stage (B4), which alone decides ready-list membership. Operations
// reach the owner in the order they changed the word, so a release and an
// insert on one context in consecutive cycles are both seen. A word whose
// source opened a new session reads as empty at B1 and is written back so.
module aln_rob_window
  import aln_pkg::*;
  import aln_rob_pkg::*;
#(
    parameter rob_bank_t Bank = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [8:0] window_cells_i,
    input rob_wait_t now_i,
    input rob_generation_t [NumCards-1:0] generation_i,
    input logic renew_valid_i,
    input logic [CardIndexBits-1:0] renew_card_i,
    output logic init_done_o,

    // B0
    input rob_insert_t [1:0] insert_i,
    input aln_session_t [1:0] insert_session_i,
    input rob_op_t op_i,

    // B1, and the pointers of B1's cells at B2
    input rob_pointer_t [1:0] alloc_pointer_i,
    input logic [1:0] alloc_valid_i,
    output logic [1:0] accept_o,
    output aln_rob_cell_e [1:0] cell_event_o,
    output rob_entry_t cell_entry_o,
    output aln_drop_detail_t [1:0] cell_detail_o,
    output logic window_valid_o,
    output rob_entry_t window_entry_o,
    output aln_ctx_seq_t window_point_o,

    // B2
    output logic drop_valid_o,
    output rob_drop_t drop_o,

    // Pointer reads, even slot then odd slot
    input logic [1:0] pointer_read_i,
    input logic [1:0][EntryBits+SlotBits-2:0] pointer_address_i,
    output rob_pointer_t [1:0] pointer_data_o,

    // Ready list
    output logic ready_valid_o,
    output rob_ready_t ready_o,
    output logic ready_held_o,
    output rob_wait_t ready_stamp_o,
    input logic ready_pop_i,

    // Owner stage
    output logic owner_op_valid_o,
    output rob_owner_op_t owner_op_o,
    input logic owner_room_i,
    output logic restart_o,
    output rob_entry_t restart_entry_o,
    output logic timeout_o,
    output logic packet_lost_o,
    output logic tail_discard_o,
    output aln_timeout_detail_t timeout_detail_o,
    output logic timeout_done_o,
    input logic armed_i,
    output logic [BankContexts-1:0] listed_o,
    output logic [BankContexts-1:0] nonempty_o
);

  localparam int unsigned PairBits = EntryBits + SlotBits - 1;

  // Initialization sweep
  logic init_q;
  rob_entry_t init_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      init_entry_q <= '0;
    end else if (init_q) begin
      init_entry_q <= init_entry_q + 1'b1;
      if (init_entry_q == rob_entry_t'(BankContexts - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // B0: operation select
  logic b0_valid;
  rob_op_e b0_kind;
  rob_entry_t b0_entry;
  rob_span_t b0_span;
  rob_row_t b0_mask;

  always_comb begin
    b0_valid = op_i.valid || insert_i[0].valid || insert_i[1].valid;
    b0_kind  = op_i.valid ? op_i.kind : OpInsert;
    b0_entry = op_i.valid ? op_i.entry : insert_i[0].valid ? insert_i[0].entry : insert_i[1].entry;
    b0_span  = rob_span_t'(op_i.to - op_i.from);
    b0_mask  = '0;
    for (int slot = 0; slot < WindowSlots; slot++) begin
      b0_mask[slot] = rob_span_t'(slot) < b0_span;
    end
    b0_mask = rob_row_t'({b0_mask, b0_mask} >> (WindowSlots - 32'(op_i.from[SlotBits-1:0])));
  end

  // B1 registers
  logic b1_valid_q;
  rob_op_e b1_kind_q;
  rob_entry_t b1_entry_q;
  rob_insert_t [1:0] b1_insert_q;
  aln_session_t [1:0] b1_session_q;
  rob_op_t b1_op_q;
  rob_row_t b1_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q   <= 1'b0;
      b1_kind_q    <= OpNone;
      b1_entry_q   <= '0;
      b1_insert_q  <= '0;
      b1_session_q <= '0;
      b1_op_q      <= '0;
      b1_mask_q    <= '0;
    end else begin
      b1_valid_q   <= b0_valid;
      b1_kind_q    <= b0_valid ? b0_kind : OpNone;
      b1_entry_q   <= b0_entry;
      b1_insert_q  <= insert_i;
      b1_session_q <= insert_session_i;
      b1_op_q      <= op_i;
      b1_mask_q    <= b0_mask;
    end
  end

  // Context words
  rob_ctx_state_t ram_state;
  rob_ctx_state_t state;
  rob_ctx_state_t next_state;
  logic write;
  logic write_q;
  rob_entry_t write_entry_q;
  rob_ctx_state_t write_state_q;

  aln_ram_1r1w #(
      .Depth (BankContexts),
      .data_t(rob_ctx_state_t)
  ) u_state_ram (
      .clk_i    (clk_i),
      .wr_en_i  (write || init_q),
      .wr_addr_i(init_q ? init_entry_q : b1_entry_q),
      .wr_data_i(init_q ? '0 : next_state),
      .rd_en_i  (b0_valid),
      .rd_addr_i(b0_entry),
      .rd_data_o(ram_state)
  );

  // The word written last cycle is not yet in the read data
  rob_ctx_state_t stored;
  logic renewed;
  logic [BankContexts-1:0] renew_q;

  assign stored  = (write_q && write_entry_q == b1_entry_q) ? write_state_q : ram_state;
  assign renewed = b1_valid_q && renew_q[b1_entry_q];

  always_comb begin
    state = stored;
    if (renewed) begin
      state = '0;
      state.generation = generation_i[card_of(b1_entry_q)];
      state.version = stored.version + 1'b1;
    end
  end

  // B1: classify and update
  // Two inserts meet here only as a pair of one context with sequences of
  // different parity, so their slots and pointer RAMs differ.
  rob_slot_t [1:0] slot;
  rob_row_t [1:0] slot_bit;
  aln_ctx_seq_t [1:0] distance;
  logic [1:0] below;
  logic [1:0] in_window;
  logic [1:0] hit;
  logic [1:0] accept;
  logic applied;
  logic [8:0] window;
  rob_row_t dropped;

  assign window = (window_cells_i > 9'(WindowSlots)) ? 9'(WindowSlots) : window_cells_i;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      slot[lane] = b1_insert_q[lane].seq[SlotBits-1:0];
      slot_bit[lane] = rob_row_t'(1) << slot[lane];
      distance[lane] = b1_insert_q[lane].seq - state.receive_point;
      below[lane] = distance[lane][CtxSeqBits-1];
      in_window[lane] = !below[lane] && distance[lane] < aln_ctx_seq_t'(window);
      hit[lane] = (state.present & slot_bit[lane]) != '0;
    end
  end

  always_comb begin
    next_state = state;
    write = renewed;
    accept = '0;
    applied = 1'b0;
    dropped = '0;
    cell_event_o = {RobCellNone, RobCellNone};
    window_valid_o = 1'b0;
    unique case (b1_kind_q)
      OpInsert: begin
        for (int lane = 0; lane < 2; lane++) begin
          if (b1_insert_q[lane].valid) begin
            if (!b1_insert_q[lane].session_ok) begin
              cell_event_o[lane] = RobCellWrongSession;
            end else if (below[lane] || (in_window[lane] && hit[lane])) begin
              cell_event_o[lane] = RobCellDuplicate;
            end else if (!in_window[lane]) begin
              cell_event_o[lane] = RobCellOutOfWindow;
            end else begin
              accept[lane] = alloc_valid_i[lane];
              cell_event_o[lane] = RobCellAccepted;
            end
          end
          if (accept[lane]) begin
            write = 1'b1;
            next_state.present = next_state.present | slot_bit[lane];
            next_state.eop = next_state.eop | (b1_insert_q[lane].eop ? slot_bit[lane] : '0);
            next_state.sop = next_state.sop | (b1_insert_q[lane].sop ? slot_bit[lane] : '0);
            // A packet start at E ends the skipping of a lost packet's tail
            if (b1_insert_q[lane].sop && distance[lane] == '0) begin
              next_state.discard = 1'b0;
            end
          end
        end
        if (accept != '0) begin
          next_state.version = state.version + 1'b1;
        end
      end
      OpRelease, OpTimeout, OpSkip: begin
        if (b1_kind_q == OpRelease) begin
          applied = b1_op_q.generation == state.generation;
        end else begin
          applied = !b1_op_q.expired && b1_op_q.version == state.version;
        end
        if (applied) begin
          write = 1'b1;
          window_valid_o = 1'b1;
          dropped = state.present & b1_mask_q;
          next_state.present = state.present & ~b1_mask_q;
          next_state.eop = state.eop & ~b1_mask_q;
          next_state.sop = state.sop & ~b1_mask_q;
          next_state.receive_point = b1_op_q.to;
          next_state.version = state.version + 1'b1;
          next_state.discard = b1_op_q.flag;
        end
      end
      default: ;
    endcase
  end

  assign accept_o = accept;
  assign cell_entry_o = b1_entry_q;
  assign window_entry_o = b1_entry_q;
  assign window_point_o = next_state.receive_point;

  // Judged cell and the E it was judged against
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cell_detail_o[lane] = '{
          receive_point: state.receive_point,
          session: b1_session_q[lane],
          ctx_seq: b1_insert_q[lane].seq
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      write_entry_q <= '0;
    end else begin
      write_q       <= write;
      write_entry_q <= b1_entry_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      write_state_q <= next_state;
    end
  end

  // Renew flags, set for the source's contexts in this bank
  localparam int unsigned CardEntries = 1 << (ClassBits - RowBankBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renew_q <= '0;
    end else begin
      if (renewed) begin
        renew_q[b1_entry_q] <= 1'b0;
      end
      if (renew_valid_i) begin
        for (int index = 0; index < CardEntries; index++) begin
          renew_q[rob_entry_t'(32'(renew_card_i)*CardEntries+index)] <= 1'b1;
        end
      end
    end
  end

  // Slot pointers
  // The buffer's pointer for a cell accepted at B1 arrives registered, so the
  // write waits for it at B2. The release engine reads a slot pointer only for
  // a whole packet off the ready list or a drop job, which are later.
  for (genvar parity = 0; parity < 2; parity++) begin : g_pointers
    logic write_lane;
    logic pointer_write;
    logic [PairBits-1:0] write_address;
    logic pointer_write_q;
    logic write_lane_q;
    logic [PairBits-1:0] write_address_q;

    assign write_lane = accept[1] && slot[1][0] == parity[0];
    assign pointer_write = (accept[0] && slot[0][0] == parity[0]) || write_lane;
    assign write_address = {b1_entry_q, slot[write_lane][SlotBits-1:1]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pointer_write_q <= 1'b0;
        write_lane_q    <= 1'b0;
        write_address_q <= '0;
      end else begin
        pointer_write_q <= pointer_write;
        write_lane_q    <= write_lane;
        write_address_q <= write_address;
      end
    end

    aln_ram_1r1w #(
        .Depth (PointerDepth),
        .data_t(rob_pointer_t)
    ) u_pointer_ram (
        .clk_i    (clk_i),
        .wr_en_i  (pointer_write_q),
        .wr_addr_i(write_address_q),
        .wr_data_i(alloc_pointer_i[write_lane_q]),
        .rd_en_i  (pointer_read_i[parity]),
        .rd_addr_i(pointer_address_i[parity]),
        .rd_data_o(pointer_data_o[parity])
    );

`ifndef SYNTHESIS
    // Lint reads disable iff as a synchronous use of the reset, which it is not
    /* verilator lint_off SYNCASYNCNET */
    pointer_read_after_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pointer_read_i[parity] |->
        !(pointer_write_q && write_address_q == pointer_address_i[parity]) &&
        !(pointer_write && write_address == pointer_address_i[parity]))
    else $error("aln_rob_window: slot pointer read before its write");
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // B2 to B4 carry what the owner needs besides the readiness search
  typedef struct packed {
    logic            valid;
    rob_op_e         kind;
    rob_entry_t      entry;
    logic            done;
    logic            renewed;
    logic            was_discarding;
    rob_version_t    version;
    aln_ctx_seq_t    old_point;
    aln_ctx_seq_t    point;
    logic            discard;
    rob_generation_t generation;
  } owner_info_t;

  owner_info_t b1_info;
  owner_info_t b2_info_q;
  owner_info_t b3_info_q;
  owner_info_t b4_info_q;
  rob_ctx_state_t b2_state_q;

  assign b1_info = '{
          valid: b1_valid_q,
          kind: b1_kind_q,
          entry: b1_entry_q,
          done: accept != '0 || applied,
          renewed: renewed,
          was_discarding: state.discard,
          version: next_state.version,
          old_point: state.receive_point,
          point: next_state.receive_point,
          discard: next_state.discard,
          generation: next_state.generation
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_info_q    <= '0;
      b3_info_q    <= '0;
      b4_info_q    <= '0;
      drop_valid_o <= 1'b0;
      drop_o       <= '0;
    end else begin
      b2_info_q <= b1_info;
      b3_info_q <= b2_info_q;
      b4_info_q <= b3_info_q;
      drop_valid_o <= (b1_kind_q == OpTimeout || b1_kind_q == OpSkip) && !b1_op_q.expired;
      drop_o <= '{
          bank: Bank,
          entry: b1_entry_q,
          slots: dropped,
          generation: state.generation,
          moved: applied,
          from : state.receive_point,
          to: b1_op_q.to
      };
    end
  end

  always_ff @(posedge clk_i) begin
    b2_state_q <= next_state;
  end

  // B2 and B3: readiness search
  logic eval_ready;
  rob_span_t eval_cells;
  rob_span_t eval_skip;
  logic eval_nonempty;
  logic eval_tail_open;
  logic eval_head_tail;
  rob_span_t eval_run;
  logic eval_run_closes;

  aln_rob_ready u_ready (
      .clk_i         (clk_i),
      .present_i     (b2_state_q.present),
      .eop_i         (b2_state_q.eop),
      .sop_i         (b2_state_q.sop),
      .receive_slot_i(b2_state_q.receive_point[SlotBits-1:0]),
      .ready_o       (eval_ready),
      .cells_o       (eval_cells),
      .skip_o        (eval_skip),
      .nonempty_o    (eval_nonempty),
      .tail_open_o   (eval_tail_open),
      .head_tail_o   (eval_head_tail),
      .run_o         (eval_run),
      .run_closes_o  (eval_run_closes)
  );

  // B4: owner of ready-list membership
  logic [BankContexts-1:0] listed_q;
  logic [BankContexts-1:0] nonempty_q;
  logic [BankContexts-1:0] skipping_q;
  logic [BankContexts-1:0] stale_listed_q;
  logic [BankContexts-1:0] listed_d;
  logic [BankContexts-1:0] nonempty_d;
  logic [BankContexts-1:0] skipping_d;
  logic [BankContexts-1:0] stale_listed_d;
  logic push;
  rob_entry_t b4_entry;
  rob_wait_t since_q[BankContexts];
  logic restamp;

  assign b4_entry = b4_info_q.entry;

  always_comb begin
    logic listed;
    logic want_skip;
    listed_d = listed_q;
    nonempty_d = nonempty_q;
    skipping_d = skipping_q;
    stale_listed_d = stale_listed_q;
    push = 1'b0;
    restamp = 1'b0;
    owner_op_valid_o = 1'b0;
    owner_op_o = '{
        kind: OpSkip,
        entry: b4_entry,
        from : b4_info_q.point,
        to: b4_info_q.point + aln_ctx_seq_t'(eval_run),
        version: b4_info_q.version,
        flag: !eval_run_closes
    };
    restart_o = 1'b0;
    timeout_o = 1'b0;
    packet_lost_o = 1'b0;
    tail_discard_o = 1'b0;
    timeout_done_o = 1'b0;
    listed = listed_q[b4_entry];

    // The entry on the ready list was made before the session changed
    if (b4_info_q.renewed && listed) begin
      stale_listed_d[b4_entry] = 1'b1;
    end

    // A non-SOP cell at E while a lost packet's tail is skipped
    want_skip = b4_info_q.valid && b4_info_q.kind != OpNone && b4_info_q.discard &&
        eval_head_tail && !(skipping_q[b4_entry] && b4_info_q.kind != OpSkip) && owner_room_i;

    unique case (b4_info_q.kind)
      OpInsert: begin
        if (b4_info_q.done) begin
          restart_o = 1'b1;
          restamp = !nonempty_q[b4_entry];
          nonempty_d[b4_entry] = 1'b1;
          if (!listed && eval_ready) begin
            push = 1'b1;
            listed_d[b4_entry] = 1'b1;
          end
        end
      end
      OpRelease: begin
        restart_o = 1'b1;
        restamp = 1'b1;
        nonempty_d[b4_entry] = eval_nonempty;
        stale_listed_d[b4_entry] = 1'b0;
        if (eval_ready) begin
          push = 1'b1;
        end else begin
          listed_d[b4_entry] = 1'b0;
        end
      end
      OpProbe: begin
        nonempty_d[b4_entry] = eval_nonempty;
        if (!want_skip && armed_i && !listed && eval_nonempty && owner_room_i) begin
          owner_op_valid_o = 1'b1;
          owner_op_o = '{
              kind: OpTimeout,
              entry: b4_entry,
              from : b4_info_q.point,
              to: b4_info_q.point + aln_ctx_seq_t'(eval_skip),
              version: b4_info_q.version,
              flag: eval_tail_open
          };
        end else begin
          timeout_done_o = 1'b1;
        end
      end
      OpTimeout, OpSkip: begin
        if (b4_info_q.kind == OpTimeout) begin
          timeout_done_o = 1'b1;
        end else begin
          skipping_d[b4_entry] = 1'b0;
        end
        if (b4_info_q.done) begin
          restart_o = 1'b1;
          timeout_o = b4_info_q.kind == OpTimeout;
          packet_lost_o = b4_info_q.kind == OpTimeout && !b4_info_q.was_discarding;
          tail_discard_o = b4_info_q.kind == OpSkip;
          nonempty_d[b4_entry] = eval_nonempty;
          if (!listed && eval_ready) begin
            push = 1'b1;
            listed_d[b4_entry] = 1'b1;
          end
        end
      end
      default: ;
    endcase

    if (want_skip) begin
      owner_op_valid_o = 1'b1;
      skipping_d[b4_entry] = 1'b1;
    end
  end

  assign restart_entry_o = b4_entry;
  assign timeout_detail_o = '{
          reserved_hi: '0,
          new_point: b4_info_q.point,
          reserved: '0,
          old_point: b4_info_q.old_point
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q       <= '0;
      nonempty_q     <= '0;
      skipping_q     <= '0;
      stale_listed_q <= '0;
    end else begin
      listed_q       <= listed_d;
      nonempty_q     <= nonempty_d;
      skipping_q     <= skipping_d;
      stale_listed_q <= stale_listed_d;
    end
  end

  assign listed_o   = listed_q;
  assign nonempty_o = nonempty_q;

  // Wait stamps
  // A context's wait starts at the later of its last release and its first
  // cell while empty.
  // A packet listed by a release starts a new wait, so it is never held. A
  // scan marks every context whose wait has passed HeldAge, one context a
  // cycle, so a wait that outlasts the stamp's wrap still counts as held.
  rob_wait_t since;
  logic held_push;
  logic [BankContexts-1:0] aged_q;
  rob_entry_t scan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < BankContexts; entry++) begin
        since_q[entry] <= '0;
      end
      aged_q <= '0;
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + 1'b1;
      if (32'(rob_wait_t'(now_i - since_q[scan_q])) >= HeldAge) begin
        aged_q[scan_q] <= 1'b1;
      end
      if (restamp) begin
        since_q[b4_entry] <= now_i;
        aged_q[b4_entry]  <= 1'b0;
      end
    end
  end

  assign since = since_q[b4_entry];
  assign held_push = push && !restamp &&
      (aged_q[b4_entry] || 32'(rob_wait_t'(now_i - since)) >= HeldAge);

  // Ready lists, held packets first
  // Held entries carry the start of their context's wait, and the others the
  // cycle they became ready, for the order between banks.
  typedef struct packed {
    rob_wait_t  stamp;
    rob_ready_t ready;
  } list_entry_t;

  list_entry_t ordinary_out;
  list_entry_t held_out;
  logic ordinary_valid;
  logic held_valid;
  rob_ready_t ready_entry;
  logic [$clog2(BankContexts+1)-1:0] unused_ordinary_count;
  logic [$clog2(BankContexts+1)-1:0] unused_held_count;

  assign ready_entry = '{
          entry: b4_entry,
          receive_point: b4_info_q.point,
          cells: eval_cells,
          generation: b4_info_q.generation
      };

  aln_rob_queue #(
      .data_t(list_entry_t),
      .Depth (BankContexts)
  ) u_ready_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push && !held_push),
      .push_data_i('{stamp: now_i, ready: ready_entry}),
      .out_valid_o(ordinary_valid),
      .out_data_o (ordinary_out),
      .pop_i      (ready_pop_i && !held_valid),
      .count_o    (unused_ordinary_count)
  );

  aln_rob_queue #(
      .data_t(list_entry_t),
      .Depth (BankContexts)
  ) u_held_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (held_push),
      .push_data_i('{stamp: since, ready: ready_entry}),
      .out_valid_o(held_valid),
      .out_data_o (held_out),
      .pop_i      (ready_pop_i && held_valid),
      .count_o    (unused_held_count)
  );

  assign ready_valid_o = held_valid || ordinary_valid;
  assign ready_o       = held_valid ? held_out.ready : ordinary_out.ready;
  assign ready_held_o  = held_valid;
  assign ready_stamp_o = held_valid ? held_out.stamp : ordinary_out.stamp;

  logic unused_fields;
  assign unused_fields = ^{
    b1_insert_q[0].lane,
    b1_insert_q[1].lane,
    b1_insert_q[0].entry,
    b1_insert_q[1].entry,
    b1_op_q.valid,
    b1_op_q.kind,
    b1_op_q.bank,
    b1_op_q.entry,
    b2_state_q.version,
    b2_state_q.generation,
    b2_state_q.discard,
    b2_state_q.receive_point[CtxSeqBits-1:SlotBits]
  };

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_operation_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op_i.valid && (insert_i[0].valid || insert_i[1].valid)))
  else $error("aln_rob_window: insert and operation in one cycle");

  inserts_pair_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_i[0].valid && insert_i[1].valid |->
      insert_i[0].entry == insert_i[1].entry && insert_i[0].seq[0] != insert_i[1].seq[0])
  else $error("aln_rob_window: two inserts that are not a pair of one context");

  release_from_receive_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b1_kind_q == OpRelease && applied |-> b1_op_q.from == state.receive_point)
  else $error("aln_rob_window: release does not start at E");

  for (genvar lane = 0; lane < 2; lane++) begin : g_insert_check
    accepted_insert_has_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        b1_kind_q == OpInsert && b1_insert_q[lane].valid && b1_insert_q[lane].session_ok &&
        in_window[lane] && !hit[lane] |-> alloc_valid_i[lane])
    else $error("aln_rob_window: in-window cell without a free buffer cell");
  end

  listed_has_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b4_info_q.kind == OpInsert && b4_info_q.done && listed_q[b4_entry] &&
      !stale_listed_q[b4_entry] && !b4_info_q.renewed |-> eval_ready)
  else $error("aln_rob_window: listed context lost its packet at E");

  renewed_word_takes_no_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      renewed && b1_kind_q inside {OpRelease, OpTimeout, OpSkip} |-> !applied)
  else $error("aln_rob_window: operation of an ended generation applied to a renewed word");

  skip_only_while_discarding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owner_op_valid_o && owner_op_o.kind == OpSkip |-> b4_info_q.discard && eval_head_tail)
  else $error("aln_rob_window: skip without a lost packet's tail at E");

  no_drop_while_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !b0_valid)
  else $error("aln_rob_window: operation during the initialization sweep");

  // Release order, also proved by fv_rob
  // The cells each context holds are tracked from their accepts, apart from
  // the rows. A release off the ready list in the current generation must
  // take held cells from E on and leave none behind it.
  logic held_cell_q[BankContexts][WindowSlots];
  aln_ctx_seq_t held_seq_q[BankContexts][WindowSlots];
  logic release_current;
  logic drop_applied;
  logic release_missing;
  logic release_behind;
  logic [1:0] accept_over_held;
  logic [BankContexts-1:0] renewing;

  always_comb begin
    aln_ctx_seq_t offset;
    release_current = ready_pop_i && ready_valid_o &&
        ready_o.generation == generation_i[card_of(ready_o.entry)];
    drop_applied = applied && (b1_kind_q == OpTimeout || b1_kind_q == OpSkip);
    release_missing = 1'b0;
    release_behind = 1'b0;
    for (int position = 0; position < WindowSlots && release_current; position++) begin
      offset = aln_ctx_seq_t'(position);
      if (rob_span_t'(position) < ready_o.cells &&
          !(held_cell_q[ready_o.entry][rob_slot_t'(ready_o.receive_point + offset)] &&
            held_seq_q[ready_o.entry][rob_slot_t'(ready_o.receive_point + offset)] ==
            ready_o.receive_point + offset)) begin
        release_missing = 1'b1;
      end
      offset = ready_o.receive_point - held_seq_q[ready_o.entry][position];
      if (held_cell_q[ready_o.entry][position] && offset != '0 && !offset[CtxSeqBits-1]) begin
        release_behind = 1'b1;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      accept_over_held[lane] = accept[lane] && held_cell_q[b1_entry_q][slot[lane]];
    end
    renewing = '0;
    if (renew_valid_i) begin
      for (int index = 0; index < CardEntries; index++) begin
        renewing[rob_entry_t'(32'(renew_card_i)*CardEntries+index)] = 1'b1;
      end
    end
  end

  // Later writes win, so a renew clears even an accept of its own cycle,
  // which lands in the old generation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < BankContexts; entry++) begin
        for (int position = 0; position < WindowSlots; position++) begin
          held_cell_q[entry][position] <= 1'b0;
        end
      end
    end else begin
      for (int position = 0; position < WindowSlots && release_current; position++) begin
        if (held_seq_q[ready_o.entry][position] - ready_o.receive_point <
            aln_ctx_seq_t'(ready_o.cells)) begin
          held_cell_q[ready_o.entry][position] <= 1'b0;
        end
      end
      for (int position = 0; position < WindowSlots && drop_applied; position++) begin
        if (held_seq_q[b1_entry_q][position] - b1_op_q.from < b1_op_q.to - b1_op_q.from) begin
          held_cell_q[b1_entry_q][position] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (accept[lane]) begin
          held_cell_q[b1_entry_q][slot[lane]] <= 1'b1;
          held_seq_q[b1_entry_q][slot[lane]]  <= b1_insert_q[lane].seq;
        end
      end
      for (int entry = 0; entry < BankContexts; entry++) begin
        if (renewing[entry]) begin
          for (int position = 0; position < WindowSlots; position++) begin
            held_cell_q[entry][position] <= 1'b0;
          end
        end
      end
    end
  end

  rob_release_held_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_current |-> !release_missing)
  else
    $error(
        "aln_rob_window: release of %0d cells at %0d takes a cell not held",
        ready_o.cells,
        ready_o.receive_point
    );

  rob_release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_current |-> !release_behind)
  else $error("aln_rob_window: release at %0d leaves a held cell behind", ready_o.receive_point);

  rob_accept_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_over_held == '0)
  else $error("aln_rob_window: cell accepted over a held one");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
