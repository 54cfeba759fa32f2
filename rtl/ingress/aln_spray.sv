// Spray. Data cells from the segmenter take lanes 0 and 1, and rescued,
// turned-back and control cells take lane 2. The control chooses the links
// from the cells' headers, and the cell store, cut into slices of whole words,
// holds the cells and moves them by the control's loads and selects.
module aln_spray
  import aln_pkg::*;
  import aln_spray_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_cell_req_t [1:0] data_cells_i,
    output logic data_cells_ready_o,
    input logic voq_state_valid_i,
    output logic voq_state_ready_o,
    input aln_cell_t voq_state_cell_i,
    input logic credit_valid_i,
    output logic credit_ready_o,
    input aln_cell_t credit_cell_i,
    input logic rescue_valid_i,
    output logic rescue_ready_o,
    input aln_cell_t rescue_cell_i,
    input aln_copy_tag_t rescue_tag_i,
    input aln_link_mask_t [NumCards-1:0] dst_link_mask_i,
    input aln_link_mask_t link_up_i,
    input aln_tx_status_t [NumLinks-1:0] tx_status_i,
    output aln_ring_write_t [SprayLanes-1:0] ring_write_o,
    output aln_link_mask_t drained_o,
    output aln_spray_events_t events_o,
    output aln_spray_detail_t detail_o
);

  localparam int unsigned Lanes = SprayLanes;
  localparam int unsigned TurnDepth = SprayTurnDepth;

  // Words of every cell in one slice of the cell store. Two words keep a
  // slice well below the size of a layout block.
  localparam int unsigned SliceWords = 2;
  localparam int unsigned Slices = CellWords / SliceWords;

  typedef logic [SliceWords-1:0][WordBits-1:0] part_t;

  // Control

  logic [1:0] data_valid;
  aln_spray_header_t [1:0] data_header;
  logic [Lanes-1:0] write_valid;
  aln_link_mask_t [Lanes-1:0] write_select;
  logic data_push;
  logic data_pop;
  logic control_push;
  logic control_pop;
  logic take_rescue;
  logic take_voq_state;
  logic [SpraySlots-1:0] slot_load;
  logic turn_open;
  logic turn_shift;
  logic [TurnDepth-1:0][Lanes-1:0] turn_write;

  for (genvar lane = 0; lane < 2; lane++) begin : g_data
    assign data_valid[lane]  = data_cells_i[lane].valid;
    assign data_header[lane] = spray_header(data_cells_i[lane].data[0]);
  end

  aln_spray_control #(
      .Cfg(Cfg)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .data_valid_i      (data_valid),
      .data_header_i     (data_header),
      .data_cells_ready_o(data_cells_ready_o),
      .voq_state_valid_i (voq_state_valid_i),
      .voq_state_ready_o (voq_state_ready_o),
      .voq_state_header_i(spray_header(voq_state_cell_i[0])),
      .credit_valid_i    (credit_valid_i),
      .credit_ready_o    (credit_ready_o),
      .credit_header_i   (spray_header(credit_cell_i[0])),
      .rescue_valid_i    (rescue_valid_i),
      .rescue_ready_o    (rescue_ready_o),
      .rescue_header_i   (spray_header(rescue_cell_i[0])),
      .rescue_tag_i      (rescue_tag_i),
      .dst_link_mask_i   (dst_link_mask_i),
      .link_up_i         (link_up_i),
      .tx_status_i       (tx_status_i),
      .write_valid_o     (write_valid),
      .write_select_o    (write_select),
      .drained_o         (drained_o),
      .events_o          (events_o),
      .detail_o          (detail_o),
      .data_push_o       (data_push),
      .data_pop_o        (data_pop),
      .control_push_o    (control_push),
      .control_pop_o     (control_pop),
      .take_rescue_o     (take_rescue),
      .take_voq_state_o  (take_voq_state),
      .slot_load_o       (slot_load),
      .turn_open_o       (turn_open),
      .turn_shift_o      (turn_shift),
      .turn_write_o      (turn_write)
  );

  // Cell store

  part_t [Slices-1:0][Lanes-1:0] lane_part;

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    part_t [1:0] data_part;

    assign data_part[0] = data_cells_i[0].data[slice*SliceWords+:SliceWords];
    assign data_part[1] = data_cells_i[1].data[slice*SliceWords+:SliceWords];

    aln_spray_slice #(
        .Words(SliceWords)
    ) u_slice (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .data_i          (data_part),
        .data_push_i     (data_push),
        .data_pop_i      (data_pop),
        .voq_state_i     (voq_state_cell_i[slice*SliceWords+:SliceWords]),
        .credit_i        (credit_cell_i[slice*SliceWords+:SliceWords]),
        .rescue_i        (rescue_cell_i[slice*SliceWords+:SliceWords]),
        .control_push_i  (control_push),
        .control_pop_i   (control_pop),
        .take_rescue_i   (take_rescue),
        .take_voq_state_i(take_voq_state),
        .slot_load_i     (slot_load),
        .turn_open_i     (turn_open),
        .turn_shift_i    (turn_shift),
        .turn_write_i    (turn_write),
        .lane_o          (lane_part[slice])
    );
  end

  // Ring writes

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign ring_write_o[lane].valid = write_valid[lane];
    assign ring_write_o[lane].link_select = write_select[lane];
    for (genvar slice = 0; slice < Slices; slice++) begin : g_part
      assign ring_write_o[lane].data[slice*SliceWords+:SliceWords] = lane_part[slice][lane];
    end
  end

  // Unused
  logic unused_signals;
  assign unused_signals = ^regs_i;

`ifndef SYNTHESIS
  // Input handshakes
  // The intake takes nothing in the first cycle after reset, so its pushes
  // stand for the cycles in which a cell can be taken.

  /* verilator lint_off SYNCASYNCNET */
  data_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_cells_i[1].valid |-> data_cells_i[0].valid)
  else $error("aln_spray: second data cell without the first");

  data_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_push && !data_cells_ready_o |=> $stable(
      data_cells_i
  ))
  else $error("aln_spray: data cells changed before ready");

  rescue_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rescue_valid_i && !rescue_ready_o && control_push |=> rescue_valid_i && $stable(
      rescue_cell_i
  ) && $stable(
      rescue_tag_i
  ))
  else $error("aln_spray: rescue cell changed before ready");

  voq_state_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      voq_state_valid_i && !voq_state_ready_o && control_push |=> voq_state_valid_i && $stable(
      voq_state_cell_i
  ))
  else $error("aln_spray: VOQ-state cell changed before ready");

  credit_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid_i && !credit_ready_o && control_push |=> credit_valid_i && $stable(
      credit_cell_i
  ))
  else $error("aln_spray: credit cell changed before ready");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
