// Packet reassembly from released cells into egress beats.
// The control unit checks the packets and steers the ring, and the payload is
// carried by identical slices, each holding the same bit range of every
// 128-bit chunk. Nothing but wiring sits at this level.
module aln_reasm
  import aln_pkg::*;
  import aln_reasm_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_release_cell_t [1:0] release_i,
    output logic release_ready_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [BeatBits-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic m_axis_tlast_o,
    output aln_egress_user_t m_axis_tuser_o,
    output aln_reasm_events_t events_o,
    output aln_reasm_detail_t detail_o
);

  localparam int unsigned SliceBits = ChunkBits / SliceCount;
  localparam int unsigned PayloadOffsetBits = HeaderBytes * 8;

  // Control
  logic [1:0][CellBits-1:0] flat;
  logic [1:0] release_valid;
  logic [1:0] release_ecc;
  aln_cell_hdr_t [1:0] headers;
  logic load;
  logic append_zero;
  logic [PositionBits-1:0] write_at;
  logic [RingChunks-1:0] written;
  logic fire;
  logic [SlotBits-1:0] read_slot;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign flat[lane] = release_i[lane].data;
    assign release_valid[lane] = release_i[lane].valid;
    assign release_ecc[lane] = release_i[lane].ecc_error;
    assign headers[lane] = aln_cell_hdr_t'(flat[lane][HeaderBits-1:0]);
  end

  aln_reasm_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .release_valid_i(release_valid),
      .release_ecc_i  (release_ecc),
      .header_i       (headers),
      .load_o         (load),
      .append_zero_o  (append_zero),
      .write_at_o     (write_at),
      .written_o      (written),
      .fire_o         (fire),
      .read_slot_o    (read_slot),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .events_o       (events_o),
      .detail_o       (detail_o)
  );

  assign release_ready_o = load;

  // Payload slices
  // Chunks 0 to 14 of a pair come from lane 0 and chunks 15 to 29 from lane 1.
  for (genvar slice = 0; slice < SliceCount; slice++) begin : g_slice
    logic [PairChunks-1:0][SliceBits-1:0] pair;
    logic [BeatChunks-1:0][SliceBits-1:0] data;

    for (genvar chunk = 0; chunk < PairChunks; chunk++) begin : g_pair
      assign pair[chunk] = flat[chunk/CellChunks][
          PayloadOffsetBits+(chunk%CellChunks)*ChunkBits+slice*SliceBits+:SliceBits];
    end

    aln_reasm_slice #(
        .SliceBits(SliceBits)
    ) u_slice (
        .clk_i        (clk_i),
        .load_i       (load),
        .pair_i       (pair),
        .append_zero_i(append_zero),
        .write_at_i   (write_at),
        .written_i    (written),
        .fire_i       (fire),
        .read_slot_i  (read_slot),
        .data_o       (data)
    );

    for (genvar chunk = 0; chunk < BeatChunks; chunk++) begin : g_beat
      assign m_axis_tdata_o[chunk*ChunkBits+slice*SliceBits+:SliceBits] = data[chunk];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^regs_i;

`ifndef SYNTHESIS
  // The beat registers are split between the control and the slices, so the
  // handshake of the whole beat is checked here.
  /* verilator lint_off SYNCASYNCNET */
  beat_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tlast_o
  ) && $stable(
      m_axis_tkeep_o
  ))
  else $error("aln_reasm: beat changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
