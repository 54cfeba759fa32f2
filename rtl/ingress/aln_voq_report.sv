// Context reports for the destination's pool audit. Every context (card,
// class) counts the cells and payload bytes that the segmenter numbered in
// the card's adopted session, from its packet reports, so each count pair
// always ends at a packet start. Each VOQ-state cell toward a card carries
// the pair of one of its classes in turn. A context reports nothing after an
// adoption until the segmenter sends its first packet in the new session.
module aln_voq_report
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic seg_valid_i,
    input aln_seg_report_t seg_i,
    input aln_session_t [NumCards-1:0] session_i,
    input logic [NumCards-1:0] adopted_i,
    input logic adopt_valid_i,
    input aln_card_index_t adopt_card_i,
    input logic read_i,
    input aln_card_index_t read_card_i,
    output aln_context_report_t report_o
);

  typedef struct packed {
    aln_ctx_seq_t start;
    logic [31:0]  bytes;
  } count_t;

  // Packet reports
  logic seg_valid_q;
  // A discarded packet is not registered at all
  /* verilator lint_off UNUSEDSIGNAL */
  aln_seg_report_t seg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_ctx_index_t seg_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q <= 1'b0;
      seg_q <= '0;
    end else begin
      seg_valid_q <= seg_valid_i && !seg_i.discarded;
      seg_q <= seg_i;
    end
  end

  assign seg_ctx = voq_context(voq_index(seg_q.voq));

  // Counts, with a copy for the cell builder
  // Both tables take the same writes. The counting copy is read one cycle
  // ahead of its write, and a packet of the same context in the cycle before
  // is forwarded, because the RAM read met that write.
  logic [NumContexts-1:0] valid_q;
  count_t counted;
  count_t read_count;
  logic count_valid_q;
  aln_ctx_index_t count_ctx_q;
  logic [5:0] count_cells_q;
  aln_pkt_len_t count_bytes_q;
  aln_session_t count_session_q;
  logic write;
  count_t written;
  logic last_valid_q;
  aln_ctx_index_t last_ctx_q;
  count_t last_q;

  aln_ram_1r1w #(
      .Depth (NumContexts),
      .data_t(count_t)
  ) u_counts (
      .clk_i    (clk_i),
      .wr_en_i  (write),
      .wr_addr_i(count_ctx_q),
      .wr_data_i(written),
      .rd_en_i  (seg_valid_q),
      .rd_addr_i(seg_ctx),
      .rd_data_o(counted)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
      count_ctx_q <= '0;
      count_cells_q <= '0;
      count_bytes_q <= '0;
      count_session_q <= '0;
    end else begin
      count_valid_q <= seg_valid_q;
      count_ctx_q <= seg_ctx;
      count_cells_q <= seg_q.cells;
      count_bytes_q <= seg_q.bytes;
      count_session_q <= seg_q.session;
    end
  end

  // A packet counts only in the session it was numbered in, and not in the
  // cycle its card adopts a new one
  aln_card_index_t count_card;
  count_t base;

  assign count_card = aln_card_index_t'(count_ctx_q >> ClassBits);
  assign write = count_valid_q && adopted_i[count_card] &&
      count_session_q == session_i[count_card] && !(adopt_valid_i && adopt_card_i == count_card);

  always_comb begin
    if (last_valid_q && last_ctx_q == count_ctx_q) begin
      base = last_q;
    end else if (valid_q[count_ctx_q]) begin
      base = counted;
    end else begin
      base = '0;
    end
    written.start = base.start + aln_ctx_seq_t'(count_cells_q);
    written.bytes = base.bytes + 32'(count_bytes_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_valid_q <= 1'b0;
      last_ctx_q <= '0;
      last_q <= '0;
    end else begin
      if (write) valid_q[count_ctx_q] <= 1'b1;
      if (adopt_valid_i) valid_q[adopt_card_i*NumClasses+:NumClasses] <= '0;
      last_valid_q <= write;
      last_ctx_q <= count_ctx_q;
      last_q <= written;
      if (adopt_valid_i && adopt_card_i == count_card) last_valid_q <= 1'b0;
    end
  end

  // Reads for the cell builder
  // Each card's cells report its classes in turn. The valid bit is sampled
  // in the read cycle, so it matches the RAM word, which is also the word
  // before any write of that cycle.
  aln_class_t class_q[NumCards];
  aln_ctx_index_t read_ctx;
  logic read_valid_q;
  aln_class_t read_class_q;

  assign read_ctx = {read_card_i, class_q[read_card_i]};

  aln_ram_1r1w #(
      .Depth (NumContexts),
      .data_t(count_t)
  ) u_copy (
      .clk_i    (clk_i),
      .wr_en_i  (write),
      .wr_addr_i(count_ctx_q),
      .wr_data_i(written),
      .rd_en_i  (read_i),
      .rd_addr_i(read_ctx),
      .rd_data_o(read_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_class_q <= '0;
      for (int card = 0; card < NumCards; card++) begin
        class_q[card] <= '0;
      end
    end else if (read_i) begin
      read_valid_q <= valid_q[read_ctx] && !(adopt_valid_i && adopt_card_i == read_card_i);
      read_class_q <= class_q[read_card_i];
      class_q[read_card_i] <= class_q[read_card_i] + 1'b1;
    end
  end

  // A context without a report sends zero, as every unused field
  always_comb begin
    report_o = '0;
    if (read_valid_q) begin
      report_o.valid = 1'b1;
      report_o.tclass = read_class_q;
      report_o.ctx_seq = read_count.start;
      report_o.bytes = read_count.bytes;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  report_at_packet_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write |-> count_cells_q != '0 && count_bytes_q != '0)
  else $error("aln_voq_report: packet of no cells or bytes counted in context %0d", count_ctx_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
