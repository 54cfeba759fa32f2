// Spray with only word 0 of every cell at its ports. The spray reads only
// word 0 of a cell (destination and length) and carries the other words
// along with it through the same registers and selects, so they are tied to
// zero here and left out of the ring writes. That keeps the netlist small
// enough for eqy.
module aln_eqy_spray_env
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input logic [1:0] data_valid_i,
    input aln_word_t [1:0] data_header_i,
    output logic data_cells_ready_o,
    input logic voq_state_valid_i,
    output logic voq_state_ready_o,
    input aln_word_t voq_state_header_i,
    input logic credit_valid_i,
    output logic credit_ready_o,
    input aln_word_t credit_header_i,
    input logic rescue_valid_i,
    output logic rescue_ready_o,
    input aln_word_t rescue_header_i,
    input aln_copy_tag_t rescue_tag_i,
    input aln_link_mask_t [NumCards-1:0] dst_link_mask_i,
    input aln_link_mask_t link_up_i,
    input aln_tx_status_t [NumLinks-1:0] tx_status_i,
    output logic [SprayLanes-1:0] write_valid_o,
    output aln_link_mask_t [SprayLanes-1:0] write_link_o,
    output aln_word_t [SprayLanes-1:0] write_header_o,
    output aln_link_mask_t drained_o,
    output aln_spray_events_t events_o,
    output aln_spray_detail_t detail_o
);

  function automatic aln_cell_t header_only(aln_word_t header);
    aln_cell_t result;
    result = '0;
    result[0] = header;
    return result;
  endfunction

  aln_cell_req_t [1:0] data_cells;
  aln_ring_write_t [SprayLanes-1:0] ring_write;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      data_cells[lane].valid = data_valid_i[lane];
      data_cells[lane].data  = header_only(data_header_i[lane]);
    end
    for (int lane = 0; lane < SprayLanes; lane++) begin
      write_valid_o[lane]  = ring_write[lane].valid;
      write_link_o[lane]   = ring_write[lane].link_select;
      write_header_o[lane] = ring_write[lane].data[0];
    end
  end

  aln_spray u_spray (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs_i),
      .data_cells_i      (data_cells),
      .data_cells_ready_o(data_cells_ready_o),
      .voq_state_valid_i (voq_state_valid_i),
      .voq_state_ready_o (voq_state_ready_o),
      .voq_state_cell_i  (header_only(voq_state_header_i)),
      .credit_valid_i    (credit_valid_i),
      .credit_ready_o    (credit_ready_o),
      .credit_cell_i     (header_only(credit_header_i)),
      .rescue_valid_i    (rescue_valid_i),
      .rescue_ready_o    (rescue_ready_o),
      .rescue_cell_i     (header_only(rescue_header_i)),
      .rescue_tag_i      (rescue_tag_i),
      .dst_link_mask_i   (dst_link_mask_i),
      .link_up_i         (link_up_i),
      .tx_status_i       (tx_status_i),
      .ring_write_o      (ring_write),
      .drained_o         (drained_o),
      .events_o          (events_o),
      .detail_o          (detail_o)
  );

endmodule
