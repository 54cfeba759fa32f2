// Outstanding dequeue commands
//
// Every issued command holds a slot until its closing report has come back
// and the segmenter has reported as many packets for the VOQ as that report
// names. Only then is the command retired: its window reservation is given
// back and the table charges what is left of the bytes the segmenter counted.
// Bytes segmented earlier go to the table as partial charges in free cycles
// of the charge lane, so the need follows the packets. Slots are found by VOQ
// with a compare over all of them, which is safe because a VOQ has at most
// one command outstanding.
module aln_voq_slots
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    alloc_valid_i,
    input  aln_voq_reservation_t                    alloc_i,
    output logic                 [CommandSlots-1:0] free_o,
    input  logic                                    close_valid_i,
    input  aln_voq_close_t                          close_i,
    input  logic                                    seg_valid_i,
    // The cell count of a report is used by the windows only
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_seg_report_t                         seg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    retire_valid_o,
    input  logic                                    retire_ready_i,
    output aln_voq_op_t                             retire_o,
    output logic                                    charge_valid_o,
    input  logic                                    charge_ready_i,
    output aln_voq_op_t                             charge_o,
    output logic                                    release_valid_o,
    output aln_ctx_index_t                          release_context_o,
    output aln_window_count_t                       release_cells_o,
    output logic                                    mismatch_o,
    output logic                                    no_command_o,
    output aln_voq_id_t                             tm_voq_o
);

  // A closed command whose packets never all show up is retired anyway after
  // 15 ticks of 4,096 cycles, so a TM that over-reports done_packets cannot
  // hold a VOQ and its window reservation for ever.
  localparam int unsigned TickBits = 12;
  localparam int unsigned AgeBits = 4;
  localparam logic [AgeBits-1:0] AgeLimit = '1;

  typedef struct packed {
    aln_voq_index_t     voq;
    aln_epoch_t         epoch;
    aln_window_count_t  cells;
    logic               closed;
    logic [15:0]        done_packets;
    aln_bytes_t         done_bytes;
    logic [15:0]        seg_packets;
    aln_bytes_t         seg_bytes;
    aln_bytes_t         charged;
    logic [AgeBits-1:0] age;
  } slot_t;

  logic [CommandSlots-1:0] valid_q;
  slot_t slots_q[CommandSlots];

  assign free_o = ~valid_q;

  // Stage 1, registered inputs and compare

  logic seg_valid_q;
  aln_voq_index_t seg_voq_q;
  aln_pkt_len_t seg_bytes_q;
  logic close_valid_q;
  aln_voq_close_t close_q;
  logic [CommandSlots-1:0] seg_match;
  logic [CommandSlots-1:0] close_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q   <= 1'b0;
      seg_voq_q     <= '0;
      seg_bytes_q   <= '0;
      close_valid_q <= 1'b0;
      close_q       <= '0;
    end else begin
      seg_valid_q   <= seg_valid_i;
      seg_voq_q     <= voq_index(seg_i.voq);
      seg_bytes_q   <= seg_i.bytes;
      close_valid_q <= close_valid_i;
      close_q       <= close_i;
    end
  end

  always_comb begin
    for (int slot = 0; slot < CommandSlots; slot++) begin
      seg_match[slot] = seg_valid_q && valid_q[slot] && slots_q[slot].voq == seg_voq_q;
      close_match[slot] = close_valid_q && valid_q[slot] && !slots_q[slot].closed
          && slots_q[slot].voq == close_q.voq;
    end
  end

  // Stage 2, count

  logic [CommandSlots-1:0] seg_match_q;
  logic [CommandSlots-1:0] close_match_q;
  logic seg_missed_q;
  logic close_missed_q;
  aln_voq_index_t seg_voq_2_q;
  aln_pkt_len_t seg_bytes_2_q;
  aln_voq_index_t close_voq_2_q;
  logic [15:0] close_packets_2_q;
  aln_bytes_t close_bytes_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_match_q <= '0;
      close_match_q <= '0;
      seg_missed_q <= 1'b0;
      close_missed_q <= 1'b0;
      seg_voq_2_q <= '0;
      seg_bytes_2_q <= '0;
      close_voq_2_q <= '0;
      close_packets_2_q <= '0;
      close_bytes_2_q <= '0;
    end else begin
      seg_match_q <= seg_match;
      close_match_q <= close_match;
      seg_missed_q <= seg_valid_q && seg_match == '0;
      close_missed_q <= close_valid_q && close_match == '0;
      seg_voq_2_q <= seg_voq_q;
      seg_bytes_2_q <= seg_bytes_q;
      close_voq_2_q <= close_q.voq;
      close_packets_2_q <= close_q.packets;
      close_bytes_2_q <= close_q.bytes;
    end
  end

  // Partial charge stages
  // One partial charge is staged at a time. Its slot does not retire until
  // the charge has been taken, so the retirement charges only what is left.
  logic choose_valid_q;
  aln_slot_index_t choose_slot_q;
  logic partial_valid_q;
  aln_slot_index_t partial_slot_q;
  aln_bytes_t partial_amount_q;
  aln_epoch_t partial_epoch_q;
  aln_voq_index_t partial_voq_q;
  logic partial_take;
  logic [CommandSlots-1:0] partial_staged;

  always_comb begin
    partial_staged = '0;
    if (choose_valid_q) begin
      partial_staged[choose_slot_q] = 1'b1;
    end
    if (partial_valid_q) begin
      partial_staged[partial_slot_q] = 1'b1;
    end
  end

  // Retirement choice
  // A slot with a count still on its way is left for a later cycle, so no
  // count lands in a slot that has been freed.
  logic [CommandSlots-1:0] retire_candidates;
  logic retire_any;
  aln_slot_index_t retire_index;
  logic retire_take;
  logic [TickBits-1:0] tick_q;
  logic tick;
  // The closed flag and age of the retiring slot are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t retiring;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int slot = 0; slot < CommandSlots; slot++) begin
      retire_candidates[slot] = valid_q[slot] && slots_q[slot].closed
          && (slots_q[slot].seg_packets >= slots_q[slot].done_packets
              || slots_q[slot].age == AgeLimit)
          && !seg_match[slot] && !close_match[slot]
          && !seg_match_q[slot] && !close_match_q[slot]
          && !partial_staged[slot];
    end
  end

  aln_ffs #(
      .Width(CommandSlots)
  ) u_retire_ffs (
      .vec_i   (retire_candidates),
      .valid_o (retire_any),
      .index_o (retire_index),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index of the slot is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic retire_push_ready;

  assign retire_take = retire_any && retire_push_ready;
  assign retiring = slots_q[retire_index];
  assign tick = tick_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int slot = 0; slot < CommandSlots; slot++) begin
        slots_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < CommandSlots; slot++) begin
        if (seg_match_q[slot]) begin
          slots_q[slot].seg_packets <= slots_q[slot].seg_packets + 1'b1;
          slots_q[slot].seg_bytes <= (slots_q[slot].seg_bytes + aln_bytes_t'(seg_bytes_2_q)
              < slots_q[slot].seg_bytes) ? '1 :
              slots_q[slot].seg_bytes + aln_bytes_t'(seg_bytes_2_q);
        end
        if (close_match_q[slot]) begin
          slots_q[slot].closed <= 1'b1;
          slots_q[slot].done_packets <= close_packets_2_q;
          slots_q[slot].done_bytes <= close_bytes_2_q;
          slots_q[slot].age <= '0;
        end else if (tick && slots_q[slot].closed && slots_q[slot].age != AgeLimit) begin
          slots_q[slot].age <= slots_q[slot].age + 1'b1;
        end
      end
      if (partial_take) begin
        slots_q[partial_slot_q].charged <= slots_q[partial_slot_q].charged + partial_amount_q;
      end
      if (retire_take) begin
        valid_q[retire_index] <= 1'b0;
      end
      if (alloc_valid_i) begin
        valid_q[alloc_i.slot] <= 1'b1;
        slots_q[alloc_i.slot] <= '{
            voq: alloc_i.voq,
            epoch: alloc_i.epoch,
            cells: alloc_i.cells,
            closed: 1'b0,
            done_packets: '0,
            done_bytes: '0,
            seg_packets: '0,
            seg_bytes: '0,
            charged: '0,
            age: '0
        };
      end
    end
  end

  // Retirements toward the table

  logic mismatch_retire;

  assign mismatch_retire = retire_take && (retiring.seg_packets != retiring.done_packets
      || retiring.seg_bytes != retiring.done_bytes);

  aln_fifo #(
      .data_t(aln_voq_op_t),
      .Depth (2)
  ) u_retire_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(retire_take),
      .in_ready_o(retire_push_ready),
      .in_data_i(
      '{
          kind: OpRetire,
          voq: retiring.voq,
          epoch: retiring.epoch,
          depth: '0,
          head_length: '0,
          done: 1'b0,
          done_packets: '0,
          amount: retiring.seg_bytes - retiring.charged
      }
      ),
      .out_valid_o(retire_valid_o),
      .out_ready_i(retire_ready_i),
      .out_data_o(retire_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o   <= 1'b0;
      release_context_o <= '0;
      release_cells_o   <= '0;
    end else begin
      release_valid_o   <= retire_take;
      release_context_o <= voq_context(retiring.voq);
      release_cells_o   <= retiring.cells;
    end
  end

  // Packets without a command
  // Their bytes are charged to the balance. If the charge queue is full the
  // charge is lost, but the event is still counted.
  logic charge_push_ready;
  logic stray_valid;
  aln_voq_op_t stray_charge;

  aln_fifo #(
      .data_t(aln_voq_op_t),
      .Depth (2)
  ) u_charge_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(seg_missed_q),
      .in_ready_o(charge_push_ready),
      .in_data_i(
      '{
          kind: OpCharge,
          voq: seg_voq_2_q,
          epoch: '0,
          depth: '0,
          head_length: '0,
          done: 1'b0,
          done_packets: '0,
          amount: aln_bytes_t'(seg_bytes_2_q)
      }
      ),
      .out_valid_o(stray_valid),
      .out_ready_i(charge_ready_i),
      .out_data_o(stray_charge),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Partial charges
  // A slot with segmented bytes not yet charged is chosen from a rotating
  // pointer, its amount is read in the next cycle, and the charge waits for a
  // lane cycle without a retirement or a stray-packet charge. The amount is
  // added to the slot's charged count when the lane takes it, so bytes
  // segmented meanwhile stay for a later charge or the retirement.
  logic [CommandSlots-1:0] partial_candidates;
  logic [CommandSlots-1:0] partial_upper;
  logic partial_upper_valid;
  aln_slot_index_t partial_upper_index;
  logic partial_any;
  aln_slot_index_t partial_any_index;
  aln_slot_index_t partial_pointer_q;
  aln_slot_index_t partial_choice;
  logic choose;

  always_comb begin
    for (int slot = 0; slot < CommandSlots; slot++) begin
      partial_candidates[slot] = valid_q[slot] && slots_q[slot].seg_bytes != slots_q[slot].charged
          && !retire_candidates[slot];
    end
  end

  assign partial_upper = partial_candidates & ({CommandSlots{1'b1}} << partial_pointer_q);

  aln_ffs #(
      .Width(CommandSlots)
  ) u_partial_upper_ffs (
      .vec_i   (partial_upper),
      .valid_o (partial_upper_valid),
      .index_o (partial_upper_index),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index of the slot is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aln_ffs #(
      .Width(CommandSlots)
  ) u_partial_any_ffs (
      .vec_i   (partial_candidates),
      .valid_o (partial_any),
      .index_o (partial_any_index),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index of the slot is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign partial_choice = partial_upper_valid ? partial_upper_index : partial_any_index;
  assign choose = partial_any && !choose_valid_q && !partial_valid_q;
  assign partial_take = partial_valid_q && charge_ready_i && !stray_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choose_valid_q    <= 1'b0;
      choose_slot_q     <= '0;
      partial_pointer_q <= '0;
      partial_valid_q   <= 1'b0;
      partial_slot_q    <= '0;
      partial_amount_q  <= '0;
      partial_epoch_q   <= '0;
      partial_voq_q     <= '0;
    end else begin
      choose_valid_q <= choose;
      if (choose) begin
        choose_slot_q     <= partial_choice;
        partial_pointer_q <= partial_choice + 1'b1;
      end
      if (choose_valid_q) begin
        partial_valid_q  <= 1'b1;
        partial_slot_q   <= choose_slot_q;
        partial_amount_q <= slots_q[choose_slot_q].seg_bytes - slots_q[choose_slot_q].charged;
        partial_epoch_q  <= slots_q[choose_slot_q].epoch;
        partial_voq_q    <= slots_q[choose_slot_q].voq;
      end else if (partial_take) begin
        partial_valid_q <= 1'b0;
      end
    end
  end

  assign charge_valid_o = stray_valid || partial_valid_q;
  always_comb begin
    charge_o = stray_charge;
    if (!stray_valid) begin
      charge_o = '{
          kind: OpPartial,
          voq: partial_voq_q,
          epoch: partial_epoch_q,
          depth: '0,
          head_length: '0,
          done: 1'b0,
          done_packets: '0,
          amount: partial_amount_q
      };
    end
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_o   <= 1'b0;
      no_command_o <= 1'b0;
      tm_voq_o     <= '0;
    end else begin
      mismatch_o   <= mismatch_retire || close_missed_q;
      no_command_o <= seg_missed_q;
      if (mismatch_retire) begin
        tm_voq_o <= voq_id(retiring.voq);
      end else if (close_missed_q) begin
        tm_voq_o <= voq_id(close_voq_2_q);
      end else begin
        tm_voq_o <= voq_id(seg_voq_2_q);
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  alloc_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !valid_q[alloc_i.slot])
  else $error("aln_voq_slots: slot %0d allocated twice", alloc_i.slot);

  one_slot_per_voq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seg_match))
  else $error("aln_voq_slots: two slots hold one VOQ");

  counts_land_in_held_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((seg_match_q | close_match_q) & ~valid_q) == '0)
  else $error("aln_voq_slots: count for a freed slot");

  partial_within_segmented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      partial_take |-> valid_q[partial_slot_q]
      && partial_amount_q <= slots_q[partial_slot_q].seg_bytes - slots_q[partial_slot_q].charged)
  else
    $error("aln_voq_slots: partial charge beyond the segmented bytes of slot %0d", partial_slot_q);

  staged_slot_not_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_take |-> !partial_staged[retire_index])
  else $error("aln_voq_slots: slot %0d retired with a partial charge staged", retire_index);

  charge_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_missed_q |-> charge_push_ready)
  else $warning("aln_voq_slots: charge for a packet without command dropped");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
