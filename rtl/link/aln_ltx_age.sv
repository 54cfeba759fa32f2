// Age of the oldest unacknowledged cell of one ring.
// Every cell is stamped with a coarse clock (one step per 64 cycles) when it
// is written. Once the cell at ACKD_SEQ + 1 is older than 8 x REPLAY_TIMEOUT
// the link must fail, so no cell stays on a link long enough for the
// destination to give up on it.
module aln_ltx_age
  import aln_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotBits = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    // The limit is kept in steps of 64 cycles, so the low bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] replay_timeout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic reset_sequence_i,

    input logic                write_i,
    input logic [SlotBits-1:0] write_slot_i,
    input logic [SlotBits-1:0] head_slot_i,
    input logic                outstanding_i,

    output logic expired_o,
    output logic expired_event_o
);

  localparam int unsigned StepBits = 6;
  localparam int unsigned AgeBits = 14;

  typedef logic [AgeBits-1:0] stamp_t;

  logic [StepBits-1:0] step_count_q;
  stamp_t clock_q;
  logic [SlotBits-1:0] read_slot_q;
  logic read_valid_q;
  stamp_t head_stamp;
  stamp_t age;
  stamp_t limit;
  logic too_old;
  logic expired_q;

  // Coarse clock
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

  // Stamps
  // The head stamp is read every cycle. It is only used when the head did
  // not move and was not written in the cycle of the read, because the RAM
  // returns the old word then.
  aln_ram_1r1w #(
      .Depth (Slots),
      .data_t(stamp_t)
  ) u_stamps (
      .clk_i    (clk_i),
      .wr_en_i  (write_i),
      .wr_addr_i(write_slot_i),
      .wr_data_i(clock_q),
      .rd_en_i  (1'b1),
      .rd_addr_i(head_slot_i),
      .rd_data_o(head_stamp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q  <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_slot_q  <= head_slot_i;
      read_valid_q <= outstanding_i && !(write_i && write_slot_i == head_slot_i);
    end
  end

  // Limit of 8 x REPLAY_TIMEOUT in clock steps. Half the stamp range stays
  // above it, so a wrapped age never looks young.
  assign limit = stamp_t'(replay_timeout_i[15:3]);
  assign age = clock_q - head_stamp;
  assign too_old = read_valid_q && outstanding_i && read_slot_q == head_slot_i && age > limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= 1'b0;
    end else if (reset_sequence_i) begin
      expired_q <= 1'b0;
    end else if (too_old) begin
      expired_q <= 1'b1;
    end
  end

  assign expired_o = expired_q;
  assign expired_event_o = too_old && !expired_q && !reset_sequence_i;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  limit_in_half_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !limit[AgeBits-1])
  else $error("aln_ltx_age: age limit beyond half the stamp range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
