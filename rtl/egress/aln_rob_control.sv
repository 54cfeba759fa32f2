// Operation dispatch, sessions and session flushes of the reorder unit.
// One operation other than an insert enters the context banks per cycle, picked
// two cycles ahead so that the merge keeps off that bank in the matching cycle.
// A session open applies to new cells at once and holds the source's data cells
// at the merge until each of its contexts has been flushed through its owner.
module aln_rob_control
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Requests
    input logic [RowBanks-1:0] owner_op_valid_i,
    input rob_owner_op_t [RowBanks-1:0] owner_op_i,
    input logic update_valid_i,
    output logic update_ready_o,
    input rob_release_update_t update_i,
    input logic probe_valid_i,
    output logic probe_ready_o,
    input rob_bank_t probe_bank_i,
    input rob_entry_t probe_entry_i,

    // Dispatch
    output logic [RowBanks-1:0] bank_block_o,
    output rob_op_t op_o,

    // Drop jobs
    input logic [RowBanks-1:0] drop_valid_i,
    input rob_drop_t [RowBanks-1:0] drop_i,
    output logic drop_valid_o,
    output rob_drop_t drop_o,
    input logic drop_pop_i,
    input logic drop_done_i,

    // Sessions
    input aln_session_open_t session_open_i,
    output aln_session_t [NumCards-1:0] session_o,
    output logic [NumCards-1:0] opened_o,
    output logic [NumCards-1:0] hold_o,
    output logic [RowBanks-1:0] flush_request_o,
    output rob_entry_t [RowBanks-1:0] flush_entry_o,
    input logic [RowBanks-1:0] flush_ready_i,
    input logic [RowBanks-1:0] flush_done_i,
    input rob_entry_t [RowBanks-1:0] flush_done_entry_i
);

  localparam int unsigned OwnerQueueDepth = 4;
  localparam int unsigned UpdateQueueDepth = 4;
  localparam int unsigned DropSlots = 4;
  localparam int unsigned DropCountBits = $clog2(DropSlots + 1);

  // Inserts already past the session check reach the owners within this many
  // cycles, so a flush started later sees every cell of the old session.
  localparam int unsigned DrainCycles = 8;

  // Owner requests
  logic [RowBanks-1:0] owner_valid;
  rob_owner_op_t [RowBanks-1:0] owner_head;
  logic [RowBanks-1:0] owner_pop;
  logic [RowBanks-1:0] owner_room;

  for (genvar bank = 0; bank < RowBanks; bank++) begin : g_owner
    logic [$clog2(OwnerQueueDepth+1)-1:0] unused_count;

    aln_fifo #(
        .data_t(rob_owner_op_t),
        .Depth (OwnerQueueDepth)
    ) u_owner_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (owner_op_valid_i[bank]),
        .in_ready_o (owner_room[bank]),
        .in_data_i  (owner_op_i[bank]),
        .out_valid_o(owner_valid[bank]),
        .out_ready_i(owner_pop[bank]),
        .out_data_o (owner_head[bank]),
        .count_o    (unused_count)
    );
  end

  // Release updates
  logic [$clog2(UpdateQueueDepth+1)-1:0] unused_update_count;
  logic update_valid;
  rob_release_update_t update_head;
  logic update_pop;

  aln_fifo #(
      .data_t(rob_release_update_t),
      .Depth (UpdateQueueDepth)
  ) u_update_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (update_valid_i),
      .in_ready_o (update_ready_o),
      .in_data_i  (update_i),
      .out_valid_o(update_valid),
      .out_ready_i(update_pop),
      .out_data_o (update_head),
      .count_o    (unused_update_count)
  );

  // Drop slots are reserved when a timeout or flush is dispatched
  logic [DropCountBits-1:0] drops_q;
  logic drop_room;

  assign drop_room = drops_q < DropCountBits'(DropSlots);

  // Dispatch choice
  logic owner_any;
  logic [RowBanks-1:0] owner_grant;
  logic [RowBankBits-1:0] owner_index;
  rob_op_t chosen;

  aln_rr_arb #(
      .NumReq(RowBanks)
  ) u_owner_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (owner_valid),
      .advance_i    (owner_pop != '0),
      .grant_valid_o(owner_any),
      .grant_o      (owner_grant),
      .grant_index_o(owner_index)
  );

  always_comb begin
    chosen = '0;
    owner_pop = '0;
    update_pop = 1'b0;
    probe_ready_o = 1'b0;
    if (enable_i) begin
      if (owner_any && drop_room) begin
        owner_pop = owner_grant;
        chosen = '{
            valid: 1'b1,
            kind: owner_head[owner_index].kind,
            bank: owner_index,
            entry: owner_head[owner_index].entry,
            from : owner_head[owner_index].from,
            to: owner_head[owner_index].to,
            version: owner_head[owner_index].version
        };
      end else if (update_valid) begin
        update_pop = 1'b1;
        chosen = '{
            valid: 1'b1,
            kind: OpRelease,
            bank: update_head.bank,
            entry: update_head.entry,
            from : update_head.from,
            to: update_head.to,
            version: '0
        };
      end else if (probe_valid_i) begin
        probe_ready_o = 1'b1;
        chosen = '{
            valid: 1'b1,
            kind: OpProbe,
            bank: probe_bank_i,
            entry: probe_entry_i,
            from : '0,
            to: '0,
            version: '0
        };
      end
    end
  end

  always_comb begin
    bank_block_o = '0;
    bank_block_o[chosen.bank] = chosen.valid;
  end

  rob_op_t chosen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q <= '0;
      op_o     <= '0;
      drops_q  <= '0;
    end else begin
      chosen_q <= chosen;
      op_o     <= chosen_q;
      drops_q  <= drops_q + DropCountBits'(owner_pop != '0) - DropCountBits'(drop_done_i);
    end
  end

  // Drop jobs, at most one a cycle from the banks
  logic unused_drop_room;
  logic [$clog2(DropSlots+1)-1:0] unused_drop_count;
  logic drop_push;
  rob_drop_t drop_in;

  always_comb begin
    drop_push = 1'b0;
    drop_in   = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      if (drop_valid_i[bank]) begin
        drop_push = 1'b1;
        drop_in   = drop_i[bank];
      end
    end
  end

  aln_fifo #(
      .data_t(rob_drop_t),
      .Depth (DropSlots)
  ) u_drop_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (drop_push),
      .in_ready_o (unused_drop_room),
      .in_data_i  (drop_in),
      .out_valid_o(drop_valid_o),
      .out_ready_i(drop_pop_i),
      .out_data_o (drop_o),
      .count_o    (unused_drop_count)
  );

  // Sessions
  aln_session_t [NumCards-1:0] session_q;
  logic [NumCards-1:0] opened_q;
  logic open_valid;
  logic [CardIndexBits-1:0] open_card;

  assign open_valid = session_open_i.valid && 32'(session_open_i.src_card) < NumCards;
  assign open_card  = session_open_i.src_card[CardIndexBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= '0;
      opened_q  <= '0;
    end else if (open_valid) begin
      session_q[open_card] <= session_open_i.session;
      opened_q[open_card]  <= 1'b1;
    end
  end

  assign session_o = session_q;
  assign opened_o  = opened_q;

  // Opens wait out the drain before their flush starts
  logic [DrainCycles-1:0] delay_valid_q;
  logic [DrainCycles-1:0][CardIndexBits-1:0] delay_card_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_card_q  <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DrainCycles-2:0], open_valid};
      delay_card_q  <= {delay_card_q[DrainCycles-2:0], open_card};
    end
  end

  // Flush sequencer, one source at a time
  logic [NumCards-1:0] waiting_q;
  logic [NumCards-1:0] hold_q;
  logic active_q;
  logic [CardIndexBits-1:0] active_card_q;
  logic [NumClasses-1:0] requested_q;
  logic [NumClasses-1:0] flushed_q;
  logic next_valid;
  logic [CardIndexBits-1:0] next_card;
  logic [NumCards-1:0] next_onehot;
  logic [NumClasses-1:0] requested_now;
  logic [NumClasses-1:0] flushed_now;
  logic complete;
  logic [NumCards-1:0] still_opening;

  aln_ffs #(
      .Width(NumCards)
  ) u_next_source (
      .vec_i   (waiting_q),
      .valid_o (next_valid),
      .index_o (next_card),
      .onehot_o(next_onehot)
  );

  // Requests to the owners, lowest class first in each bank
  always_comb begin
    flush_request_o = '0;
    flush_entry_o   = '0;
    requested_now   = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      logic found;
      found = 1'b0;
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        aln_ctx_index_t ctx;
        ctx = {active_card_q, ClassBits'(tclass)};
        if (active_q && enable_i && !found && !requested_q[tclass] && bank_of(
                ctx
            ) == rob_bank_t'(bank)) begin
          found = 1'b1;
          flush_request_o[bank] = 1'b1;
          flush_entry_o[bank] = entry_of(ctx);
          requested_now[tclass] = flush_ready_i[bank];
        end
      end
    end
  end

  always_comb begin
    flushed_now = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      logic [ClassBits-1:0] tclass;
      tclass = ClassBits'(ctx_of(rob_bank_t'(bank), flush_done_entry_i[bank]));
      flushed_now[tclass] |= flush_done_i[bank];
    end
  end

  always_comb begin
    still_opening = '0;
    for (int stage = 0; stage < DrainCycles; stage++) begin
      still_opening[delay_card_q[stage]] |= delay_valid_q[stage];
    end
    still_opening[open_card] |= open_valid;
  end

  assign complete = active_q && (flushed_q | flushed_now) == '1 && drops_q == '0 && !drop_valid_o;

  logic start;
  logic [NumCards-1:0] arriving;

  assign start = !active_q && enable_i && next_valid;

  always_comb begin
    arriving = '0;
    arriving[delay_card_q[DrainCycles-1]] = delay_valid_q[DrainCycles-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q     <= '0;
      hold_q        <= '0;
      active_q      <= 1'b0;
      active_card_q <= '0;
      requested_q   <= '0;
      flushed_q     <= '0;
    end else begin
      waiting_q <= (waiting_q & ~(start ? next_onehot : '0)) | arriving;
      if (open_valid) begin
        hold_q[open_card] <= 1'b1;
      end
      if (complete) begin
        active_q <= 1'b0;
        if (!waiting_q[active_card_q] && !still_opening[active_card_q]) begin
          hold_q[active_card_q] <= 1'b0;
        end
      end else if (active_q) begin
        requested_q <= requested_q | requested_now;
        flushed_q   <= flushed_q | flushed_now;
      end else if (start) begin
        active_q      <= 1'b1;
        active_card_q <= next_card;
        requested_q   <= '0;
        flushed_q     <= '0;
      end
    end
  end

  assign hold_o = hold_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  owner_queues_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owner_op_valid_i & ~owner_room) == '0)
  else $error("aln_rob_control: owner request lost");

  one_drop_job_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drop_valid_i))
  else $error("aln_rob_control: two drop jobs in one cycle");

  drop_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drops_q <= DropCountBits'(DropSlots))
  else $error("aln_rob_control: drop slots overrun");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
