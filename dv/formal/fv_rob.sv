// A reorder context releases each of its sequences once and in order
module fv_rob
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [8:0] window_cells_i,
    input rob_wait_t now_i,
    input rob_insert_t [1:0] insert_i,
    input aln_session_t [1:0] insert_session_i,
    input logic renew_i,
    input logic [CardIndexBits-1:0] renew_card_i,
    input logic [1:0] dispatch_i,
    input rob_entry_t probe_entry_i,
    input logic pop_i,
    input logic finish_i,
    input logic room_i,
    input logic armed_i,
    input rob_entry_t watched_entry_i,
    input aln_ctx_seq_t watched_seq_i
);

  logic init_done;
  logic [1:0] accept;
  aln_rob_cell_e [1:0] cell_event;
  rob_entry_t cell_entry;
  aln_drop_detail_t [1:0] cell_detail;
  logic window_valid;
  rob_entry_t window_entry;
  aln_ctx_seq_t window_point;
  logic drop_valid;
  rob_drop_t drop;
  rob_pointer_t [1:0] pointer_data;
  logic ready_valid;
  rob_ready_t ready;
  logic ready_held;
  rob_wait_t ready_stamp;
  logic ready_pop;
  logic owner_op_valid;
  rob_owner_op_t owner_op;
  logic owner_room;
  logic restart;
  rob_entry_t restart_entry;
  logic timeout;
  logic packet_lost;
  logic tail_discard;
  aln_timeout_detail_t timeout_detail;
  logic timeout_done;
  logic [BankContexts-1:0] listed;
  logic [BankContexts-1:0] nonempty;
  rob_generation_t [NumCards-1:0] generation_q;
  rob_op_t op;

  // Buffer cells are always there and no slot pointer is read. The cycle
  // count is free, so a packet may go on either ready list.
  aln_rob_window #(
      .Bank('0)
  ) u_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .window_cells_i   (window_cells_i),
      .now_i            (now_i),
      .generation_i     (generation_q),
      .renew_valid_i    (renew_i),
      .renew_card_i     (renew_card_i),
      .init_done_o      (init_done),
      .insert_i         (insert_i),
      .insert_session_i (insert_session_i),
      .op_i             (op),
      .alloc_pointer_i  ('0),
      .alloc_valid_i    (2'b11),
      .accept_o         (accept),
      .cell_event_o     (cell_event),
      .cell_entry_o     (cell_entry),
      .cell_detail_o    (cell_detail),
      .window_valid_o   (window_valid),
      .window_entry_o   (window_entry),
      .window_point_o   (window_point),
      .drop_valid_o     (drop_valid),
      .drop_o           (drop),
      .pointer_read_i   (2'b00),
      .pointer_address_i('0),
      .pointer_data_o   (pointer_data),
      .ready_valid_o    (ready_valid),
      .ready_o          (ready),
      .ready_held_o     (ready_held),
      .ready_stamp_o    (ready_stamp),
      .ready_pop_i      (ready_pop),
      .owner_op_valid_o (owner_op_valid),
      .owner_op_o       (owner_op),
      .owner_room_i     (owner_room),
      .restart_o        (restart),
      .restart_entry_o  (restart_entry),
      .timeout_o        (timeout),
      .packet_lost_o    (packet_lost),
      .tail_discard_o   (tail_discard),
      .timeout_detail_o (timeout_detail),
      .timeout_done_o   (timeout_done),
      .armed_i          (armed_i),
      .listed_o         (listed),
      .nonempty_o       (nonempty)
  );

  rob_generation_t watched_generation;
  logic started = 1'b0;
  rob_entry_t watched_entry = '0;
  aln_ctx_seq_t watched_seq = '0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (!started) begin
      watched_entry <= watched_entry_i;
      watched_seq   <= watched_seq_i;
    end
  end

  // Sessions
  // A renew in cycle t moves the card's generation from t + 1, as the
  // dispatcher does. The generation is kept from wrapping, because a stale
  // ready-list entry may wait here for any number of renews.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
    end else if (renew_i) begin
      generation_q[renew_card_i] <= generation_q[renew_card_i] + 1'b1;
    end
  end

  assign watched_generation = generation_q[card_of(watched_entry)];

  // Owner requests
  // One request waits at a time and is dispatched within OwnerWait cycles. A
  // timeout or skip applies only at the version of the word it was decided
  // on, and the version moves at most twice a cycle, so a wait of 32 cycles
  // or more could meet a wrapped version.
  localparam int unsigned OwnerWait = 16;

  logic owner_valid_q;
  rob_owner_op_t owner_q;
  logic [4:0] owner_age_q;
  logic owner_take;
  logic owner_urgent;

  assign owner_urgent = owner_valid_q && 32'(owner_age_q) >= OwnerWait - 2;
  assign owner_room   = !owner_valid_q && room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= 1'b0;
      owner_q <= '0;
      owner_age_q <= '0;
    end else begin
      if (owner_op_valid) begin
        owner_valid_q <= 1'b1;
        owner_q <= owner_op;
      end else if (owner_take) begin
        owner_valid_q <= 1'b0;
      end
      if (owner_valid_q && !owner_take) begin
        owner_age_q <= owner_age_q + 1'b1;
      end else begin
        owner_age_q <= '0;
      end
    end
  end

  // Release engine
  // A job is taken off the ready list, its cells leave, and its release
  // update waits for the dispatcher. A second job can start while the first
  // update waits.
  logic job_valid_q;
  rob_ready_t job_q;
  logic update_valid_q;
  rob_ready_t update_q;
  logic update_take;
  logic job_finish;

  assign ready_pop  = pop_i && ready_valid && !job_valid_q;
  assign job_finish = job_valid_q && finish_i && (!update_valid_q || update_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      update_valid_q <= 1'b0;
      update_q <= '0;
    end else begin
      if (ready_pop) begin
        job_valid_q <= 1'b1;
        job_q <= ready;
      end else if (job_finish) begin
        job_valid_q <= 1'b0;
      end
      if (job_finish) begin
        update_valid_q <= 1'b1;
        update_q <= job_q;
      end else if (update_take) begin
        update_valid_q <= 1'b0;
      end
    end
  end

  // Dispatcher
  // One operation at most every second cycle, and never beside an insert.
  logic last_op_q;
  logic dispatch_free;

  assign dispatch_free = init_done && !last_op_q;

  always_comb begin
    op = '0;
    owner_take = 1'b0;
    update_take = 1'b0;
    if (dispatch_free) begin
      unique case (owner_urgent ? 2'd1 : dispatch_i)
        2'd1: begin
          if (owner_valid_q) begin
            owner_take = 1'b1;
            op = '{
                valid: 1'b1,
                kind: owner_q.kind,
                bank: '0,
                entry: owner_q.entry,
                from : owner_q.from,
                to: owner_q.to,
                version: owner_q.version,
                generation: '0,
                flag: owner_q.flag,
                expired: 1'b0
            };
          end
        end
        2'd2: begin
          if (update_valid_q) begin
            update_take = 1'b1;
            op = '{
                valid: 1'b1,
                kind: OpRelease,
                bank: '0,
                entry: update_q.entry,
                from : update_q.receive_point,
                to: update_q.receive_point + aln_ctx_seq_t'(update_q.cells),
                version: '0,
                generation: update_q.generation,
                flag: 1'b0,
                expired: 1'b0
            };
          end
        end
        2'd3: begin
          op = '{
              valid: 1'b1,
              kind: OpProbe,
              bank: '0,
              entry: probe_entry_i,
              from : '0,
              to: '0,
              version: '0,
              generation: '0,
              flag: 1'b0,
              expired: 1'b0
          };
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_op_q <= 1'b0;
    end else begin
      last_op_q <= op.valid;
    end
  end

  // Merge lanes
  // Inserts wait for the end of the initialization sweep, keep off the cycle
  // of an operation, and come two at a time only as a pair of one context
  // with sequences of different parity.
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    if (renew_i) begin
      assume (generation_q[renew_card_i] != '1);
    end
    if (!init_done || op.valid) begin
      assume (!insert_i[0].valid && !insert_i[1].valid);
    end
    if (insert_i[0].valid && insert_i[1].valid) begin
      assume (insert_i[0].entry == insert_i[1].entry && insert_i[0].seq[0] != insert_i[1].seq[0]);
    end
  end

  // One sequence of one context watched
  // It is held from its accept until a release or a drop covers it, or until
  // its card opens a new session. An accept in the cycle of the renew still
  // lands in the old generation.
  rob_insert_t [1:0] b1_insert;
  rob_op_t b1_op;
  logic held_q;
  logic watched_accept;
  logic watched_renew;
  logic watched_dropped;
  logic release_current;
  logic release_covers;
  logic release_beyond;
  aln_ctx_seq_t watched_offset;
  aln_ctx_seq_t watched_behind;
  aln_ctx_seq_t drop_offset;
  aln_ctx_seq_t b1_span;

  // The bank's own B1 registers, so that the solver needs no copy of them
  assign b1_insert = u_window.b1_insert_q;
  assign b1_op = u_window.b1_op_q;

  always_comb begin
    watched_accept = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      if (accept[lane] && b1_insert[lane].entry == watched_entry &&
          b1_insert[lane].seq == watched_seq) begin
        watched_accept = 1'b1;
      end
    end
    watched_renew = renew_i && renew_card_i == card_of(watched_entry);

    drop_offset = watched_seq - b1_op.from;
    b1_span = b1_op.to - b1_op.from;
    watched_dropped = window_valid && window_entry == watched_entry &&
        (b1_op.kind == OpTimeout || b1_op.kind == OpSkip) && drop_offset < b1_span;

    watched_offset = watched_seq - ready.receive_point;
    watched_behind = ready.receive_point - watched_seq;
    release_current = ready_pop && ready.entry == watched_entry &&
        ready.generation == watched_generation;
    release_covers = release_current && watched_offset < aln_ctx_seq_t'(ready.cells);
    release_beyond = release_current && watched_behind != '0 && !watched_behind[CtxSeqBits-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (watched_renew) begin
      held_q <= 1'b0;
    end else if (watched_accept) begin
      held_q <= 1'b1;
    end else if (release_covers || watched_dropped) begin
      held_q <= 1'b0;
    end
  end

  // Induction invariants
  // The context word, the ready list, the release engine and the owner
  // requests are the only state that outlives the bank pipeline, so these
  // tie them to the watched cell. The pipeline itself is covered by the
  // induction depth.
  rob_ctx_state_t word;
  rob_ctx_state_t b1_word;
  logic word_current;
  logic in_window;
  rob_ready_t [11:0] entries;
  logic [11:0] entry_live;
  logic [11:0] entry_current;
  logic [11:0] entry_good;
  logic owner_good;
  rob_version_t owner_distance;
  aln_ctx_seq_t owner_span;
  logic [BankContexts-1:0] listing_good;
  logic present_good;
  logic popped_cover;

  function automatic logic packet_at(rob_ctx_state_t state, aln_ctx_seq_t point, rob_span_t cells);
    logic good;
    good = point == state.receive_point && cells != '0 && 32'(cells) <= WindowSlots;
    for (int index = 0; index < WindowSlots; index++) begin
      if (rob_span_t'(index) < cells &&
          !state.present[rob_slot_t'(point + aln_ctx_seq_t'(index))]) begin
        good = 1'b0;
      end
    end
    return good;
  endfunction

  always_comb begin
    word = u_window.u_state_ram.memory[watched_entry];
    b1_word = u_window.u_state_ram.memory[u_window.b1_entry_q];
    word_current = word.generation == watched_generation;
    in_window = aln_ctx_seq_t'(watched_seq - word.receive_point) < aln_ctx_seq_t'(WindowSlots);
    // A released cell stays present until its release update reaches the
    // word, so the job, the waiting update and the update at B1 hold it
    popped_cover =
        (job_valid_q && job_q.entry == watched_entry && job_q.generation == watched_generation &&
         aln_ctx_seq_t'(watched_seq - job_q.receive_point) < aln_ctx_seq_t'(job_q.cells)) ||
        (update_valid_q && update_q.entry == watched_entry &&
         update_q.generation == watched_generation &&
         aln_ctx_seq_t'(watched_seq - update_q.receive_point) < aln_ctx_seq_t'(update_q.cells)) ||
        (u_window.b1_valid_q && u_window.b1_kind_q == OpRelease && b1_op.entry == watched_entry &&
         b1_op.generation == watched_generation && drop_offset < b1_span);
    present_good = !(held_q && popped_cover) && (!word_current || !in_window ||
        word.present[rob_slot_t'(watched_seq)] == (held_q || popped_cover));

    // Both ready lists, each a two-entry prefetch, a read on its way and
    // stored entries
    entries[0] = u_window.u_ready_list.ahead_q[0].ready;
    entries[1] = u_window.u_ready_list.ahead_q[1].ready;
    entries[2] = u_window.u_ready_list.read_data.ready;
    entries[3] = u_window.u_ready_list.u_ram.memory[u_window.u_ready_list.read_pointer_q].ready;
    entries[4] = u_window.u_ready_list.u_ram.memory[u_window.u_ready_list.read_pointer_q+1'b1].ready;
    entries[5] = u_window.u_held_list.ahead_q[0].ready;
    entries[6] = u_window.u_held_list.ahead_q[1].ready;
    entries[7] = u_window.u_held_list.read_data.ready;
    entries[8] = u_window.u_held_list.u_ram.memory[u_window.u_held_list.read_pointer_q].ready;
    entries[9] = u_window.u_held_list.u_ram.memory[u_window.u_held_list.read_pointer_q+1'b1].ready;
    entries[10] = job_q;
    entries[11] = update_q;
    entry_live[0] = u_window.u_ready_list.ahead_count_q >= 2'd1;
    entry_live[1] = u_window.u_ready_list.ahead_count_q >= 2'd2;
    entry_live[2] = u_window.u_ready_list.arriving_q;
    entry_live[3] = u_window.u_ready_list.stored_q >= 2'd1;
    entry_live[4] = u_window.u_ready_list.stored_q >= 2'd2;
    entry_live[5] = u_window.u_held_list.ahead_count_q >= 2'd1;
    entry_live[6] = u_window.u_held_list.ahead_count_q >= 2'd2;
    entry_live[7] = u_window.u_held_list.arriving_q;
    entry_live[8] = u_window.u_held_list.stored_q >= 2'd1;
    entry_live[9] = u_window.u_held_list.stored_q >= 2'd2;
    entry_live[10] = job_valid_q;
    entry_live[11] = update_valid_q;
    for (int index = 0; index < 12; index++) begin
      entry_current[index] = entry_live[index] && entries[index].entry == watched_entry &&
          entries[index].generation == watched_generation;
      entry_good[index] = !entry_current[index] ||
          (word_current && packet_at(word, entries[index].receive_point, entries[index].cells));
      if (entry_live[index] && entries[index].entry == watched_entry &&
          entries[index].generation > watched_generation) begin
        entry_good[index] = 1'b0;
      end
    end

    // Each context has one entry at most, of any generation, and is listed
    // while it has one
    for (int entry = 0; entry < BankContexts; entry++) begin
      logic [15:0] held_by;
      for (int index = 0; index < 12; index++) begin
        held_by[index] = entry_live[index] && entries[index].entry == rob_entry_t'(entry);
      end
      held_by[12] = u_window.b1_valid_q && u_window.b1_kind_q == OpRelease &&
          u_window.b1_entry_q == rob_entry_t'(entry);
      held_by[13] = u_window.b2_info_q.valid && u_window.b2_info_q.kind == OpRelease &&
          u_window.b2_info_q.entry == rob_entry_t'(entry);
      held_by[14] = u_window.b3_info_q.valid && u_window.b3_info_q.kind == OpRelease &&
          u_window.b3_info_q.entry == rob_entry_t'(entry);
      held_by[15] = u_window.b4_info_q.valid && u_window.b4_info_q.kind == OpRelease &&
          u_window.b4_info_q.entry == rob_entry_t'(entry);
      listing_good[entry] = $countones(held_by) <= 1 && (held_by == '0 || u_window.listed_q[entry]);
    end

    // A request whose version still matches was decided on the word as it
    // is, and a stale one stays apart from it by the versions since
    owner_distance = word.version - owner_q.version;
    owner_span = owner_q.to - owner_q.from;
    owner_good = !owner_valid_q || owner_q.kind == OpTimeout || owner_q.kind == OpSkip;
    if (owner_valid_q && owner_q.entry == watched_entry) begin
      if (32'(owner_distance) > 2 * 32'(owner_age_q) + 8) begin
        owner_good = 1'b0;
      end
      if (owner_distance == '0 && word_current && (owner_q.from != word.receive_point ||
          owner_span == '0 || 32'(owner_span) > WindowSlots || u_window.listed_q[watched_entry] ||
          (owner_q.flag && 32'(owner_span) < WindowSlots &&
          word.present[rob_slot_t'(owner_q.to)]))) begin
        owner_good = 1'b0;
      end
    end
  end

  logic checking;
  assign checking = started && rst_ni && !u_window.init_q;

  rob_held_in_word :
  assert property (@(posedge clk_i) !(checking && held_q) || (word_current && in_window));

  rob_present_is_held :
  assert property (@(posedge clk_i) !checking || present_good);

  // Generations only count up, so nothing holds one ahead of its card
  rob_generation_order :
  assert property (@(posedge clk_i) !checking || word.generation <= watched_generation);

  rob_renew_pending :
  assert property (@(posedge clk_i) !checking || u_window.renew_q[watched_entry] == !word_current);

  rob_listed_packets_at_e :
  assert property (@(posedge clk_i) !checking || entry_good == '1);

  rob_listed_once :
  assert property (@(posedge clk_i) !checking || listing_good == '1);

  rob_owner_at_e :
  assert property (@(posedge clk_i) !checking || owner_good);

  // The word read at B0 with the write of the cycle before forwarded is the
  // word in the RAM, and a timeout or skip at B1 that still matches the
  // version was decided on it
  rob_stored_word :
  assert property (@(posedge clk_i)
      !(checking && u_window.b1_valid_q) ||
      u_window.stored == b1_word);

  rob_drop_at_e :
  assert property (@(posedge clk_i)
      !(checking && u_window.b1_valid_q && (u_window.b1_kind_q == OpTimeout ||
      u_window.b1_kind_q == OpSkip) && u_window.b1_entry_q == watched_entry &&
      b1_op.version == word.version && word_current) ||
      (b1_op.from == word.receive_point && b1_span != '0 && 32'(b1_span) <= WindowSlots &&
      !u_window.listed_q[watched_entry] &&
      !(b1_op.flag && 32'(b1_span) < WindowSlots && word.present[rob_slot_t'(b1_op.to)])));

  // A word that skips a lost packet's tail has no packet start at E and is
  // not listed
  rob_discard_unlisted :
  assert property (@(posedge clk_i)
      !(checking && word_current && word.discard) ||
      (!u_window.listed_q[watched_entry] &&
      !(word.present[rob_slot_t'(word.receive_point)] && word.sop[rob_slot_t'(word.receive_point)])));

  rob_marks_present :
  assert property (@(posedge clk_i) !checking || ((word.sop | word.eop) & ~word.present) == '0);

  rob_stage_kinds :
  assert property (@(posedge clk_i)
      !checking || ((u_window.b1_valid_q || u_window.b1_kind_q == OpNone) &&
      (u_window.b2_info_q.valid || u_window.b2_info_q.kind == OpNone) &&
      (u_window.b3_info_q.valid || u_window.b3_info_q.kind == OpNone) &&
      (u_window.b4_info_q.valid || u_window.b4_info_q.kind == OpNone)));

  // Versions along the bank pipeline trail the word by the writes since
  rob_stage_versions :
  assert property (@(posedge clk_i)
      !checking || ((!(u_window.b2_info_q.valid && u_window.b2_info_q.entry == watched_entry) ||
      word.version == u_window.b2_info_q.version) &&
      (!(u_window.b3_info_q.valid && u_window.b3_info_q.entry == watched_entry) ||
      rob_version_t'(word.version - u_window.b3_info_q.version) <= 6'd2) &&
      (!(u_window.b4_info_q.valid && u_window.b4_info_q.entry == watched_entry) ||
      rob_version_t'(word.version - u_window.b4_info_q.version) <= 6'd4)));

  rob_owner_wait :
  assert property (@(posedge clk_i) !checking || 32'(owner_age_q) <= OwnerWait);

  rob_queue_pointers :
  assert property (@(posedge clk_i)
      !checking || (u_window.u_ready_list.ahead_count_q <= 2'd2 &&
      u_window.u_ready_list.write_pointer_q ==
      u_window.u_ready_list.read_pointer_q + 1'(u_window.u_ready_list.stored_q) &&
      u_window.u_ready_list.count_q == u_window.u_ready_list.stored_q +
      2'(u_window.u_ready_list.ahead_count_q) + 2'(u_window.u_ready_list.arriving_q)));

  rob_held_queue_pointers :
  assert property (@(posedge clk_i)
      !checking || (u_window.u_held_list.ahead_count_q <= 2'd2 &&
      u_window.u_held_list.write_pointer_q ==
      u_window.u_held_list.read_pointer_q + 1'(u_window.u_held_list.stored_q) &&
      u_window.u_held_list.count_q == u_window.u_held_list.stored_q +
      2'(u_window.u_held_list.ahead_count_q) + 2'(u_window.u_held_list.arriving_q)));

  // Checks
  rob_release_held_cell :
  assert property (@(posedge clk_i) !(started && rst_ni && release_covers) || held_q);

  rob_release_in_order :
  assert property (@(posedge clk_i) !(started && rst_ni && release_beyond) || !held_q);

  rob_accept_once :
  assert property (@(posedge clk_i) !(started && rst_ni && watched_accept && !watched_renew) || !held_q);

  // Reach
  always_comb begin
    if (started && rst_ni) begin
      cover (release_covers && held_q);
      cover (watched_dropped && held_q);
    end
  end

endmodule
