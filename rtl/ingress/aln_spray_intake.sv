// Spray intake. Data cells enter a FIFO of two pairs, and rescued, copied and
// control cells a FIFO of two cells, with rescued and copied cells first and
// VOQ-state and credit cells sharing the rest round-robin. These FIFOs hold
// the headers and copy tags only, and the cell store keeps the cells in
// FIFOs of its own that take the same pushes and pops.
module aln_spray_intake
  import aln_pkg::*;
  import aln_spray_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic              [1:0] data_valid_i,
    input  aln_spray_header_t [1:0] data_header_i,
    output logic                    data_ready_o,
    input  logic                    voq_state_valid_i,
    output logic                    voq_state_ready_o,
    input  aln_spray_header_t       voq_state_header_i,
    input  logic                    credit_valid_i,
    output logic                    credit_ready_o,
    input  aln_spray_header_t       credit_header_i,
    input  logic                    rescue_valid_i,
    output logic                    rescue_ready_o,
    input  aln_spray_header_t       rescue_header_i,
    input  aln_copy_tag_t           rescue_tag_i,
    output logic                    data_push_o,
    input  logic                    data_pop_i,
    output logic                    data_head_valid_o,
    output logic                    data_head_second_o,
    output aln_spray_header_t [1:0] data_head_o,
    output logic                    control_push_o,
    input  logic                    control_pop_i,
    output logic                    take_rescue_o,
    output logic                    take_voq_state_o,
    output logic                    control_head_valid_o,
    output aln_spray_header_t       control_head_o,
    output aln_copy_tag_t           control_head_tag_o
);

  typedef struct packed {
    logic second;
    aln_spray_header_t [1:0] header;
  } pair_t;

  typedef struct packed {
    aln_copy_tag_t     tag;
    aln_spray_header_t header;
  } control_entry_t;

  // No cell is taken in the first cycle after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Data input

  pair_t data_in;
  pair_t data_head;
  logic data_fifo_ready;
  logic [1:0] data_fifo_count;

  assign data_in = '{second: data_valid_i[1], header: data_header_i};
  assign data_push_o = data_valid_i[0] && alive_q;
  assign data_ready_o = data_fifo_ready && alive_q;

  aln_fifo #(
      .data_t(pair_t),
      .Depth (2)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_push_o),
      .in_ready_o (data_fifo_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_head_valid_o),
      .out_ready_i(data_pop_i),
      .out_data_o (data_head),
      .count_o    (data_fifo_count)
  );

  assign data_head_second_o = data_head.second;
  assign data_head_o = data_head.header;

  // Rescue and control input
  // Only copied cells carry a tag.

  logic control_fifo_ready;
  logic control_accept;
  logic [1:0] control_grant;
  logic control_grant_valid;
  logic control_grant_index;
  control_entry_t control_in;
  control_entry_t control_head;
  logic [1:0] control_fifo_count;

  assign control_accept = control_fifo_ready && alive_q;

  aln_rr_arb #(
      .NumReq(2)
  ) u_control_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        ({credit_valid_i, voq_state_valid_i}),
      .advance_i    (control_accept && !rescue_valid_i),
      .grant_valid_o(control_grant_valid),
      .grant_o      (control_grant),
      .grant_index_o(control_grant_index)
  );

  assign rescue_ready_o = control_accept;
  assign voq_state_ready_o = control_accept && !rescue_valid_i && control_grant[0];
  assign credit_ready_o = control_accept && !rescue_valid_i && control_grant[1];
  assign take_rescue_o = rescue_valid_i;
  assign take_voq_state_o = control_grant[0];
  assign control_push_o = alive_q && (rescue_valid_i || control_grant_valid);

  always_comb begin
    control_in.tag = '0;
    if (rescue_valid_i) begin
      control_in.tag    = rescue_tag_i;
      control_in.header = rescue_header_i;
    end else if (control_grant[0]) begin
      control_in.header = voq_state_header_i;
    end else begin
      control_in.header = credit_header_i;
    end
  end

  aln_fifo #(
      .data_t(control_entry_t),
      .Depth (2)
  ) u_control_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (control_push_o),
      .in_ready_o (control_fifo_ready),
      .in_data_i  (control_in),
      .out_valid_o(control_head_valid_o),
      .out_ready_i(control_pop_i),
      .out_data_o (control_head),
      .count_o    (control_fifo_count)
  );

  assign control_head_o = control_head.header;
  assign control_head_tag_o = control_head.tag;

  // Unused
  logic unused_signals;
  assign unused_signals = ^{data_fifo_count, control_fifo_count, control_grant_index};

endmodule
