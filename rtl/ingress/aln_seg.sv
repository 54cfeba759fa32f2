// Segmenter. A packet's byte 240k starts its cell k, so every cell boundary
// falls on a 16-byte lane of some beat and the residue carried between beats
// is a whole number of lanes. The control counts the residue and builds the
// headers, and identical data slices, each the same bits of every lane, cut
// the beats with lane muxes selected by that count. This module only wires
// them together.
module aln_seg
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    // The control reads only the card number of the register struct
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axis_tvalid_i,
    output logic s_axis_tready_o,
    input logic [BeatBits-1:0] s_axis_tdata_i,
    input logic [BeatBytes-1:0] s_axis_tkeep_i,
    input logic s_axis_tlast_i,
    input aln_ingress_user_t s_axis_tuser_i,
    input logic restart_valid_i,
    input aln_seg_restart_t restart_i,
    output aln_voq_id_t old_voq_o,
    input logic old_i,
    output aln_cell_req_t [1:0] cells_o,
    input logic cells_ready_i,
    output logic report_valid_o,
    output aln_seg_report_t report_o,
    output logic init_done_o,
    output aln_seg_events_t events_o
);

  localparam int unsigned Slices = 4;
  localparam int unsigned SliceWidth = WordBits / Slices;
  localparam int unsigned SliceBytes = SliceWidth / 8;
  localparam int unsigned BeatLanes = BeatBytes / WordBytes;
  localparam int unsigned CellLanes = MaxPayloadBytes / WordBytes;
  localparam int unsigned LaneCountWidth = $clog2(CellLanes);
  localparam int unsigned PadBits = CellBits - HeaderBits - CellLanes * WordBits;

  typedef logic [BeatLanes-1:0][WordBits-1:0] beat_lanes_t;
  typedef logic [BeatLanes-1:0][WordBytes-1:0] beat_keep_t;
  typedef logic [CellLanes-1:0][WordBits-1:0] cell_lanes_t;

  beat_lanes_t beat_data;
  beat_keep_t beat_keep;
  logic beat_valid;
  logic pop;
  logic advance;
  logic [LaneCountWidth-1:0] residue_count;
  logic [1:0] cell_valids;
  aln_cell_hdr_t [1:0] cell_headers;
  cell_lanes_t [1:0] cell_lanes;

  assign beat_data = s_axis_tdata_i;
  assign beat_keep = s_axis_tkeep_i;

  // Control

  aln_seg_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .card_id_i      (regs_i.card_id),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .restart_valid_i(restart_valid_i),
      .restart_i      (restart_i),
      .old_voq_o      (old_voq_o),
      .old_i          (old_i),
      .beat_valid_o   (beat_valid),
      .pop_o          (pop),
      .advance_o      (advance),
      .residue_count_o(residue_count),
      .cell_valid_o   (cell_valids),
      .cell_header_o  (cell_headers),
      .cells_ready_i  (cells_ready_i),
      .report_valid_o (report_valid_o),
      .report_o       (report_o),
      .init_done_o    (init_done_o),
      .events_o       (events_o)
  );

  // Data slices

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    logic [BeatLanes-1:0][SliceWidth-1:0] data;
    logic [BeatLanes-1:0][SliceBytes-1:0] keep;
    logic [CellLanes-1:0][SliceWidth-1:0] first;
    logic [CellLanes-1:0][SliceWidth-1:0] tail;

    for (genvar lane = 0; lane < BeatLanes; lane++) begin : g_beat_lane
      assign data[lane] = beat_data[lane][slice*SliceWidth+:SliceWidth];
      assign keep[lane] = beat_keep[lane][slice*SliceBytes+:SliceBytes];
    end

    aln_seg_slice #(
        .Width(SliceWidth)
    ) u_slice (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .beat_valid_i   (beat_valid),
        .data_i         (data),
        .keep_i         (keep),
        .pop_i          (pop),
        .advance_i      (advance),
        .residue_count_i(residue_count),
        .first_o        (first),
        .tail_o         (tail)
    );

    for (genvar lane = 0; lane < CellLanes; lane++) begin : g_cell_lane
      assign cell_lanes[0][lane][slice*SliceWidth+:SliceWidth] = first[lane];
      assign cell_lanes[1][lane][slice*SliceWidth+:SliceWidth] = tail[lane];
    end
  end

  // Cells

  for (genvar index = 0; index < 2; index++) begin : g_cell
    assign cells_o[index] = '{
            valid: cell_valids[index],
            data: aln_cell_t'({PadBits'(0), cell_lanes[index], cell_headers[index]})
        };
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && !s_axis_tready_o && init_done_o |=> s_axis_tvalid_i && $stable(
      {s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tuser_i}
  ))
  else $error("aln_seg: input beat withdrawn or changed before ready");

  output_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cells_o[0].valid && !cells_ready_i |=> $stable(
      cells_o
  ))
  else $error("aln_seg: cells changed before ready");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
