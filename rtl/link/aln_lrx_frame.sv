// Framing, CRC checks and control-word decode of one receiver.
// Units arrive back to back: the first byte of a unit says what it is and a
// cell's length field says where it ends. Cell words go straight to the cell
// buffer while the CRC-32 runs over them, and the cell's verdict comes with
// its last word. After a framing error or a restart every word is dropped
// until the next alignment word.
module aln_lrx_frame
  import aln_pkg::*;
#(
    localparam int unsigned WordIndexBits = $clog2(CellWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic restart_i,
    input aln_card_t card_id_i,

    input logic      pcs_valid_i,
    input aln_word_t pcs_word_i,

    // Cell words and the verdict on the last one
    output logic                                word_valid_o,
    output logic            [WordIndexBits-1:0] word_index_o,
    output aln_word_t                           word_o,
    output logic                                cell_done_o,
    output logic                                cell_crc_ok_o,
    output aln_link_seq_t                       cell_seq_o,
    output logic                                cell_malformed_o,
    output aln_malformed_t                      cell_malformed_reason_o,
    output logic                                cell_null_o,
    output aln_hdr_detail_t                     cell_header_o,

    // Control words, one cycle after their arrival
    output aln_seq_msg_t        peer_ack_o,
    output aln_seq_msg_t        peer_nak_o,
    output logic                peer_nak_overrun_o,
    output logic                flow_valid_o,
    output logic                flow_xoff_o,
    output logic                lm_valid_o,
    output aln_word_t           lm_word_o,
    output logic                word_seen_o,
    output logic                align_seen_o,
    output logic                framing_error_o,
    output logic                crc16_error_o,
    // Type byte and carried sequence of the word behind a framing or CRC-16
    // error
    output logic          [7:0] error_unit_o,
    output aln_link_seq_t       error_seq_o,
    output logic                word_received_o
);

  logic in_valid_q;
  aln_word_t in_word_q;

  logic hunting_q;
  logic in_cell_q;
  logic [WordIndexBits-1:0] word_index_q;
  logic [LenWordsBits-1:0] cell_len_q;
  logic [31:0] crc_q;
  aln_link_seq_t seq_q;
  logic malformed_q;
  aln_malformed_t reason_q;
  logic null_q;
  aln_hdr_detail_t header_detail_q;

  logic word;
  logic [7:0] unit;
  // Only some header fields are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_ctrl_word_t ctrl;
  // The Ack, Nak and flow bodies share the control word body
  /* verilator lint_off UNUSEDSIGNAL */
  aln_acknak_body_t acknak;
  aln_flow_body_t flow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_align;
  logic is_idle;
  logic is_ctrl;
  logic is_cell;
  logic cell_start;
  logic cell_last;
  logic frame_error;
  logic [15:0] crc16;
  logic crc16_ok;
  logic header_malformed;
  aln_malformed_t header_reason;
  logic [31:0] crc_in;
  logic [31:0] crc_out;

  // Input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pcs_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pcs_valid_i) begin
      in_word_q <= pcs_word_i;
    end
  end

  // Unit classification
  assign word = in_valid_q;
  assign unit = ctrl.unit;
  assign header = aln_cell_hdr_t'(in_word_q[HeaderBits-1:0]);
  assign ctrl = aln_ctrl_word_t'(in_word_q);
  assign acknak = aln_acknak_body_t'(ctrl.body);
  assign flow = aln_flow_body_t'(ctrl.body);
  assign is_align = in_word_q == AlignWord;
  assign is_idle = unit == UnitIdle;
  assign is_ctrl = unit == UnitAck || unit == UnitNak || unit == UnitFlow || unit == UnitLinkMgmt;
  assign is_cell = unit[7:4] == UnitClassCell && header.len_words >= LenWordsBits'(MinCellWords) &&
      header.len_words <= LenWordsBits'(CellWords);

  assign cell_start = word && !hunting_q && !in_cell_q && is_cell;
  assign cell_last = word && in_cell_q && 32'(word_index_q) + 1 == 32'(cell_len_q);
  assign frame_error = word && !hunting_q && !in_cell_q && !is_idle && !is_align && !is_ctrl &&
      !is_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hunting_q    <= 1'b1;
      in_cell_q    <= 1'b0;
      word_index_q <= '0;
      cell_len_q   <= LenWordsBits'(MinCellWords);
    end else if (restart_i) begin
      hunting_q <= 1'b1;
      in_cell_q <= 1'b0;
    end else if (word) begin
      if (hunting_q) begin
        hunting_q <= !is_align;
      end else if (in_cell_q) begin
        in_cell_q    <= !cell_last;
        word_index_q <= word_index_q + 1'b1;
      end else if (cell_start) begin
        in_cell_q    <= 1'b1;
        word_index_q <= WordIndexBits'(1);
        cell_len_q   <= header.len_words;
      end else if (frame_error) begin
        hunting_q <= 1'b1;
      end
    end
  end

  // Header checks
  // A null cell is only counted and dropped, so it skips the other checks.
  // A malformed cell gets exactly one reason: an unknown type first, then a
  // destination out of range, then a bad length.
  always_comb begin
    logic known;
    logic data;
    logic length_ok;
    logic destination_ok;
    logic payload_ok;
    known = unit >= UnitData && unit <= UnitNull;
    data = unit == UnitData;
    length_ok = header.len_words == cell_words(header.payload_bytes);
    destination_ok = header.dst_card == card_id_i && (!data || (32'(header.dst_port) < NumPorts &&
        32'(header.tclass) < NumClasses));
    payload_ok = !data || (header.payload_bytes != '0 &&
        (header.eop || 32'(header.payload_bytes) == MaxPayloadBytes));
    header_reason = '0;
    header_reason.unknown_type = !known;
    header_reason.destination = known && !destination_ok;
    header_reason.length = known && destination_ok && !(length_ok && payload_ok);
    header_malformed = |header_reason;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q       <= '0;
      malformed_q <= 1'b0;
      reason_q    <= '0;
      null_q      <= 1'b0;
    end else if (cell_start) begin
      seq_q       <= header.link_seq;
      malformed_q <= header_malformed;
      reason_q    <= header_reason;
      null_q      <= unit == UnitNull;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_start) begin
      header_detail_q               <= '0;
      header_detail_q.src_card      <= header.src_card;
      header_detail_q.dst_card      <= header.dst_card;
      header_detail_q.payload_bytes <= header.payload_bytes;
      header_detail_q.unit_low      <= unit[3:0];
      header_detail_q.len_words     <= header.len_words;
    end
  end

  // CRC-32 over the cell words
  assign crc_in = cell_start ? 32'hFFFF_FFFF : crc_q;

  aln_crc32_128 u_crc32 (
      .crc_i   (crc_in),
      .data_i  (in_word_q),
      .nbytes_i(cell_last ? 5'(WordBytes - CrcBytes) : 5'(WordBytes)),
      .crc_o   (crc_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else if (cell_start || (word && in_cell_q)) begin
      crc_q <= crc_out;
    end
  end

  assign word_valid_o = cell_start || (word && in_cell_q);
  assign word_index_o = in_cell_q ? word_index_q : '0;
  assign word_o = in_word_q;
  assign cell_done_o = cell_last;
  assign cell_crc_ok_o = ~crc_out == in_word_q[WordBits-1:WordBits-32];
  assign cell_seq_o = seq_q;
  assign cell_malformed_o = malformed_q;
  assign cell_malformed_reason_o = reason_q;
  assign cell_null_o = null_q;
  assign cell_header_o = header_detail_q;

  // Control words
  aln_crc16 #(
      .NumBytes(Crc16Bytes)
  ) u_crc16 (
      .data_i(in_word_q[8*Crc16Bytes-1:0]),
      .crc_o (crc16)
  );

  assign crc16_ok = ctrl.crc16 == crc16;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_ack_o         <= '0;
      peer_nak_o         <= '0;
      peer_nak_overrun_o <= 1'b0;
      flow_valid_o       <= 1'b0;
      flow_xoff_o        <= 1'b0;
      lm_valid_o         <= 1'b0;
      word_seen_o        <= 1'b0;
      align_seen_o       <= 1'b0;
      framing_error_o    <= 1'b0;
      crc16_error_o      <= 1'b0;
      error_unit_o       <= '0;
      error_seq_o        <= '0;
      word_received_o    <= 1'b0;
    end else begin
      logic control;
      control = word && !hunting_q && !in_cell_q && is_ctrl;
      peer_ack_o.valid   <= control && crc16_ok && unit == UnitAck;
      peer_ack_o.seq     <= acknak.seq;
      peer_nak_o.valid   <= control && crc16_ok && unit == UnitNak;
      peer_nak_o.seq     <= acknak.seq;
      peer_nak_overrun_o <= acknak.overrun;
      flow_valid_o       <= control && crc16_ok && unit == UnitFlow;
      flow_xoff_o        <= flow.xoff;
      lm_valid_o         <= control && crc16_ok && unit == UnitLinkMgmt;
      word_seen_o        <= word;
      align_seen_o       <= word && !in_cell_q && is_align;
      framing_error_o    <= frame_error;
      crc16_error_o      <= control && !crc16_ok;
      error_unit_o       <= unit;
      error_seq_o        <= (control && (unit == UnitAck || unit == UnitNak)) ? acknak.seq : '0;
      word_received_o    <= word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word && unit == UnitLinkMgmt) begin
      lm_word_o <= in_word_q;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_unit_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {cell_start, frame_error, word && in_cell_q}
  ))
  else $error("aln_lrx_frame: a word taken as two kinds of unit");

  cell_length_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_cell_q |-> 32'(word_index_q) < 32'(cell_len_q))
  else $error("aln_lrx_frame: word index past the cell length");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
