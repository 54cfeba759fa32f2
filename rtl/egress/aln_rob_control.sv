// Operation dispatch and sessions of the reorder unit.
// One operation other than an insert enters the context banks per cycle, picked
// three cycles ahead so that the merge keeps off that bank in the matching
// cycle.
// No bank gets operations in two consecutive cycles, so inserts always find
// their bank free at least every other cycle. A timeout or skip that has waited
// OwnerWaitLimit cycles goes out marked expired, without a drop slot, and its
// bank lets it change nothing. A session open changes the admission check in
// the next cycle and the source's generation one cycle later.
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
    output logic [RowBanks-1:0] owner_room_o,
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
    output rob_generation_t [NumCards-1:0] generation_o,
    output logic renew_valid_o,
    output logic [CardIndexBits-1:0] renew_card_o
);

  localparam int unsigned OwnerQueueDepth = 8;
  localparam int unsigned UpdateQueueDepth = 4;
  localparam int unsigned DropSlots = 4;
  localparam int unsigned DropCountBits = $clog2(DropSlots + 1);

  // A request pushed in cycle t that leaves in cycle t + w reaches B1 in
  // t + w + 4, seven cycles after the B1 it was decided at. A word changes at
  // most twice a cycle (a renew and an operation), so w < 16 keeps the 6-bit
  // version from coming round again.
  localparam int unsigned OwnerWaitLimit = 16;

  // An expired head is granted within 16 cycles whatever the drop slots do, so
  // the last of eight requests in a queue leaves by age 16 + 8 x 16 = 144. The
  // stamps only alias at 256.
  localparam int unsigned OwnerStampBits = 8;

  typedef logic [OwnerStampBits-1:0] owner_stamp_t;

  typedef struct packed {
    owner_stamp_t  stamp;
    rob_owner_op_t op;
  } owner_entry_t;

  owner_stamp_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Owner requests
  logic [RowBanks-1:0] owner_valid;
  owner_entry_t [RowBanks-1:0] owner_head;
  logic [RowBanks-1:0] owner_expired;
  logic [RowBanks-1:0] owner_pop;

  for (genvar bank = 0; bank < RowBanks; bank++) begin : g_owner
    logic [$clog2(OwnerQueueDepth+1)-1:0] unused_count;

    aln_fifo #(
        .data_t(owner_entry_t),
        .Depth (OwnerQueueDepth)
    ) u_owner_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (owner_op_valid_i[bank]),
        .in_ready_o (owner_room_o[bank]),
        .in_data_i  ('{stamp: now_q, op: owner_op_i[bank]}),
        .out_valid_o(owner_valid[bank]),
        .out_ready_i(owner_pop[bank]),
        .out_data_o (owner_head[bank]),
        .count_o    (unused_count)
    );

    assign owner_expired[bank] = owner_stamp_t'(now_q - owner_head[bank].stamp) >=
        owner_stamp_t'(OwnerWaitLimit);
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

  // Drop slots are reserved when a live timeout or skip is dispatched
  logic [DropCountBits-1:0] drops_q;
  logic drop_room;
  logic drop_reserve;

  assign drop_room = drops_q < DropCountBits'(DropSlots);

  // Dispatch choice
  logic last_valid_q;
  rob_bank_t last_bank_q;
  logic [RowBanks-1:0] bank_allowed;
  logic owner_any;
  logic [RowBanks-1:0] owner_grant;
  logic [RowBankBits-1:0] owner_index;
  logic [RowBanks-1:0] owner_eligible;
  rob_owner_op_t owner_op;
  logic owner_late;
  rob_op_t chosen;

  always_comb begin
    bank_allowed = '1;
    bank_allowed[last_bank_q] = !last_valid_q;
  end

  // An expired request needs no drop slot, so it never waits for one
  assign owner_eligible = owner_valid & bank_allowed & (drop_room ? '1 : owner_expired);
  assign owner_op = owner_head[owner_index].op;
  assign owner_late = owner_expired[owner_index];

  aln_rr_arb #(
      .NumReq(RowBanks)
  ) u_owner_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (owner_eligible),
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
      if (owner_any) begin
        owner_pop = owner_grant;
        chosen = '{
            valid: 1'b1,
            kind: owner_op.kind,
            bank: owner_index,
            entry: owner_op.entry,
            from : owner_op.from,
            to: owner_op.to,
            version: owner_op.version,
            generation: '0,
            flag: owner_op.flag,
            expired: owner_late
        };
      end else if (update_valid && bank_allowed[update_head.bank]) begin
        update_pop = 1'b1;
        chosen = '{
            valid: 1'b1,
            kind: OpRelease,
            bank: update_head.bank,
            entry: update_head.entry,
            from : update_head.from,
            to: update_head.to,
            version: '0,
            generation: update_head.generation,
            flag: 1'b0,
            expired: 1'b0
        };
      end else if (probe_valid_i && bank_allowed[probe_bank_i]) begin
        probe_ready_o = 1'b1;
        chosen = '{
            valid: 1'b1,
            kind: OpProbe,
            bank: probe_bank_i,
            entry: probe_entry_i,
            from : '0,
            to: '0,
            version: '0,
            generation: '0,
            flag: 1'b0,
            expired: 1'b0
        };
      end
    end
  end

  assign drop_reserve = owner_pop != '0 && !owner_late;

  always_comb begin
    bank_block_o = '0;
    bank_block_o[chosen.bank] = chosen.valid;
  end

  // The merge registers the bank blocks before its picks, and its lanes reach
  // the banks two cycles after a pick, so the operation waits three cycles.
  rob_op_t chosen_q;
  rob_op_t chosen_qq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q     <= '0;
      chosen_qq    <= '0;
      op_o         <= '0;
      drops_q      <= '0;
      last_valid_q <= 1'b0;
      last_bank_q  <= '0;
    end else begin
      chosen_q     <= chosen;
      chosen_qq    <= chosen_q;
      op_o         <= chosen_qq;
      drops_q      <= drops_q + DropCountBits'(drop_reserve) - DropCountBits'(drop_done_i);
      last_valid_q <= chosen.valid;
      last_bank_q  <= chosen.bank;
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
  // The session check for new cells changes first. Inserts already past it
  // reach the context words in the next cycle, still in the old generation,
  // so the generation moves one cycle later and those cells leave with it.
  aln_session_t [NumCards-1:0] session_q;
  logic [NumCards-1:0] opened_q;
  rob_generation_t [NumCards-1:0] generation_q;
  logic open_valid;
  logic [CardIndexBits-1:0] open_card;
  logic renew_q;
  logic [CardIndexBits-1:0] renew_card_q;

  assign open_valid = session_open_i.valid && 32'(session_open_i.src_card) < NumCards;
  assign open_card  = session_open_i.src_card[CardIndexBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q    <= '0;
      opened_q     <= '0;
      generation_q <= '0;
      renew_q      <= 1'b0;
      renew_card_q <= '0;
    end else begin
      if (open_valid) begin
        session_q[open_card] <= session_open_i.session;
        opened_q[open_card]  <= 1'b1;
      end
      renew_q      <= open_valid;
      renew_card_q <= open_card;
      if (renew_q) begin
        generation_q[renew_card_q] <= generation_q[renew_card_q] + 1'b1;
      end
    end
  end

  assign session_o     = session_q;
  assign opened_o      = opened_q;
  assign generation_o  = generation_q;
  assign renew_valid_o = renew_q;
  assign renew_card_o  = renew_card_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  owner_queues_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owner_op_valid_i & ~owner_room_o) == '0)
  else $error("aln_rob_control: owner request lost");

  one_drop_job_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drop_valid_i))
  else $error("aln_rob_control: two drop jobs in one cycle");

  drop_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drops_q <= DropCountBits'(DropSlots))
  else $error("aln_rob_control: drop slots overrun");

  bank_rests_after_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chosen.valid && last_valid_q |-> chosen.bank != last_bank_q)
  else $error("aln_rob_control: one bank given operations in two consecutive cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
