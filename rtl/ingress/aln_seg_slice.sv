// Data slice of the segmenter. It holds the same Width bits of every 16-byte
// lane through the input buffer, stage A, the residue and the two output
// cells, and cuts them with the lane muxes selected by the residue count of
// the control. Every slice is the same, so the segmenter's data path is
// WordBits / Width copies of this module.
module aln_seg_slice
  import aln_pkg::*;
#(
    parameter  int unsigned Width          = 32,
    localparam int unsigned BeatLanes      = BeatBytes / WordBytes,
    localparam int unsigned CellLanes      = MaxPayloadBytes / WordBytes,
    localparam int unsigned LaneCountWidth = $clog2(CellLanes),
    localparam int unsigned SliceBytes     = Width / 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 beat_valid_i,
    input logic [BeatLanes-1:0][     Width-1:0] data_i,
    input logic [BeatLanes-1:0][SliceBytes-1:0] keep_i,
    input logic                                 pop_i,

    input logic                      advance_i,
    input logic [LaneCountWidth-1:0] residue_count_i,

    output logic [CellLanes-1:0][Width-1:0] first_o,
    output logic [CellLanes-1:0][Width-1:0] tail_o
);

  localparam int unsigned ResidueLanes = CellLanes - 1;

  typedef logic [Width-1:0] lane_t;
  typedef lane_t [BeatLanes-1:0] beat_t;

  // Input buffer
  // Bytes outside tkeep are cleared on the way in, so stage A needs no keep.

  beat_t in_beat;
  beat_t head_beat;
  logic fifo_in_ready;
  logic head_valid;
  logic [1:0] fifo_count;

  always_comb begin
    for (int lane = 0; lane < BeatLanes; lane++) begin
      for (int byte_index = 0; byte_index < SliceBytes; byte_index++) begin
        in_beat[lane][8*byte_index+:8] = keep_i[lane][byte_index] ?
            data_i[lane][8*byte_index+:8] : 8'h00;
      end
    end
  end

  aln_fifo #(
      .data_t(beat_t),
      .Depth (2)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_valid_i),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (in_beat),
      .out_valid_o(head_valid),
      .out_ready_i(pop_i),
      .out_data_o (head_beat),
      .count_o    (fifo_count)
  );

  // Stage A

  beat_t beat_q;
  lane_t [ResidueLanes-1:0] residue_q;
  lane_t [CellLanes-1:0] first_lanes;
  lane_t [CellLanes-1:0] tail_lanes;

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      beat_q <= head_beat;
    end
  end

  // The earlier cell takes the residue and then the beat from lane 0. The
  // tail is what follows it in the beat: the second cell, or the next residue.
  always_comb begin
    for (int lane = 0; lane < CellLanes; lane++) begin
      first_lanes[lane] = '0;
      tail_lanes[lane]  = '0;
      for (int count = 0; count < CellLanes; count++) begin
        if (residue_count_i == LaneCountWidth'(count)) begin
          if (lane < count) begin
            first_lanes[lane] = residue_q[lane];
          end else begin
            first_lanes[lane] = beat_q[lane-count];
          end
          if (lane <= count) begin
            tail_lanes[lane] = beat_q[CellLanes-count+lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      residue_q <= tail_lanes[ResidueLanes-1:0];
    end
  end

  // Output cells

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      first_o <= first_lanes;
      tail_o  <= tail_lanes;
    end
  end

  // Unused outputs
  // The control holds the same buffer state and decides every push and pop.
  logic unused_fifo;
  assign unused_fifo = ^{fifo_in_ready, head_valid, fifo_count};

endmodule
