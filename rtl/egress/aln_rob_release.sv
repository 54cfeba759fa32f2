// Release engine for whole packets at E and for cells dropped by a timeout
// or a skip. Held packets go before other ready packets, the one whose
// context has waited longest first, and the others in the order they became
// ready. Slot pointers are read two a cycle into a short queue, and cells
// leave the buffer two a cycle when they belong to one packet and sit in
// different banks. The release update that moves E is sent once every pointer
// of the packet has been read. A job whose source changed generation reads no
// further pointer, and a packet already started is ended with an error cell.
// Every job that moved E leaves one job event for the seen counts, in job
// order, and a drop job that moved E past no cell passes the queue without a
// read to keep its place.
module aln_rob_release
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input rob_generation_t [NumCards-1:0] generation_i,

    // Jobs
    input logic [RowBanks-1:0] ready_valid_i,
    input rob_ready_t [RowBanks-1:0] ready_i,
    input logic [RowBanks-1:0] ready_held_i,
    input rob_wait_t [RowBanks-1:0] ready_stamp_i,
    input rob_wait_t now_i,
    output logic [RowBanks-1:0] ready_pop_o,
    input logic drop_valid_i,
    input rob_drop_t drop_i,
    output logic drop_pop_o,
    output logic drop_done_o,

    // Slot pointers, even slot then odd slot per bank
    output logic [RowBanks-1:0][1:0] pointer_read_o,
    output logic [1:0][EntryBits+SlotBits-2:0] pointer_address_o,
    input rob_pointer_t [RowBanks-1:0][1:0] pointer_data_i,
    output logic [1:0] claim_o,
    output rob_pointer_t [1:0] claim_pointer_o,

    // Cell buffer
    output logic read_hold_o,
    output logic [1:0] read_o,
    output rob_pointer_t [1:0] read_pointer_o,
    input aln_cell_t [1:0] read_data_i,
    input logic [1:0] read_corrected_i,
    input logic [1:0] read_uncorrectable_i,
    output logic [1:0] free_o,
    output rob_pointer_t [1:0] free_pointer_o,

    // Release updates toward the dispatcher
    output logic update_valid_o,
    input logic update_ready_i,
    output rob_release_update_t update_o,

    // Reassembly and pool
    output aln_release_cell_t [1:0] release_o,
    input logic release_ready_i,
    output aln_pool_release_t pool_release_o,
    output aln_pool_release_t pool_drop_o,
    output aln_ctx_index_t released_ctx_o,
    output rob_job_t job_o,
    output logic [1:0] ecc_corrected_o,
    output logic [1:0] ecc_uncorrectable_o
);

  localparam int unsigned PairBits = EntryBits + SlotBits - 1;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueBits = $clog2(QueueDepth);
  localparam logic [7:0] FullPayload = 8'(MaxPayloadBytes);

  typedef struct packed {
    logic               drop;
    logic               cut;
    logic               empty;
    logic               first;
    logic               last;
    aln_ctx_index_t     ctx;
    rob_generation_t    generation;
    aln_ctx_seq_t from;
    aln_ctx_seq_t       to;
    rob_pointer_t       pointer;
  } pending_t;

  logic stall;
  assign stall = release_o[0].valid && !release_ready_i;

  // Current job
  logic job_valid_q;
  logic job_drop_q;
  logic job_moved_q;
  aln_ctx_seq_t job_from_q;
  aln_ctx_seq_t job_to_q;
  rob_generation_t job_generation_q;
  rob_bank_t job_bank_q;
  rob_entry_t job_entry_q;
  aln_ctx_seq_t job_point_q;
  rob_span_t job_cells_q;
  rob_span_t job_done_q;
  rob_row_t job_slots_q;
  aln_ctx_index_t job_ctx;
  logic job_stale;

  assign job_ctx   = ctx_of(job_bank_q, job_entry_q);
  assign job_stale = job_generation_q != generation_i[card_of(job_entry_q)];

  // Pointer queue occupancy, with the reads still on their way
  logic [QueueBits:0] queue_count_q;
  logic [1:0] arriving_q;
  logic queue_room;

  assign queue_room = 32'(queue_count_q) + 32'(arriving_q[0]) + 32'(arriving_q[1]) + 2 <=
      QueueDepth;

  // Slots of this cycle
  rob_slot_t slot_a;
  rob_slot_t slot_b;
  logic want_b;
  logic finishing;
  logic ending;
  logic issue;
  logic cut;
  logic empty;
  logic drop_any;
  rob_slot_t drop_slot;
  rob_row_t drop_onehot;
  rob_row_t slots_left;

  aln_ffs #(
      .Width(WindowSlots)
  ) u_drop_slot (
      .vec_i   (job_slots_q),
      .valid_o (drop_any),
      .index_o (drop_slot),
      .onehot_o(drop_onehot)
  );

  assign slots_left = job_slots_q & ~drop_onehot;

  always_comb begin
    slot_a = job_drop_q ? drop_slot : rob_slot_t'(job_point_q) + rob_slot_t'(job_done_q);
    slot_b = slot_a + 1'b1;
    want_b = !job_drop_q && job_done_q + rob_span_t'(2) <= job_cells_q;
    if (job_drop_q) begin
      finishing = !drop_any || slots_left == '0;
    end else begin
      finishing = job_done_q + (want_b ? rob_span_t'(2) : rob_span_t'(1)) >= job_cells_q;
    end
    ending = finishing || job_stale;
    issue = job_valid_q && !stall && queue_room && (job_drop_q || !ending || update_ready_i);
    cut = issue && job_stale && job_done_q != '0;
    empty = issue && !job_stale && job_drop_q && job_moved_q && !drop_any;
  end

  // Pointer reads
  logic read_a;
  logic read_b;

  assign read_a = issue && !job_stale && (!job_drop_q || drop_any);
  assign read_b = issue && !job_stale && want_b;

  always_comb begin
    pointer_read_o = '0;
    pointer_address_o = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      if (job_bank_q == rob_bank_t'(bank)) begin
        pointer_read_o[bank][slot_a[0]] = read_a;
        pointer_read_o[bank][slot_b[0]] = read_b;
      end
    end
    pointer_address_o[slot_a[0]] = PairBits'({job_entry_q, slot_a[SlotBits-1:1]});
    pointer_address_o[slot_b[0]] = PairBits'({job_entry_q, slot_b[SlotBits-1:1]});
  end

  // Release update once the last pointer is read
  assign update_valid_o = issue && !job_drop_q && ending;
  assign update_o = '{
          bank: job_bank_q,
          entry: job_entry_q,
          from : job_point_q,
          to: job_point_q + aln_ctx_seq_t'(job_cells_q),
          generation: job_generation_q
      };
  assign drop_done_o = issue && job_drop_q && ending;

  // Next job, drops first, then held packets by the longest wait, then the
  // others by the time they became ready
  logic take_next;
  logic ready_any;
  logic [RowBanks-1:0] ready_grant;
  logic [RowBankBits-1:0] ready_index;
  logic [RowBanks-1:0] ahead_q[RowBanks];

  assign take_next = !job_valid_q || (issue && ending);

  // Row a marks the banks whose first entry has waited less than bank a's.
  // The table is a cycle old, which can only reorder entries of one kind,
  // never pick two. Held entries go first by the current flags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < RowBanks; row++) begin
        ahead_q[row] <= '0;
      end
    end else begin
      for (int row = 0; row < RowBanks; row++) begin
        for (int column = 0; column < RowBanks; column++) begin
          rob_wait_t row_age;
          rob_wait_t column_age;
          row_age = now_i - ready_stamp_i[row];
          column_age = now_i - ready_stamp_i[column];
          ahead_q[row][column] <= row_age > column_age || (row_age == column_age && row < column);
        end
      end
    end
  end

  // An ordinary packet of the bank that gave the last packet waits one turn
  // while another bank has one. Release updates to one bank go every other
  // cycle, so back-to-back small packets of one bank would halve the rate.
  logic [RowBanks-1:0] last_grant_q;
  logic [RowBanks-1:0] ordinary;
  logic [RowBanks-1:0] request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= '0;
    end else if (ready_pop_o != '0) begin
      last_grant_q <= ready_pop_o;
    end
  end

  assign ordinary = ready_valid_i & ~ready_held_i;
  assign request = (ordinary & ~last_grant_q) != '0 ? ready_valid_i & ~(ordinary & last_grant_q) :
      ready_valid_i;

  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      logic overtaken;
      overtaken = 1'b0;
      for (int other = 0; other < RowBanks; other++) begin
        overtaken |= request[other] && other != bank &&
            (ready_held_i[other] && !ready_held_i[bank] ||
             ready_held_i[other] == ready_held_i[bank] && ahead_q[other][bank]);
      end
      ready_grant[bank] = request[bank] && !overtaken;
    end
    ready_index = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      if (ready_grant[bank]) begin
        ready_index = RowBankBits'(bank);
      end
    end
  end

  assign ready_any   = ready_valid_i != '0;
  assign drop_pop_o  = take_next && drop_valid_i;
  assign ready_pop_o = (take_next && !drop_valid_i) ? ready_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_drop_q <= 1'b0;
      job_moved_q <= 1'b0;
      job_from_q <= '0;
      job_to_q <= '0;
      job_generation_q <= '0;
      job_bank_q <= '0;
      job_entry_q <= '0;
      job_point_q <= '0;
      job_cells_q <= '0;
      job_done_q <= '0;
      job_slots_q <= '0;
    end else if (take_next) begin
      job_valid_q <= drop_valid_i || ready_any;
      job_drop_q  <= drop_valid_i;
      job_done_q  <= '0;
      job_slots_q <= drop_i.slots;
      if (drop_valid_i) begin
        job_bank_q <= drop_i.bank;
        job_entry_q <= drop_i.entry;
        job_generation_q <= drop_i.generation;
        job_moved_q <= drop_i.moved;
        job_from_q <= drop_i.from;
        job_to_q <= drop_i.to;
      end else begin
        job_bank_q <= ready_index;
        job_entry_q <= ready_i[ready_index].entry;
        job_point_q <= ready_i[ready_index].receive_point;
        job_cells_q <= ready_i[ready_index].cells;
        job_generation_q <= ready_i[ready_index].generation;
        job_moved_q <= 1'b1;
        job_from_q <= ready_i[ready_index].receive_point;
        job_to_q <= ready_i[ready_index].receive_point + aln_ctx_seq_t'(ready_i[ready_index].cells);
      end
    end else if (issue) begin
      job_done_q  <= job_done_q + (want_b ? rob_span_t'(2) : rob_span_t'(1));
      job_slots_q <= slots_left;
    end
  end

  // Pointer data arrives
  pending_t [1:0] arriving_info_q;
  logic arriving_parity_q;
  rob_bank_t arriving_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arriving_q        <= '0;
      arriving_info_q   <= '0;
      arriving_parity_q <= 1'b0;
      arriving_bank_q   <= '0;
    end else begin
      arriving_q <= {read_b, read_a || cut || empty};
      arriving_parity_q <= slot_a[0];
      arriving_bank_q <= job_bank_q;
      arriving_info_q[0] <= '{
          drop: job_drop_q,
          cut: cut,
          empty: empty,
          first: !job_drop_q && job_done_q == '0,
          last: cut || (finishing && !want_b),
          ctx: job_ctx,
          generation: job_generation_q,
          from : job_from_q,
          to: job_to_q,
          pointer: '0
      };
      arriving_info_q[1] <= '{
          drop: job_drop_q,
          cut: 1'b0,
          empty: 1'b0,
          first: 1'b0,
          last: finishing,
          ctx: job_ctx,
          generation: job_generation_q,
          from : job_from_q,
          to: job_to_q,
          pointer: '0
      };
    end
  end

  pending_t [1:0] arriving;

  always_comb begin
    arriving = arriving_info_q;
    arriving[0].pointer = pointer_data_i[arriving_bank_q][arriving_parity_q];
    arriving[1].pointer = pointer_data_i[arriving_bank_q][!arriving_parity_q];
  end

  // A pointer read claims its cell, so the buffer sweep leaves it alone
  assign claim_o = arriving_q & {1'b1, !arriving_info_q[0].cut && !arriving_info_q[0].empty};
  assign claim_pointer_o = {arriving[1].pointer, arriving[0].pointer};

  // Pointer queue
  pending_t [QueueDepth-1:0] queue_q;
  logic [QueueBits-1:0] head_q;
  logic [QueueBits-1:0] tail_q;
  pending_t head0;
  pending_t head1;
  logic take0;
  logic take1;

  assign head0 = queue_q[head_q];
  assign head1 = queue_q[head_q+1'b1];
  assign take0 = !stall && queue_count_q != '0;
  assign take1 = take0 && queue_count_q >= 2 && !head0.last &&
      head0.pointer[BufPointerBits-1-:BufBankBits] != head1.pointer[BufPointerBits-1-:BufBankBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      queue_count_q <= '0;
    end else begin
      head_q <= head_q + QueueBits'(take0) + QueueBits'(take1);
      tail_q <= tail_q + QueueBits'(arriving_q[0]) + QueueBits'(arriving_q[1]);
      queue_count_q <= queue_count_q + (QueueBits + 1)'(arriving_q[0]) +
          (QueueBits + 1)'(arriving_q[1]) - (QueueBits + 1)'(take0) - (QueueBits + 1)'(take1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (arriving_q[0]) begin
      queue_q[tail_q] <= arriving[0];
    end
    if (arriving_q[1]) begin
      queue_q[tail_q+QueueBits'(arriving_q[0])] <= arriving[1];
    end
  end

  // Buffer reads, freed in the same cycle. A cut or empty entry reads nothing.
  assign read_o = {take1 && !head1.cut && !head1.empty, take0 && !head0.cut && !head0.empty};
  assign read_pointer_o = {head1.pointer, head0.pointer};
  assign free_o = read_o;
  assign free_pointer_o = read_pointer_o;

  // The buffer registers the read data before its decode, so each cell spends
  // a cycle in reading and one in decoding. A cut entry passes the same stages
  // without a read, so its error cell follows the cells read before it.
  pending_t [1:0] reading_q;
  logic [1:0] reading_valid_q;
  pending_t [1:0] decoding_q;
  logic [1:0] decoding_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q        <= '0;
      reading_valid_q  <= '0;
      decoding_q       <= '0;
      decoding_valid_q <= '0;
    end else if (!stall) begin
      reading_q        <= {head1, head0};
      reading_valid_q  <= {take1, take0};
      decoding_q       <= reading_q;
      decoding_valid_q <= reading_valid_q;
    end
  end

  assign read_hold_o = stall;

  // Decoded cells to the output register
  aln_cell_t [1:0] out_data;
  logic [1:0][8:0] out_bytes;
  logic [1:0] out_error;
  logic [1:0] out_corrected;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      aln_cell_hdr_t header;
      out_data[lane] = read_data_i[lane];
      out_error[lane] = read_uncorrectable_i[lane];
      out_corrected[lane] = read_corrected_i[lane];
      header = aln_cell_hdr_t'(read_data_i[lane][0][HeaderBits-1:0]);
      if (decoding_q[lane].cut) begin
        // End of a packet cut short by a session change
        header = '0;
        header.unit = UnitData;
        header.len_words = LenWordsBits'(MinCellWords);
        header.src_card = aln_card_t'(decoding_q[lane].ctx[CtxIndexBits-1:ClassBits]);
        header.tclass = decoding_q[lane].ctx[ClassBits-1:0];
        header.eop = 1'b1;
        out_data[lane] = '0;
        out_data[lane][0][HeaderBits-1:0] = header;
        out_bytes[lane] = '0;
        out_error[lane] = 1'b1;
        out_corrected[lane] = 1'b0;
      end else if (decoding_q[lane].empty) begin
        out_bytes[lane] = '0;
        out_error[lane] = 1'b0;
        out_corrected[lane] = 1'b0;
      end else if (read_uncorrectable_i[lane]) begin
        // The header may be damaged, so SOP and EOP come from the packet position
        header.sop = decoding_q[lane].first;
        header.eop = decoding_q[lane].last;
        out_data[lane][0][HeaderBits-1:0] = header;
        out_bytes[lane] = '0;
      end else begin
        out_bytes[lane] = 9'(header.payload_bytes > FullPayload ? FullPayload :
            header.payload_bytes);
      end
      if (!decoding_q[lane].drop && !decoding_q[lane].last) begin
        out_bytes[lane] = 9'(FullPayload);
      end
    end
  end

  logic [ByteCountBits-1:0] bytes_q;
  logic [ByteCountBits-1:0] bytes_sum;
  rob_span_t cells_q;
  rob_span_t cells_sum;
  logic [1:0] lane_last;
  logic last_cut;

  assign lane_last = decoding_valid_q & {decoding_q[1].last, decoding_q[0].last};
  assign last_cut = (lane_last[0] && decoding_q[0].cut) || (lane_last[1] && decoding_q[1].cut);
  assign bytes_sum = bytes_q + ByteCountBits'(decoding_valid_q[0] ? out_bytes[0] : '0) +
      ByteCountBits'(decoding_valid_q[1] ? out_bytes[1] : '0);
  assign cells_sum = cells_q + rob_span_t'(decoding_valid_q[0] && !decoding_q[0].empty) +
      rob_span_t'(decoding_valid_q[1] && !decoding_q[1].empty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_o <= '0;
      bytes_q <= '0;
      cells_q <= '0;
      pool_release_o <= '0;
      pool_drop_o <= '0;
      released_ctx_o <= '0;
      job_o <= '0;
      ecc_corrected_o <= '0;
      ecc_uncorrectable_o <= '0;
    end else begin
      pool_release_o.valid <= 1'b0;
      pool_drop_o.valid <= 1'b0;
      job_o.valid <= 1'b0;
      ecc_corrected_o <= '0;
      ecc_uncorrectable_o <= '0;
      if (!stall) begin
        for (int lane = 0; lane < 2; lane++) begin
          release_o[lane].valid <= decoding_valid_q[lane] && !decoding_q[lane].drop;
          release_o[lane].ecc_error <= out_error[lane];
          if (decoding_valid_q[lane] && !decoding_q[lane].drop) begin
            release_o[lane].data <= out_data[lane];
          end
        end
        ecc_corrected_o <= decoding_valid_q & out_corrected & ~{decoding_q[1].cut, decoding_q[0].cut};
        ecc_uncorrectable_o <= decoding_valid_q & read_uncorrectable_i &
            ~{decoding_q[1].cut, decoding_q[0].cut} & ~{decoding_q[1].empty, decoding_q[0].empty};
        if (decoding_valid_q != '0) begin
          bytes_q <= (lane_last != '0) ? '0 : bytes_sum;
          cells_q <= (lane_last != '0) ? '0 : cells_sum;
        end
        if (lane_last != '0 && !last_cut) begin
          job_o <= '{
              valid: 1'b1,
              ctx: decoding_q[0].ctx,
              generation: decoding_q[0].generation,
              from : decoding_q[0].from,
              to: decoding_q[0].to,
              cells: cells_sum,
              bytes: bytes_sum
          };
        end
        if (lane_last != '0 && !last_cut && !decoding_q[0].empty) begin
          released_ctx_o <= decoding_q[0].ctx;
          if (!decoding_q[0].drop) begin
            pool_release_o <= '{
                valid: 1'b1,
                src_card: aln_card_t'(decoding_q[0].ctx[CtxIndexBits-1:ClassBits]),
                bytes: bytes_sum
            };
          end else begin
            pool_drop_o <= '{
                valid: 1'b1,
                src_card: aln_card_t'(decoding_q[0].ctx[CtxIndexBits-1:ClassBits]),
                bytes: bytes_sum
            };
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_q) <= QueueDepth)
  else $error("aln_rob_release: pointer queue overflow");

  pair_from_one_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_o[1].valid |-> release_o[0].valid)
  else $error("aln_rob_release: lane 1 without lane 0");

  one_packet_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_pop_o != '0 |-> $onehot(
      ready_pop_o
  ))
  else $error("aln_rob_release: two packets taken at once");

  held_packets_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ready_pop_o & ~ready_held_i) != '0 |-> (ready_valid_i & ready_held_i) == '0)
  else $error("aln_rob_release: packet taken ahead of a held one");

  release_job_has_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_q && !job_drop_q |-> job_cells_q != '0)
  else $error("aln_rob_release: release job of no cells");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
