// Credit cell intake and sessions toward the destinations
//
// Credit cells wait in a two-cell queue. The header is checked against the
// session we hold for the granting card: a cell of the adopted session is
// applied, one that announces a newer session (or answers our fresh request)
// is adopted first, and anything else is dropped. Adopting flips the card's
// epoch, which makes the table read the card's old counts as zero, and
// restarts the card's contexts. Grant entries go to the table one a cycle,
// the first one in the cycle of the header.
module aln_voq_credit
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_done_i,
    input  logic                                cell_valid_i,
    output logic                                cell_ready_o,
    input  aln_cell_t                           cell_i,
    output logic                                op_valid_o,
    input  logic                                op_ready_i,
    output aln_voq_op_t                         op_o,
    output logic                                row_valid_o,
    output aln_card_index_t                     row_card_o,
    output logic                                row_restart_o,
    output aln_window_entry_t  [NumClasses-1:0] row_o,
    output logic                                restart_valid_o,
    output aln_seg_restart_t                    restart_o,
    output aln_session_t       [  NumCards-1:0] session_o,
    output logic               [  NumCards-1:0] adopted_o,
    output aln_epoch_t         [  NumCards-1:0] epoch_o,
    output logic                                resend_o,
    output logic                                adopted_event_o,
    output logic                                refused_event_o,
    output aln_credit_detail_t                  refused_detail_o
);

  localparam int unsigned EntryIndexBits = $clog2(CreditEntriesPerCell);
  localparam int unsigned FirstEntryWord = 2;
  localparam int unsigned EntryWords = CreditEntriesPerCell * CreditEntryBits / WordBits;
  localparam logic [7:0] MaxEntries = 8'(CreditEntriesPerCell);

  typedef enum logic {
    StateHeader,
    StateEntries
  } state_e;

  // Cell queue

  logic head_valid;
  logic head_pop;
  // The last word holds the CRC and no entries
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_ready;

  aln_fifo #(
      .data_t(aln_cell_t),
      .Depth (2)
  ) u_cell_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cell_valid_i && init_done_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (cell_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cell_ready_o = fifo_ready && init_done_i;

  // Header decode

  // Only the unit, source card and session of the header are used
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t header;
  aln_ctrl_cell_flags_t flags;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_card_index_t card;
  logic card_in_range;
  aln_session_t session_ahead;
  logic same_session;
  logic adopt;
  logic accept;
  logic [7:0] entry_count;

  assign header = aln_cell_hdr_t'(head[0][HeaderBits-1:0]);
  assign flags = aln_ctrl_cell_flags_t'(head[0][WordBits-1:HeaderBits]);
  assign card = aln_card_index_t'(header.src_card);
  assign card_in_range = 32'(header.src_card) < NumCards;
  assign session_ahead = header.session - session_o[card];
  assign same_session = adopted_o[card] && header.session == session_o[card];

  // Adoption rules
  // Once adopted, a session 1 to 7 ahead of ours is a new one from the
  // destination. While we are still fresh toward the card only an answer to
  // our fresh request is taken, whatever number it names, so a stale cell
  // from before our reset cannot pick the session.
  assign adopt = card_in_range && !same_session
      && (adopted_o[card] ? (session_ahead != '0 && !session_ahead[SessionBits-1]) :
                            flags.session_answer);
  assign accept = card_in_range && (same_session || adopt);
  assign entry_count = (flags.num_entries > MaxEntries) ? MaxEntries : flags.num_entries;

  // Sequencer

  state_e state_q;
  aln_card_index_t card_q;
  logic [EntryIndexBits-1:0] entry_index_q;
  logic [EntryIndexBits-1:0] entry_last_q;
  logic [EntryIndexBits-1:0] entry_last;
  logic header_step;
  /* verilator lint_off UNUSEDSIGNAL */
  aln_credit_entry_t entry;
  aln_credit_entry_t first_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_in_range;
  logic first_in_range;
  logic first_with_header;
  logic [EntryWords*WordBits-1:0] entry_words;

  assign header_step = state_q == StateHeader && head_valid;
  assign entry_last = EntryIndexBits'(entry_count - 8'd1);

  assign entry_words = head[FirstEntryWord+EntryWords-1:FirstEntryWord];
  assign entry = aln_credit_entry_t'(
      entry_words[32'(entry_index_q)*CreditEntryBits+:CreditEntryBits]);
  assign entry_in_range = 32'(entry.port) < NumPorts;
  assign first_entry = aln_credit_entry_t'(entry_words[CreditEntryBits-1:0]);
  assign first_in_range = 32'(first_entry.port) < NumPorts;

  // The first entry of a cell that needs no adoption goes with its header
  assign first_with_header = head_valid && accept && !adopt && entry_count != '0;

  always_comb begin
    op_valid_o = 1'b0;
    op_o = '0;
    head_pop = 1'b0;
    unique case (state_q)
      StateHeader: begin
        op_valid_o = first_with_header && first_in_range;
        op_o.kind = OpCredit;
        op_o.voq = {card, first_entry.port[PortIndexBits-1:0], first_entry.tclass};
        op_o.amount = aln_bytes_t'(first_entry.granted);
        head_pop = head_valid && (!accept || entry_count == '0
            || (first_with_header && (op_ready_i || !first_in_range) && entry_count == 8'd1));
      end
      StateEntries: begin
        op_valid_o = entry_in_range;
        op_o.kind = OpCredit;
        op_o.voq = {card_q, entry.port[PortIndexBits-1:0], entry.tclass};
        op_o.amount = aln_bytes_t'(entry.granted);
        head_pop = (op_ready_i || !entry_in_range) && entry_index_q == entry_last_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateHeader;
      card_q <= '0;
      entry_index_q <= '0;
      entry_last_q <= '0;
    end else begin
      unique case (state_q)
        StateHeader: begin
          if (head_valid && accept) begin
            card_q <= card;
            entry_index_q <= '0;
            entry_last_q <= entry_last;
            if (adopt && entry_count != '0) begin
              state_q <= StateEntries;
            end else if (entry_count > 8'd1 && (op_ready_i || !first_in_range)) begin
              entry_index_q <= EntryIndexBits'(1);
              state_q <= StateEntries;
            end
          end
        end
        StateEntries: begin
          if (op_ready_i || !entry_in_range) begin
            entry_index_q <= entry_index_q + 1'b1;
            if (entry_index_q == entry_last_q) begin
              state_q <= StateHeader;
            end
          end
        end
        default: state_q <= StateHeader;
      endcase
    end
  end

  // Sessions per destination

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_o <= '0;
      adopted_o <= '0;
      epoch_o   <= '0;
    end else if (header_step && adopt) begin
      session_o[card] <= header.session;
      adopted_o[card] <= 1'b1;
      epoch_o[card]   <= epoch_o[card] + 1'b1;
    end
  end

  // Window row and restart, in the header cycle
  assign row_valid_o = header_step && accept;
  assign row_card_o = card;
  assign row_restart_o = adopt;
  assign row_o = head[1];

  assign restart_valid_o = header_step && adopt;
  assign restart_o = '{card: header.src_card, session: header.session};

  // A destination that dropped some of our entries asks for all of them again
  assign resend_o = header_step && accept && flags.resend;

  assign adopted_event_o = header_step && adopt;
  assign refused_event_o = header_step && !accept;
  assign refused_detail_o = '{card: header.src_card, session: header.session, default: '0};

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  credit_cells_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> header.unit == UnitCredit)
  else $error("aln_voq_credit: cell of unit %0h on the credit input", header.unit);

  op_stable_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ))
  else $error("aln_voq_credit: table operation withdrawn before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
