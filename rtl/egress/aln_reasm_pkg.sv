// Reassembly data path geometry
package aln_reasm_pkg;
  import aln_pkg::*;

  // Payload chunks of 16 bytes
  localparam int unsigned ChunkBits = WordBits;
  localparam int unsigned BeatChunks = BeatBytes / WordBytes;
  localparam int unsigned BeatChunkBits = $clog2(BeatChunks);
  localparam int unsigned CellChunks = MaxPayloadBytes / WordBytes;
  localparam int unsigned PairChunks = 2 * CellChunks;

  // Ring of beats
  localparam int unsigned RingBeats = 4;
  localparam int unsigned RingChunks = RingBeats * BeatChunks;
  localparam int unsigned PositionBits = $clog2(RingChunks);
  localparam int unsigned SlotBits = $clog2(RingBeats);

  // The data path is cut into identical slices, each carrying the same bit
  // range of every chunk.
  localparam int unsigned SliceCount = 4;
endpackage
