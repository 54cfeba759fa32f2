// Copy mark and hold limit of one ring.
// The copy mark remembers the first cell after the last copy, so copies and
// rescues read only the cells after it. A second stamp RAM, on a clock of
// 8-cycle steps, gives the age of the oldest uncopied cell, and the hold
// output asks for a copy once that age passes the hold limit.
module aln_ltx_hold
  import aln_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotBits = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [15:0] replay_timeout_i,
    input logic [15:0] ack_latency_i,
    input logic reset_sequence_i,
    // Assertions only: the transmitter is in UP
    /* verilator lint_off UNUSEDSIGNAL */
    input logic up_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic          write_i,
    input aln_link_seq_t acked_seq_i,
    input aln_link_seq_t next_transmit_seq_i,

    input  logic          copy_hold_i,
    input  logic          copy_done_i,
    // First cell the copy did not read
    input  aln_link_seq_t copy_end_i,
    output aln_link_seq_t first_uncopied_o,
    output logic          hold_o
);

  localparam int unsigned StepBits = 3;
  localparam int unsigned HoldStampBits = 16;
  localparam int unsigned HoldCycleBits = 17;

  typedef logic [HoldStampBits-1:0] stamp_t;
  typedef logic [HoldCycleBits-1:0] hold_cycles_t;

  logic [StepBits-1:0] step_count_q;
  stamp_t clock_q;
  // The limit is kept in whole clock steps
  /* verilator lint_off UNUSEDSIGNAL */
  logic [16:0] limit_cycles;
  /* verilator lint_on UNUSEDSIGNAL */
  stamp_t limit_q;
  hold_cycles_t hold_cycles_q;

  logic mark_valid_q;
  aln_link_seq_t mark_q;
  logic mark_in_range;
  aln_link_seq_t first_uncopied;
  logic uncopied;
  logic [SlotBits-1:0] head_slot;
  logic [SlotBits-1:0] write_slot;

  logic [SlotBits-1:0] read_slot_q;
  logic read_valid_q;
  stamp_t head_stamp;
  stamp_t age;
  logic too_old;
  logic hold_q;
  logic ended_early;
  logic backoff_q;
  logic in_backoff;
  hold_cycles_t backoff_count_q;

  // Clock of 8-cycle steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_count_q <= '0;
      clock_q      <= '0;
    end else begin
      step_count_q <= step_count_q + 1'b1;
      if (step_count_q == '1) begin
        clock_q <= clock_q + 1'b1;
      end
    end
  end

  // Hold limit, (REPLAY_TIMEOUT + ACK_LATENCY) / 2 + 64, in clock steps for
  // the age and in cycles for the backoff. It is registered, because it only
  // follows the registers.
  assign limit_cycles = 17'(replay_timeout_i) + 17'(ack_latency_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q       <= '0;
      hold_cycles_q <= '0;
    end else begin
      limit_q       <= stamp_t'(limit_cycles[16:4]) + stamp_t'(8);
      hold_cycles_q <= hold_cycles_t'(limit_cycles[16:1]) + hold_cycles_t'(64);
    end
  end

  // Copy mark
  // It holds while it lies in ACKD_SEQ + 1 to NTS, and is dropped once the
  // Acks pass it. A copy that ended early leaves it at the first unread cell.
  assign mark_in_range = mark_q - acked_seq_i - 1'b1 <= next_transmit_seq_i - acked_seq_i - 1'b1;
  assign first_uncopied = (mark_valid_q && mark_in_range) ? mark_q : acked_seq_i + 1'b1;
  assign uncopied = first_uncopied != next_transmit_seq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
      mark_q       <= '0;
    end else if (reset_sequence_i) begin
      mark_valid_q <= 1'b0;
    end else if (copy_done_i) begin
      mark_valid_q <= 1'b1;
      mark_q       <= copy_end_i;
    end else if (!mark_in_range) begin
      mark_valid_q <= 1'b0;
    end
  end

  // Stamps
  // The head stamp is used only when the head did not move and was not
  // written in the cycle of the read, because the RAM returns the old word
  // then.
  assign head_slot  = first_uncopied[SlotBits-1:0];
  assign write_slot = next_transmit_seq_i[SlotBits-1:0];

  aln_ram_1r1w #(
      .Depth (Slots),
      .data_t(stamp_t)
  ) u_stamps (
      .clk_i    (clk_i),
      .wr_en_i  (write_i),
      .wr_addr_i(write_slot),
      .wr_data_i(clock_q),
      .rd_en_i  (1'b1),
      .rd_addr_i(head_slot),
      .rd_data_o(head_stamp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q  <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_slot_q  <= head_slot;
      read_valid_q <= uncopied && !(write_i && write_slot == head_slot);
    end
  end

  // Hold
  // A copy in progress or just ended masks it, because the mark reaches the
  // head read a cycle later. After a copy that ended early the next one waits
  // a whole hold limit, or a link that is the only way to a destination would
  // spend its time in copies that the spray cannot take. The backoff counts
  // cycles from the early end and is compared with the current limit where
  // the hold uses it, so a timer write moves its end either way, as fast as
  // it makes a waiting cell too old. The count saturates above any limit.
  assign age = clock_q - head_stamp;
  assign too_old = read_valid_q && uncopied && read_slot_q == head_slot && age > limit_q;
  assign ended_early = copy_done_i && copy_end_i != next_transmit_seq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_q       <= 1'b0;
      backoff_count_q <= '0;
    end else if (reset_sequence_i) begin
      backoff_q       <= 1'b0;
      backoff_count_q <= '0;
    end else if (ended_early) begin
      backoff_q       <= 1'b1;
      backoff_count_q <= '0;
    end else if (backoff_q && backoff_count_q != '1) begin
      backoff_count_q <= backoff_count_q + 1'b1;
    end
  end

  assign in_backoff = backoff_q && backoff_count_q < hold_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= too_old && !in_backoff && !copy_hold_i && !copy_done_i && !reset_sequence_i;
    end
  end

  assign first_uncopied_o = first_uncopied;
  assign hold_o = hold_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  limit_in_half_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !limit_q[HoldStampBits-1])
  else $error("aln_ltx_hold: hold limit beyond half the stamp range");

  mark_inside_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_uncopied - acked_seq_i - 1'b1 <= next_transmit_seq_i - acked_seq_i - 1'b1)
  else $error("aln_ltx_hold: first uncopied cell outside ACKD_SEQ + 1 .. NTS");

  // Cycles since the last early end and since the limit last changed, both
  // saturating
  hold_cycles_t since_early_q;
  logic [1:0] since_change_q;
  hold_cycles_t limit_seen_q;
  logic limit_changed;
  logic up_q;

  assign limit_changed = hold_cycles_q != limit_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_early_q  <= '1;
      since_change_q <= '1;
      limit_seen_q   <= '0;
      up_q           <= 1'b0;
    end else begin
      limit_seen_q <= hold_cycles_q;
      up_q         <= up_i;
      if (reset_sequence_i) begin
        since_early_q <= '1;
      end else if (ended_early) begin
        since_early_q <= '0;
      end else if (since_early_q != '1) begin
        since_early_q <= since_early_q + 1'b1;
      end
      if (limit_changed) begin
        since_change_q <= '0;
      end else if (since_change_q != '1) begin
        since_change_q <= since_change_q + 1'b1;
      end
    end
  end

  // The oldest uncopied cell of a link in UP is copied by the time its age
  // is two steps past the limit, because the copy starts two cycles after
  // the cell passes it. After an early end the copy waits one hold limit and
  // those two cycles, and after a timer write that lowers the limit only the
  // two cycles. RETRAIN copies only on entry, so a copy that falls due there
  // starts in the cycle after the return to UP.
  copy_by_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      up_i && up_q && too_old && age > limit_q + stamp_t'(2) &&
      since_early_q > hold_cycles_q + hold_cycles_t'(2) && !limit_changed &&
      since_change_q >= 2'd2 |-> copy_hold_i)
  else $error("aln_ltx_hold: uncopied cell held past the hold limit");

  // After an early end the hold starts no copy until more than one hold
  // limit has passed, the limit of the cycle it decided in
  no_hold_in_backoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> since_early_q > limit_seen_q)
  else $error("aln_ltx_hold: copy started within a hold limit of an early end");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
