// Spray cell store, one slice of words of every cell the spray holds: the
// input FIFOs, the decision slots, the output stage and the turn-back queue.
// The control moves the cells with its loads and selects and reads only its
// own copy of their headers, so every slice is the same.
module aln_spray_slice
  import aln_pkg::*;
  import aln_spray_pkg::*;
#(
    parameter int unsigned Words = 2
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic [               1:0][     Words-1:0][WordBits-1:0] data_i,
    input  logic                                                    data_push_i,
    input  logic                                                    data_pop_i,
    input  logic [         Words-1:0][  WordBits-1:0]               voq_state_i,
    input  logic [         Words-1:0][  WordBits-1:0]               credit_i,
    input  logic [         Words-1:0][  WordBits-1:0]               rescue_i,
    input  logic                                                    control_push_i,
    input  logic                                                    control_pop_i,
    input  logic                                                    take_rescue_i,
    input  logic                                                    take_voq_state_i,
    input  logic [    SpraySlots-1:0]                               slot_load_i,
    input  logic                                                    turn_open_i,
    input  logic                                                    turn_shift_i,
    input  logic [SprayTurnDepth-1:0][SprayLanes-1:0]               turn_write_i,
    output logic [    SprayLanes-1:0][     Words-1:0][WordBits-1:0] lane_o
);

  localparam int unsigned Lanes = SprayLanes;
  localparam int unsigned Slots = SpraySlots;
  localparam int unsigned ControlSlot = SprayControlSlot;
  localparam int unsigned TurnDepth = SprayTurnDepth;

  typedef logic [Words-1:0][WordBits-1:0] part_t;
  typedef part_t [1:0] pair_t;

  // Input FIFOs
  // Each slice has its own copy of both FIFOs. The control's header FIFOs
  // see the same pushes and pops, so every copy moves in step with them.

  logic data_ready;
  logic data_valid;
  pair_t data_head;
  logic [1:0] data_count;
  part_t control_in;
  logic control_ready;
  logic control_valid;
  part_t control_head;
  logic [1:0] control_count;

  aln_fifo #(
      .data_t(pair_t),
      .Depth (2)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_push_i),
      .in_ready_o (data_ready),
      .in_data_i  (data_i),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop_i),
      .out_data_o (data_head),
      .count_o    (data_count)
  );

  always_comb begin
    if (take_rescue_i) begin
      control_in = rescue_i;
    end else if (take_voq_state_i) begin
      control_in = voq_state_i;
    end else begin
      control_in = credit_i;
    end
  end

  aln_fifo #(
      .data_t(part_t),
      .Depth (2)
  ) u_control_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (control_push_i),
      .in_ready_o (control_ready),
      .in_data_i  (control_in),
      .out_valid_o(control_valid),
      .out_ready_i(control_pop_i),
      .out_data_o (control_head),
      .count_o    (control_count)
  );

  // Decision slots

  part_t [Slots-1:0] incoming;
  part_t [Slots-1:0] slot_q;

  assign incoming[0] = data_head[0];
  assign incoming[1] = data_head[1];
  assign incoming[ControlSlot] = control_head;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_load_i[slot]) begin
        slot_q[slot] <= incoming[slot];
      end
    end
  end

  // Output stage

  part_t [Lanes-1:0] lane_q;
  part_t [TurnDepth-1:0] turn_q;

  always_ff @(posedge clk_i) begin
    lane_q[0] <= slot_q[0];
    lane_q[1] <= slot_q[1];
    lane_q[ControlSlot] <= turn_open_i ? turn_q[0] : slot_q[ControlSlot];
  end

  assign lane_o = lane_q;

  // Turn-back queue
  // A write takes precedence over the shift. Its selects depend on the final
  // choice, which arrives late, so they drive only the last multiplexers
  // ahead of each flop. At most one lane writes an entry.

  part_t [TurnDepth-1:0] turn_in;
  part_t [TurnDepth-1:0] turn_after;
  logic  [TurnDepth-1:0] turn_written;

  always_comb begin
    for (int entry = 0; entry < TurnDepth; entry++) begin
      if (turn_write_i[entry][2]) begin
        turn_in[entry] = lane_q[2];
      end else if (turn_write_i[entry][1]) begin
        turn_in[entry] = lane_q[1];
      end else begin
        turn_in[entry] = lane_q[0];
      end
      turn_written[entry] = turn_write_i[entry] != '0;
    end
    for (int entry = 0; entry < TurnDepth - 1; entry++) begin
      turn_after[entry] = turn_q[entry+1];
    end
    turn_after[TurnDepth-1] = turn_q[TurnDepth-1];
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < TurnDepth; entry++) begin
      if (turn_written[entry] || turn_shift_i) begin
        turn_q[entry] <= turn_written[entry] ? turn_in[entry] : turn_after[entry];
      end
    end
  end

  // Unused
  logic unused_signals;
  assign unused_signals = ^{data_ready, data_count, control_ready, control_count};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  data_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_pop_i |-> data_valid)
  else $error("aln_spray_slice: data FIFO out of step with the control");

  control_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_pop_i |-> control_valid)
  else $error("aln_spray_slice: control FIFO out of step with the control");

  for (genvar entry = 0; entry < TurnDepth; entry++) begin : g_turn_check
    turn_write_one_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(turn_write_i[entry]))
    else $error("aln_spray_slice: turn-back entry %0d written by several lanes", entry);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
