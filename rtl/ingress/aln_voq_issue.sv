// Dequeue command issue
//
// A candidate reads its balance and head length from the dequeue copy of
// the table and its context window, and over the next stages we work out
// the allowance and the worst-case cells of the command. The command goes
// out only if no decision on the VOQ was in flight meanwhile, no older candidate of the same context is
// still reserving window space, and the VOQ has no command outstanding. A
// candidate that fails is dropped and comes round again.
module aln_voq_issue
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                               regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    candidate_valid_i,
    input  aln_voq_index_t                          candidate_voq_i,
    output logic                                    side_read_o,
    output aln_voq_index_t                          side_voq_o,
    input  aln_voq_issue_entry_t                    side_entry_i,
    input  aln_epoch_t           [    NumCards-1:0] epoch_i,
    input  logic                 [    NumCards-1:0] card_open_i,
    output aln_voq_index_t                          early_voq_o,
    input  logic                                    early_pending_i,
    output aln_voq_index_t                          pending_voq_o,
    input  logic                                    pending_i,
    output aln_ctx_index_t                          window_context_o,
    input  logic                 [  CtxSeqBits-1:0] window_inflight_i,
    input  aln_window_count_t                       window_reserved_i,
    input  logic                 [CommandSlots-1:0] slot_free_i,
    output logic                                    alloc_valid_o,
    output aln_voq_reservation_t                    alloc_o,
    output logic                                    reserve_valid_o,
    output aln_ctx_index_t                          reserve_context_o,
    output aln_window_count_t                       reserve_cells_o,
    output logic                                    pending_set_o,
    output aln_voq_index_t                          pending_set_voq_o,
    output logic                                    hold_o,
    output logic                                    tm_dequeue_valid_o,
    input  logic                                    tm_dequeue_ready_i,
    output aln_dequeue_cmd_t                        tm_dequeue_o
);

  localparam int unsigned UsedBits = CtxSeqBits + 1;
  localparam int unsigned RoomBits = UsedBits + 2;
  localparam int unsigned SpareBytesBits = WindowBits + 6;
  localparam int unsigned CommandFifoDepth = 4;


  // Stage 1, dequeue table read

  logic valid_1_q;
  aln_voq_index_t voq_1_q;
  logic abort_1_q;

  assign side_read_o = candidate_valid_i;
  assign side_voq_o  = candidate_voq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
      voq_1_q   <= '0;
      abort_1_q <= 1'b0;
    end else begin
      valid_1_q <= candidate_valid_i;
      voq_1_q   <= candidate_voq_i;
      abort_1_q <= early_pending_i;
    end
  end

  // Stage 2, cells of the head packet and window read

  logic valid_2_q;
  aln_voq_index_t voq_2_q;
  logic abort_2_q;
  aln_voq_issue_entry_t entry_2_q;
  aln_ctx_index_t context_2;
  aln_card_index_t card_2;
  aln_packet_cells_t head_cells_2;
  logic context_conflict_2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2_q <= 1'b0;
      voq_2_q   <= '0;
      abort_2_q <= 1'b0;
      entry_2_q <= '0;
    end else begin
      valid_2_q <= valid_1_q;
      voq_2_q   <= voq_1_q;
      abort_2_q <= abort_1_q;
      entry_2_q <= side_entry_i;
    end
  end

  assign context_2 = voq_context(voq_2_q);
  assign card_2 = voq_card(voq_2_q);
  assign window_context_o = context_2;

  aln_voq_cells u_head_cells (
      .length_i(entry_2_q.head_length),
      .cells_o (head_cells_2)
  );

  // Stage 3, used window and byte headroom

  logic valid_3_q;
  aln_voq_index_t voq_3_q;
  logic abort_3_q;
  aln_epoch_t epoch_3_q;
  aln_pkt_len_t head_3_q;
  aln_bytes_t balance_3_q;
  aln_packet_cells_t head_cells_3_q;
  logic [CtxSeqBits-1:0] inflight_3_q;
  aln_window_count_t reserved_3_q;
  logic [UsedBits-1:0] used_3;
  logic [ByteCountBits:0] balance_excess_3;
  logic [ByteCountBits:0] cap_excess_3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
      voq_3_q <= '0;
      abort_3_q <= 1'b0;
      epoch_3_q <= '0;
      head_3_q <= '0;
      balance_3_q <= '0;
      head_cells_3_q <= '0;
      inflight_3_q <= '0;
      reserved_3_q <= '0;
    end else begin
      valid_3_q <= valid_2_q;
      voq_3_q <= voq_2_q;
      abort_3_q <= abort_2_q || context_conflict_2 || !entry_2_q.ready
          || entry_2_q.epoch != epoch_i[card_2];
      epoch_3_q <= entry_2_q.epoch;
      head_3_q <= entry_2_q.head_length;
      balance_3_q <= entry_2_q.balance;
      head_cells_3_q <= head_cells_2;
      inflight_3_q <= window_inflight_i;
      reserved_3_q <= window_reserved_i;
    end
  end

  assign used_3 = UsedBits'(inflight_3_q) + UsedBits'(reserved_3_q);
  assign balance_excess_3 = {1'b0, balance_3_q} - (ByteCountBits + 1)'(head_3_q);
  assign cap_excess_3 = {1'b0, regs_i.allowance_cap} - (ByteCountBits + 1)'(head_3_q);

  // Stage 4, room left in the window

  logic valid_4_q;
  aln_voq_index_t voq_4_q;
  logic abort_4_q;
  aln_epoch_t epoch_4_q;
  aln_pkt_len_t head_4_q;
  aln_packet_cells_t head_cells_4_q;
  logic [UsedBits-1:0] used_4_q;
  aln_bytes_t balance_excess_4_q;
  aln_bytes_t cap_excess_4_q;
  logic signed [RoomBits-1:0] room_4;
  logic signed [RoomBits-1:0] spare_4;
  aln_bytes_t extra_4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_4_q <= 1'b0;
      voq_4_q <= '0;
      abort_4_q <= 1'b0;
      epoch_4_q <= '0;
      head_4_q <= '0;
      head_cells_4_q <= '0;
      used_4_q <= '0;
      balance_excess_4_q <= '0;
      cap_excess_4_q <= '0;
    end else begin
      valid_4_q <= valid_3_q;
      voq_4_q <= voq_3_q;
      abort_4_q <= abort_3_q || balance_excess_3[ByteCountBits];
      epoch_4_q <= epoch_3_q;
      head_4_q <= head_3_q;
      head_cells_4_q <= head_cells_3_q;
      used_4_q <= used_3;
      balance_excess_4_q <= balance_excess_3[ByteCountBits-1:0];
      // An allowance cap below the head packet still lets the head go
      cap_excess_4_q <= cap_excess_3[ByteCountBits] ? '0 : cap_excess_3[ByteCountBits-1:0];
    end
  end

  assign room_4  = RoomBits'(regs_i.window_cells) - RoomBits'(used_4_q);
  assign spare_4 = room_4 - RoomBits'(head_cells_4_q);
  assign extra_4 = (balance_excess_4_q < cap_excess_4_q) ? balance_excess_4_q : cap_excess_4_q;

  // Stage 5, allowance and worst case, then commit

  logic valid_5_q;
  aln_voq_index_t voq_5_q;
  logic abort_5_q;
  aln_epoch_t epoch_5_q;
  aln_pkt_len_t head_5_q;
  aln_packet_cells_t head_cells_5_q;
  aln_window_count_t spare_5_q;
  aln_bytes_t extra_5_q;
  logic [SpareBytesBits-1:0] spare_bytes_5;
  aln_bytes_t extra_final_5;
  aln_bytes_t allowance_5;
  aln_window_count_t further_cells_5;
  aln_window_count_t worst_cells_5;
  aln_card_index_t card_5;
  logic slot_valid;
  aln_slot_index_t slot_index;
  logic command_ready;
  logic commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_5_q <= 1'b0;
      voq_5_q <= '0;
      abort_5_q <= 1'b0;
      epoch_5_q <= '0;
      head_5_q <= '0;
      head_cells_5_q <= '0;
      spare_5_q <= '0;
      extra_5_q <= '0;
    end else begin
      valid_5_q <= valid_4_q;
      voq_5_q <= voq_4_q;
      abort_5_q <= abort_4_q || spare_4 < 0;
      epoch_5_q <= epoch_4_q;
      head_5_q <= head_4_q;
      head_cells_5_q <= head_cells_4_q;
      spare_5_q <= (spare_4 < 0) ? '0 : WindowBits'(spare_4);
      extra_5_q <= extra_4;
    end
  end

  // Allowance and worst case
  // The head packet is known. Every further packet of at least 64 bytes
  // needs at most one cell per 64 bytes, so the spare window cells bound
  // the extra bytes and the extra bytes bound the extra cells.
  assign spare_bytes_5 = SpareBytesBits'(spare_5_q) << 6;
  assign extra_final_5 = (extra_5_q < aln_bytes_t'(spare_bytes_5)) ?
      extra_5_q : aln_bytes_t'(spare_bytes_5);
  assign allowance_5 = aln_bytes_t'(head_5_q) + extra_final_5;
  assign further_cells_5 = (extra_5_q[ByteCountBits-1:6] < 18'(spare_5_q)) ?
      WindowBits'(extra_5_q[ByteCountBits-1:6]) : spare_5_q;
  assign worst_cells_5 = WindowBits'(head_cells_5_q) + further_cells_5;

  // Pending at the read
  // The decision after a retirement clears the pending bit and writes the
  // dequeue copy in one cycle, so a candidate that read the copy while the
  // bit was still set read the state from before the retirement.
  assign early_voq_o = candidate_voq_i;

  assign card_5 = voq_card(voq_5_q);
  assign pending_voq_o = voq_5_q;

  // Free slots
  // We choose from a registered copy of the free slots, less the slot taken
  // in that cycle, so the choice does not wait on the slot table. A slot
  // freed in one cycle can be taken from the next but one.
  logic [CommandSlots-1:0] free_q;
  logic [CommandSlots-1:0] slot_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else begin
      free_q <= slot_free_i & ~(slot_onehot &{CommandSlots{commit}});
    end
  end

  aln_ffs #(
      .Width(CommandSlots)
  ) u_slot_ffs (
      .vec_i   (free_q),
      .valid_o (slot_valid),
      .index_o (slot_index),
      .onehot_o(slot_onehot)
  );

  assign commit = valid_5_q && !abort_5_q && !pending_i
      && card_open_i[card_5]
      && epoch_5_q == epoch_i[card_5] && slot_valid && command_ready;

  assign alloc_valid_o = commit;
  assign alloc_o = '{slot: slot_index, voq: voq_5_q, epoch: epoch_5_q, cells: worst_cells_5};
  assign pending_set_o = commit;
  assign pending_set_voq_o = voq_5_q;

  // Stage 6, window reservation

  logic reserve_valid_q;
  aln_ctx_index_t reserve_context_q;
  aln_window_count_t reserve_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_valid_q   <= 1'b0;
      reserve_context_q <= '0;
      reserve_cells_q   <= '0;
    end else begin
      reserve_valid_q   <= commit;
      reserve_context_q <= voq_context(voq_5_q);
      reserve_cells_q   <= worst_cells_5;
    end
  end

  assign reserve_valid_o   = reserve_valid_q;
  assign reserve_context_o = reserve_context_q;
  assign reserve_cells_o   = reserve_cells_q;

  // Context conflict
  // The window is read in stage 2 and written after stage 5, so a candidate
  // of a context that an older one may still reserve in must drop out. Older
  // candidates that have already failed are left out, or a VOQ offered every
  // cycle would knock out its own successors for ever.
  aln_ctx_index_t context_3;
  aln_ctx_index_t context_4;
  aln_ctx_index_t context_5;

  assign context_3 = voq_context(voq_3_q);
  assign context_4 = voq_context(voq_4_q);
  assign context_5 = voq_context(voq_5_q);
  assign context_conflict_2 = (valid_3_q && !abort_3_q && context_3 == context_2)
      || (valid_4_q && !abort_4_q && context_4 == context_2)
      || (valid_5_q && !abort_5_q && context_5 == context_2)
      || (reserve_valid_q && reserve_context_q == context_2);

  // Commands toward the TM

  aln_fifo #(
      .data_t(aln_dequeue_cmd_t),
      .Depth (CommandFifoDepth)
  ) u_command_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (commit),
      .in_ready_o (command_ready),
      .in_data_i  ('{voq: voq_id(voq_5_q), allowance: allowance_5}),
      .out_valid_o(tm_dequeue_valid_o),
      .out_ready_i(tm_dequeue_ready_i),
      .out_data_o (tm_dequeue_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign hold_o = !command_ready || !slot_valid;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  allowance_covers_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> allowance_5 >= aln_bytes_t'(head_5_q) && head_5_q != '0)
  else $error("aln_voq_issue: allowance %0d below head packet %0d", allowance_5, head_5_q);

  chosen_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> slot_free_i[slot_index])
  else $error("aln_voq_issue: slot %0d chosen while it is held", slot_index);

  worst_case_fits_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> worst_cells_5 <= aln_window_count_t'(head_cells_5_q) + spare_5_q)
  else $error("aln_voq_issue: worst case beyond the window room");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
