// VOQ-state cell packing
//
// Entries are collected per destination card in fourteen entry banks, one
// per position in the cell, so a whole cell is read in one cycle. A card's
// cell goes out when it holds fourteen entries or when its oldest entry has
// waited the packing time, and never sooner than the packing time after the
// card's previous cell, which bounds the cells any destination gets from us. Entries from before the card's last session
// adoption are dropped, because the destination has cleared that state.
module aln_voq_state
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                          regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               item_valid_i,
    output logic                               item_ready_o,
    input  aln_voq_state_item_t                item_i,
    input  aln_session_t        [NumCards-1:0] session_i,
    input  logic                [NumCards-1:0] adopted_i,
    input  aln_epoch_t          [NumCards-1:0] epoch_i,
    input  logic                               adopt_valid_i,
    input  aln_card_index_t                    adopt_card_i,
    output logic                               report_read_o,
    output aln_card_index_t                    report_card_o,
    input  aln_context_report_t                report_i,
    output logic                               cell_valid_o,
    input  logic                               cell_ready_i,
    output aln_cell_t                          cell_o
);

  localparam int unsigned NumBanks = VoqStateEntriesPerCell;
  localparam int unsigned CountBits = $clog2(NumBanks + 1);
  localparam int unsigned TimeBits = 16;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [TimeBits-1:0] time_t;

  count_t count_q[NumCards];
  time_t since_q[NumCards];
  logic [NumCards-1:0] expired_q;
  time_t last_q[NumCards];
  logic [NumCards-1:0] spaced_q;
  time_t now_q;

  // Flush choice

  logic [NumCards-1:0] flush_request;
  logic flush_grant_valid;
  logic [NumCards-1:0] flush_grant;
  aln_card_index_t flush_card;
  logic flush;
  logic build_valid_q;
  aln_card_index_t build_card_q;
  count_t build_count_q;
  aln_epoch_t build_epoch_q;

  always_comb begin
    for (int card = 0; card < NumCards; card++) begin
      flush_request[card] = count_q[card] != '0
          && ((count_q[card] == count_t'(NumBanks) && spaced_q[card]) || expired_q[card]);
    end
  end

  aln_rr_arb #(
      .NumReq(NumCards)
  ) u_flush_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (flush_request),
      .advance_i    (flush),
      .grant_valid_o(flush_grant_valid),
      .grant_o      (flush_grant),
      .grant_index_o(flush_card)
  );

  // One cell is built at a time
  assign flush = flush_grant_valid && !build_valid_q && !cell_valid_o
      && !(adopt_valid_i && adopt_card_i == flush_card);

  // The context report is read beside the entry banks
  assign report_read_o = flush;
  assign report_card_o = flush_card;

  // Entry intake

  aln_card_index_t item_card;
  logic item_stale;
  logic item_flushed_card;
  logic item_take;
  count_t item_slot;

  assign item_card = item_i.card;
  assign item_stale = item_i.epoch != epoch_i[item_card]
      || (adopt_valid_i && adopt_card_i == item_card);
  assign item_flushed_card = flush && flush_card == item_card;
  assign item_slot = item_flushed_card ? '0 : count_q[item_card];
  assign item_ready_o = item_stale || item_slot != count_t'(NumBanks);
  assign item_take = item_valid_i && !item_stale && item_slot != count_t'(NumBanks);

  // Entry banks

  aln_voq_state_entry_t [NumBanks-1:0] bank_data;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    aln_ram_1r1w #(
        .Depth (NumCards),
        .data_t(aln_voq_state_entry_t)
    ) u_bank (
        .clk_i    (clk_i),
        .wr_en_i  (item_take && item_slot == count_t'(bank)),
        .wr_addr_i(item_card),
        .wr_data_i(item_i.entry),
        .rd_en_i  (flush),
        .rd_addr_i(flush_card),
        .rd_data_o(bank_data[bank])
    );
  end

  // Per-card counts and age
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      expired_q <= '0;
      spaced_q <= '1;
      for (int card = 0; card < NumCards; card++) begin
        count_q[card] <= '0;
        since_q[card] <= '0;
        last_q[card]  <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int card = 0; card < NumCards; card++) begin
        expired_q[card] <= count_q[card] != '0
            && (expired_q[card] || now_q - since_q[card] >= regs_i.voq_state_pack_timer);
        spaced_q[card] <= spaced_q[card] || now_q - last_q[card] >= regs_i.voq_state_pack_timer;
      end
      if (flush) begin
        count_q[flush_card]   <= '0;
        expired_q[flush_card] <= 1'b0;
        spaced_q[flush_card]  <= 1'b0;
        last_q[flush_card]    <= now_q;
      end
      if (item_take) begin
        count_q[item_card] <= item_slot + 1'b1;
        if (item_slot == '0) begin
          since_q[item_card] <= now_q;
        end
      end
      if (adopt_valid_i) begin
        count_q[adopt_card_i]   <= '0;
        expired_q[adopt_card_i] <= 1'b0;
      end
    end
  end

  // Cell build

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q <= 1'b0;
      build_card_q  <= '0;
      build_count_q <= '0;
      build_epoch_q <= '0;
    end else begin
      build_valid_q <= flush;
      build_card_q  <= flush_card;
      build_count_q <= count_q[flush_card];
      build_epoch_q <= epoch_i[flush_card];
    end
  end

  aln_cell_hdr_t header;
  aln_voq_state_flags_t flags;
  aln_cell_t built_cell;
  logic [7:0] payload_bytes;
  logic build_current;

  assign payload_bytes = 8'd4 + {build_count_q, 4'b0000};

  always_comb begin
    header = '0;
    header.unit = UnitVoqState;
    header.len_words = cell_words(payload_bytes);
    header.payload_bytes = payload_bytes;
    header.src_card = regs_i.card_id;
    header.dst_card = aln_card_t'(build_card_q);
    header.session = adopted_i[build_card_q] ? session_i[build_card_q] : '0;
    flags = '0;
    flags.num_entries = 8'(build_count_q);
    flags.fresh = !adopted_i[build_card_q];
    built_cell = '0;
    built_cell[0] = {flags, header};
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (count_t'(bank) < build_count_q) begin
        built_cell[bank+1] = bank_data[bank];
      end
    end
    built_cell[header.len_words-1'b1][$bits(aln_context_report_t)-1:0] = report_i;
  end

  // A session adopted while the cell was read makes its entries stale
  assign build_current = build_epoch_q == epoch_i[build_card_q]
      && !(adopt_valid_i && adopt_card_i == build_card_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_o <= 1'b0;
      cell_o <= '0;
    end else begin
      if (build_valid_q && build_current) begin
        cell_valid_o <= 1'b1;
        cell_o <= built_cell;
      end else if (cell_ready_i) begin
        cell_valid_o <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  cell_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_o && !cell_ready_i |=> cell_valid_o && $stable(
      cell_o
  ))
  else $error("aln_voq_state: VOQ-state cell withdrawn before it was taken");

  flush_grant_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_grant_valid |-> flush_grant[flush_card])
  else $error("aln_voq_state: flush grant and index disagree");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
