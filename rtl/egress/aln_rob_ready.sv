// Readiness of one context row, two register stages
module aln_rob_ready
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input  logic      clk_i,
    input  rob_row_t  present_i,
    input  rob_row_t  eop_i,
    input  rob_row_t  sop_i,
    input  rob_slot_t receive_slot_i,
    output logic      ready_o,
    output rob_span_t cells_o,
    output rob_span_t skip_o,
    output logic      nonempty_o,
    output logic      tail_open_o,
    output logic      head_tail_o,
    output rob_span_t run_o,
    output logic      run_closes_o
);

  // Rotate so that E sits at bit 0
  function automatic rob_row_t rotate(rob_row_t row, rob_slot_t amount);
    rob_row_t result = row;
    for (int stage = 0; stage < SlotBits; stage++) begin
      if (amount[stage]) begin
        result = (result >> (2 ** stage)) | (result << (WindowSlots - 2 ** stage));
      end
    end
    return result;
  endfunction

  function automatic rob_row_t reverse(rob_row_t row);
    rob_row_t result;
    for (int slot = 0; slot < WindowSlots; slot++) begin
      result[slot] = row[WindowSlots-1-slot];
    end
    return result;
  endfunction

  rob_row_t present_q;
  rob_row_t eop_q;
  rob_row_t sop_q;

  always_ff @(posedge clk_i) begin
    present_q <= rotate(present_i, receive_slot_i);
    eop_q     <= rotate(eop_i, receive_slot_i);
    sop_q     <= rotate(sop_i, receive_slot_i);
  end

  // Find-first searches
  logic missing_valid;
  rob_slot_t missing_index;
  logic eop_valid;
  rob_slot_t eop_index;
  logic sop_valid;
  rob_slot_t sop_index;
  logic last_valid;
  rob_slot_t last_index;
  rob_row_t unused_onehot[3];
  rob_row_t last_onehot;

  aln_ffs #(
      .Width(WindowSlots)
  ) u_missing (
      .vec_i   (~present_q),
      .valid_o (missing_valid),
      .index_o (missing_index),
      .onehot_o(unused_onehot[0])
  );

  aln_ffs #(
      .Width(WindowSlots)
  ) u_eop (
      .vec_i   (present_q & eop_q),
      .valid_o (eop_valid),
      .index_o (eop_index),
      .onehot_o(unused_onehot[1])
  );

  // Next packet start after E, for the timeout
  aln_ffs #(
      .Width(WindowSlots)
  ) u_next_sop (
      .vec_i   (present_q & sop_q & ~rob_row_t'(1)),
      .valid_o (sop_valid),
      .index_o (sop_index),
      .onehot_o(unused_onehot[2])
  );

  aln_ffs #(
      .Width(WindowSlots)
  ) u_last (
      .vec_i   (reverse(present_q)),
      .valid_o (last_valid),
      .index_o (last_index),
      .onehot_o(last_onehot)
  );

  // Run of cells at E that a skip removes: up to the first hole, the next
  // packet start, or just past the first EOP
  rob_span_t end_missing;
  rob_span_t end_start;
  rob_span_t end_eop;
  rob_span_t run;

  always_comb begin
    end_missing = missing_valid ? rob_span_t'(missing_index) : rob_span_t'(WindowSlots);
    end_start = sop_valid ? rob_span_t'(sop_index) : rob_span_t'(WindowSlots);
    end_eop = eop_valid ? rob_span_t'(eop_index) + 1'b1 : rob_span_t'(WindowSlots);
    run = end_missing;
    if (end_start < run) begin
      run = end_start;
    end
    if (end_eop < run) begin
      run = end_eop;
    end
  end

  logic ready_q;
  rob_span_t cells_q;
  rob_span_t skip_q;
  logic nonempty_q;
  logic tail_open_q;
  logic head_tail_q;
  rob_span_t run_q;
  logic run_closes_q;

  always_ff @(posedge clk_i) begin
    tail_open_q <= !sop_valid && last_valid && (last_onehot & reverse(eop_q)) == '0;
    head_tail_q <= present_q[0] && !sop_q[0];
    run_q <= run;
    run_closes_q <= (sop_valid && run == end_start) || (eop_valid && run == end_eop);
  end

  always_ff @(posedge clk_i) begin
    ready_q <= present_q[0] && sop_q[0] && eop_valid &&
        (!missing_valid || eop_index < missing_index);
    cells_q <= rob_span_t'(eop_index) + 1'b1;
    skip_q <= sop_valid ? rob_span_t'(sop_index) :
        rob_span_t'(WindowSlots) - rob_span_t'(last_index);
    nonempty_q <= last_valid;
  end

  assign ready_o      = ready_q;
  assign cells_o      = cells_q;
  assign skip_o       = skip_q;
  assign nonempty_o   = nonempty_q;
  assign tail_open_o  = tail_open_q;
  assign head_tail_o  = head_tail_q;
  assign run_o        = run_q;
  assign run_closes_o = run_closes_q;

  logic unused_search;
  assign unused_search = ^{unused_onehot[0], unused_onehot[1], unused_onehot[2]};

endmodule
