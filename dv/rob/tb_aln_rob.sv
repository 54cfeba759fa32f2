// aln_rob against a reference of the reorder rules
module tb_aln_rob;
  import aln_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned Window = 256;
  localparam int unsigned SweepPeriod = NumContexts;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned LinkQueueDepth = 3;
  localparam int unsigned SeqSpace = 1 << CtxSeqBits;
  localparam logic [31:0] SeedRandomTraffic = 32'h524f_4231;  // "ROB1"
  localparam int unsigned HeadBound = NumLinks * 10 + 3;

  // Cells and packets as sent
  class Cell;
    int id;
    int ctx;
    int unsigned seq;
    logic sop;
    logic eop;
    int unsigned bytes;
    aln_session_t session;
    aln_cell_t data;
    int packet;
    logic damaged;
  endclass

  class Packet;
    int id;
    int ctx;
    int unsigned first_seq;
    int unsigned count;
    int unsigned bytes;
    Cell cells[$];
    aln_session_t session;
    logic uncertain;
  endclass

  // Reference state of one context
  class Context;
    int ctx;
    // source side
    int unsigned next_seq;
    int unsigned known_point;
    Packet backlog[$];
    Cell sent[$];
    int in_flight;
    logic paused;
    logic stopping;
    int unsigned stop_seq;
    // reorder side
    int unsigned point;
    Cell present[int unsigned];
    Packet released[$];
    int unsigned expected_points[$];
    logic awaiting_timeout;
    logic discarding;
    int unsigned predicted_point;
    int unsigned last_event;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  aln_regs_t regs;
  aln_rx_cell_t [NumLinks-1:0] rx_cells;
  aln_link_mask_t rx_pop;
  logic credit_valid;
  logic credit_ready;
  aln_cell_t credit_cell;
  logic voq_state_valid;
  logic voq_state_ready;
  aln_cell_t voq_state_cell;
  aln_reach_cell_t reach_cell;
  logic reach_ready;
  aln_release_cell_t [1:0] release_cells;
  logic release_ready;
  aln_rob_window_t window;
  aln_pool_release_t pool_release;
  aln_pool_release_t pool_drop;
  aln_seen_query_t seen_query = '0;
  aln_rob_seen_t seen_answer;
  aln_session_open_t session_open;
  logic init_done;
  aln_rob_events_t events;
  aln_rob_detail_t detail;
  int unsigned reported_point[int];

  aln_rob u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .regs_i             (regs),
      .rx_cells_i         (rx_cells),
      .rx_pop_o           (rx_pop),
      .credit_cell_valid_o(credit_valid),
      .credit_cell_ready_i(credit_ready),
      .credit_cell_o      (credit_cell),
      .voq_state_valid_o  (voq_state_valid),
      .voq_state_ready_i  (voq_state_ready),
      .voq_state_cell_o   (voq_state_cell),
      .reach_cell_o       (reach_cell),
      .reach_ready_i      (reach_ready),
      .release_o          (release_cells),
      .release_ready_i    (release_ready),
      .window_o           (window),
      .pool_release_o     (pool_release),
      .pool_drop_o        (pool_drop),
      .seen_query_i       (seen_query),
      .seen_o             (seen_answer),
      .session_open_i     (session_open),
      .init_done_o        (init_done),
      .events_o           (events),
      .detail_o           (detail)
  );

  initial forever #5 clk = ~clk;

  string test_name = "rob_reorder";

  task automatic fail(input string reason);
    if (trace_ctx >= 0) begin
      for (int link = 0; link < NumLinks; link++)
      if (link_queue[link].size() != 0)
        $display(
            "link %0d: %0d cells, head ctx %0d seq %0d valid %0d pop %0d",
            link,
            link_queue[link].size(),
            link_queue[link][0].ctx,
            link_queue[link][0].seq,
            rx_cells[link].valid,
            rx_pop[link]
        );
      $display("lane_open %b bank_block %b", u_dut.lane_open, u_dut.bank_block);
    end
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    exit(1);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog expired");
  end

  // Random source
  logic [31:0] random_state = SeedRandomTraffic;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return random32() % bound;
  endfunction

  // Model tables
  int trace_ctx = -1;
  int unsigned timeout_cycles = 3000;
  logic show_phases = 1'b0;
  Context contexts[NumContexts];
  aln_session_t session_of[NumCards];
  logic opened_of[NumCards];
  Cell cells_by_id[int];
  Packet packets_by_id[int];
  int next_cell_id = 0;
  int next_packet_id = 0;
  Cell link_queue[NumLinks][$];
  Cell extra_queue[$];

  int expected_duplicate = 0;
  int expected_out_of_window = 0;
  int expected_wrong_session = 0;
  int expected_timeout = 0;
  int expected_lost = 0;
  int expected_discard = 0;
  int expected_flush = 0;
  int expected_uncorrectable = 0;
  bit ecc_damaged_ctx[NumContexts];
  int expected_corrected = 0;
  int counted_duplicate = 0;
  int counted_out_of_window = 0;
  int counted_wrong_session = 0;
  int counted_timeout = 0;
  int counted_lost = 0;
  int counted_discard = 0;
  int counted_flush = 0;
  int counted_uncorrectable = 0;
  int counted_corrected = 0;
  int counted_released = 0;
  int counted_control_drop = 0;
  int cut_packets = 0;
  int packets_released = 0;
  int cells_released = 0;
  int cells_accepted = 0;

  function automatic int ctx_card(int ctx);
    return ctx / NumClasses;
  endfunction

  function automatic int ctx_class(int ctx);
    return ctx % NumClasses;
  endfunction

  function automatic int unsigned seq_add(int unsigned seq, int unsigned count);
    return (seq + count) % SeqSpace;
  endfunction

  function automatic int unsigned seq_diff(int unsigned later, int unsigned earlier);
    return (later + SeqSpace - earlier) % SeqSpace;
  endfunction

  // Cell construction
  function automatic aln_cell_t build_data(Cell item);
    aln_cell_hdr_t header;
    logic [CellBits-1:0] flat;
    header = '0;
    header.unit = UnitData;
    header.len_words = cell_words(8'(item.bytes));
    header.session = item.session;
    header.src_card = aln_card_t'(ctx_card(item.ctx));
    header.dst_port = aln_port_t'(random_below(NumPorts));
    header.tclass = aln_class_t'(ctx_class(item.ctx));
    header.ctx_seq = aln_ctx_seq_t'(item.seq);
    header.sop = item.sop;
    header.eop = item.eop;
    header.payload_bytes = 8'(item.bytes);
    flat = '0;
    for (int word = 0; word < CellWords; word++) begin
      flat[word*WordBits+:32] = random32();
      flat[word*WordBits+32+:32] = random32();
      flat[word*WordBits+64+:32] = random32();
      flat[word*WordBits+96+:32] = random32();
    end
    flat[HeaderBits-1:0] = header;
    return aln_cell_t'(flat);
  endfunction

  function automatic Cell new_cell(int ctx, int unsigned seq, logic sop, logic eop,
                                   int unsigned bytes, aln_session_t session, int packet);
    Cell item = new();
    item.id = next_cell_id++;
    item.ctx = ctx;
    item.seq = seq;
    item.sop = sop;
    item.eop = eop;
    item.bytes = bytes;
    item.session = session;
    item.packet = packet;
    item.damaged = 1'b0;
    item.data = build_data(item);
    cells_by_id[item.id] = item;
    if (ctx >= 0) stored_by_key[cell_key(ctx, seq, session)] = item;
    return item;
  endfunction

  // Queues a new packet of the given length at the context's next sequence
  task automatic add_packet(int ctx, int unsigned length);
    Context model = contexts[ctx];
    Packet packet = new();
    int unsigned count = (length + MaxPayloadBytes - 1) / MaxPayloadBytes;
    packet.id = next_packet_id++;
    packet.ctx = ctx;
    packet.first_seq = model.next_seq;
    packet.count = count;
    packet.bytes = length;
    packet.session = session_of[ctx_card(ctx)];
    for (int unsigned index = 0; index < count; index++) begin
      logic last = index == count - 1;
      packet.cells.push_back(new_cell(
                             ctx,
                             seq_add(
                                 model.next_seq, index
                             ),
                             index == 0,
                             last,
                             last ? length - index * MaxPayloadBytes : MaxPayloadBytes,
                             packet.session,
                             packet.id
                             ));
    end
    model.next_seq = seq_add(model.next_seq, count);
    packets_by_id[packet.id] = packet;
    model.backlog.push_back(packet);
  endtask

  // Reference: one item leaves a link buffer
  int unsigned take_cycle [int];
  int unsigned point_cycle[longint];

  task automatic reference_take(Cell item);
    Context model;
    int card;
    int unsigned distance;
    if (item.ctx < 0) return;
    model = contexts[item.ctx];
    card  = ctx_card(item.ctx);
    model.in_flight--;
    take_cycle[item.id] = cycle;
    if (trace_ctx == item.ctx)
      $display(
          "%0d: take ctx %0d seq %0d sop %0d eop %0d E %0d session %0d/%0d",
          cycle,
          item.ctx,
          item.seq,
          item.sop,
          item.eop,
          model.point,
          item.session,
          session_of[card]
      );
    if (!opened_of[card] || session_of[card] != item.session) begin
      expected_wrong_session++;
      return;
    end
    distance = seq_diff(item.seq, model.point);
    if (distance >= SeqSpace / 2) begin
      expected_duplicate++;
    end else if (distance >= Window) begin
      expected_out_of_window++;
    end else if (model.present.exists(item.seq)) begin
      expected_duplicate++;
    end else begin
      model.present[item.seq] = item;
      model.last_event = cycle;
      cells_accepted++;
      reference_skip(model);
      reference_release(model);
    end
  endtask

  // Reference: whole packets at E leave
  task automatic reference_release(Context model);
    forever begin
      int unsigned seq = model.point;
      int unsigned count = 0;
      Packet packet;
      if (!model.present.exists(seq) || !model.present[seq].sop) return;
      while (model.present.exists(
          seq
      ) && !model.present[seq].eop) begin
        seq = seq_add(seq, 1);
        count++;
        if (count > Window) return;
      end
      if (!model.present.exists(seq)) return;
      count++;
      packet = new();
      packet.ctx = model.ctx;
      packet.first_seq = model.point;
      packet.count = count;
      packet.bytes = 0;
      for (int unsigned index = 0; index < count; index++) begin
        Cell item = model.present[seq_add(model.point, index)];
        packet.cells.push_back(item);
        packet.bytes += item.bytes;
        model.present.delete(seq_add(model.point, index));
      end
      model.released.push_back(packet);
      model.point = seq_add(model.point, count);
      model.expected_points.push_back(model.point);
    end
  endtask

  // Reference: where a timeout moves E, with every sent item present
  function automatic int unsigned timeout_point(Context model);
    int unsigned highest = 0;
    logic any = 1'b0;
    for (int unsigned offset = 1; offset < Window; offset++) begin
      int unsigned seq = seq_add(model.point, offset);
      if (model.present.exists(seq) && model.present[seq].sop) return seq;
    end
    for (int unsigned offset = 0; offset < Window; offset++) begin
      if (model.present.exists(seq_add(model.point, offset))) begin
        highest = offset;
        any = 1'b1;
      end
    end
    return any ? seq_add(model.point, highest + 1) : model.point;
  endfunction

  int unsigned expected_drop_bytes[$];
  int expected_drop_card[$];

  // Reference: late cells of a packet already declared lost leave from E
  task automatic reference_skip(Context model);
    int unsigned bytes = 0;
    logic any = 1'b0;
    while (model.discarding && model.present.exists(
        model.point
    ) && !model.present[model.point].sop) begin
      Cell item = model.present[model.point];
      bytes += item.damaged ? 0 : item.bytes;
      any = 1'b1;
      model.present.delete(model.point);
      model.point = seq_add(model.point, 1);
      if (item.eop) model.discarding = 1'b0;
    end
    if (model.present.exists(model.point) && model.present[model.point].sop) begin
      model.discarding = 1'b0;
    end
    if (any) begin
      expected_drop_bytes.push_back(bytes);
      expected_drop_card.push_back(ctx_card(model.ctx));
      expected_discard++;
      model.expected_points.push_back(model.point);
    end
  endtask

  task automatic reference_timeout(Context model, int unsigned new_point);
    int unsigned bytes = 0;
    int unsigned span = seq_diff(new_point, model.point);
    logic any = 1'b0;
    logic next_start = model.present.exists(new_point) && model.present[new_point].sop;
    logic open_tail = 1'b0;
    // A timeout that finds no later packet start may leave E inside the packet
    for (int unsigned offset = 0; offset < span; offset++) begin
      int unsigned seq = seq_add(model.point, offset);
      if (model.present.exists(seq)) open_tail = !model.present[seq].eop;
    end
    for (int unsigned offset = 0; offset < span; offset++) begin
      int unsigned seq = seq_add(model.point, offset);
      if (model.present.exists(seq)) begin
        bytes += model.present[seq].damaged ? 0 : model.present[seq].bytes;
        any = 1'b1;
        model.present.delete(seq);
      end
    end
    if (any) begin
      expected_drop_bytes.push_back(bytes);
      expected_drop_card.push_back(ctx_card(model.ctx));
    end
    expected_timeout++;
    if (!model.discarding) expected_lost++;
    model.discarding = !next_start && open_tail;
    model.point = new_point;
    model.awaiting_timeout = 1'b0;
    reference_release(model);
  endtask

  // Window reports
  int unsigned old_points[NumContexts][$];
  int unsigned opened_cycle[NumCards];

  task automatic check_window();
    int ctx = ctx_index(window.ctx);
    Context model = contexts[ctx];
    int unsigned reported = window.receive_point;
    int unsigned waited = cycle - model.last_event;
    if (trace_ctx == ctx) $display("%0d: window ctx %0d E %0d", cycle, ctx, window.receive_point);
    // Reports of the session before the last open may still come for a
    // few cycles, or never
    while (old_points[ctx].size() != 0) begin
      int unsigned old = old_points[ctx].pop_front();
      if (old == reported && cycle <= opened_cycle[ctx_card(ctx)] + 4) return;
    end
    model.known_point = reported;
    model.last_event = cycle;
    point_cycle[longint'(ctx)*SeqSpace+reported] = cycle;
    if (model.expected_points.size() != 0) begin
      if (reported != model.expected_points[0])
        fail($sformatf(
             "context %0d: E reported %0d, expected %0d", ctx, reported, model.expected_points[0]));
      void'(model.expected_points.pop_front());
    end else if (model.awaiting_timeout && reported == model.predicted_point) begin
      if (waited < timeout_cycles || waited > timeout_cycles + 2 * SweepPeriod + 64)
        fail($sformatf("context %0d: timeout after %0d cycles", ctx, waited));
      reference_timeout(model, reported);
      model.paused = 1'b0;
    end else begin
      fail($sformatf("context %0d: unexpected E report %0d", ctx, reported));
    end
  endtask

  // Release checking
  Packet current_packet;
  int unsigned current_index = 0;
  int unsigned pool_expected_bytes[$];
  int pool_expected_card[$];
  bit pool_expected_optional[$];
  int unsigned pool_optional_skipped = 0;

  // Packets that were whole when their source opened a new session may still
  // leave, whole or cut short by an error cell, or not at all.
  Packet uncertain_of[NumContexts][$];

  function automatic int nearest_damaged(aln_word_t word);
    int best = 0;
    int best_bits = WordBits + 1;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      if (contexts[ctx].released.size() != 0 && contexts[ctx].released[0].cells[0].damaged) begin
        int bits = $countones(contexts[ctx].released[0].cells[0].data[0] ^ word);
        if (bits < best_bits) begin
          best = ctx;
          best_bits = bits;
        end
      end
    end
    return best;
  endfunction

  // Contexts in the order their packets start to leave
  int release_log[$];

  task automatic check_released_cell(aln_release_cell_t released);
    aln_cell_hdr_t header = aln_cell_hdr_t'(released.data[0][HeaderBits-1:0]);
    Cell item;
    if (current_packet == null) begin
      int ctx = ctx_index('{card: header.src_card, tclass: header.tclass});
      Context model;
      // A damaged first cell may carry a damaged header, so its packet is
      // the waiting one whose first cell is nearest to it
      if (released.ecc_error) ctx = nearest_damaged(released.data[0]);
      model = contexts[ctx];
      while (uncertain_of[ctx].size() != 0 && current_packet == null) begin
        Packet candidate = uncertain_of[ctx].pop_front();
        if (candidate.cells[0].data == released.data || candidate.cells[0].damaged)
          current_packet = candidate;
      end
      if (current_packet == null) begin
        if (model.released.size() == 0)
          fail($sformatf("context %0d: item %0d released, no packet expected", ctx, header.ctx_seq
               ));
        current_packet = model.released.pop_front();
      end
      current_index = 0;
      release_log.push_back(current_packet.ctx);
    end
    item = current_packet.cells[current_index];
    if (current_packet.uncertain && released.ecc_error && header.eop && !item.damaged) begin
      // Cut short by the session change, so nothing goes to the pool
      cut_packets++;
      current_packet = null;
      return;
    end
    if (item.damaged) begin
      if (!released.ecc_error) fail($sformatf("item %0d: damaged but no ecc_error", item.id));
      if (header.sop != item.sop || header.eop != item.eop)
        fail($sformatf("item %0d: SOP or EOP wrong on a damaged item", item.id));
    end else begin
      if (released.ecc_error) fail($sformatf("item %0d: ecc_error on a clean item", item.id));
      if (released.data != item.data)
        fail($sformatf(
             "context %0d: released item differs, expected seq %0d, got seq %0d",
             item.ctx,
             item.seq,
             header.ctx_seq
             ));
    end
    cells_released++;
    current_index++;
    if (current_index == current_packet.count) begin
      int unsigned bytes = 0;
      for (int index = 0; index < current_packet.count; index++) begin
        Cell part = current_packet.cells[index];
        bytes += (part.damaged && part.eop) ? 0 : part.bytes;
      end
      pool_expected_bytes.push_back(bytes);
      pool_expected_card.push_back(ctx_card(current_packet.ctx));
      // A packet of a session that has since been replaced reaches the pool
      // only if its release got there before the generation step
      pool_expected_optional.push_back(current_packet.uncertain);
      packets_released++;
      current_packet = null;
    end
  endtask

  task automatic check_pool();
    if (pool_release.valid) begin
      // The report leaves with the packet's last item, so it may lead the handshake
      pool_pending_bytes.push_back(pool_release.bytes);
      pool_pending_card.push_back(pool_release.src_card);
    end
    while (pool_pending_bytes.size() != 0 && pool_expected_bytes.size() != 0) begin
      if ((pool_pending_bytes[0] != pool_expected_bytes[0] ||
           pool_pending_card[0] != pool_expected_card[0]) && pool_expected_optional[0]) begin
        void'(pool_expected_bytes.pop_front());
        void'(pool_expected_card.pop_front());
        void'(pool_expected_optional.pop_front());
        pool_optional_skipped++;
        continue;
      end
      if (pool_pending_bytes[0] != pool_expected_bytes[0] ||
          pool_pending_card[0] != pool_expected_card[0])
        fail($sformatf(
             "pool release %0d bytes card %0d, expected %0d bytes card %0d",
             pool_pending_bytes[0],
             pool_pending_card[0],
             pool_expected_bytes[0],
             pool_expected_card[0]
             ));
      void'(pool_pending_bytes.pop_front());
      void'(pool_pending_card.pop_front());
      void'(pool_expected_bytes.pop_front());
      void'(pool_expected_card.pop_front());
      void'(pool_expected_optional.pop_front());
    end
    if (pool_drop.valid) begin
      if (expected_drop_bytes.size() == 0) fail("pool drop report not expected");
      if (pool_drop.bytes != expected_drop_bytes[0] || pool_drop.src_card != expected_drop_card[0])
        fail($sformatf(
             "pool drop %0d bytes card %0d, expected %0d bytes card %0d",
             pool_drop.bytes,
             pool_drop.src_card,
             expected_drop_bytes[0],
             expected_drop_card[0]
             ));
      void'(expected_drop_bytes.pop_front());
      void'(expected_drop_card.pop_front());
    end
  endtask

  int unsigned pool_pending_bytes[$];
  int pool_pending_card[$];

  // Traffic shaping knobs
  int unsigned inject_per_cycle = 3;
  int unsigned ready_percent = 85;
  int unsigned duplicate_percent = 2;
  int unsigned junk_percent = 1;
  int unsigned loss_per_mille = 0;
  logic measuring = 1'b0;
  int unsigned measure_pops = 0;
  int unsigned measure_released = 0;
  int unsigned ecc_per_mille = 0;
  int unsigned min_free = BufCells;
  logic ready_forced = 1'b0;
  logic ready_value = 1'b1;
  logic timeouts_strict = 1'b0;

  // Sends the next item of a context onto a random link, if its window allows.
  // After a loss the rest of that packet and one more go out, then the
  // context waits for its timeout with every sent item in place.
  task automatic send_from(int ctx, int on_link = -1);
    Context model = contexts[ctx];
    Packet packet;
    Cell item;
    if (model.paused || model.backlog.size() == 0) return;
    packet = model.backlog[0];
    item   = packet.cells[0];
    if (model.stopping && item.seq == model.stop_seq) begin
      model.stopping = 1'b0;
      model.paused   = 1'b1;
      return;
    end
    if (seq_diff(item.seq, model.known_point) >= Window) return;
    packet.cells.delete(0);
    if (packet.cells.size() == 0) void'(model.backlog.pop_front());
    if (!model.stopping && loss_per_mille != 0 && random_below(1000) < loss_per_mille) begin
      Packet next;
      if (model.backlog.size() < 1 + (packet.cells.size() != 0 ? 1 : 0)) begin
        add_packet(ctx, 64 + random_below(3000));
      end
      next = model.backlog[packet.cells.size()!=0?1 : 0];
      model.stopping = 1'b1;
      model.stop_seq = seq_add(next.first_seq, next.count);
      return;
    end
    model.sent.push_back(item);
    if (model.sent.size() > 64) void'(model.sent.pop_front());
    model.in_flight++;
    begin
      int link = on_link >= 0 ? on_link : random_below(NumLinks);
      if (trace_ctx == ctx)
        $display(
            "%0d: send ctx %0d seq %0d on link %0d (queue %0d)",
            cycle,
            ctx,
            item.seq,
            link,
            link_queue[link].size()
        );
      link_queue[link].push_back(item);
    end
    if (model.stopping && model.backlog.size() == 0) begin
      model.stopping = 1'b0;
      model.paused   = 1'b1;
    end
  endtask

  // Junk: duplicates, far out-of-window cells and wrong sessions
  task automatic send_junk(int ctx);
    Context model = contexts[ctx];
    int card = ctx_card(ctx);
    int unsigned pick = random_below(3);
    Cell item;
    if (pick == 0 && model.sent.size() != 0) begin
      item = model.sent[random_below(model.sent.size())];
    end else if (pick == 1) begin
      item = new_cell(
          ctx,
          seq_add(
              model.known_point, Window + 1000 + random_below(3000)
          ),
          1'b1,
          1'b1,
          64,
          session_of[card],
          -1
      );
    end else begin
      item = new_cell(
          ctx,
          seq_add(
              model.known_point, random_below(Window)
          ),
          1'b1,
          1'b1,
          64,
          session_of[card] + 4'd5,
          -1
      );
    end
    model.in_flight++;
    link_queue[random_below(NumLinks)].push_back(item);
  endtask

  // Link buffers
  // Buffer writes, some of which get damaged
  Cell stored_by_key[longint];
  int unsigned damage_bank[$];
  int unsigned damage_index[$];
  int damage_bits[$];

  function automatic longint cell_key(int ctx, int unsigned seq, int unsigned session);
    return longint'(ctx) * 1000000 + longint'(session) * 20000 + longint'(seq);
  endfunction

  task automatic watch_buffer_writes();
    // Entries already applied
    while (damage_cycle.size() != 0 && damage_cycle[0] < cycle) begin
      void'(damage_cycle.pop_front());
      void'(damage_bank.pop_front());
      void'(damage_index.pop_front());
      void'(damage_bits.pop_front());
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (u_dut.u_buffer.accept_i[lane] && ecc_per_mille != 0 && random_below(
              1000
          ) < ecc_per_mille) begin
        aln_cell_hdr_t header;
        int ctx;
        Cell item;
        int unsigned pointer = u_dut.u_buffer.alloc_pointer[lane];
        int unsigned words;
        int unsigned word;
        int unsigned first_bit;
        header = aln_cell_hdr_t'(u_dut.u_buffer.lane_data_q[lane][0][HeaderBits-1:0]);
        ctx = ctx_index('{card: header.src_card, tclass: header.tclass});
        if (!stored_by_key.exists(cell_key(ctx, header.ctx_seq, header.session)))
          fail("written cell not known to the testbench");
        item = stored_by_key[cell_key(ctx, header.ctx_seq, header.session)];
        words = header.len_words;
        word = random_below(words);
        first_bit = word * EccWordBits + random_below(EccWordBits);
        damage_cycle.push_back(cycle + 1);
        damage_bank.push_back(pointer / (BufCells / BufBanks));
        damage_index.push_back(pointer % (BufCells / BufBanks));
        damage_bits.push_back(first_bit);
        if (random_below(2) == 0) begin
          int unsigned second_bit = word * EccWordBits + random_below(EccWordBits);
          while (second_bit == first_bit)
          second_bit = word * EccWordBits + random_below(EccWordBits);
          damage_cycle.push_back(cycle + 1);
          damage_bank.push_back(pointer / (BufCells / BufBanks));
          damage_index.push_back(pointer % (BufCells / BufBanks));
          damage_bits.push_back(second_bit);
          item.damaged = 1'b1;
          ecc_damaged_ctx[ctx] = 1'b1;
          expected_uncorrectable++;
        end else begin
          expected_corrected++;
        end
      end
    end
  endtask

  // Damage lands in the RAM contents one edge after the write
  int unsigned damage_cycle[$];

  for (genvar bank = 0; bank < BufBanks; bank++) begin : g_damage
    always @(posedge clk) begin
      foreach (damage_bank[entry]) begin
        if (damage_bank[entry] == bank && damage_cycle[entry] == cycle) begin
          u_dut.u_buffer.g_bank[bank].u_cells.memory[damage_index[entry]][damage_bits[entry]] =
              ~u_dut.u_buffer.g_bank[bank].u_cells.memory[damage_index[entry]][damage_bits[entry]];
        end
      end
    end
  end

  // Only heads that changed are driven again
  int shown_id[NumLinks];
  int unsigned shown_cycle[NumLinks];
  int unsigned longest_wait = 0;
  int longest_wait_link = -1;

  task automatic drive_links();
    for (int link = 0; link < NumLinks; link++) begin
      int head = link_queue[link].size() != 0 ? link_queue[link][0].id : -1;
      rx_cells[link].second <= link_queue[link].size() >= 2;
      if (head != shown_id[link]) begin
        shown_id[link] = head;
        shown_cycle[link] = cycle + 1;
        rx_cells[link].valid <= head >= 0;
        if (head >= 0) rx_cells[link].data <= link_queue[link][0].data;
      end
    end
  endtask

  int active[$];

  // Control cells go to their consumers in link order, the unknown ones nowhere
  int unsigned control_percent = 0;
  Cell control_pending[3][$];
  int control_link[int];
  int controls_delivered = 0;

  task automatic send_control();
    aln_unit_e kinds[4] = '{UnitCredit, UnitVoqState, UnitReach, aln_unit_e'(8'h10)};
    int unsigned pick = random_below(4);
    int link = random_below(NumLinks);
    Cell item = new();
    aln_cell_hdr_t header;
    logic [CellBits-1:0] flat;
    item.id = next_cell_id++;
    item.ctx = -2;
    item.damaged = 1'b0;
    for (int word = 0; word < CellWords; word++) begin
      for (int part = 0; part < 4; part++) flat[word*WordBits+32*part+:32] = random32();
    end
    header = aln_cell_hdr_t'(flat[HeaderBits-1:0]);
    header.unit = kinds[pick];
    header.len_words = LenWordsBits'(4 + random_below(13));
    flat[HeaderBits-1:0] = header;
    item.data = aln_cell_t'(flat);
    if (pick < 3) begin
      control_pending[pick].push_back(item);
      control_link[item.id] = link;
    end
    link_queue[link].push_back(item);
  endtask

  task automatic check_control(int route, aln_cell_t data, int link);
    foreach (control_pending[route][index]) begin
      // Reachability cells keep only their header and mask words
      if (control_pending[route][index].data == data ||
          (route == 2 && control_pending[route][index].data[1:0] == data[1:0])) begin
        if (route == 2 && control_link[control_pending[route][index].id] != link)
          fail($sformatf(
               "reachability cell reported on link %0d, came on link %0d",
               link,
               control_link[control_pending[route][index].id]
               ));
        control_pending[route].delete(index);
        controls_delivered++;
        return;
      end
    end
    fail($sformatf("control cell on route %0d not sent or sent twice", route));
  endtask

  task automatic inject();
    for (int count = 0; count < inject_per_cycle; count++) begin
      int ctx;
      int link_load = 0;
      if (active.size() == 0) return;
      ctx = active[random_below(active.size())];
      for (int link = 0; link < NumLinks; link++) link_load += link_queue[link].size();
      if (link_load > NumLinks * LinkQueueDepth) return;
      if (random_below(100) < control_percent) send_control();
      else if (random_below(1000) < 10 * junk_percent) send_junk(ctx);
      else if (random_below(100) < duplicate_percent && contexts[ctx].sent.size() != 0) begin
        Cell item = contexts[ctx].sent[random_below(contexts[ctx].sent.size())];
        contexts[ctx].in_flight++;
        link_queue[random_below(NumLinks)].push_back(item);
      end else send_from(ctx);
    end
  endtask

  // Link ends as the specification has them. Every link takes a word in 92
  // cycles of 100 and completes a cell every paced_words words. The receiver
  // holds four cells for the merge and puts a cell that starts while four are
  // held, or while its FIFO is not empty, into a FIFO of 256 words, from which
  // waiting cells move to the held ones a word a cycle. It signals XOFF from
  // 32 waiting words and XON below 16. The far end starts no cell that would
  // reach us more than RoundTrip cycles after XOFF was raised, the round trip
  // at F = 100 without the cell itself. A word that finds the FIFO full is an
  // overrun, which the far end replays.
  localparam int unsigned ReceiveCells = 4;
  localparam int unsigned FifoWords = 256;
  localparam int unsigned XoffWords = 32;
  localparam int unsigned XonWords = 16;
  localparam int unsigned RoundTrip = 152;
  logic paced_on = 1'b0;
  int unsigned paced_words = 5;
  int unsigned link_words[NumLinks];
  int unsigned paced_next = 0;
  int unsigned paced_cells = 0;
  int unsigned cell_times = 0;
  int unsigned overruns = 0;
  int unsigned first_overrun = 0;
  int unsigned overrun_links[NumLinks];
  int unsigned xoff_raised = 0;
  int unsigned peak_waiting = 0;
  Cell replay_queue[NumLinks][$];
  Cell fifo_cells[NumLinks][$];
  logic link_xoff[NumLinks];
  logic xoff_history[NumLinks][RoundTrip];
  logic in_cell[NumLinks];
  logic via_fifo[NumLinks];
  logic lost_word[NumLinks];
  int unsigned move_words[NumLinks];

  function automatic int replays_pending();
    int count = 0;
    for (int link = 0; link < NumLinks; link++) count += replay_queue[link].size();
    return count;
  endfunction

  function automatic int fifo_pending();
    int count = 0;
    for (int link = 0; link < NumLinks; link++) begin
      count += fifo_cells[link].size() + (move_words[link] != 0 ? 1 : 0);
    end
    return count;
  endfunction

  task automatic note_overrun(int link);
    if (overruns == 0) first_overrun = cycle;
    overruns++;
    overrun_links[link]++;
  endtask

  // A cell has landed at the far end of a link, the newest in link_queue
  task automatic land_cell(int link);
    if (lost_word[link]) begin
      replay_queue[link].push_back(link_queue[link].pop_back());
      note_overrun(link);
    end else if (via_fifo[link]) begin
      fifo_cells[link].push_back(link_queue[link].pop_back());
    end
  endtask

  task automatic paced_arrivals();
    for (int link = 0; link < NumLinks; link++) begin
      int unsigned waiting = fifo_cells[link].size() * paced_words;
      int unsigned written = waiting + (in_cell[link] && via_fifo[link] ? link_words[link] : 0);
      logic far_xoff = xoff_history[link][cycle%RoundTrip];

      // Waiting cells move to the held ones a word a cycle
      if (move_words[link] != 0) begin
        move_words[link]--;
        if (move_words[link] == 0) link_queue[link].push_back(fifo_cells[link].pop_front());
      end else if (fifo_cells[link].size() != 0 && link_queue[link].size() < ReceiveCells) begin
        move_words[link] = paced_words;
      end

      // XOFF from the waiting words, seen by the far end a round trip later
      if (waiting >= XoffWords && !link_xoff[link]) begin
        link_xoff[link] = 1'b1;
        xoff_raised++;
      end else if (waiting < XonWords) begin
        link_xoff[link] = 1'b0;
      end
      xoff_history[link][cycle%RoundTrip] = link_xoff[link];
      if (waiting > peak_waiting) peak_waiting = waiting;

      if (random_below(100) >= 92) continue;
      if (!in_cell[link]) begin
        if (far_xoff) continue;
        in_cell[link] = 1'b1;
        via_fifo[link] = link_queue[link].size() >= ReceiveCells || fifo_cells[link].size() != 0 ||
            move_words[link] != 0;
        lost_word[link] = 1'b0;
      end
      if (via_fifo[link] && written >= FifoWords) lost_word[link] = 1'b1;
      link_words[link]++;
      if (link_words[link] < paced_words) continue;
      link_words[link] = 0;
      in_cell[link] = 1'b0;
      cell_times++;

      // Replay first
      if (replay_queue[link].size() != 0) begin
        link_queue[link].push_back(replay_queue[link].pop_front());
        land_cell(link);
        continue;
      end

      // New cell from the next context with one to send
      for (int tries = 0; tries < active.size(); tries++) begin
        int ctx = active[paced_next];
        int sent_before = contexts[ctx].in_flight;
        paced_next = (paced_next + 1) % active.size();
        send_from(ctx, link);
        if (contexts[ctx].in_flight != sent_before) begin
          paced_cells++;
          land_cell(link);
          break;
        end
      end
    end
  endtask

  // Main monitor
  // A popped cell is classified three cycles after the pop is seen, the same
  // delay after which a window report of an operation in that cycle shows up,
  // so the reference orders inserts and E moves of one context as the DUT does.
  localparam int unsigned TakeDelay = 3;
  Cell take_queue[$];
  int unsigned take_due[$];
  logic traffic_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_pop[link]) begin
          Cell item;
          if (link_queue[link].size() == 0) fail($sformatf("pop of empty link %0d", link));
          item = link_queue[link].pop_front();
          if (cycle - shown_cycle[link] > longest_wait) begin
            longest_wait = cycle - shown_cycle[link];
            longest_wait_link = link;
          end
          take_queue.push_back(item);
          take_due.push_back(cycle + TakeDelay);
          if (measuring && item.ctx >= 0) measure_pops++;
        end
      end
      while (take_due.size() != 0 && take_due[0] <= cycle) begin
        void'(take_due.pop_front());
        reference_take(take_queue.pop_front());
      end
      watch_buffer_writes();
      if (measuring && release_ready) begin
        measure_released += (release_cells[0].valid ? 1 : 0) + (release_cells[1].valid ? 1 : 0);
      end
      if (release_ready) begin
        if (release_cells[0].valid) check_released_cell(release_cells[0]);
        if (release_cells[1].valid) check_released_cell(release_cells[1]);
      end
      if (window.valid) check_window();
      if (credit_valid && credit_ready) check_control(0, credit_cell, -1);
      if (voq_state_valid && voq_state_ready) check_control(1, voq_state_cell, -1);
      if (reach_cell.valid && reach_ready) check_control(2, reach_cell.data, int'(reach_cell.link));
      credit_ready <= !consumers_stalled && random_below(100) < 60;
      voq_state_ready <= !consumers_stalled && random_below(100) < 60;
      reach_ready <= !consumers_stalled && random_below(100) < 60;
      check_pool();
      check_detail();
      if (window.valid) reported_point[ctx_index(window.ctx)] = window.receive_point;
      for (int lane = 0; lane < 2; lane++) begin
        unique case (events.lane_event[lane])
          RobCellDuplicate: counted_duplicate++;
          RobCellOutOfWindow: counted_out_of_window++;
          RobCellWrongSession: counted_wrong_session++;
          default: ;
        endcase
        counted_uncorrectable += int'(events.ecc_uncorrectable[lane]);
        counted_corrected += int'(events.ecc_corrected[lane]);
      end
      if (events.timeout) begin
        counted_timeout++;
        // The E report of a timeout comes before its event
        if (timeouts_strict && counted_timeout > expected_timeout)
          fail($sformatf(
               "context %0d: timeout where the reference released or waited",
               int'(events.timeout_ctx)
               ));
      end
      if (events.packet_lost) counted_lost++;
      if (events.tail_discard) counted_discard++;
      if (events.session_reset) counted_flush++;
      if (events.packet_released) counted_released++;
      if (events.control_dropped) counted_control_drop++;
      check_pauses();
      if (traffic_on) inject();
      if (paced_on) paced_arrivals();
      drive_links();
      release_ready <= ready_forced ? ready_value : random_below(100) < ready_percent;
      if (u_dut.free_count < min_free) min_free = u_dut.free_count;
    end
  end

  // Detail words against their events
  task automatic check_detail();
    int unsigned window_cells = regs.window_cells > Window ? Window : int'(regs.window_cells);
    for (int lane = 0; lane < 2; lane++) begin
      aln_drop_detail_t drop = detail.lane_drop[lane];
      aln_ctx_seq_t distance = drop.ctx_seq - drop.receive_point;
      logic below = distance[CtxSeqBits-1];
      if (events.lane_event[lane] == RobCellOutOfWindow && (below || distance < window_cells))
        fail($sformatf(
             "lane %0d: out-of-window detail with sequence %0d at E %0d",
             lane,
             drop.ctx_seq,
             drop.receive_point
             ));
      if (events.lane_event[lane] == RobCellDuplicate && !below && distance >= window_cells)
        fail($sformatf(
             "lane %0d: duplicate detail with sequence %0d at E %0d",
             lane,
             drop.ctx_seq,
             drop.receive_point
             ));
    end
    if (events.control_dropped && !(detail.control.unit inside {UnitCredit, UnitVoqState, UnitReach}))
      fail($sformatf("control drop detail with unit type 0x%02x", detail.control.unit));
    if (events.timeout || events.tail_discard) begin
      int ctx = int'(events.timeout_ctx);
      if (detail.timeout.new_point == detail.timeout.old_point)
        fail($sformatf("context %0d: timeout detail keeps E at %0d", ctx, detail.timeout.old_point
             ));
      if (reported_point.exists(ctx) && reported_point[ctx] != detail.timeout.new_point)
        fail($sformatf(
             "context %0d: timeout detail E after %0d, window reported %0d",
             ctx,
             detail.timeout.new_point,
             reported_point[ctx]
             ));
    end
  endtask

  // A paused context with every item taken waits for its timeout
  task automatic check_pauses();
    foreach (active[index]) begin
      Context model = contexts[active[index]];
      if (model.paused && !model.awaiting_timeout && model.in_flight == 0) begin
        model.awaiting_timeout = 1'b1;
        model.predicted_point  = timeout_point(model);
      end
      // A late cell completed the packet instead
      if (model.awaiting_timeout && model.in_flight == 0 && model.present.size() == 0 &&
          model.expected_points.size() == 0 && model.released.size() == 0) begin
        model.awaiting_timeout = 1'b0;
        model.paused = 1'b0;
      end
    end
  endtask

  // Session opens
  task automatic open_session(int card, aln_session_t session);
    // One assignment a cycle: a later one in the same step would be lost
    session_open <= '{valid: 1'b1, src_card: aln_card_t'(card), session: session};
    @(posedge clk);
    session_of[card] = session;
    opened_of[card] = 1'b1;
    opened_cycle[card] = cycle;
    expected_flush++;
    if (current_packet != null && ctx_card(current_packet.ctx) == card) begin
      current_packet.uncertain = 1'b1;
    end
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      Context model = contexts[card*NumClasses+tclass];
      model.present.delete();
      model.point = 0;
      model.known_point = 0;
      model.discarding = 1'b0;
      old_points[model.ctx] = model.expected_points;
      model.expected_points.delete();
      while (model.released.size() != 0) begin
        Packet packet = model.released.pop_front();
        packet.uncertain = 1'b1;
        uncertain_of[model.ctx].push_back(packet);
      end
    end
  endtask

  task automatic dump_state();
    int queued = 0;
    for (int link = 0; link < NumLinks; link++) queued += link_queue[link].size();
    $display("state: %0d cells on links, %0d free buffer cells, released %0d packets", queued,
             u_dut.free_count, packets_released);
    $display(
        "counts: dup %0d/%0d oow %0d/%0d wrong %0d/%0d timeout %0d/%0d flush %0d/%0d accepted %0d",
        counted_duplicate, expected_duplicate, counted_out_of_window, expected_out_of_window,
        counted_wrong_session, expected_wrong_session, counted_timeout, expected_timeout,
        counted_flush, expected_flush, cells_accepted);
    $display("dut: opened %b", u_dut.u_control.opened_q);
    foreach (active[index]) begin
      Context model = contexts[active[index]];
      if (model.released.size() != 0 || model.expected_points.size() != 0 || model.paused ||
          model.present.size() != 0 || model.backlog.size() != 0)
        $display(
            "  ctx %0d: E %0d known %0d next %0d backlog %0d present %0d released %0d points %0d paused %0d awaiting %0d in flight %0d",
            model.ctx,
            model.point,
            model.known_point,
            model.next_seq,
            model.backlog.size(),
            model.present.size(),
            model.released.size(),
            model.expected_points.size(),
            model.paused,
            model.awaiting_timeout,
            model.in_flight
        );
    end
  endtask

  // Every E report of the session flushes has come back
  task automatic wait_flushes(int unsigned limit);
    int unsigned waited = 0;
    logic busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("session flushes did not finish");
      busy = 1'b0;
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        if (contexts[ctx].expected_points.size() != 0) busy = 1'b1;
      end
    end
  endtask

  function automatic int controls_pending();
    return control_pending[0].size() + control_pending[1].size() + control_pending[2].size();
  endfunction

  task automatic wait_idle(int unsigned limit);
    int unsigned waited = 0;
    logic busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        dump_state();
        fail("traffic did not drain");
      end
      busy = 1'b0;
      for (int link = 0; link < NumLinks; link++) if (link_queue[link].size() != 0) busy = 1'b1;
      foreach (active[index]) begin
        Context model = contexts[active[index]];
        if (model.released.size() != 0 || model.expected_points.size() != 0 || model.paused ||
            model.present.size() != 0 || model.backlog.size() != 0)
          busy = 1'b1;
      end
      if (current_packet != null) busy = 1'b1;
      // Control cells that found their queue full are gone, and were counted
      if (controls_pending() > counted_control_drop) busy = 1'b1;
    end
    if (controls_pending() == counted_control_drop) begin
      for (int route = 0; route < 3; route++) control_pending[route].delete();
      counted_control_drop = 0;
    end
    repeat (20) @(posedge clk);
  endtask

  real phase_start_time = 0;
  int unsigned phase_start_cycle = 0;

  // Once every packet has left, each context must have released every cell
  // it accepted, so every answer of the seen counts reads quiet. That holds
  // for a context that met a two-bit error too, whose released bytes fall
  // short of what its cells carried (review finding PA-7).
  task automatic check_seen_drained();
    int unsigned busy = 0;
    int unsigned damaged = 0;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      int unsigned waited = 0;
      @(negedge clk);
      seen_query = '0;
      seen_query.valid = 1'b1;
      seen_query.ctx.card = aln_card_t'(ctx / NumClasses);
      seen_query.ctx.tclass = aln_class_t'(ctx % NumClasses);
      seen_query.tag = AuditTagBits'(ctx);
      @(negedge clk);
      seen_query = '0;
      while (!(seen_answer.valid && seen_answer.answer)) begin
        if (++waited > 40) fail($sformatf("no seen answer for context %0d", ctx));
        @(negedge clk);
      end
      if (ctx_index(
              seen_answer.ctx
          ) != aln_ctx_index_t'(ctx) || seen_answer.tag != AuditTagBits'(ctx)) begin
        fail($sformatf(
             "seen answer of context %0d tag %0d for a query of context %0d",
             ctx_index(
                 seen_answer.ctx
             ),
             seen_answer.tag,
             ctx
             ));
      end
      if (ecc_damaged_ctx[ctx]) damaged++;
      if (!seen_answer.quiet) busy++;
    end
    if (busy != 0) fail($sformatf("%0d contexts hold accepted cells after the drain", busy));
    $display(
        "rob_reorder: seen counts of all %0d contexts drained, %0d of them after a two-bit error",
        NumContexts, damaged);
    $display("rob_reorder: %0d packets of a replaced session not reported to the pool",
             pool_optional_skipped);
  endtask

  task automatic check_counts(string phase);
    if (show_phases) begin
      $display("  phase %s: %0d cycles", phase, cycle - phase_start_cycle);
      phase_start_cycle = cycle;
    end
    if (counted_duplicate != expected_duplicate)
      fail($sformatf(
           "%s: duplicates %0d, expected %0d", phase, counted_duplicate, expected_duplicate));
    if (counted_out_of_window != expected_out_of_window)
      fail($sformatf(
           "%s: out of window %0d, expected %0d",
           phase,
           counted_out_of_window,
           expected_out_of_window
           ));
    if (counted_wrong_session != expected_wrong_session)
      fail($sformatf(
           "%s: wrong session %0d, expected %0d",
           phase,
           counted_wrong_session,
           expected_wrong_session
           ));
    if (counted_timeout != expected_timeout)
      fail($sformatf("%s: timeouts %0d, expected %0d", phase, counted_timeout, expected_timeout));
    if (counted_lost != expected_lost)
      fail($sformatf("%s: packets lost %0d, expected %0d", phase, counted_lost, expected_lost));
    if (counted_discard != expected_discard)
      fail($sformatf("%s: tail skips %0d, expected %0d", phase, counted_discard, expected_discard));
    if (counted_flush != expected_flush)
      fail($sformatf("%s: flushes %0d, expected %0d", phase, counted_flush, expected_flush));
    if (counted_released != packets_released)
      fail($sformatf("%s: packets released %0d, seen %0d", phase, counted_released, packets_released
           ));
    if (u_dut.free_count != BufCells)
      fail($sformatf("%s: %0d buffer cells free, expected %0d", phase, u_dut.free_count, BufCells));
    while (pool_pending_bytes.size() == 0 && pool_expected_bytes.size() != 0 &&
           pool_expected_optional[0]) begin
      void'(pool_expected_bytes.pop_front());
      void'(pool_expected_card.pop_front());
      void'(pool_expected_optional.pop_front());
      pool_optional_skipped++;
    end
    if (pool_expected_bytes.size() != 0 || pool_pending_bytes.size() != 0)
      fail($sformatf("%s: pool release reports unmatched", phase));
    if (expected_drop_bytes.size() != 0) fail($sformatf("%s: pool drop reports missing", phase));
  endtask

  // Random traffic over many contexts
  task automatic random_phase_setup(int unsigned packets_per_context, int unsigned context_count,
                                    logic fresh);
    if (fresh) active.delete();
    if (context_count > NumContexts / 2) context_count = NumContexts / 2;
    while (active.size() < context_count) begin
      int   ctx = random_below(NumContexts);
      logic seen = 1'b0;
      foreach (active[index]) if (active[index] == ctx) seen = 1'b1;
      if (!seen && opened_of[ctx_card(ctx)]) active.push_back(ctx);
    end
    foreach (active[index]) begin
      for (int unsigned count = 0; count < packets_per_context; count++) begin
        int unsigned pick = random_below(100);
        int unsigned length = pick < 40 ? 64 + random_below(
            400
        ) : pick < 70 ? 64 + random_below(
            2000
        ) : 64 + random_below(
            9216 - 64 + 1
        );
        add_packet(active[index], length);
      end
    end
  endtask

  task automatic random_phase(int unsigned packets_per_context, int unsigned context_count);
    random_phase_setup(packets_per_context, context_count, 1'b1);
    traffic_on = 1'b1;
    wait_idle(60000);
    traffic_on = 1'b0;
  endtask

  // Backdoor: a context starts just below the sequence wrap
  int preload_ctx = -1;
  int wrapped_contexts[$];
  int unsigned preload_value = 0;

  for (genvar bank = 0; bank < aln_rob_pkg::RowBanks; bank++) begin : g_preload
    always @(posedge clk) begin
      if (preload_ctx >= 0 && aln_rob_pkg::bank_of(aln_ctx_index_t'(preload_ctx)) == bank) begin
        u_dut.g_bank[bank].u_window.u_state_ram.memory[
            aln_rob_pkg::entry_of(aln_ctx_index_t'(preload_ctx))].receive_point =
            aln_ctx_seq_t'(preload_value);
        u_dut.g_bank[bank].u_window.u_state_ram.memory[
            aln_rob_pkg::entry_of(aln_ctx_index_t'(preload_ctx))].generation =
            u_dut.generation[ctx_card(preload_ctx)];
        // The session opens before the preload left the word to be renewed
        u_dut.g_bank[bank].u_window.renew_q[aln_rob_pkg::entry_of(aln_ctx_index_t'(preload_ctx))] =
            1'b0;
        // The settled point of the seen counts starts at the same E, since
        // no job of the pool audit brought E there
        u_dut.u_seen.g_table[4].u_update.memory[preload_ctx].count = ByteCountBits'(preload_value);
        u_dut.u_seen.g_table[4].u_update.memory[preload_ctx].generation =
            u_dut.generation[ctx_card(preload_ctx)];
        u_dut.u_seen.g_table[4].u_answer.memory[preload_ctx].count = ByteCountBits'(preload_value);
        u_dut.u_seen.g_table[4].u_answer.memory[preload_ctx].generation =
            u_dut.generation[ctx_card(preload_ctx)];
        u_dut.u_seen.row_valid_q[4][preload_ctx] = 1'b1;
      end
    end
  end

  task automatic preload_near_wrap(int count);
    active.delete();
    for (int index = 0; index < count; index++) begin
      int ctx = random_below(NumContexts);
      int unsigned point = SeqSpace - 5 - random_below(20);
      logic seen = 1'b0;
      foreach (active[other]) if (active[other] == ctx) seen = 1'b1;
      if (seen) continue;
      preload_ctx   = ctx;
      preload_value = point;
      @(posedge clk);
      @(posedge clk);
      preload_ctx = -1;
      wrapped_contexts.push_back(ctx);
      contexts[ctx].point = point;
      contexts[ctx].known_point = point;
      contexts[ctx].next_seq = point;
      active.push_back(ctx);
    end
  endtask

  // Directed helpers
  task automatic take_packet(int ctx, int unsigned length, output Packet packet);
    add_packet(ctx, length);
    packet = contexts[ctx].backlog.pop_back();
  endtask

  task automatic push_cell(Cell item, int link);
    if (item.ctx >= 0) begin
      contexts[item.ctx].in_flight++;
      contexts[item.ctx].sent.push_back(item);
    end
    link_queue[link].push_back(item);
  endtask

  task automatic use_contexts(int first, int count);
    active.delete();
    for (int ctx = first; ctx < first + count; ctx++) active.push_back(ctx);
  endtask

  // Cells of sources without a session are dropped
  task automatic before_open_phase();
    for (int count = 0; count < 40; count++) begin
      int ctx = random_below(NumContexts);
      push_cell(new_cell(ctx, random_below(Window), 1'b1, 1'b1, 64, '0, -1), random_below(NumLinks
                ));
    end
    use_contexts(0, 0);
    repeat (200) @(posedge clk);
  endtask

  // Cells of one context on every link in the same cycle, again and again
  task automatic same_context_phase();
    int first = (3 * NumClasses + 1) % NumContexts;
    // Flipping the low bit of both card and class keeps the context in the same bank
    int other = first ^ (NumClasses | 1);
    use_contexts(first, 1);
    active.push_back(other);
    // Even rounds put one context on every link, odd rounds put a second
    // context of the same bank at the head of every other link.
    for (int round = 0; round < 12; round++) begin
      Packet packet;
      Packet second;
      take_packet(first, 24 * MaxPayloadBytes, packet);
      take_packet(other, 12 * MaxPayloadBytes, second);
      @(posedge clk);
      if (round % 2 == 1) begin
        foreach (second.cells[index]) push_cell(second.cells[index], (2 * index + 1) % NumLinks);
      end
      foreach (packet.cells[index]) push_cell(packet.cells[index], index % NumLinks);
      if (round % 2 == 0) begin
        foreach (second.cells[index]) push_cell(second.cells[index], (2 * index + 1) % NumLinks);
      end
      repeat (30) @(posedge clk);
    end
    wait_idle(20000);
  endtask

  // A packet completes around the release of the one before it, at every offset
  task automatic release_offset_phase();
    int ctx = (5 * NumClasses + 2) % NumContexts;
    logic covered[int];
    int first_offset;
    int last_offset;
    use_contexts(ctx, 1);
    for (int offset = 0; offset < 28; offset++) begin
      Packet first;
      Packet second;
      take_packet(ctx, 2 * MaxPayloadBytes, first);
      take_packet(ctx, 2 * MaxPayloadBytes, second);
      @(posedge clk);
      push_cell(first.cells[0], 0);
      push_cell(second.cells[0], 1);
      repeat (6) @(posedge clk);
      push_cell(first.cells[1], 2);
      repeat (offset) @(posedge clk);
      push_cell(second.cells[1], 3);
      wait_idle(4000);
      // Insert of the completing cell against the release of the packet before
      covered[int'(take_cycle[second.cells[1].id])-
              int'(point_cycle[longint'(ctx)*SeqSpace+seq_add(first.first_seq, 2)])] = 1'b1;
    end
    // Offset 0 cannot occur: an operation keeps inserts off its bank for that cycle
    for (int offset = -4; offset <= 4; offset++) begin
      if (offset != 0 && !covered.exists(offset))
        fail($sformatf("completion %0d cycles from the release never tested", offset));
    end
    first_offset = 0;
    last_offset  = 0;
    foreach (covered[offset]) begin
      if (offset < first_offset) first_offset = offset;
      if (offset > last_offset) last_offset = offset;
    end
    $display("rob_reorder: completions tested from %0d to %0d cycles around the release",
             first_offset, last_offset);
  endtask

  // The missing cell arrives around the cycle its context times out
  int unsigned fire_seen = 0;

  always @(posedge clk) begin
    if (u_dut.u_timeout.fire && u_dut.u_timeout.probe_ready_i) fire_seen = cycle;
  end

  task automatic timeout_race_phase();
    int ctx = (9 * NumClasses + 6) % NumContexts;
    int unsigned start;
    int unsigned delay;
    int accepted_up_to = -100;
    timeout_cycles = 700;
    regs.reorder_timeout = 24'(timeout_cycles);
    use_contexts(ctx, 1);
    for (int offset = -4; offset <= 9; offset++) begin
      Packet packet;
      Packet next;
      int timeouts_before;
      take_packet(ctx, 3 * MaxPayloadBytes, packet);
      take_packet(ctx, 100, next);
      timeouts_before = expected_timeout;
      // Start each round at the same sweep phase
      while (cycle % SweepPeriod != 0) @(posedge clk);
      start = cycle;
      contexts[ctx].paused = 1'b1;
      push_cell(packet.cells[0], 4);
      push_cell(packet.cells[2], 5);
      push_cell(next.cells[0], 6);
      if (offset == -4) begin
        // First round learns when the sweep fires for this phase
        fire_seen = 0;
        while (fire_seen == 0) @(posedge clk);
        delay = fire_seen - start;
        wait_idle(20000);
        push_cell(packet.cells[1], 7);
        wait_idle(4000);
        continue;
      end
      while (cycle < start + delay - 1 + offset) @(posedge clk);
      push_cell(packet.cells[1], 7);
      wait_idle(20000);
      if (expected_timeout == timeouts_before) accepted_up_to = offset;
      else if (offset <= 0) fail($sformatf("late cell at offset %0d lost to the timeout", offset));
    end
    $display("rob_reorder: a late cell is still accepted up to %0d cycles after the timeout fires",
             accepted_up_to);
    // A late cell that leaves the packet incomplete restarts the timer
    for (int offset = -2; offset <= 4; offset += 3) begin
      Packet packet;
      Packet next;
      take_packet(ctx, 4 * MaxPayloadBytes, packet);
      take_packet(ctx, 100, next);
      while (cycle % SweepPeriod != 0) @(posedge clk);
      start = cycle;
      contexts[ctx].paused = 1'b1;
      push_cell(packet.cells[0], 4);
      push_cell(packet.cells[3], 5);
      push_cell(next.cells[0], 6);
      while (cycle < start + delay - 1 + offset) @(posedge clk);
      push_cell(packet.cells[1], 7);
      wait_idle(20000);
    end
    timeout_cycles = 3000;
    regs.reorder_timeout = 24'(timeout_cycles);
  endtask

  // A timeout leaves E inside a packet whose tail is only late. In the first
  // round the tail arrives, in the second its last cell never does.
  task automatic late_tail_phase();
    int ctx = (7 * NumClasses + 5) % NumContexts;
    timeout_cycles = 700;
    regs.reorder_timeout = 24'(timeout_cycles);
    use_contexts(ctx, 1);
    for (int round = 0; round < 2; round++) begin
      Packet lost;
      Packet next;
      int discards_before = expected_discard;
      take_packet(ctx, 4 * MaxPayloadBytes, lost);
      take_packet(ctx, 2 * MaxPayloadBytes, next);
      contexts[ctx].paused = 1'b1;
      push_cell(lost.cells[0], 3);
      push_cell(lost.cells[1], 9);
      wait_idle(20000);
      if (!contexts[ctx].discarding)
        fail("late tail: the timeout did not leave E inside the packet");
      push_cell(lost.cells[2], 5);
      wait_idle(4000);
      if (round == 0) begin
        push_cell(lost.cells[3], 6);
        wait_idle(4000);
        foreach (next.cells[index]) push_cell(next.cells[index], index);
        wait_idle(4000);
      end else begin
        contexts[ctx].paused = 1'b1;
        foreach (next.cells[index]) push_cell(next.cells[index], index);
        wait_idle(20000);
      end
      if (expected_discard - discards_before != 2 - round)
        fail($sformatf(
             "late tail: %0d skips in round %0d", expected_discard - discards_before, round));
    end
    timeout_cycles = 3000;
    regs.reorder_timeout = 24'(timeout_cycles);
  endtask

  // A session opens while the source's contexts hold incomplete packets
  // With whole packets held back, they leave before their contexts are flushed
  task automatic flush_phase(int card, logic hold_whole);
    aln_session_t session = session_of[card] + 4'd1;
    use_contexts(card * NumClasses, NumClasses);
    if (hold_whole) begin
      ready_forced = 1'b1;
      ready_value  = 1'b0;
    end
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      int ctx = card * NumClasses + tclass;
      Packet whole;
      Packet broken;
      take_packet(ctx, 700, whole);
      take_packet(ctx, 3 * MaxPayloadBytes, broken);
      foreach (whole.cells[index]) push_cell(whole.cells[index], random_below(NumLinks));
      push_cell(broken.cells[0], random_below(NumLinks));
      push_cell(broken.cells[2], random_below(NumLinks));
    end
    while (1) begin
      logic busy = 1'b0;
      @(posedge clk);
      foreach (active[index]) begin
        Context model = contexts[active[index]];
        if (model.in_flight != 0 ||
            (!hold_whole && (model.released.size() != 0 || model.expected_points.size() != 0)))
          busy = 1'b1;
      end
      if (!busy) break;
    end
    repeat (10) @(posedge clk);
    open_session(card, session);
    session_open <= '0;
    // Old cells after the open are of the wrong session
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      int ctx = card * NumClasses + tclass;
      push_cell(new_cell(ctx, 0, 1'b1, 1'b1, 80, session - 4'd1, -1), random_below(NumLinks));
      contexts[ctx].next_seq = 0;
      contexts[ctx].sent.delete();
    end
    // The new session starts at sequence 0 at once
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      for (int count = 0; count < 6; count++) begin
        add_packet(card * NumClasses + tclass, 64 + random_below(3000));
      end
    end
    traffic_on = 1'b1;
    repeat (100) @(posedge clk);
    ready_forced = 1'b0;
    wait_idle(40000);
    traffic_on = 1'b0;
  endtask

  // A session opens around the dispatch of its context's timeout
  // The packet at E is lost whole, so the timeout drops no cell. A timeout
  // that reaches the word before the renew belongs to the old session and may
  // be counted, and one that comes later must change nothing.
  int race_ctx = -1;
  int unsigned race_point = 0;
  int unsigned timeout_chosen = 0;
  int unsigned timeout_report = 0;

  always @(posedge clk) begin
    if (race_ctx >= 0 && u_dut.u_control.chosen.valid &&
        u_dut.u_control.chosen.kind == aln_rob_pkg::OpTimeout &&
        u_dut.u_control.chosen.bank == aln_rob_pkg::bank_of(
            aln_ctx_index_t'(race_ctx)
        ) && u_dut.u_control.chosen.entry == aln_rob_pkg::entry_of(
            aln_ctx_index_t'(race_ctx)
        ))
      timeout_chosen = cycle;
    if (race_ctx >= 0 && window.valid && ctx_index(
            window.ctx
        ) == race_ctx && window.receive_point == aln_ctx_seq_t'(race_point))
      timeout_report = cycle;
  end

  task automatic session_race_phase();
    int card = 7 % NumCards;
    int ctx = card * NumClasses + 5;
    int unsigned start;
    int unsigned delay = 0;
    int unsigned opened_at;
    logic covered[int];
    int first_offset = 100;
    int last_offset = -100;
    int latest_report = -100;
    timeout_cycles = 700;
    regs.reorder_timeout = 24'(timeout_cycles);
    use_contexts(ctx, 1);
    race_ctx = ctx;
    for (int round = 0; round < 14; round++) begin
      Packet lost;
      Packet next;
      Packet fresh;
      int offset = round - 7;
      take_packet(ctx, 2 * MaxPayloadBytes, lost);
      take_packet(ctx, 100, next);
      while (cycle % SweepPeriod != 0) @(posedge clk);
      start = cycle;
      timeout_chosen = 0;
      timeout_report = 0;
      race_point = next.first_seq;
      contexts[ctx].paused = 1'b1;
      push_cell(next.cells[0], 3);
      if (round == 0) begin
        // First round learns when the timeout is dispatched for this phase
        while (timeout_chosen == 0) @(posedge clk);
        delay = timeout_chosen - start;
        wait_idle(20000);
        continue;
      end
      while (cycle < start + delay + offset) @(posedge clk);
      opened_at = cycle;
      open_session(card, session_of[card] + 4'd1);
      session_open <= '0;
      if (contexts[ctx].awaiting_timeout) begin
        old_points[ctx].push_back(contexts[ctx].predicted_point);
        contexts[ctx].awaiting_timeout = 1'b0;
      end
      contexts[ctx].paused   = 1'b0;
      contexts[ctx].next_seq = 0;
      contexts[ctx].sent.delete();

      // The new session starts at sequence 0
      take_packet(ctx, 3 * MaxPayloadBytes, fresh);
      foreach (fresh.cells[index]) push_cell(fresh.cells[index], 4 + index);
      wait_idle(20000);
      repeat (2 * aln_rob_pkg::BankCells) @(posedge clk);

      // The E report of a timeout in the old session leaves by t + 2
      if (counted_timeout != expected_timeout) begin
        if (counted_timeout != expected_timeout + 1 || timeout_report == 0 ||
            int'(timeout_report) > int'(opened_at) + 3)
          fail($sformatf(
               "session open at offset %0d: %0d timeouts, expected %0d, reported in cycle %0d",
               offset,
               counted_timeout,
               expected_timeout,
               timeout_report
               ));
        expected_timeout++;
        expected_lost++;
      end
      if (timeout_report != 0 && int'(timeout_report) - int'(opened_at) > latest_report)
        latest_report = int'(timeout_report) - int'(opened_at);
      covered[int'(opened_at)-int'(timeout_chosen!=0?timeout_chosen : start+delay)] = 1'b1;
      check_counts($sformatf("session open at offset %0d from the timeout", offset));
    end
    race_ctx = -1;
    for (int offset = -1; offset <= 3; offset++) begin
      if (!covered.exists(offset))
        fail($sformatf("session open %0d cycles from the timeout never tested", offset));
    end
    foreach (covered[offset]) begin
      if (offset < first_offset) first_offset = offset;
      if (offset > last_offset) last_offset = offset;
    end
    $display("rob_reorder: sessions opened from %0d to %0d cycles around a timeout, %s",
             first_offset, last_offset,
             latest_report == -100 ? "no timeout after the open" : $sformatf
             ("the last timeout reported %0d cycles after the open", latest_report));
    timeout_cycles = 3000;
    regs.reorder_timeout = 24'(timeout_cycles);
  endtask

  // Reassembly holds off long enough to fill the buffer
  task automatic pressure_phase();
    int unsigned filled_at;
    random_phase_setup(12, 48, 1'b0);
    ready_forced = 1'b1;
    ready_value = 1'b0;
    traffic_on = 1'b1;
    min_free = BufCells;
    filled_at = cycle;
    while (min_free > 64 && cycle < filled_at + 20000) @(posedge clk);
    repeat (500) @(posedge clk);
    if (min_free > 64) fail($sformatf("buffer never filled, %0d cells stayed free", min_free));
    ready_forced = 1'b0;
    wait_idle(60000);
    traffic_on = 1'b0;
    $display("rob_reorder: buffer filled to %0d free cells and drained", min_free);
  endtask

  // Full-size cells from every link with reassembly always ready
  task automatic throughput_phase();
    int unsigned burst_start;
    real accept_rate;
    real release_rate;
    use_contexts(0, 0);
    for (int ctx = 0; ctx < 40; ctx++) begin
      active.push_back(ctx);
      for (int count = 0; count < 4; count++) add_packet(ctx, 38 * MaxPayloadBytes);
    end
    ready_forced = 1'b1;
    ready_value = 1'b1;
    junk_percent = 0;
    duplicate_percent = 0;
    inject_per_cycle = 8;
    traffic_on = 1'b1;
    repeat (30) @(posedge clk);
    measure_pops = 0;
    measure_released = 0;
    measuring = 1'b1;
    burst_start = cycle;
    repeat (1000) @(posedge clk);
    accept_rate = real'(measure_pops) / 1000.0;
    // Release rate while draining a buffer full of whole packets
    ready_value = 1'b0;
    repeat (3000) @(posedge clk);
    ready_value = 1'b1;
    measure_released = 0;
    repeat (1000) @(posedge clk);
    release_rate = real'(measure_released) / 1000.0;
    measuring = 1'b0;
    $display("rob_reorder: accepted %0.3f cells per cycle, released %0.3f cells per cycle",
             accept_rate, release_rate);
    if (accept_rate < 1.9) fail($sformatf("accept rate %0.3f below 1.9", accept_rate));
    if (release_rate < 1.9) fail($sformatf("release rate %0.3f below 1.9", release_rate));
    wait_idle(60000);
    traffic_on = 1'b0;
    ready_forced = 1'b0;
    inject_per_cycle = 3;
    junk_percent = 1;
    duplicate_percent = 2;
  endtask

  // Reset in mid-traffic, with cells waiting on the links as it ends
  task automatic reset_phase();
    random_phase_setup(12, 48, 1'b1);
    traffic_on = 1'b1;
    repeat (2500) @(posedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // Everything behind the reset is gone, the link buffers included
    for (int link = 0; link < NumLinks; link++) link_queue[link].delete();
    take_queue.delete();
    take_due.delete();
    for (int route = 0; route < 3; route++) control_pending[route].delete();
    counted_control_drop = 0;
    for (int ctx = 0; ctx < NumContexts; ctx++) uncertain_of[ctx].delete();
    pool_expected_bytes.delete();
    pool_expected_card.delete();
    pool_pending_bytes.delete();
    pool_pending_card.delete();
    expected_drop_bytes.delete();
    expected_drop_card.delete();
    current_packet = null;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      Context model = contexts[ctx];
      model.next_seq = 0;
      model.known_point = 0;
      model.point = 0;
      model.backlog.delete();
      model.sent.delete();
      model.present.delete();
      model.released.delete();
      model.expected_points.delete();
      model.in_flight = 0;
      model.paused = 1'b0;
      model.stopping = 1'b0;
      model.awaiting_timeout = 1'b0;
      model.discarding = 1'b0;
    end
    for (int card = 0; card < NumCards; card++) opened_of[card] = 1'b0;
    expected_duplicate = 0;
    expected_out_of_window = 0;
    expected_wrong_session = 0;
    expected_timeout = 0;
    expected_lost = 0;
    expected_discard = 0;
    expected_flush = 0;
    counted_duplicate = 0;
    counted_out_of_window = 0;
    counted_wrong_session = 0;
    counted_timeout = 0;
    counted_lost = 0;
    counted_discard = 0;
    counted_flush = 0;
    counted_released = 0;
    packets_released = 0;

    // Cells wait on the links from the first cycle after the reset
    for (int count = 0; count < 30; count++) begin
      int ctx = random_below(NumContexts);
      push_cell(new_cell(ctx, random_below(Window), 1'b1, 1'b1, 64, session_of[ctx_card(ctx)], -1),
                random_below(NumLinks));
    end
    @(negedge clk);
    rst_n = 1'b1;
    init_cycle_count = 0;
    while (!init_done) begin
      @(posedge clk);
      init_cycle_count++;
      if (rx_pop != '0) fail("link buffer popped before the initialization sweep ended");
      if (init_cycle_count > 400) fail("initialization after the reset took too long");
    end
    if (u_dut.free_count != BufCells) fail("free lists not refilled after the reset");
    wait_idle(2000);
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, session_of[card] + 4'd3);
    end
    session_open <= '0;
    wait_flushes(6000);
    random_phase(8, 32);
  endtask

  // Link heads under session opens and stalled consumers
  logic consumers_stalled = 1'b0;

  task automatic check_head_wait(string phase);
    $display("rob_link_hold: %s, longest head wait %0d cycles on link %0d", phase, longest_wait,
             longest_wait_link);
    if (longest_wait > HeadBound)
      fail($sformatf(
           "%s: a link head waited %0d cycles on link %0d, bound %0d",
           phase,
           longest_wait,
           longest_wait_link,
           HeadBound
           ));
    longest_wait = 0;
    longest_wait_link = -1;
  endtask

  // Half the sources open new sessions, one a cycle, while the other half
  // send on every link. The opened sources hold broken packets at the open
  // and send cells of the new session at once.
  task automatic session_storm_phase();
    int first_card = NumCards / 2;
    active.delete();
    while (active.size() < 48) begin
      int   ctx = random_below(first_card * NumClasses);
      logic seen = 1'b0;
      foreach (active[index]) if (active[index] == ctx) seen = 1'b1;
      if (!seen) active.push_back(ctx);
    end
    foreach (active[index]) begin
      for (int count = 0; count < 12; count++) add_packet(active[index], 64 + random_below(4000));
    end
    for (int card = first_card; card < NumCards; card++) begin
      for (int tclass = 0; tclass < NumClasses; tclass += 3) begin
        Packet broken;
        take_packet(card * NumClasses + tclass, 3 * MaxPayloadBytes, broken);
        push_cell(broken.cells[0], random_below(NumLinks));
        push_cell(broken.cells[2], random_below(NumLinks));
      end
    end
    traffic_on = 1'b1;
    repeat (300) @(posedge clk);
    longest_wait = 0;
    for (int card = first_card; card < NumCards; card++) begin
      open_session(card, session_of[card] + 4'd1);
      for (int tclass = 0; tclass < NumClasses; tclass += 3) begin
        int ctx = card * NumClasses + tclass;
        contexts[ctx].next_seq = 0;
        contexts[ctx].sent.delete();
        for (int count = 0; count < 3; count++) add_packet(ctx, 64 + random_below(2000));
        active.push_back(ctx);
      end
    end
    session_open <= '0;
    wait_idle(60000);
    traffic_on = 1'b0;
    check_head_wait("session opens under traffic");
  endtask

  // Control consumers stop taking cells while control and data cells arrive
  task automatic consumer_stall_phase(int unsigned stall_cycles);
    random_phase_setup(6, 24, 1'b1);
    control_percent = 12;
    traffic_on = 1'b1;
    repeat (100) @(posedge clk);
    longest_wait = 0;
    consumers_stalled = 1'b1;
    repeat (stall_cycles) @(posedge clk);
    consumers_stalled = 1'b0;
    control_percent   = 0;
    wait_idle(60000);
    traffic_on = 1'b0;
    check_head_wait($sformatf("control consumers stalled for %0d cycles", stall_cycles));
  endtask

  task automatic link_hold_test();
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    if (!$test$plusargs("skip_stall")) begin
      consumer_stall_phase(300);
      check_counts("consumer stall");
      consumer_stall_phase(3000);
      check_counts("consumer stall past the queue depth");
    end
    session_storm_phase();
    check_counts("session storm");
    $display("PASS rob_link_hold");
    $finish;
    @(posedge clk);
  endtask

  // Single-cell 64-byte packets (five words) on every link at the full link
  // rate, 4.4 cells a cycle in all, against the merge's two data lanes. The
  // link ends honour XOFF, so the receive FIFOs must never overrun.
  task automatic small_cells_test();
    int unsigned start;
    int unsigned offered;
    int unsigned total = 0;
    real accept_rate;
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    use_contexts(0, 0);
    for (int ctx = 0; ctx < NumContexts; ctx += 3) begin
      active.push_back(ctx);
      for (int count = 0; count < 40; count++) add_packet(ctx, 64);
      total += 40;
    end
    ready_forced = 1'b1;
    ready_value  = 1'b1;
    paced_words  = 5;
    for (int link = 0; link < NumLinks; link++) begin
      link_xoff[link] = 1'b0;
      in_cell[link] = 1'b0;
      via_fifo[link] = 1'b0;
      lost_word[link] = 1'b0;
      move_words[link] = 0;
      link_words[link] = 0;
      for (int slot = 0; slot < RoundTrip; slot++) xoff_history[link][slot] = 1'b0;
    end
    measure_pops = 0;
    measuring = 1'b1;
    paced_on = 1'b1;
    start = cycle;
    while ((paced_cells < total || replays_pending() != 0 || fifo_pending() != 0) &&
           cycle < start + 4 * total)
      @(posedge clk);
    paced_on = 1'b0;
    measuring = 1'b0;
    offered = paced_cells;
    accept_rate = real'(measure_pops) / real'(cycle - start);
    $display("rob_small_cells: %0d cells in %0d cycles, %0.2f cell times and %0.2f merged a cycle",
             offered, cycle - start, real'(cell_times) / real'(cycle - start), accept_rate);
    $display("rob_small_cells: XOFF raised %0d times, at most %0d words waiting in a FIFO of %0d",
             xoff_raised, peak_waiting, FifoWords);
    if (overruns != 0)
      $display(
          "rob_small_cells: %0d overruns, the first %0d cycles after the start",
          overruns,
          first_overrun - start
      );
    for (int link = 0; link < NumLinks; link++) begin
      if (overrun_links[link] != 0)
        $display("rob_small_cells: link %0d overran %0d times", link, overrun_links[link]);
    end
    wait_idle(60000);
    check_counts("small cells at the link rate");
    if (overruns != 0) fail($sformatf("%0d overruns for %0d cells", overruns, offered));
    $display("PASS rob_small_cells");
    $finish;
    @(posedge clk);
  endtask

  // Timeout burst
  // Sixteen contexts each lose the first cell of a 39-cell packet and time
  // out in one sweep pass, so every drop slot is taken while more timeouts
  // wait.
  int unsigned drops_peak = 0;

  always @(posedge clk) begin
    if (u_dut.u_control.drops_q > drops_peak) drops_peak = u_dut.u_control.drops_q;
  end

  task automatic drop_burst_test();
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    timeout_cycles = 700;
    regs.reorder_timeout = 24'(timeout_cycles);
    use_contexts(0, 16);
    for (int round = 0; round < 2; round++) begin
      foreach (active[index]) begin
        Packet lost;
        take_packet(active[index], 9216, lost);
        contexts[active[index]].paused = 1'b1;
        for (int position = 1; position < lost.cells.size(); position++) begin
          push_cell(lost.cells[position], random_below(NumLinks));
        end
      end
      wait_idle(20000);
      // The drop jobs free their cells after the model is done with them
      for (int waited = 0; waited < 5000 && u_dut.free_count != BufCells; waited++) begin
        @(posedge clk);
      end
      repeat (50) @(posedge clk);
      check_counts($sformatf("timeout burst %0d", round));
    end
    $display("rob_drop_burst: %0d timeouts, at most %0d drop jobs outstanding", counted_timeout,
             drops_peak);
    if (drops_peak < 4) fail($sformatf("only %0d drop jobs were ever outstanding", drops_peak));
    $display("PASS rob_drop_burst");
    $finish;
    @(posedge clk);
  endtask

  // Release order of held packets
  // Reassembly holds off behind a long packet while four contexts of four
  // banks start waiting 150 cycles apart, four other contexts get whole
  // packets, and the late cells then arrive youngest wait first. The held
  // packets must leave oldest wait first and before the others. The contexts
  // are chosen by the unit's own bank mapping, because the order within one
  // bank is that of readiness.
  localparam int unsigned SpecHeldAge = 640;
  localparam int unsigned HeldContexts = 4;
  localparam int unsigned WaitSpacing = 150;

  task automatic held_order_test();
    int held_ctx[$];
    int ordinary_ctx[$];
    int unsigned wait_start[int];
    int unsigned completed[int];
    int expected[$];
    logic [aln_rob_pkg::RowBanks-1:0] banks_used;
    Packet decoy;
    Packet held_packet[HeldContexts];
    int decoy_ctx;
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);

    // Contexts of distinct banks, for the held and the ordinary packets
    banks_used = '0;
    for (int ctx = 3 * NumClasses; ctx < NumContexts && held_ctx.size() < HeldContexts; ctx++) begin
      aln_rob_pkg::rob_bank_t bank = aln_rob_pkg::bank_of(aln_ctx_index_t'(ctx));
      if (!banks_used[bank]) begin
        banks_used[bank] = 1'b1;
        held_ctx.push_back(ctx);
      end
    end
    banks_used = '0;
    for (
        int ctx = 9 * NumClasses; ctx < NumContexts && ordinary_ctx.size() < HeldContexts; ctx++
    ) begin
      aln_rob_pkg::rob_bank_t bank = aln_rob_pkg::bank_of(aln_ctx_index_t'(ctx));
      if (!banks_used[bank]) begin
        banks_used[bank] = 1'b1;
        ordinary_ctx.push_back(ctx);
      end
    end
    decoy_ctx = 15 * NumClasses;
    use_contexts(0, NumContexts);

    // A long packet takes the release engine and stalls behind reassembly
    ready_forced = 1'b1;
    ready_value  = 1'b0;
    release_log.delete();
    take_packet(decoy_ctx, 9216, decoy);
    foreach (decoy.cells[index]) push_cell(decoy.cells[index], index % NumLinks);

    // Waits start 150 cycles apart, the oldest first
    for (int index = 0; index < HeldContexts; index++) begin
      take_packet(held_ctx[index], 2 * MaxPayloadBytes, held_packet[index]);
      push_cell(held_packet[index].cells[0], index);
      wait_start[held_ctx[index]] = cycle;
      repeat (WaitSpacing) @(posedge clk);
    end
    repeat (SpecHeldAge + 100) @(posedge clk);

    // Whole packets of contexts that have not waited
    foreach (ordinary_ctx[index]) begin
      Packet packet;
      take_packet(ordinary_ctx[index], 3 * MaxPayloadBytes, packet);
      foreach (packet.cells[position]) push_cell(packet.cells[position], 8 + index);
    end
    repeat (40) @(posedge clk);

    // Late cells, youngest wait first
    for (int index = HeldContexts - 1; index >= 0; index--) begin
      push_cell(held_packet[index].cells[1], 16 + index);
      completed[held_ctx[index]] = cycle;
      repeat (10) @(posedge clk);
    end
    repeat (60) @(posedge clk);
    ready_forced = 1'b0;
    wait_idle(20000);

    // Reference order: the decoy, then every packet that waited SpecHeldAge or
    // more, oldest wait first, then the rest in any order
    expected.push_back(decoy_ctx);
    for (int index = 0; index < HeldContexts; index++) begin
      if (completed[held_ctx[index]] - wait_start[held_ctx[index]] < SpecHeldAge)
        fail($sformatf(
             "context %0d waited only %0d cycles",
             held_ctx[index],
             completed[held_ctx[index]] - wait_start[held_ctx[index]]
             ));
      expected.push_back(held_ctx[index]);
    end
    if (release_log.size() != 1 + 2 * HeldContexts)
      fail($sformatf("%0d packets released, expected %0d", release_log.size(), 1 + 2 * HeldContexts
           ));
    foreach (expected[index]) begin
      if (release_log[index] != expected[index])
        fail($sformatf(
             "packet %0d of the release came from context %0d, expected %0d",
             index,
             release_log[index],
             expected[index]
             ));
    end
    check_counts("held order");
    $display(
        "rob_held_order: contexts %0d %0d %0d %0d released in order of their waits ahead of %0d others",
        held_ctx[0], held_ctx[1], held_ctx[2], held_ctx[3], HeldContexts);
    $display("PASS rob_held_order");
    $finish;
    @(posedge clk);
  endtask

  // Every cell of the buffer in use
  // Reassembly holds off while exactly BufCells single-cell packets arrive, as
  // credit allows. Victim contexts get their second packet in before the last
  // fillers and their first one after them, so the buffer is at its last cells
  // when the packet at E comes. A cell that cannot get in holds its context
  // without a whole packet at E until it times out.
  localparam int unsigned Victims = 16;
  localparam int unsigned LateFillers = 64;
  localparam int unsigned FillerContexts = 32;
  localparam int unsigned LateGap = 8;

  task automatic push_in_order(Cell items[$], int unsigned gap);
    foreach (items[index]) begin
      push_cell(items[index], random_below(NumLinks));
      if (gap != 0) repeat (gap) @(posedge clk);
      else if (index % 2 == 1) @(posedge clk);
    end
  endtask

  function automatic logic links_empty();
    for (int link = 0; link < NumLinks; link++) if (link_queue[link].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic full_buffer_test();
    int victims[$];
    int fillers[$];
    Cell early[$];
    Cell late[$];
    Cell second_packets[$];
    Cell first_packets[$];
    int unsigned filler_cells = BufCells - 2 * Victims;
    int unsigned start;
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    timeout_cycles = 1500;
    regs.reorder_timeout = 24'(timeout_cycles);
    for (int index = 0; index < FillerContexts + Victims; index++) begin
      int ctx = (index * 13) % NumContexts;
      if (index < FillerContexts) fillers.push_back(ctx);
      else victims.push_back(ctx);
    end
    active.delete();
    foreach (fillers[index]) active.push_back(fillers[index]);
    foreach (victims[index]) active.push_back(victims[index]);
    for (int unsigned count = 0; count < filler_cells; count++) begin
      Packet packet;
      take_packet(fillers[count%FillerContexts], 64, packet);
      if (count < filler_cells - LateFillers) early.push_back(packet.cells[0]);
      else late.push_back(packet.cells[0]);
    end
    foreach (victims[index]) begin
      Packet first;
      Packet second;
      take_packet(victims[index], 64, first);
      take_packet(victims[index], 64, second);
      first_packets.push_back(first.cells[0]);
      second_packets.push_back(second.cells[0]);
    end
    ready_forced = 1'b1;
    ready_value = 1'b0;
    min_free = BufCells;
    start = cycle;
    // The last cells come one at a time, so that no pick is in flight when
    // the last bank runs short
    push_in_order(early, 0);
    push_in_order(second_packets, 0);
    push_in_order(late, LateGap);
    push_in_order(first_packets, LateGap);
    while (!links_empty() && cycle < start + 4 * BufCells) @(posedge clk);
    if (!links_empty())
      fail($sformatf("buffer full at %0d free cells with cells still on the links", min_free));
    $display("rob_full_buffer: %0d cells in after %0d cycles, %0d cells free at the lowest",
             BufCells, cycle - start, min_free);

    // Whole packets wait at every E, so no timer may run out
    repeat (2 * timeout_cycles + SweepPeriod) @(posedge clk);
    if (counted_timeout != 0) fail($sformatf("%0d timeouts with the buffer full", counted_timeout));
    ready_forced = 1'b0;
    wait_idle(60000);
    check_counts("every buffer cell in use");
    $display("PASS rob_full_buffer");
    $finish;
    @(posedge clk);
  endtask

  // Owner request outlasting its version
  // Reassembly holds a long release, so the drop jobs of four timeouts fill
  // every drop slot. A fifth context then times out with its packet at E short
  // of one cell, and that cell and 63 single-cell packets arrive one at a time,
  // 64 changes of its word that bring the 6-bit version back to the value the
  // timeout was decided on. The packet at E is whole by then and must leave.
  localparam int unsigned WrapBlockers = 4;
  localparam int unsigned WrapFollowers = 63;
  localparam int unsigned WrapGap = 8;
  int wrap_bank = -1;
  int unsigned wrap_wait_cycles = 0;

  always @(posedge clk) begin
    if (wrap_bank >= 0 && u_dut.u_control.owner_valid[wrap_bank] &&
        u_dut.u_control.drops_q == 3'(WrapBlockers))
      wrap_wait_cycles++;
  end

  task automatic owner_wrap_test();
    int holder = (2 * NumClasses + 1) % NumContexts;
    int victim = (6 * NumClasses + 4) % NumContexts;
    int blockers[$];
    Packet held;
    Packet short_packet;
    Cell followers[$];
    int timeouts_before;
    int unsigned start;
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    timeout_cycles = 700;
    regs.reorder_timeout = 24'(timeout_cycles);
    for (int index = 0; index < WrapBlockers; index++) begin
      blockers.push_back(((10 + index) * NumClasses + index) % NumContexts);
    end
    timeouts_strict = 1'b1;
    use_contexts(holder, 1);
    foreach (blockers[index]) active.push_back(blockers[index]);
    active.push_back(victim);

    // Release held in reassembly
    ready_forced = 1'b1;
    ready_value  = 1'b0;
    take_packet(holder, 30 * MaxPayloadBytes, held);
    foreach (held.cells[index]) push_cell(held.cells[index], index % NumLinks);
    repeat (200) @(posedge clk);

    // Four timeouts, each leaving a drop job behind the release
    timeouts_before = expected_timeout;
    foreach (blockers[index]) begin
      Packet lost;
      take_packet(blockers[index], 3 * MaxPayloadBytes, lost);
      contexts[blockers[index]].paused = 1'b1;
      push_cell(lost.cells[1], 2 * index);
      push_cell(lost.cells[2], 2 * index + 1);
    end
    start = cycle;
    while (expected_timeout < timeouts_before + WrapBlockers) begin
      @(posedge clk);
      if (cycle > start + 2 * timeout_cycles + 4 * SweepPeriod)
        fail("the blocking contexts did not time out");
    end

    // Victim times out and waits for a drop slot
    take_packet(victim, 3 * MaxPayloadBytes, short_packet);
    for (int count = 0; count < WrapFollowers; count++) begin
      Packet single;
      take_packet(victim, 64, single);
      followers.push_back(single.cells[0]);
    end
    wrap_bank = int'(aln_rob_pkg::bank_of(aln_ctx_index_t'(victim)));
    push_cell(short_packet.cells[0], 0);
    push_cell(short_packet.cells[2], 1);
    repeat (timeout_cycles + 2 * SweepPeriod + 100) @(posedge clk);
    if (wrap_wait_cycles == 0) fail("no owner request waited with every drop slot taken");

    // The missing cell and the followers, one change of the word each
    push_cell(short_packet.cells[1], 2);
    repeat (WrapGap) @(posedge clk);
    foreach (followers[index]) begin
      push_cell(followers[index], (index + 3) % NumLinks);
      repeat (WrapGap) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    wrap_bank = -1;
    ready_forced = 1'b0;
    wait_idle(60000);
    check_counts("owner request through a version wrap");
    $display(
        "rob_owner_wrap: owner request of context %0d waited %0d cycles with %0d drop slots taken",
        victim, wrap_wait_cycles, WrapBlockers);
    $display("PASS rob_owner_wrap");
    $finish;
    @(posedge clk);
  endtask

  // Merge rate
  // Short packets of many contexts keep the dispatcher busy with release
  // updates, so the picks meet bank blocks, while the fed links hold two or
  // more cells. The floors are the lowest rates this test measured on the
  // merge that still took the bank blocks straight from the dispatcher, over
  // the default traffic seed and the seeds 1234abcd, 5eed0002 and 5eed0003,
  // so registering the blocks may cost no rate.
  localparam int unsigned RateCycles = 10000;
  logic rate_on = 1'b0;
  int unsigned rate_cycles = 0;
  int unsigned rate_offered = 0;
  int unsigned rate_taken = 0;
  int unsigned rate_urgent_cycles = 0;
  int unsigned rate_blocked_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && rate_on) begin
      int urgent_links;
      urgent_links = 0;
      rate_cycles++;
      for (int link = 0; link < NumLinks; link++) begin
        aln_cell_hdr_t header;
        logic data_head;
        header = aln_cell_hdr_t'(rx_cells[link].data[0][HeaderBits-1:0]);
        data_head = rx_cells[link].valid && header.unit == UnitData;
        if (data_head) rate_offered++;
        if (data_head && rx_pop[link]) rate_taken++;
        if (rx_cells[link].valid && rx_cells[link].second) urgent_links++;
      end
      if (urgent_links >= 2) rate_urgent_cycles++;
      if (u_dut.bank_block != '0) rate_blocked_cycles++;
    end
  end

  logic rate_refill = 1'b0;

  task automatic rate_feed(int unsigned first_link, int unsigned deep_links,
                           int unsigned shallow_links);
    for (int link = first_link; link < first_link + deep_links + shallow_links; link++) begin
      int unsigned depth = link < first_link + deep_links ? LinkQueueDepth : 1;
      for (int tries = 0; tries < 4 && link_queue[link].size() < depth; tries++) begin
        int ctx = active[random_below(active.size())];
        if (rate_refill && contexts[ctx].backlog.size() < 2)
          add_packet(ctx, 64 + random_below(657));
        send_from(ctx, link);
      end
    end
  endtask

  task automatic rate_phase(string name, int unsigned deep_links, int unsigned shallow_links,
                            real floor);
    real  taken_rate;
    real  offered_rate;
    real  urgent_share;
    real  blocked_share;
    logic backlog_left;
    rate_refill = 1'b1;
    repeat (300) begin
      @(posedge clk);
      rate_feed(0, deep_links, shallow_links);
    end
    rate_cycles = 0;
    rate_offered = 0;
    rate_taken = 0;
    rate_urgent_cycles = 0;
    rate_blocked_cycles = 0;
    min_free = BufCells;
    rate_on = 1'b1;
    repeat (RateCycles) begin
      @(posedge clk);
      rate_feed(0, deep_links, shallow_links);
    end
    rate_on = 1'b0;
    taken_rate = real'(rate_taken) / real'(rate_cycles);
    offered_rate = real'(rate_offered) / real'(rate_cycles);
    urgent_share = real'(rate_urgent_cycles) / real'(rate_cycles);
    blocked_share = real'(rate_blocked_cycles) / real'(rate_cycles);
    $display(
        "rob_merge_rate: %s, %0.4f data cells taken a cycle, %0.2f heads offered, %0.1f%% of cycles with a bank block, %0.1f%% with two or more links urgent, %0d buffer cells free at the lowest",
        name, taken_rate, offered_rate, 100.0 * blocked_share, 100.0 * urgent_share, min_free);
    // A sweep over seeds by hand reports without the floors
    if ($test$plusargs("no_floor")) floor = 0.0;
    if (blocked_share < 0.3 || urgent_share < 0.9)
      fail($sformatf("%s: too few bank blocks or urgent links to measure", name));
    if (taken_rate < floor - 0.0001)
      fail($sformatf("%s: %0.4f data cells taken a cycle, floor %0.4f", name, taken_rate, floor));
    rate_refill = 1'b0;
    do begin
      @(posedge clk);
      rate_feed(0, deep_links, shallow_links);
      backlog_left = 1'b0;
      foreach (active[index]) if (contexts[active[index]].backlog.size() != 0) backlog_left = 1'b1;
    end while (backlog_left);
    wait_idle(60000);
    check_counts(name);
  endtask

  task automatic merge_rate_test();
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    ready_forced = 1'b1;
    ready_value = 1'b1;
    junk_percent = 0;
    duplicate_percent = 0;
    random_phase_setup(0, 64, 1'b1);
    rate_phase("every link deep", NumLinks, 0, 1.9185);
    rate_phase("six links deep", 6, 0, 1.7777);
    rate_phase("three links deep", 3, 0, 0.9646);
    rate_phase("two links deep, 22 shallow", 2, NumLinks - 2, 1.9243);

    // Two context banks take every cell, so each pick depends on the blocks
    active.delete();
    for (int ctx = 0; ctx < NumContexts && active.size() < 32; ctx++) begin
      if (aln_rob_pkg::bank_of(aln_ctx_index_t'(ctx)) < 2) active.push_back(ctx);
    end
    rate_phase("every link deep, two context banks", NumLinks, 0, 1.5337);
    rate_phase("two links deep, 22 shallow, two context banks", 2, NumLinks - 2, 1.5541);
    $display("PASS rob_merge_rate");
    $finish;
    @(posedge clk);
  endtask

  int unsigned init_cycle_count = 0;

  initial begin
    regs = '0;
    regs.window_cells = 9'(Window);
    regs.reorder_timeout = 24'(timeout_cycles);
    rx_cells = '0;
    release_ready = 1'b0;
    session_open = '0;
    credit_ready = 1'b1;
    voq_state_ready = 1'b1;
    reach_ready = 1'b1;
    for (int link = 0; link < NumLinks; link++) shown_id[link] = -1;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      contexts[ctx] = new();
      contexts[ctx].ctx = ctx;
      contexts[ctx].next_seq = 0;
      contexts[ctx].known_point = 0;
      contexts[ctx].point = 0;
      contexts[ctx].paused = 1'b0;
      contexts[ctx].stopping = 1'b0;
      contexts[ctx].awaiting_timeout = 1'b0;
      contexts[ctx].discarding = 1'b0;
      contexts[ctx].in_flight = 0;
    end
    for (int card = 0; card < NumCards; card++) begin
      session_of[card] = '0;
      opened_of[card]  = 1'b0;
    end
    void'($value$plusargs("trace=%d", trace_ctx));
    // Another traffic seed, for sweeps by hand
    void'($value$plusargs("seed=%h", random_state));
    show_phases = $test$plusargs("phases");
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(posedge clk);
      if (cycle > 400) fail("initialization took too long");
    end

    if ($test$plusargs("link_hold")) begin
      test_name = "rob_link_hold";
      link_hold_test();
    end

    if ($test$plusargs("small_cells")) begin
      test_name = "rob_small_cells";
      small_cells_test();
    end

    if ($test$plusargs("drop_burst")) begin
      test_name = "rob_drop_burst";
      drop_burst_test();
    end

    if ($test$plusargs("merge_rate")) begin
      test_name = "rob_merge_rate";
      merge_rate_test();
    end

    if ($test$plusargs("owner_wrap")) begin
      test_name = "rob_owner_wrap";
      owner_wrap_test();
    end

    if ($test$plusargs("held_order")) begin
      test_name = "rob_held_order";
      held_order_test();
    end

    if ($test$plusargs("full_buffer")) begin
      test_name = "rob_full_buffer";
      full_buffer_test();
    end

    // Sources without a session
    before_open_phase();
    check_counts("before any session");

    // Sessions for every card
    for (int card = 0; card < NumCards; card++) begin
      open_session(card, aln_session_t'(1 + random_below(15)));
    end
    session_open <= '0;
    wait_flushes(6000);
    $display("rob_reorder: sessions open at cycle %0d", cycle);

    // Random order, duplicates and junk, with some cells damaged in the buffer
    ecc_per_mille   = 20;
    control_percent = 4;
    preload_near_wrap(6);
    random_phase_setup(12, 48, 1'b0);
    traffic_on = 1'b1;
    wait_idle(60000);
    traffic_on = 1'b0;
    ecc_per_mille = 0;
    foreach (wrapped_contexts[index]) begin
      if (contexts[wrapped_contexts[index]].point > SeqSpace / 2)
        fail($sformatf("context %0d never crossed the sequence wrap", wrapped_contexts[index]));
    end
    check_counts("random traffic");
    if (counted_uncorrectable != expected_uncorrectable || counted_corrected != expected_corrected)
      fail($sformatf(
           "ecc counts %0d/%0d uncorrectable, %0d/%0d corrected",
           counted_uncorrectable,
           expected_uncorrectable,
           counted_corrected,
           expected_corrected
           ));
    $display(
        "rob_reorder: random traffic, %0d packets, %0d cells, %0d and %0d ECC errors, %0d control cells",
        packets_released, cells_released, expected_uncorrectable, expected_corrected,
        controls_delivered);

    same_context_phase();
    check_counts("same context on every link");
    release_offset_phase();
    check_counts("completion at every release offset");

    // Lost cells and timeouts
    loss_per_mille = 8;
    random_phase(10, 32);
    loss_per_mille = 0;
    check_counts("losses");
    timeout_race_phase();
    check_counts("timeout race");
    late_tail_phase();
    check_counts("late tail after a timeout");
    $display("rob_reorder: %0d timeouts", counted_timeout);

    flush_phase(11 % NumCards, 1'b0);
    flush_phase(13 % NumCards, 1'b1);
    check_counts("session flush");
    session_race_phase();
    pressure_phase();
    check_counts("buffer pressure");
    // The reduced build holds too few cells to keep two a cycle flowing
    if (BufCells >= 4096) begin
      throughput_phase();
      check_counts("throughput");
    end
    check_seen_drained();
    reset_phase();
    check_counts("after a reset in mid-traffic");
    $display("rob_reorder: reset in mid-traffic, %0d packets after it", packets_released);

    $display("PASS rob_reorder");
    $finish;
    @(posedge clk);
  end

endmodule
