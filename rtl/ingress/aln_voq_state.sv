// VOQ-state cell packing
//
// Entries are collected per destination card in a ring over sixteen RAMs,
// so a whole cell is read in one cycle. The rings of different cards start
// at different RAMs, so the entries that the decision banks bring in one
// cycle mostly fall in different RAMs and are all taken. A card's cell goes
// out with its oldest fourteen entries when it holds that many, or when its
// oldest entry has waited the packing time, and never sooner than the
// packing time after the card's previous cell. Entries from before the
// card's last session adoption are dropped, because the destination has
// cleared that state.
module aln_voq_state
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                               regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [DecisionBanks-1:0] item_valid_i,
    output logic                [DecisionBanks-1:0] item_ready_o,
    input  aln_voq_state_item_t [DecisionBanks-1:0] item_i,
    input  aln_session_t        [     NumCards-1:0] session_i,
    input  logic                [     NumCards-1:0] adopted_i,
    input  aln_epoch_t          [     NumCards-1:0] epoch_i,
    input  logic                                    adopt_valid_i,
    input  aln_card_index_t                         adopt_card_i,
    output logic                                    report_read_o,
    output aln_card_index_t                         report_card_o,
    input  aln_context_report_t                     report_i,
    output logic                                    cell_valid_o,
    input  logic                                    cell_ready_i,
    output aln_cell_t                               cell_o
);

  localparam int unsigned NumPositions = VoqStateEntriesPerCell;
  localparam int unsigned RamBits = $clog2(NumPositions);
  localparam int unsigned NumRams = 2 ** RamBits;
  localparam int unsigned CountBits = $clog2(NumRams + 1);
  localparam int unsigned TimeBits = 16;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [RamBits-1:0] ram_index_t;
  typedef logic [TimeBits-1:0] time_t;

  // The entries waiting for a card form a ring over the sixteen RAMs, which
  // starts at RAM (card mod 16) after reset. A cell takes the oldest 14 or
  // fewer, and the rest stay for the next cell.
  count_t count_q[NumCards];
  ram_index_t start_q[NumCards];
  logic [NumCards-1:0] waiting;
  logic [NumCards-1:0] full;
  time_t since_q[NumCards];
  logic [NumCards-1:0] expired_q;
  time_t last_q[NumCards];
  logic [NumCards-1:0] spaced_q;
  time_t now_q;

  always_comb begin
    for (int card = 0; card < NumCards; card++) begin
      waiting[card] = count_q[card] != '0;
      full[card] = count_q[card] >= count_t'(NumPositions);
    end
  end

  // Flush choice

  logic [NumCards-1:0] flush_request;
  logic flush_grant_valid;
  logic [NumCards-1:0] flush_grant;
  aln_card_index_t flush_card;
  logic flush;
  count_t flush_count;
  logic build_valid_q;
  aln_card_index_t build_card_q;
  count_t build_count_q;
  aln_epoch_t build_epoch_q;

  // A card whose cell waits in the RAMs is not read again. Its spacing only
  // restarts as that cell enters the cell register, and a read in the same
  // cycle would send two cells a cycle apart.
  always_comb begin
    for (int card = 0; card < NumCards; card++) begin
      flush_request[card] = waiting[card] && spaced_q[card] && (full[card] || expired_q[card])
          && !(build_valid_q && build_card_q == aln_card_index_t'(card));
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

  // The RAMs keep their read data until the next read, so a cell waits in
  // them for the cell register, and the next read goes out as it moves on
  logic build_move;

  assign build_move = build_valid_q && (!cell_valid_o || cell_ready_i);
  assign flush = flush_grant_valid && (!build_valid_q || build_move)
      && !(adopt_valid_i && adopt_card_i == flush_card);
  assign flush_count = full[flush_card] ? count_t'(NumPositions) : count_q[flush_card];

  // The context report is read beside the entry positions
  assign report_read_o = flush;
  assign report_card_o = flush_card;

  // Intake registers
  // Each bank's entries pass a two-entry queue, so the intake logic starts
  // from flops and the bank sees a registered ready. Two entries keep the
  // rate at one entry per bank a cycle.
  logic [DecisionBanks-1:0] item_valid;
  logic [DecisionBanks-1:0] item_ready;
  aln_voq_state_item_t [DecisionBanks-1:0] item;

  for (genvar bank = 0; bank < DecisionBanks; bank++) begin : g_intake
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] intake_count;
    /* verilator lint_on UNUSEDSIGNAL */

    aln_fifo #(
        .data_t(aln_voq_state_item_t),
        .Depth (2)
    ) u_intake (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (item_valid_i[bank]),
        .in_ready_o (item_ready_o[bank]),
        .in_data_i  (item_i[bank]),
        .out_valid_o(item_valid[bank]),
        .out_ready_i(item_ready[bank]),
        .out_data_o (item[bank]),
        .count_o    (intake_count)
    );
  end

  // Entry intake
  // Each bank's entry is placed as if every entry of a bank ahead of it in
  // this cycle were taken, and it is taken only if they all are. So the
  // choices of the banks do not wait for each other. An entry also waits
  // when its card's ring is full or an entry ahead of it writes the same
  // RAM. A card read out in this cycle keeps its ring, so its new entries
  // join behind the ones being read.

  aln_card_index_t [DecisionBanks-1:0] item_card;
  logic [DecisionBanks-1:0] item_stale;
  logic [DecisionBanks-1:0] item_offered;
  logic [DecisionBanks-1:0] item_fits;
  logic [DecisionBanks-1:0] item_take;
  count_t [DecisionBanks-1:0] item_slot;
  ram_index_t [DecisionBanks-1:0] item_ram;

  // The stale check uses copies of the epochs and the adoption one cycle
  // late, to keep the ports off the intake path. The epoch moves on in the
  // cycle after the adoption, which the delayed adoption covers. An entry
  // taken in the adoption cycle itself is cleared by the count reset.
  aln_epoch_t [NumCards-1:0] epoch_q;
  logic adopt_valid_q;
  aln_card_index_t adopt_card_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      adopt_valid_q <= 1'b0;
      adopt_card_q <= '0;
    end else begin
      epoch_q <= epoch_i;
      adopt_valid_q <= adopt_valid_i;
      adopt_card_q <= adopt_card_i;
    end
  end

  always_comb begin
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      item_card[bank] = item[bank].card;
      item_stale[bank] = item[bank].epoch != epoch_q[item_card[bank]]
          || (adopt_valid_q && adopt_card_q == item_card[bank]);
      item_offered[bank] = item_valid[bank] && !item_stale[bank]
          && count_q[item_card[bank]] != count_t'(NumRams);
    end
  end

  always_comb begin
    item_slot = '0;
    item_ram  = '0;
    item_fits = '0;
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      automatic logic clash = 1'b0;
      item_slot[bank] = count_q[item_card[bank]];
      for (int ahead = 0; ahead < bank; ahead++) begin
        if (item_offered[ahead] && item_card[ahead] == item_card[bank]) begin
          item_slot[bank] = item_slot[bank] + 1'b1;
        end
      end
      item_ram[bank] = start_q[item_card[bank]] + ram_index_t'(item_slot[bank]);
      for (int ahead = 0; ahead < bank; ahead++) begin
        clash |= item_offered[ahead] && item_ram[ahead] == item_ram[bank];
      end
      item_fits[bank] = item_offered[bank] && item_slot[bank] < count_t'(NumRams) && !clash;
    end
  end

  always_comb begin
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      automatic logic ahead_taken = 1'b1;
      for (int ahead = 0; ahead < bank; ahead++) begin
        ahead_taken &= !item_offered[ahead] || item_fits[ahead];
      end
      item_take[bank]  = item_fits[bank] && ahead_taken;
      item_ready[bank] = item_stale[bank] || item_take[bank];
    end
  end

  // Entry positions

  aln_voq_state_entry_t [NumRams-1:0] ram_data;

  for (genvar ram = 0; ram < NumRams; ram++) begin : g_ram
    logic write;
    aln_card_index_t write_card;
    aln_voq_state_entry_t write_entry;

    always_comb begin
      write = 1'b0;
      write_card = item_card[0];
      write_entry = item[0].entry;
      for (int bank = 0; bank < DecisionBanks; bank++) begin
        if (item_take[bank] && item_ram[bank] == ram_index_t'(ram)) begin
          write = 1'b1;
          write_card = item_card[bank];
          write_entry = item[bank].entry;
        end
      end
    end

    aln_ram_1r1w #(
        .Depth (NumCards),
        .data_t(aln_voq_state_entry_t)
    ) u_position (
        .clk_i    (clk_i),
        .wr_en_i  (write),
        .wr_addr_i(write_card),
        .wr_data_i(write_entry),
        .rd_en_i  (flush),
        .rd_addr_i(flush_card),
        .rd_data_o(ram_data[ram])
    );
  end

  // Per-card counts, ring starts and age
  // The takes of one cycle for one card are in ring order, so the last of
  // them leaves the count. Entries left behind by a full cell start a new
  // packing time, which keeps the cells to a card a packing time apart.
  count_t [NumCards-1:0] taken;

  always_comb begin
    taken = '0;
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      if (item_take[bank]) begin
        taken[item_card[bank]] = item_slot[bank] + 1'b1 - count_q[item_card[bank]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      expired_q <= '0;
      spaced_q <= '1;
      for (int card = 0; card < NumCards; card++) begin
        count_q[card] <= '0;
        start_q[card] <= ram_index_t'(card);
        since_q[card] <= '0;
        last_q[card]  <= '0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int card = 0; card < NumCards; card++) begin
        expired_q[card] <= waiting[card]
            && (expired_q[card] || now_q - since_q[card] >= regs_i.voq_state_pack_timer);
        spaced_q[card] <= spaced_q[card] || now_q - last_q[card] >= regs_i.voq_state_pack_timer;
        count_q[card] <= count_q[card] + taken[card];
        if (!waiting[card] && taken[card] != '0) begin
          since_q[card] <= now_q;
        end
      end
      if (flush) begin
        count_q[flush_card] <= count_q[flush_card] - flush_count + taken[flush_card];
        start_q[flush_card] <= start_q[flush_card] + ram_index_t'(flush_count);
        since_q[flush_card] <= now_q;
        expired_q[flush_card] <= 1'b0;
        spaced_q[flush_card] <= 1'b0;
        last_q[flush_card] <= now_q;
      end
      // The spacing runs from the cycle a cell enters the cell register,
      // because a cell can wait in the RAMs for it
      if (build_move) begin
        spaced_q[build_card_q] <= 1'b0;
        last_q[build_card_q]   <= now_q;
      end
      if (adopt_valid_i) begin
        count_q[adopt_card_i]   <= '0;
        expired_q[adopt_card_i] <= 1'b0;
      end
    end
  end

  // Packing selects
  // Entry e of the cell comes from RAM (start + e) mod 16. The selects are
  // worked out in the cycle of the read, so the RAM data meets only the
  // multiplexer ahead of the cell register.
  logic [NumPositions-1:0][NumRams-1:0] select;
  logic [NumPositions-1:0][NumRams-1:0] select_q;

  always_comb begin
    select = '0;
    for (int entry = 0; entry < NumPositions; entry++) begin
      if (count_t'(entry) < flush_count) begin
        select[entry][start_q[flush_card]+ram_index_t'(entry)] = 1'b1;
      end
    end
  end

  // Cell build

  always_ff @(posedge clk_i) begin
    if (flush) begin
      select_q <= select;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q <= 1'b0;
      build_card_q  <= '0;
      build_count_q <= '0;
      build_epoch_q <= '0;
    end else begin
      if (flush) begin
        build_valid_q <= 1'b1;
        build_card_q  <= flush_card;
        build_count_q <= flush_count;
        build_epoch_q <= epoch_i[flush_card];
      end else if (build_move) begin
        build_valid_q <= 1'b0;
      end
    end
  end

  aln_cell_hdr_t header;
  aln_voq_state_flags_t flags;
  aln_cell_t built_cell;
  logic [7:0] payload_bytes;
  logic build_current;

  assign payload_bytes = 8'd4 + 8'({build_count_q, 4'b0000});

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
    for (int entry = 0; entry < NumPositions; entry++) begin
      for (int ram = 0; ram < NumRams; ram++) begin
        built_cell[entry+1] |= {$bits(aln_voq_state_entry_t) {select_q[entry][ram]}} &
            ram_data[ram];
      end
    end
    built_cell[header.len_words-1'b1][$bits(aln_context_report_t)-1:0] = report_i;
  end

  // A session adopted since the cell was read makes its entries stale
  assign build_current = build_epoch_q == epoch_i[build_card_q]
      && !(adopt_valid_i && adopt_card_i == build_card_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_o <= 1'b0;
      cell_o <= '0;
    end else begin
      if (build_move && build_current) begin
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
