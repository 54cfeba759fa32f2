// Cell buffer: banks of whole cells with SECDED, per-bank free lists.
// A cell goes to a bank in the half chosen by the parity of its context
// sequence when that half has a free cell, so neighbouring cells of a packet
// sit in different banks and are read back as a pair. The two writes of a
// cycle always use two different banks. A read is registered after the bank
// select one cycle after the request and decoded from that register in the
// next, holding while hold_i is set, and the detail of a failing word follows
// a cycle later. Every cell carries its
// context and generation, and a sweep returns the cells of generations that
// have ended. An armed error injection flips bits of the next cell written,
// after its encoding.
module aln_rob_buffer
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input rob_generation_t [NumCards-1:0] generation_i,

    // Writes: lane data at B0, allocation and accept at B1, pointer at B2
    input rob_lane_t [1:0] lanes_i,
    output logic [1:0] lane_open_o,
    output logic [1:0] alloc_valid_o,
    output rob_pointer_t [1:0] alloc_pointer_o,
    input logic [1:0] accept_i,
    input rob_tag_t [1:0] accept_tag_i,

    // Reads, never two in one bank
    input logic hold_i,
    input logic [1:0] read_i,
    input rob_pointer_t [1:0] read_pointer_i,
    output aln_cell_t [1:0] read_data_o,
    output logic [1:0] read_corrected_o,
    output logic [1:0] read_uncorrectable_o,
    output aln_ecc_detail_t [1:0] read_detail_o,

    // Error injection
    input aln_ecc_inject_t inject_i,

    // Claims by the release engine, and frees
    input logic [1:0] claim_i,
    input rob_pointer_t [1:0] claim_pointer_i,
    input logic [1:0] free_i,
    input rob_pointer_t [1:0] free_pointer_i,
    output logic [FreeCountBits-1:0] free_count_o
);

  localparam int unsigned CountBits = $clog2(BankCells + 1);

  // The lane room of one cycle lets the merge pick in the next, and that cell
  // is allocated at B1 and seen in the counts this many cycles after the room.
  localparam int unsigned PickCycles = 4;

  // A bank with this many free cells still has one after every allocation
  // that can follow the merge's look at the counts.
  localparam int unsigned AdmitFree = PickCycles + 1;
  localparam int unsigned PickCycleBits = $clog2(PickCycles + 1);

  typedef logic [BankCellBits-1:0] bank_index_t;

  // Initialization fill of the free lists
  logic init_q;
  bank_index_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      init_index_q <= '0;
    end else if (init_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == bank_index_t'(BankCells - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // Free lists
  logic [BufBanks-1:0] free_push;
  bank_index_t [BufBanks-1:0] free_push_index;
  logic [BufBanks-1:0] free_valid;
  bank_index_t [BufBanks-1:0] free_head;
  logic [BufBanks-1:0] free_pop;
  logic [BufBanks-1:0] release_free;
  logic [BufBanks-1:0] sweep_free;
  bank_index_t [BufBanks-1:0] sweep_index;

  always_comb begin
    for (int bank = 0; bank < BufBanks; bank++) begin
      release_free[bank] = 1'b0;
      free_push[bank] = init_q;
      free_push_index[bank] = init_index_q;
      for (int lane = 0; lane < 2; lane++) begin
        if (free_i[lane] && free_pointer_i[lane][BufPointerBits-1-:BufBankBits] ==
            rob_buf_bank_t'(bank)) begin
          release_free[bank] = 1'b1;
          free_push[bank] = 1'b1;
          free_push_index[bank] = free_pointer_i[lane][BankCellBits-1:0];
        end
      end
      if (sweep_free[bank]) begin
        free_push[bank] = 1'b1;
        free_push_index[bank] = sweep_index[bank];
      end
    end
  end

  logic [BufBanks-1:0][CountBits-1:0] free_count;

  for (genvar bank = 0; bank < BufBanks; bank++) begin : g_free
    aln_rob_queue #(
        .data_t(bank_index_t),
        .Depth (BankCells)
    ) u_free_list (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (free_push[bank]),
        .push_data_i(free_push_index[bank]),
        .out_valid_o(free_valid[bank]),
        .out_data_o (free_head[bank]),
        .pop_i      (free_pop[bank]),
        .count_o    (free_count[bank])
    );
  end

  // Allocation at B1
  // Lane 1 picks after lane 0 so that the two never share a bank.
  logic lane0_valid_q;
  logic [1:0] preferred;
  logic [BufBanks-1:0] upper_half;
  logic [BufBanks-1:0] lane0_candidates;
  logic [BufBanks-1:0] lane1_candidates;
  logic [BufBanks-1:0] lane0_grant;
  logic [BufBanks-1:0] lane1_grant;
  logic [BufBankBits-1:0] lane0_index;
  logic [BufBankBits-1:0] lane1_index;

  always_comb begin
    for (int bank = 0; bank < BufBanks; bank++) begin
      upper_half[bank] = bank >= HalfBanks;
    end
  end

  function automatic logic [BufBanks-1:0] choose(logic [BufBanks-1:0] usable, logic upper,
                                                 logic [BufBanks-1:0] halves);
    logic [BufBanks-1:0] wanted;
    wanted = usable & (upper ? halves : ~halves);
    return (wanted != '0) ? wanted : usable;
  endfunction

  assign lane0_candidates = choose(free_valid, preferred[0], upper_half);
  assign lane1_candidates = choose(
      free_valid & ~(lane0_valid_q ? lane0_grant : '0), preferred[1], upper_half
  );

  aln_rr_arb #(
      .NumReq(BufBanks)
  ) u_lane0_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lane0_candidates),
      .advance_i    (accept_i[0]),
      .grant_valid_o(alloc_valid_o[0]),
      .grant_o      (lane0_grant),
      .grant_index_o(lane0_index)
  );

  aln_rr_arb #(
      .NumReq(BufBanks)
  ) u_lane1_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lane1_candidates),
      .advance_i    (accept_i[1]),
      .grant_valid_o(alloc_valid_o[1]),
      .grant_o      (lane1_grant),
      .grant_index_o(lane1_index)
  );

  rob_pointer_t [1:0] alloc_pointer;

  assign alloc_pointer[0] = {lane0_index, free_head[lane0_index]};
  assign alloc_pointer[1] = {lane1_index, free_head[lane1_index]};

  // The context banks write the pointer one cycle after the accept, so the
  // second lane's allocation ends in a register.
  always_ff @(posedge clk_i) begin
    alloc_pointer_o <= alloc_pointer;
  end
  assign free_pop = (accept_i[0] ? lane0_grant : '0) | (accept_i[1] ? lane1_grant : '0);

  // Admission at the merge
  logic [BufBanks-1:0] roomy;
  logic [FreeCountBits-1:0] total;

  always_comb begin
    total = '0;
    for (int bank = 0; bank < BufBanks; bank++) begin
      roomy[bank] = free_count[bank] >= CountBits'(AdmitFree);
      total += FreeCountBits'(free_count[bank]);
    end
  end

  // Last cells
  // Without a roomy bank, lane 0 still opens for one cycle while any bank has
  // a free cell, and stays shut until that pick has been counted. Otherwise
  // up to AdmitFree - 1 cells a bank would never be used, and credit covers
  // the whole buffer.
  logic [PickCycleBits-1:0] shut_q;
  logic trickle;

  assign trickle = roomy == '0 && free_valid != '0 && shut_q == PickCycleBits'(PickCycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shut_q <= '0;
    end else if (lane_open_o[0]) begin
      shut_q <= '0;
    end else if (shut_q != PickCycleBits'(PickCycles)) begin
      shut_q <= shut_q + 1'b1;
    end
  end

  assign lane_open_o[0] = roomy != '0 || trickle;
  assign lane_open_o[1] = $countones(roomy) >= 2;
  assign free_count_o   = total;

  // Lane data for the write at B1
  aln_cell_t [1:0] lane_data_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lanes_i[lane].valid) begin
        lane_data_q[lane] <= lanes_i[lane].data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_valid_q <= 1'b0;
    end else begin
      lane0_valid_q <= lanes_i[0].valid;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      // Only the sequence parity is read here
      /* verilator lint_off UNUSEDSIGNAL */
      aln_cell_hdr_t header;
      /* verilator lint_on UNUSEDSIGNAL */
      header = aln_cell_hdr_t'(lane_data_q[lane][0][HeaderBits-1:0]);
      preferred[lane] = header.ctx_seq[0];
    end
  end

  rob_ecc_cell_t [1:0] encoded;

  for (genvar lane = 0; lane < 2; lane++) begin : g_encode
    for (genvar word = 0; word < CellWords; word++) begin : g_word
      aln_secded_enc u_enc (
          .data_i(lane_data_q[lane][word]),
          .code_o(encoded[lane][word*EccWordBits+:EccWordBits])
      );
    end
  end

  // Error injection
  // The arm pulse itself counts as pending, so a cell written in the cycle
  // after the register write already takes the flips.
  logic inject_armed_q;
  logic inject_pending;
  logic [1:0] inject_lane;
  logic [EccWordBits-1:0] inject_word_mask;
  rob_ecc_cell_t inject_mask;
  rob_ecc_cell_t [1:0] stored;

  assign inject_pending = inject_armed_q || inject_i.arm_buffer;
  assign inject_lane[0] = inject_pending && accept_i[0];
  assign inject_lane[1] = inject_pending && accept_i[1] && !accept_i[0];

  always_comb begin
    for (int position = 0; position < EccWordBits; position++) begin
      inject_word_mask[position] = inject_i.bit0 == 8'(position) ||
          (inject_i.double_bit && inject_i.bit1 == 8'(position));
    end
    for (int word = 0; word < CellWords; word++) begin
      inject_mask[word*EccWordBits+:EccWordBits] =
          (inject_i.word == 4'(word)) ? inject_word_mask : '0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      stored[lane] = encoded[lane] ^ (inject_lane[lane] ? inject_mask : '0);
    end
  end

  // The ring fields belong to the link transmitters
  logic unused_inject;
  assign unused_inject = ^{inject_i.arm_ring, inject_i.link};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q <= 1'b0;
    end else begin
      inject_armed_q <= inject_pending && accept_i == '0;
    end
  end

  // Owner tags and allocation
  // A pointer read by the release engine claims its cell before any free, so
  // a cell leaves through exactly one of the release and the sweep.
  logic [BufBanks-1:0][BankCells-1:0] allocated_q;
  logic [BufBanks-1:0] tag_write;
  bank_index_t [BufBanks-1:0] tag_write_index;
  rob_tag_t [BufBanks-1:0] tag_write_data;

  always_comb begin
    for (int bank = 0; bank < BufBanks; bank++) begin
      tag_write[bank] = 1'b0;
      tag_write_index[bank] = '0;
      tag_write_data[bank] = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (accept_i[lane] && alloc_pointer[lane][BufPointerBits-1-:BufBankBits] ==
            rob_buf_bank_t'(bank)) begin
          tag_write[bank] = 1'b1;
          tag_write_index[bank] = alloc_pointer[lane][BankCellBits-1:0];
          tag_write_data[bank] = accept_tag_i[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (claim_i[lane]) begin
          allocated_q[claim_pointer_i[lane][BufPointerBits-1-:BufBankBits]]
              [claim_pointer_i[lane][BankCellBits-1:0]] <= 1'b0;
        end
      end
      for (int bank = 0; bank < BufBanks; bank++) begin
        if (sweep_free[bank]) begin
          allocated_q[bank][sweep_index[bank]] <= 1'b0;
        end
        if (tag_write[bank]) begin
          allocated_q[bank][tag_write_index[bank]] <= 1'b1;
        end
      end
    end
  end

  // Sweep, one cell of every bank a cycle
  // The generations it compares against lag two cycles, so every pointer read
  // issued in the old generation has claimed its cell by then.
  rob_generation_t [NumCards-1:0] sweep_generation_q;
  rob_generation_t [NumCards-1:0] sweep_generation_d1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_generation_d1_q <= '0;
      sweep_generation_q    <= '0;
    end else begin
      sweep_generation_d1_q <= generation_i;
      sweep_generation_q    <= sweep_generation_d1_q;
    end
  end

  for (genvar bank = 0; bank < BufBanks; bank++) begin : g_sweep
    bank_index_t read_index_q;
    bank_index_t check_index_q;
    logic check_q;
    logic fresh_q;
    rob_tag_t tag;
    logic stale;

    aln_ram_1r1w #(
        .Depth (BankCells),
        .data_t(rob_tag_t)
    ) u_tags (
        .clk_i    (clk_i),
        .wr_en_i  (tag_write[bank]),
        .wr_addr_i(tag_write_index[bank]),
        .wr_data_i(tag_write_data[bank]),
        .rd_en_i  (!init_q),
        .rd_addr_i(read_index_q),
        .rd_data_o(tag)
    );

    // A tag written in the cycle of its read is not in the read data
    assign stale = check_q && !fresh_q && allocated_q[bank][check_index_q] &&
        tag.generation != sweep_generation_q[tag.ctx[CtxIndexBits-1:ClassBits]];
    assign sweep_free[bank] = stale && !release_free[bank];
    assign sweep_index[bank] = check_index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_index_q  <= '0;
        check_index_q <= '0;
        check_q       <= 1'b0;
        fresh_q       <= 1'b0;
      end else if (!init_q) begin
        check_q       <= 1'b1;
        check_index_q <= read_index_q;
        fresh_q       <= tag_write[bank] && tag_write_index[bank] == read_index_q;
        // A stale cell that meets a release free is read again
        if (stale && release_free[bank]) begin
          read_index_q <= check_index_q;
        end else begin
          read_index_q <= read_index_q + 1'b1;
        end
      end
    end
  end

  // Banks
  rob_ecc_cell_t [BufBanks-1:0] bank_data;
  rob_buf_bank_t [1:0] read_bank_q;
  rob_pointer_t [1:0] read_pointer_q;

  for (genvar bank = 0; bank < BufBanks; bank++) begin : g_bank
    logic write;
    logic write_lane;
    logic read;
    logic read_lane;

    always_comb begin
      write = 1'b0;
      write_lane = 1'b0;
      read = 1'b0;
      read_lane = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (accept_i[lane] && alloc_pointer[lane][BufPointerBits-1-:BufBankBits] ==
            rob_buf_bank_t'(bank)) begin
          write = 1'b1;
          write_lane = lane[0];
        end
        if (read_i[lane] && read_pointer_i[lane][BufPointerBits-1-:BufBankBits] ==
            rob_buf_bank_t'(bank)) begin
          read = 1'b1;
          read_lane = lane[0];
        end
      end
    end

    aln_ram_1r1w #(
        .Depth (BankCells),
        .data_t(rob_ecc_cell_t)
    ) u_cells (
        .clk_i    (clk_i),
        .wr_en_i  (write),
        .wr_addr_i(alloc_pointer[write_lane][BankCellBits-1:0]),
        .wr_data_i(stored[write_lane]),
        .rd_en_i  (read),
        .rd_addr_i(read_pointer_i[read_lane][BankCellBits-1:0]),
        .rd_data_o(bank_data[bank])
    );
  end

  rob_pointer_t [1:0] selected_pointer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q        <= '0;
      read_pointer_q     <= '0;
      selected_pointer_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (read_i[lane]) begin
          read_bank_q[lane]    <= read_pointer_i[lane][BufPointerBits-1-:BufBankBits];
          read_pointer_q[lane] <= read_pointer_i[lane];
        end
      end
      if (!hold_i) begin
        selected_pointer_q <= read_pointer_q;
      end
    end
  end

  // Decode
  // The selected code word is registered first, because the bank read, the
  // select, the decode and the release stage's byte count do not fit in one
  // cycle. No read is made while hold_i is set, so the register holds the
  // cell that its reader holds.
  for (genvar lane = 0; lane < 2; lane++) begin : g_decode
    rob_ecc_cell_t selected_q;
    logic [CellWords-1:0] single;
    logic [CellWords-1:0] double;
    logic [CellWords-1:0][EccBits-1:0] syndrome;
    // Only the length field is read here
    /* verilator lint_off UNUSEDSIGNAL */
    aln_cell_hdr_t header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CellWords-1:0] used;

    always_ff @(posedge clk_i) begin
      if (!hold_i) begin
        selected_q <= bank_data[read_bank_q[lane]];
      end
    end

    for (genvar word = 0; word < CellWords; word++) begin : g_word
      aln_secded_dec u_dec (
          .code_i      (selected_q[word*EccWordBits+:EccWordBits]),
          .data_o      (read_data_o[lane][word]),
          .single_err_o(single[word]),
          .double_err_o(double[word]),
          .syndrome_o  (syndrome[word])
      );
    end

    // Words past the cell length do not count
    assign header = aln_cell_hdr_t'(read_data_o[lane][0][HeaderBits-1:0]);

    always_comb begin
      for (int word = 0; word < CellWords; word++) begin
        used[word] = word == 0 || LenWordsBits'(word) < header.len_words;
      end
    end

    assign read_corrected_o[lane] = (single & used) != '0;
    assign read_uncorrectable_o[lane] = (double & used) != '0;

    // Detail of the lowest failing word
    // The detail leaves a cycle after its flags, through a register here,
    // because the search over the words follows the whole decode.
    aln_ecc_detail_t detail;

    always_comb begin
      detail = '0;
      detail.address = 12'(selected_pointer_q[lane]);
      for (int word = CellWords - 1; word >= 0; word--) begin
        if ((single[word] || double[word]) && used[word]) begin
          detail.word = 4'(word);
          detail.syndrome = syndrome[word];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_detail_o[lane] <= '0;
      end else begin
        read_detail_o[lane] <= detail;
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  writes_to_two_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_i == 2'b11 |-> alloc_pointer[0][BufPointerBits-1-:BufBankBits] !=
      alloc_pointer[1][BufPointerBits-1-:BufBankBits])
  else $error("aln_rob_buffer: two writes to one bank");

  reads_from_two_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i == 2'b11 |-> read_pointer_i[0][BufPointerBits-1-:BufBankBits] !=
      read_pointer_i[1][BufPointerBits-1-:BufBankBits])
  else $error("aln_rob_buffer: two reads from one bank");

  accept_has_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (accept_i & ~alloc_valid_o) == '0)
  else $error("aln_rob_buffer: accept without a free cell");

  // The window reports a cell without a free cell as accepted, so the lane
  // room must leave one for every lane cell at B1.
  logic [1:0] lane_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= {lanes_i[1].valid, lanes_i[0].valid};
    end
  end

  lane_cell_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_valid_q & ~alloc_valid_o) == '0)
  else $error("aln_rob_buffer: a lane cell found no free cell");

  frees_to_two_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_i == 2'b11 |-> free_pointer_i[0][BufPointerBits-1-:BufBankBits] !=
      free_pointer_i[1][BufPointerBits-1-:BufBankBits])
  else $error("aln_rob_buffer: two frees to one bank");

  claims_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (claim_i[0] && claim_i[1]) |-> claim_pointer_i[0] != claim_pointer_i[1])
  else $error("aln_rob_buffer: one cell claimed twice in a cycle");

  for (genvar lane = 0; lane < 2; lane++) begin : g_claim_check
    claimed_cell_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        claim_i[lane] |-> allocated_q[claim_pointer_i[lane][BufPointerBits-1-:BufBankBits]]
        [claim_pointer_i[lane][BankCellBits-1:0]])
    else $error("aln_rob_buffer: release claimed a cell that is not allocated");

    claim_not_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        claim_i[lane] |-> !sweep_free[claim_pointer_i[lane][BufPointerBits-1-:BufBankBits]] ||
        sweep_index[claim_pointer_i[lane][BufPointerBits-1-:BufBankBits]] !=
        claim_pointer_i[lane][BankCellBits-1:0])
    else $error("aln_rob_buffer: cell claimed and swept in one cycle");
  end

  inject_one_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_lane != 2'b11)
  else $error("aln_rob_buffer: one injection applied to two cells");

  no_read_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> read_i == '0)
  else $error("aln_rob_buffer: read while the decode register holds");

  no_free_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> free_i == '0 && accept_i == '0)
  else $error("aln_rob_buffer: buffer used during the initialization fill");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
