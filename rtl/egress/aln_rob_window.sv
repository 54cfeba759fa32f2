// Reorder state of one context bank.
// Every insert, release, timeout and flush of the bank's contexts goes
// through one read-modify-write stage (B1) on the context word (E and the
// present, EOP and SOP rows), then through the readiness search, and ends in
// the owner stage (B4), which alone decides ready-list membership. Operations
// reach the owner in the order they changed the word, so a release and an
// insert on one context in consecutive cycles are both seen.
module aln_rob_window
  import aln_pkg::*;
  import aln_rob_pkg::*;
#(
    parameter rob_bank_t Bank = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [8:0] window_cells_i,
    output logic init_done_o,

    // B0
    input rob_insert_t insert_i,
    input rob_op_t op_i,

    // B1
    input rob_pointer_t [1:0] alloc_pointer_i,
    input logic [1:0] alloc_valid_i,
    output logic accept_o,
    output logic accept_lane_o,
    output logic duplicate_o,
    output logic out_of_window_o,
    output logic wrong_session_o,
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
    input logic ready_pop_i,

    // Owner stage
    output logic owner_op_valid_o,
    output rob_owner_op_t owner_op_o,
    output logic restart_o,
    output rob_entry_t restart_entry_o,
    output logic timeout_loss_o,
    output logic timeout_done_o,
    input logic armed_i,
    input logic flush_request_i,
    input rob_entry_t flush_entry_i,
    output logic flush_ready_o,
    output logic flush_done_o,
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
    b0_valid = op_i.valid || insert_i.valid;
    b0_kind  = op_i.valid ? op_i.kind : OpInsert;
    b0_entry = op_i.valid ? op_i.entry : insert_i.entry;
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
  rob_insert_t b1_insert_q;
  rob_op_t b1_op_q;
  rob_row_t b1_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q  <= 1'b0;
      b1_kind_q   <= OpNone;
      b1_entry_q  <= '0;
      b1_insert_q <= '0;
      b1_op_q     <= '0;
      b1_mask_q   <= '0;
    end else begin
      b1_valid_q  <= b0_valid;
      b1_kind_q   <= b0_valid ? b0_kind : OpNone;
      b1_entry_q  <= b0_entry;
      b1_insert_q <= insert_i;
      b1_op_q     <= op_i;
      b1_mask_q   <= b0_mask;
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
  assign state = (write_q && write_entry_q == b1_entry_q) ? write_state_q : ram_state;

  // B1: classify and update
  rob_slot_t slot;
  rob_row_t slot_bit;
  aln_ctx_seq_t distance;
  logic below;
  logic in_window;
  logic hit;
  logic accept;
  logic applied;
  logic [8:0] window;
  rob_row_t dropped;

  assign slot = b1_insert_q.seq[SlotBits-1:0];
  assign slot_bit = rob_row_t'(1) << slot;
  assign distance = b1_insert_q.seq - state.receive_point;
  assign below = distance[CtxSeqBits-1];
  assign window = (window_cells_i > 9'(WindowSlots)) ? 9'(WindowSlots) : window_cells_i;
  assign in_window = !below && distance < aln_ctx_seq_t'(window);
  assign hit = (state.present & slot_bit) != '0;

  always_comb begin
    next_state = state;
    write = 1'b0;
    accept = 1'b0;
    applied = 1'b0;
    dropped = '0;
    duplicate_o = 1'b0;
    out_of_window_o = 1'b0;
    wrong_session_o = 1'b0;
    window_valid_o = 1'b0;
    unique case (b1_kind_q)
      OpInsert: begin
        if (!b1_insert_q.session_ok) begin
          wrong_session_o = 1'b1;
        end else if (below || (in_window && hit)) begin
          duplicate_o = 1'b1;
        end else if (!in_window) begin
          out_of_window_o = 1'b1;
        end else begin
          accept = alloc_valid_i[b1_insert_q.lane];
        end
        if (accept) begin
          write = 1'b1;
          next_state.present = state.present | slot_bit;
          next_state.eop = state.eop | (b1_insert_q.eop ? slot_bit : '0);
          next_state.sop = state.sop | (b1_insert_q.sop ? slot_bit : '0);
          next_state.version = state.version + 1'b1;
        end
      end
      OpRelease, OpTimeout: begin
        applied = b1_kind_q == OpRelease || b1_op_q.version == state.version;
        if (applied) begin
          write = 1'b1;
          window_valid_o = 1'b1;
          dropped = state.present & b1_mask_q;
          next_state.present = state.present & ~b1_mask_q;
          next_state.eop = state.eop & ~b1_mask_q;
          next_state.sop = state.sop & ~b1_mask_q;
          next_state.receive_point = b1_op_q.to;
          next_state.version = state.version + 1'b1;
        end
      end
      OpFlush: begin
        write = 1'b1;
        applied = 1'b1;
        window_valid_o = 1'b1;
        dropped = state.present;
        next_state = '{version: state.version + 1'b1, receive_point: '0, default: '0};
      end
      default: ;
    endcase
  end

  assign accept_o = accept;
  assign accept_lane_o = b1_insert_q.lane;
  assign window_entry_o = b1_entry_q;
  assign window_point_o = next_state.receive_point;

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

  // Slot pointers
  for (genvar parity = 0; parity < 2; parity++) begin : g_pointers
    logic [PairBits-1:0] write_address;
    assign write_address = {b1_entry_q, slot[SlotBits-1:1]};

    aln_ram_1r1w #(
        .Depth (PointerDepth),
        .data_t(rob_pointer_t)
    ) u_pointer_ram (
        .clk_i    (clk_i),
        .wr_en_i  (accept && slot[0] == parity[0]),
        .wr_addr_i(write_address),
        .wr_data_i(alloc_pointer_i[b1_insert_q.lane]),
        .rd_en_i  (pointer_read_i[parity]),
        .rd_addr_i(pointer_address_i[parity]),
        .rd_data_o(pointer_data_o[parity])
    );
  end

  // B2 registers
  logic b2_valid_q;
  rob_op_e b2_kind_q;
  rob_entry_t b2_entry_q;
  logic b2_done_q;
  rob_version_t b2_version_q;
  aln_ctx_seq_t b2_point_q;
  rob_ctx_state_t b2_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q   <= 1'b0;
      b2_kind_q    <= OpNone;
      b2_entry_q   <= '0;
      b2_done_q    <= 1'b0;
      b2_version_q <= '0;
      b2_point_q   <= '0;
      drop_valid_o <= 1'b0;
      drop_o       <= '0;
    end else begin
      b2_valid_q   <= b1_valid_q;
      b2_kind_q    <= b1_kind_q;
      b2_entry_q   <= b1_entry_q;
      b2_done_q    <= accept || applied;
      b2_version_q <= next_state.version;
      b2_point_q   <= next_state.receive_point;
      drop_valid_o <= b1_kind_q == OpTimeout || b1_kind_q == OpFlush;
      drop_o       <= '{flush: b1_kind_q == OpFlush, bank: Bank, entry: b1_entry_q, slots: dropped};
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

  aln_rob_ready u_ready (
      .clk_i         (clk_i),
      .present_i     (b2_state_q.present),
      .eop_i         (b2_state_q.eop),
      .sop_i         (b2_state_q.sop),
      .receive_slot_i(b2_state_q.receive_point[SlotBits-1:0]),
      .ready_o       (eval_ready),
      .cells_o       (eval_cells),
      .skip_o        (eval_skip),
      .nonempty_o    (eval_nonempty)
  );

  logic b3_valid_q;
  rob_op_e b3_kind_q;
  rob_entry_t b3_entry_q;
  logic b3_done_q;
  rob_version_t b3_version_q;
  aln_ctx_seq_t b3_point_q;
  logic b4_valid_q;
  rob_op_e b4_kind_q;
  rob_entry_t b4_entry_q;
  logic b4_done_q;
  rob_version_t b4_version_q;
  aln_ctx_seq_t b4_point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b3_valid_q   <= 1'b0;
      b3_kind_q    <= OpNone;
      b3_entry_q   <= '0;
      b3_done_q    <= 1'b0;
      b3_version_q <= '0;
      b3_point_q   <= '0;
      b4_valid_q   <= 1'b0;
      b4_kind_q    <= OpNone;
      b4_entry_q   <= '0;
      b4_done_q    <= 1'b0;
      b4_version_q <= '0;
      b4_point_q   <= '0;
    end else begin
      b3_valid_q   <= b2_valid_q;
      b3_kind_q    <= b2_kind_q;
      b3_entry_q   <= b2_entry_q;
      b3_done_q    <= b2_done_q;
      b3_version_q <= b2_version_q;
      b3_point_q   <= b2_point_q;
      b4_valid_q   <= b3_valid_q;
      b4_kind_q    <= b3_kind_q;
      b4_entry_q   <= b3_entry_q;
      b4_done_q    <= b3_done_q;
      b4_version_q <= b3_version_q;
      b4_point_q   <= b3_point_q;
    end
  end

  // B4: owner of ready-list membership
  logic [BankContexts-1:0] listed_q;
  logic [BankContexts-1:0] nonempty_q;
  logic [BankContexts-1:0] pending_q;
  logic [BankContexts-1:0] listed_d;
  logic [BankContexts-1:0] nonempty_d;
  logic [BankContexts-1:0] pending_d;
  logic push;
  logic owner_busy;

  always_comb begin
    logic listed;
    listed_d = listed_q;
    nonempty_d = nonempty_q;
    pending_d = pending_q;
    push = 1'b0;
    owner_op_valid_o = 1'b0;
    owner_op_o = '{
        kind: OpFlush,
        entry: b4_entry_q,
        from : b4_point_q,
        to: '0,
        version: b4_version_q
    };
    restart_o = 1'b0;
    timeout_loss_o = 1'b0;
    timeout_done_o = 1'b0;
    flush_done_o = 1'b0;
    listed = listed_q[b4_entry_q];

    unique case (b4_kind_q)
      OpInsert: begin
        if (b4_done_q) begin
          restart_o = 1'b1;
          nonempty_d[b4_entry_q] = 1'b1;
          if (!listed && eval_ready) begin
            push = 1'b1;
            listed_d[b4_entry_q] = 1'b1;
          end
        end
      end
      OpRelease: begin
        restart_o = 1'b1;
        nonempty_d[b4_entry_q] = eval_nonempty;
        if (pending_q[b4_entry_q]) begin
          listed_d[b4_entry_q] = 1'b0;
          pending_d[b4_entry_q] = 1'b0;
          owner_op_valid_o = 1'b1;
        end else if (eval_ready) begin
          push = 1'b1;
        end else begin
          listed_d[b4_entry_q] = 1'b0;
        end
      end
      OpProbe: begin
        if (armed_i && !listed && eval_nonempty) begin
          owner_op_valid_o = 1'b1;
          owner_op_o.kind = OpTimeout;
          owner_op_o.to = b4_point_q + aln_ctx_seq_t'(eval_skip);
        end else begin
          timeout_done_o = 1'b1;
        end
      end
      OpTimeout: begin
        timeout_done_o = 1'b1;
        if (b4_done_q) begin
          restart_o = 1'b1;
          timeout_loss_o = 1'b1;
          nonempty_d[b4_entry_q] = eval_nonempty;
          if (!listed && eval_ready) begin
            push = 1'b1;
            listed_d[b4_entry_q] = 1'b1;
          end
        end
      end
      OpFlush: begin
        flush_done_o = 1'b1;
        listed_d[b4_entry_q] = 1'b0;
        nonempty_d[b4_entry_q] = 1'b0;
        pending_d[b4_entry_q] = 1'b0;
      end
      default: ;
    endcase

    // A flush request waits for a cycle in which the owner issues nothing
    if (flush_request_i && !owner_busy) begin
      if (listed_d[flush_entry_i]) begin
        pending_d[flush_entry_i] = 1'b1;
      end else begin
        owner_op_valid_o = 1'b1;
        owner_op_o = '{kind: OpFlush, entry: flush_entry_i, from : '0, to: '0, version: '0};
      end
    end
  end

  assign owner_busy = b4_kind_q == OpRelease || b4_kind_q == OpProbe;
  assign flush_ready_o = !owner_busy;
  assign restart_entry_o = b4_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q   <= '0;
      nonempty_q <= '0;
      pending_q  <= '0;
    end else begin
      listed_q   <= listed_d;
      nonempty_q <= nonempty_d;
      pending_q  <= pending_d;
    end
  end

  assign listed_o   = listed_q;
  assign nonempty_o = nonempty_q;

  // Ready list
  logic [$clog2(BankContexts+1)-1:0] unused_ready_count;

  aln_rob_queue #(
      .data_t(rob_ready_t),
      .Depth (BankContexts)
  ) u_ready_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push),
      .push_data_i('{entry: b4_entry_q, receive_point: b4_point_q, cells: eval_cells}),
      .out_valid_o(ready_valid_o),
      .out_data_o (ready_o),
      .pop_i      (ready_pop_i),
      .count_o    (unused_ready_count)
  );

  logic unused_fields;
  assign unused_fields = ^{
    b4_valid_q,
    b1_insert_q.valid,
    b1_insert_q.entry,
    b1_op_q.valid,
    b1_op_q.kind,
    b1_op_q.bank,
    b1_op_q.entry,
    b2_state_q.version,
    b2_state_q.receive_point[CtxSeqBits-1:SlotBits]
  };

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_operation_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(op_i.valid && insert_i.valid))
  else $error("aln_rob_window: insert and operation in one cycle");

  release_from_receive_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b1_kind_q == OpRelease |-> b1_op_q.from == state.receive_point)
  else $error("aln_rob_window: release does not start at E");

  accepted_insert_has_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b1_kind_q == OpInsert && b1_insert_q.session_ok && in_window && !hit |->
      alloc_valid_i[b1_insert_q.lane])
  else $error("aln_rob_window: in-window cell without a free buffer cell");

  flush_only_unlisted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b4_kind_q == OpFlush |-> !listed_q[b4_entry_q])
  else $error("aln_rob_window: flush of a listed context");

  listed_has_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b4_kind_q == OpInsert && b4_done_q && listed_q[b4_entry_q] |-> eval_ready)
  else $error("aln_rob_window: listed context lost its packet at E");

  no_drop_while_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !b0_valid)
  else $error("aln_rob_window: operation during the initialization sweep");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
