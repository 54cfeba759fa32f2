// Send windows of the contexts toward every destination
//
// For each context (card, class) we keep the receive point E that the
// destination last reported, the cells sent beyond it and the worst-case
// cells that outstanding commands may still send. A context is open for new
// commands while the two counts stay below the window. Sent cells come from
// the segmenter's packet reports and E from credit cells, and a session
// adoption starts the card's eight contexts again from zero.
module aln_voq_window
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                           regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  aln_ctx_index_t                      read_context_i,
    output logic              [ CtxSeqBits-1:0] read_inflight_o,
    output aln_window_count_t                   read_reserved_o,
    input  logic                                reserve_valid_i,
    input  aln_ctx_index_t                      reserve_context_i,
    input  aln_window_count_t                   reserve_cells_i,
    input  logic                                release_valid_i,
    input  aln_ctx_index_t                      release_context_i,
    input  aln_window_count_t                   release_cells_i,
    input  logic                                sent_valid_i,
    // The byte count of a report is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_seg_report_t                     sent_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  aln_session_t      [   NumCards-1:0] session_i,
    input  logic              [   NumCards-1:0] adopted_i,
    input  logic                                row_valid_i,
    input  aln_card_index_t                     row_card_i,
    input  logic                                row_restart_i,
    input  aln_window_entry_t [ NumClasses-1:0] row_i,
    output logic              [NumContexts-1:0] open_o
);

  localparam logic [CtxSeqBits-1:0] InflightLimit = '1;

  typedef logic [CtxSeqBits-1:0] count_t;

  aln_ctx_seq_t receive_point_q[NumContexts];
  count_t inflight_q[NumContexts];
  aln_window_count_t reserved_q[NumContexts];

  assign read_inflight_o = inflight_q[read_context_i];
  assign read_reserved_o = reserved_q[read_context_i];

  // Registered inputs

  logic sent_valid_q;
  logic sent_discarded_q;
  aln_session_t sent_session_q;
  aln_ctx_index_t sent_context_q;
  aln_card_index_t sent_card;
  logic sent_counts;
  logic [5:0] sent_cells_q;
  logic row_valid_q;
  aln_card_index_t row_card_q;
  logic row_restart_q;
  aln_window_entry_t [NumClasses-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q     <= 1'b0;
      sent_discarded_q <= 1'b0;
      sent_session_q   <= '0;
      sent_context_q   <= '0;
      sent_cells_q     <= '0;
      row_valid_q      <= 1'b0;
      row_card_q       <= '0;
      row_restart_q    <= 1'b0;
      row_q            <= '0;
    end else begin
      sent_valid_q     <= sent_valid_i;
      sent_discarded_q <= sent_i.discarded;
      sent_session_q   <= sent_i.session;
      sent_context_q   <= voq_context(voq_index(sent_i.voq));
      sent_cells_q     <= sent_i.cells;
      row_valid_q      <= row_valid_i;
      row_card_q       <= row_card_i;
      row_restart_q    <= row_restart_i;
      row_q            <= row_i;
    end
  end

  // Cells of a session we have since replaced were never numbered in the
  // current one, and a discarded packet made no cells, so their reports leave
  // the window alone.
  assign sent_card = aln_card_index_t'(sent_context_q >> ClassBits);
  assign sent_counts = sent_valid_q && !sent_discarded_q && adopted_i[sent_card]
      && sent_session_q == session_i[sent_card];

  // Receive points of one card
  // A newer E retires the cells it covers. Sent cells of the same cycle are
  // folded in here, so each context sees one write.
  aln_ctx_seq_t [NumClasses-1:0] row_point;
  count_t [NumClasses-1:0] row_inflight;
  logic [NumClasses-1:0] row_sent_here;

  always_comb begin
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      automatic aln_ctx_index_t context_index = {row_card_q, aln_class_t'(class_index)};
      automatic aln_ctx_seq_t old_point = row_restart_q ? '0 : receive_point_q[context_index];
      automatic count_t old_inflight = row_restart_q ? '0 : inflight_q[context_index];
      automatic aln_ctx_seq_t advance = row_q[class_index].receive_point - old_point;
      automatic logic newer = row_q[class_index].valid && advance != '0 && !advance[CtxSeqBits-1];
      automatic logic [CtxSeqBits:0] sum;
      automatic logic [CtxSeqBits+1:0] left;
      row_sent_here[class_index] = sent_counts && sent_context_q == context_index;
      sum = {1'b0, old_inflight} + ((CtxSeqBits + 1)'(sent_cells_q) & {(CtxSeqBits + 1){
          row_sent_here[class_index]}});
      left = {1'b0, sum} - (newer ? (CtxSeqBits + 2)'(advance) : '0);
      row_point[class_index] = newer ? row_q[class_index].receive_point : old_point;
      if (left[CtxSeqBits+1]) begin
        row_inflight[class_index] = '0;
      end else if (left[CtxSeqBits]) begin
        row_inflight[class_index] = InflightLimit;
      end else begin
        row_inflight[class_index] = left[CtxSeqBits-1:0];
      end
    end
  end

  // Sent cells outside the row
  logic sent_alone;
  logic [CtxSeqBits:0] sent_sum;

  assign sent_alone = sent_counts && !(row_valid_q && row_sent_here != '0);
  assign sent_sum   = {1'b0, inflight_q[sent_context_q]} + (CtxSeqBits + 1)'(sent_cells_q);

  // Reservations
  logic reserve_and_release;
  logic [WindowBits:0] reserve_sum;
  logic [WindowBits:0] release_left;

  assign reserve_and_release = reserve_valid_i && release_valid_i
      && reserve_context_i == release_context_i;
  assign reserve_sum = {1'b0, reserved_q[reserve_context_i]} + {1'b0, reserve_cells_i}
      - (reserve_and_release ? {1'b0, release_cells_i} : '0);
  assign release_left = {1'b0, reserved_q[release_context_i]} - {1'b0, release_cells_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int context_index = 0; context_index < NumContexts; context_index++) begin
        receive_point_q[context_index] <= '0;
        inflight_q[context_index] <= '0;
        reserved_q[context_index] <= '0;
      end
    end else begin
      if (row_valid_q) begin
        for (int class_index = 0; class_index < NumClasses; class_index++) begin
          receive_point_q[{row_card_q, aln_class_t'(class_index)}] <= row_point[class_index];
          inflight_q[{row_card_q, aln_class_t'(class_index)}] <= row_inflight[class_index];
        end
      end
      if (sent_alone) begin
        inflight_q[sent_context_q] <= sent_sum[CtxSeqBits] ? InflightLimit :
            sent_sum[CtxSeqBits-1:0];
      end
      if (reserve_valid_i) begin
        reserved_q[reserve_context_i] <= reserve_sum[WindowBits-1:0];
      end
      if (release_valid_i && !reserve_and_release) begin
        reserved_q[release_context_i] <= release_left[WindowBits-1:0];
      end
    end
  end

  // Open contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_o <= '0;
    end else begin
      for (int context_index = 0; context_index < NumContexts; context_index++) begin
        open_o[context_index] <= (CtxSeqBits + 1)'(inflight_q[context_index])
            + (CtxSeqBits + 1)'(reserved_q[context_index])
            < (CtxSeqBits + 1)'(regs_i.window_cells);
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  release_within_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i && !reserve_and_release |-> !release_left[WindowBits])
  else
    $error("aln_voq_window: release beyond the reserved cells of context %0d", release_context_i);

  reserve_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_valid_i |-> !reserve_sum[WindowBits])
  else $error("aln_voq_window: reservation out of range in context %0d", reserve_context_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
