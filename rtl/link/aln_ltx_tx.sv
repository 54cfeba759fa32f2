// Word sequencer of one transmitter.
// At every unit boundary it picks the next unit by the link priority, then
// issues one word a cycle into a three-stage pipeline (ring read, SECDED
// decode or CRC-16, CRC-32) that ends in a short output FIFO. The PCS takes
// the FIFO head on its strobe, and an empty FIFO sends idle words, which can
// only happen between units because issue runs ahead of the FIFO. Periodic
// alignment words are put in at the output, so their spacing on the wire is
// exact.
module aln_ltx_tx
  import aln_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned WordIndexBits = $clog2(CellWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_tx_mode_e mode_i,
    input logic [15:0] align_interval_i,


    // PCS
    input  logic      strobe_i,
    output aln_word_t word_o,

    // Control word requests
    input  logic          nak_pending_i,
    input  logic          ack_pending_i,
    input  aln_link_seq_t ack_nak_seq_i,
    input  logic          nak_overrun_i,
    input  logic          flow_pending_i,
    input  logic          flow_xoff_i,
    output logic          nak_sent_o,
    output logic          ack_sent_o,
    output logic          flow_sent_o,
    input  logic          lm_pending_i,
    input  aln_word_t     lm_word_i,
    output logic          lm_sent_o,

    // Cells
    input  logic                             replay_ready_i,
    input  logic                             new_ready_i,
    input  logic                             cell_hold_i,
    input  logic                             replay_align_i,
    input  aln_link_seq_t                    send_seq_i,
    input  logic          [LenWordsBits-1:0] send_len_i,
    output logic                             start_o,

    // Ring read port
    output logic                          read_en_o,
    output logic      [     SlotBits-1:0] read_slot_o,
    output logic      [WordIndexBits-1:0] read_word_o,
    input  aln_word_t                     read_data_i,
    input  logic                          read_single_err_i,
    input  logic                          read_double_err_i,
    input  logic      [      EccBits-1:0] read_syndrome_i,

    // Slot being read, and a slot that must be rewritten as a null cell
    output logic                             busy_o,
    output logic          [    SlotBits-1:0] busy_slot_o,
    output logic                             rewrite_o,
    output aln_link_seq_t                    rewrite_seq_o,
    output logic          [LenWordsBits-1:0] rewrite_len_o,

    output logic ecc_corrected_o,
    output logic ecc_uncorrectable_o,
    output logic [SlotBits-1:0] ecc_slot_o,
    output logic [WordIndexBits-1:0] ecc_word_o,
    output logic [EccBits-1:0] ecc_syndrome_o,
    output logic cell_sent_o,
    output logic word_sent_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned CountBits = $clog2(OutDepth + 1);

  typedef enum logic [2:0] {
    IssueNone,
    IssueAlign,
    IssueNak,
    IssueAck,
    IssueFlow,
    IssueCell,
    IssueLinkMgmt
  } issue_e;

  // Pipeline stage contents
  typedef struct packed {
    logic                     valid;
    logic                     is_cell;
    logic                     first;
    logic                     last;
    logic                     align;
    aln_link_seq_t            seq;
    logic [LenWordsBits-1:0]  len;
    logic [WordIndexBits-1:0] word;
  } stage_t;

  logic idle_mode;
  logic [CountBits-1:0] fifo_count;
  logic fifo_ready;
  logic fifo_head_valid;
  logic fifo_valid;
  logic room;

  logic unit_active_q;
  logic [WordIndexBits-1:0] word_index_q;
  logic [LenWordsBits-1:0] cell_len_q;
  aln_link_seq_t cell_seq_q;
  logic [15:0] align_count_q;
  logic [15:0] align_count_d;
  logic align_due_q;
  logic replay_align_q;
  logic align_allowed;
  logic wire_open_q;
  logic insert_align;
  logic head_is_align;

  issue_e choice;
  logic issue_word;
  logic issue_first;
  logic issue_last;
  stage_t issue;
  aln_word_t issue_ctrl;

  stage_t stage_b_q;
  aln_word_t ctrl_b_q;
  stage_t stage_c_q;
  aln_word_t data_c_q;
  logic single_c_q;
  logic double_c_q;
  logic [EccBits-1:0] syndrome_c_q;
  logic [15:0] crc16_b;
  aln_word_t data_b;

  logic [31:0] crc_q;
  logic cell_bad_q;
  logic [31:0] crc_in;
  logic [31:0] crc_out;
  logic cell_bad;
  aln_word_t word_c;

  assign idle_mode = mode_i == TxModeIdle;
  assign align_allowed = mode_i inside {TxModeTraining, TxModeUp};

  // Unit choice
  // Every issued word has an output FIFO entry waiting for it, so issue only
  // stops between words when the FIFO and the pipeline hold OutDepth words.
  // A cell that has started is finished in every mode. XOFF, and a copy of
  // the ring, hold replayed cells as well as new ones, and the alignment word
  // that leads a replay waits with them. Rescue and copy reads come only
  // while no cell is being read, so they never stop issue.
  assign room = 32'(fifo_count) + 32'(stage_b_q.valid) + 32'(stage_c_q.valid) < OutDepth;

  always_comb begin
    choice = IssueNone;
    if (!idle_mode && room && !unit_active_q) begin
      if (mode_i == TxModeUp && replay_align_q && !cell_hold_i) begin
        choice = IssueAlign;
      end else if (mode_i == TxModeUp && nak_pending_i) begin
        choice = IssueNak;
      end else if (mode_i == TxModeUp && ack_pending_i) begin
        choice = IssueAck;
      end else if (mode_i == TxModeUp && flow_pending_i) begin
        choice = IssueFlow;
      end else if (mode_i == TxModeUp && (replay_ready_i || new_ready_i) && !cell_hold_i) begin
        choice = IssueCell;
      end else if (lm_pending_i) begin
        choice = IssueLinkMgmt;
      end
    end
  end

  // Control words
  always_comb begin
    aln_ctrl_word_t   word;
    aln_acknak_body_t acknak;
    aln_flow_body_t   flow;
    acknak = '0;
    acknak.seq = ack_nak_seq_i;
    flow = '0;
    flow.xoff = flow_xoff_i;
    word = '0;
    unique case (choice)
      IssueNak: begin
        acknak.overrun = nak_overrun_i;
        word.unit = UnitNak;
        word.body = acknak;
      end
      IssueAck: begin
        word.unit = UnitAck;
        word.body = acknak;
      end
      IssueFlow: begin
        word.unit = UnitFlow;
        word.body = flow;
      end
      IssueLinkMgmt: begin
        word = aln_ctrl_word_t'(lm_word_i);
      end
      default: ;
    endcase
    issue_ctrl = (choice == IssueAlign) ? AlignWord : aln_word_t'(word);
  end

  // Word issue
  assign issue_word  = room && (unit_active_q || choice != IssueNone);
  assign issue_first = !unit_active_q && choice == IssueCell;
  assign issue_last  = unit_active_q && 32'(word_index_q) + 1 == 32'(cell_len_q);

  always_comb begin
    issue = '0;
    issue.valid = issue_word;
    issue.is_cell = unit_active_q || choice == IssueCell;
    issue.align = !unit_active_q && choice == IssueAlign;
    issue.first = issue_first;
    issue.last = issue_last;
    issue.seq = unit_active_q ? cell_seq_q : send_seq_i;
    issue.len = unit_active_q ? cell_len_q : send_len_i;
    issue.word = unit_active_q ? word_index_q : '0;
  end

  assign start_o = issue_first;
  assign nak_sent_o = choice == IssueNak;
  assign ack_sent_o = choice == IssueAck;
  assign flow_sent_o = choice == IssueFlow;
  assign lm_sent_o = choice == IssueLinkMgmt;
  assign cell_sent_o = issue_first;

  assign read_en_o = issue_word && issue.is_cell;
  assign read_slot_o = issue.seq[SlotBits-1:0];
  assign read_word_o = unit_active_q ? word_index_q : '0;

  assign busy_o = unit_active_q || issue_first;
  assign busy_slot_o = issue.seq[SlotBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_active_q <= 1'b0;
      word_index_q  <= '0;
      cell_len_q    <= LenWordsBits'(MinCellWords);
      cell_seq_q    <= '0;
    end else if (issue_first) begin
      unit_active_q <= 1'b1;
      word_index_q  <= WordIndexBits'(1);
      cell_len_q    <= send_len_i;
      cell_seq_q    <= send_seq_i;
    end else if (issue_word && unit_active_q) begin
      unit_active_q <= !issue_last;
      word_index_q  <= word_index_q + 1'b1;
    end
  end

  // Replay alignment
  // The word is issued only in UP and dropped when the link fails. It stays
  // owed in training mode, because the replay that ends a retrain is asked
  // for while our LmConfirm is still due and the mode is not yet UP.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_align_q <= 1'b0;
    end else if (!align_allowed) begin
      replay_align_q <= 1'b0;
    end else if (replay_align_i) begin
      replay_align_q <= 1'b1;
    end else if (choice == IssueAlign) begin
      replay_align_q <= 1'b0;
    end
  end

  // Stage B: ring read or CRC-16
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_b_q <= '0;
    end else begin
      stage_b_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_word && !issue.is_cell) begin
      ctrl_b_q <= issue_ctrl;
    end
  end

  aln_crc16 #(
      .NumBytes(Crc16Bytes)
  ) u_crc16 (
      .data_i(ctrl_b_q[8*Crc16Bytes-1:0]),
      .crc_o (crc16_b)
  );

  // Alignment words carry no CRC-16
  always_comb begin
    if (stage_b_q.is_cell) begin
      data_b = read_data_i;
    end else if (ctrl_b_q[7:0] == UnitAlign) begin
      data_b = ctrl_b_q;
    end else begin
      data_b = {crc16_b[15:8], crc16_b[7:0], ctrl_b_q[8*Crc16Bytes-1:0]};
    end
  end

  // Stage C: CRC-32 and output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_c_q  <= '0;
      single_c_q <= 1'b0;
      double_c_q <= 1'b0;
    end else begin
      stage_c_q  <= stage_b_q;
      single_c_q <= stage_b_q.valid && stage_b_q.is_cell && read_single_err_i;
      double_c_q <= stage_b_q.valid && stage_b_q.is_cell && read_double_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_b_q.valid) begin
      data_c_q     <= data_b;
      syndrome_c_q <= read_syndrome_i;
    end
  end

  assign crc_in = stage_c_q.first ? 32'hFFFF_FFFF : crc_q;

  aln_crc32_128 u_crc32 (
      .crc_i   (crc_in),
      .data_i  (data_c_q),
      .nbytes_i(stage_c_q.last ? 5'(WordBytes - CrcBytes) : 5'(WordBytes)),
      .crc_o   (crc_out)
  );

  // An uncorrectable word anywhere in the cell inverts the CRC, so the
  // receiver drops the cell and the replay finds the slot rewritten.
  assign cell_bad = (cell_bad_q && !stage_c_q.first) || double_c_q;

  always_comb begin
    word_c = data_c_q;
    if (stage_c_q.is_cell && stage_c_q.last) begin
      word_c[WordBits-1:WordBits-32] = ~crc_out ^ {32{cell_bad}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q      <= '1;
      cell_bad_q <= 1'b0;
    end else if (stage_c_q.valid && stage_c_q.is_cell) begin
      crc_q      <= crc_out;
      cell_bad_q <= cell_bad;
    end
  end

  assign rewrite_o = stage_c_q.valid && stage_c_q.is_cell && stage_c_q.last && cell_bad;
  assign rewrite_seq_o = stage_c_q.seq;
  assign rewrite_len_o = stage_c_q.len;
  assign ecc_corrected_o = stage_c_q.valid && single_c_q;
  assign ecc_uncorrectable_o = stage_c_q.valid && double_c_q;
  assign ecc_slot_o = stage_c_q.seq[SlotBits-1:0];
  assign ecc_word_o = stage_c_q.word;
  assign ecc_syndrome_o = syndrome_c_q;

  // Output FIFO
  // Each entry also says whether a cell continues after it and whether it is
  // an alignment word.
  typedef struct packed {
    logic      continues;
    logic      align;
    aln_word_t word;
  } out_entry_t;

  out_entry_t fifo_entry;

  aln_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stage_c_q.valid),
      .in_ready_o (fifo_ready),
      .in_data_i  ({stage_c_q.is_cell && !stage_c_q.last, stage_c_q.align, word_c}),
      .out_valid_o(fifo_head_valid),
      .out_ready_i(strobe_i && !insert_align),
      .out_data_o (fifo_entry),
      .count_o    (fifo_count)
  );

  // An alignment word queued when the link fails leaves as an idle word
  assign fifo_valid = fifo_head_valid && (align_allowed || !fifo_entry.align);

  // Alignment on the wire
  // The interval counts every word the PCS takes, idle words included. Once
  // it is reached, the next unit boundary on the wire gets an alignment word
  // ahead of the FIFO head, unless the head is one already. A failed link
  // sends no alignment word, so a far end that has already restarted does
  // not take its training words as the start of a handshake.
  assign head_is_align = fifo_valid && fifo_entry.align;
  assign insert_align = !idle_mode && mode_i != TxModeFailed && align_due_q && !wire_open_q &&
      !head_is_align;

  always_comb begin
    align_count_d = align_count_q;
    if (strobe_i) begin
      if (insert_align || head_is_align) begin
        align_count_d = '0;
      end else if (align_count_q != '1) begin
        align_count_d = align_count_q + 1'b1;
      end
    end
  end

  // The compare with ALIGN_INTERVAL is made on the next count and registered,
  // because from the register port straight into the word mux it missed
  // timing. Under a fixed interval the due flag is the compare of the count
  // as before, so the spacing stays exact, and a new interval decides from
  // one cycle later than it did.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_count_q <= '0;
      align_due_q   <= 1'b0;
      wire_open_q   <= 1'b0;
    end else begin
      align_count_q <= align_count_d;
      align_due_q   <= align_count_d >= align_interval_i;
      if (strobe_i) begin
        wire_open_q <= !insert_align && fifo_valid && fifo_entry.continues;
      end
    end
  end

  assign word_o = insert_align ? AlignWord : fifo_valid ? fifo_entry.word : IdleWord;
  assign word_sent_o = strobe_i;

`ifndef SYNTHESIS
  no_fifo_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_c_q.valid |-> fifo_ready)
  else $error("aln_ltx_tx: pipeline word found the output FIFO full");

  // A cell once started on the wire is never broken by an idle word
  no_underrun_in_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i && wire_open_q |-> fifo_valid)
  else $error("aln_ltx_tx: idle word inside a cell");

  no_cell_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_first |-> !cell_hold_i)
  else $error("aln_ltx_tx: cell started under XOFF or during a copy");

  replay_align_only_in_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) choice == IssueAlign |-> mode_i == TxModeUp)
  else $error("aln_ltx_tx: replay alignment word issued outside UP");

  no_align_word_when_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      strobe_i && !align_allowed && fifo_head_valid && fifo_entry.align |-> !insert_align && word_o == IdleWord)
  else $error("aln_ltx_tx: alignment word sent while the link is failed or down");

  cell_length_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_first |-> send_len_i >= LenWordsBits'(MinCellWords) &&
      send_len_i <= LenWordsBits'(CellWords))
  else $error("aln_ltx_tx: cell length %0d out of range", send_len_i);
`endif

endmodule
