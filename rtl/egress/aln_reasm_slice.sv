// One bit range of every payload chunk in reassembly.
// A slice holds SliceBits of each 128-bit chunk through the pair register,
// the rotation to the write position, the ring of four beats and the output
// beat register. Every select and enable comes from aln_reasm_control, so the
// slices are identical and differ only in the bits they are given.
module aln_reasm_slice
  import aln_pkg::*;
  import aln_reasm_pkg::*;
#(
    parameter int unsigned SliceBits = ChunkBits / SliceCount
) (
    input logic clk_i,
    input logic load_i,
    input logic [PairChunks-1:0][SliceBits-1:0] pair_i,
    input logic append_zero_i,
    input logic [PositionBits-1:0] write_at_i,
    input logic [RingChunks-1:0] written_i,
    input logic fire_i,
    input logic [SlotBits-1:0] read_slot_i,
    output logic [BeatChunks-1:0][SliceBits-1:0] data_o
);

  typedef logic [RingChunks-1:0][SliceBits-1:0] ring_t;

  // Pair register
  logic [PairChunks-1:0][SliceBits-1:0] pair_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      pair_q <= pair_i;
    end
  end

  // Ring write
  ring_t block;
  ring_t ring_q;

  always_comb begin
    ring_t raw;
    raw = '0;
    if (!append_zero_i) begin
      raw[PairChunks-1:0] = pair_q;
    end
    block = ring_t'({raw, raw} >> (SliceBits * (RingChunks - 32'(write_at_i))));
  end

  always_ff @(posedge clk_i) begin
    for (int chunk = 0; chunk < RingChunks; chunk++) begin
      if (written_i[chunk]) begin
        ring_q[chunk] <= block[chunk];
      end
    end
  end

  // Output beat
  logic [BeatChunks-1:0][SliceBits-1:0] data_q;

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      data_q <= ring_q[read_slot_i*BeatChunks+:BeatChunks];
    end
  end

  assign data_o = data_q;

endmodule
