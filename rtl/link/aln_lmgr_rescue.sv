// Rescue of failed links and copies of held or retraining ones, one link at a
// time. Once the spray has drained the link, its uncopied cells (from the
// copy mark or ACKD_SEQ + 1 up to the written pointer) are read from its ring
// one cell a cycle and handed to the spray for another link. Cells with an
// uncorrectable ECC error and null cells are dropped here. A copy that the
// spray stops taking ends early, because the ring keeps the cells. Every
// copied cell leaves with the link it was copied from, so that the spray can
// keep it off that link.
module aln_lmgr_rescue
  import aln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  aln_link_mask_t                 request_i,
    // The request is a copy and may end early
    input  aln_link_mask_t                 copy_i,
    input  aln_link_seq_t   [NumLinks-1:0] first_seq_i,
    input  aln_link_seq_t   [NumLinks-1:0] next_transmit_seq_i,
    input  aln_tx_to_lmgr_t [NumLinks-1:0] tx_i,
    output aln_link_mask_t                 read_o,
    output aln_link_seq_t                  read_seq_o,
    output aln_link_mask_t                 done_o,

    output logic          rescue_valid_o,
    input  logic          rescue_ready_i,
    output aln_cell_t     rescue_cell_o,
    output aln_copy_tag_t rescue_tag_o,

    output aln_link_mask_t rescued_o,
    output aln_link_mask_t ecc_drop_o
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned CountBits = $clog2(OutDepth + 1);
  localparam int unsigned StallLimit = 16;
  localparam int unsigned StallBits = $clog2(StallLimit + 1);

  typedef struct packed {
    aln_copy_tag_t tag;
    aln_cell_t     data;
  } out_entry_t;

  logic busy_q;
  logic [LinkIndexBits-1:0] link_q;
  aln_link_seq_t next_q;
  aln_link_seq_t end_q;
  logic inflight_q;
  logic [StallBits-1:0] stall_q;
  logic give_up;


  logic grant_valid;
  logic [LinkIndexBits-1:0] grant_index;
  aln_link_mask_t grant;
  logic start;
  logic room;
  logic read;
  logic finish;
  logic response;
  aln_cell_t response_cell;
  logic response_ecc;
  logic response_null;
  logic push;
  out_entry_t push_entry;
  out_entry_t out_entry;
  aln_link_mask_t rescued_q;
  aln_link_mask_t ecc_drop_q;
  logic fifo_ready;
  logic [CountBits-1:0] fifo_count;

  // Link choice
  aln_rr_arb #(
      .NumReq(NumLinks)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (busy_q ? '0 : request_i),
      .advance_i    (start),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign start = !busy_q && grant_valid;

  // Ring readout
  // A read is issued only when its answer has a FIFO entry waiting. An entry
  // that leaves in this cycle counts as free, so a spray that takes a cell
  // every cycle gets one every cycle.
  assign room = 32'(fifo_count) + 32'(inflight_q) < OutDepth + 32'(rescue_valid_o && rescue_ready_i);
  assign read = busy_q && next_q != end_q && room && !give_up;
  assign finish = busy_q && ((next_q == end_q && !inflight_q) || give_up);

  // A copy whose cells the spray has not taken for a while ends at the next
  // unread cell. The link may be the only usable one of their destination,
  // and it shows full while it copies.
  assign give_up = busy_q && copy_i[link_q] && !inflight_q && 32'(stall_q) == StallLimit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!busy_q || !rescue_valid_o || rescue_ready_i) begin
      stall_q <= '0;
    end else if (32'(stall_q) != StallLimit) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      link_q     <= '0;
      next_q     <= '0;
      end_q      <= '0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= read;
      if (start) begin
        busy_q <= 1'b1;
        link_q <= grant_index;
        next_q <= first_seq_i[grant_index];
        end_q  <= next_transmit_seq_i[grant_index];
      end else if (finish) begin
        busy_q <= 1'b0;
      end else if (read) begin
        next_q <= next_q + 1'b1;
      end
    end
  end

  always_comb begin
    read_o = '0;
    done_o = '0;
    read_o[link_q] = read;
    done_o[link_q] = finish;
  end

  assign read_seq_o = next_q;

  // Answers from the ring
  assign response = inflight_q;
  assign response_cell = tx_i[link_q].rescue_cell;
  assign response_ecc = tx_i[link_q].rescue_ecc_error;
  assign response_null = response_cell[0][7:0] == UnitNull;
  assign push = response && !response_ecc && !response_null;

  // A link that fails during its copy hands on the rest as rescued cells
  assign push_entry = '{tag: '{valid: copy_i[link_q], link: link_q}, data: response_cell};

  // Events leave a cycle after the answer, when the ring's registered ECC
  // detail of a dropped cell is valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescued_q  <= '0;
      ecc_drop_q <= '0;
    end else begin
      rescued_q          <= '0;
      ecc_drop_q         <= '0;
      rescued_q[link_q]  <= push;
      ecc_drop_q[link_q] <= response && response_ecc;
    end
  end

  assign rescued_o  = rescued_q;
  assign ecc_drop_o = ecc_drop_q;

  aln_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_entry),
      .out_valid_o(rescue_valid_o),
      .out_ready_i(rescue_ready_i),
      .out_data_o (out_entry),
      .count_o    (fifo_count)
  );

  assign rescue_cell_o = out_entry.data;
  assign rescue_tag_o  = out_entry.tag;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  answer_arrives :
  assert property (@(posedge clk_i) disable iff (!rst_ni) response |-> tx_i[link_q].rescue_valid)
  else $error("aln_lmgr_rescue: ring of link %0d did not answer a rescue read", link_q);

  answer_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_ready)
  else $error("aln_lmgr_rescue: rescued cell found the FIFO full");

  link_keeps_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !finish |-> request_i[link_q])
  else $error("aln_lmgr_rescue: link %0d dropped its request during its read-out", link_q);

  grant_matches_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid |-> grant[grant_index])
  else $error("aln_lmgr_rescue: arbiter grant and index disagree");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
