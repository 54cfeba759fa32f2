// aln_csched unit testbench. The test is chosen with +test=NAME.
module tb_aln_csched;
  import aln_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned Rows = NumPorts * NumClasses;
  localparam int unsigned EntriesPerVoqCell = VoqStateEntriesPerCell;
  localparam int unsigned CountModulus = 1 << QuantaBits;
  localparam int unsigned MaxPool = (1 << 24) - 1;
  localparam int unsigned MaxRate = 16'hFFFF;
  localparam int unsigned Candidates = 16;

  // Latencies the checks allow. Entry to grant covers the input FIFO, the
  // unpacking and the flow pipeline with some queueing, and a credit cell is
  // built within a few cycles once its source is chosen.
  localparam int unsigned EntryToGrantCycles = 40;
  localparam int unsigned BuildCycles = 70;

  logic clk = 1'b0;
  logic setup_done = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 200000;
  string test_name;

  aln_regs_t regs;
  logic voq_state_valid = 1'b0;
  logic voq_state_ready;
  aln_cell_t voq_state_cell = '0;
  aln_rob_window_t window = '0;
  aln_pool_release_t pool_release = '0;
  aln_pool_release_t pool_drop = '0;
  aln_rob_seen_t seen = '0;
  aln_seen_query_t seen_query;
  aln_session_open_t session_open;
  logic credit_valid;
  logic credit_ready = 1'b1;
  aln_cell_t credit_cell;
  aln_card_mask_t src_reachable = '1;
  logic init_done;
  aln_csched_events_t events;
  aln_csched_detail_t detail;

  aln_csched u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .regs_i           (regs),
      .voq_state_valid_i(voq_state_valid),
      .voq_state_ready_o(voq_state_ready),
      .voq_state_cell_i (voq_state_cell),
      .window_i         (window),
      .pool_release_i   (pool_release),
      .pool_drop_i      (pool_drop),
      .seen_i           (seen),
      .seen_query_o     (seen_query),
      .session_open_o   (session_open),
      .credit_valid_o   (credit_valid),
      .credit_ready_i   (credit_ready),
      .credit_cell_o    (credit_cell),
      .src_reachable_i  (src_reachable),
      .init_done_o      (init_done),
      .events_o         (events),
      .detail_o         (detail)
  );

  initial forever #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    exit(1);
  endfunction

  // Random source with named seeds
  logic [31:0] random_state;

  function automatic logic [31:0] seed_of(input string name);
    logic [31:0] seed = 32'h811C_9DC5;
    for (int index = 0; index < name.len(); index++) begin
      seed = (seed ^ 32'(name[index])) * 32'h0100_0193;
    end
    return (seed == '0) ? 32'h1 : seed;
  endfunction

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    return low + (random32() % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return (random32() % 1000) < per_mille;
  endfunction

  // Register defaults from the specification
  function automatic aln_regs_t default_regs();
    aln_regs_t value;
    value = '0;
    value.card_id = 6'd5;
    value.link_enable = '1;
    value.ack_latency = 16'd213;
    value.replay_timeout = 16'd639;
    value.align_interval = 16'd128;
    value.align_loss_cycles = 16'd320;
    value.flow_refresh = 16'd256;
    value.handshake_timeout = 16'd8192;
    value.credit_quantum_log2 = 4'd9;
    value.allowance_cap = 24'd16384;
    value.need_cap = 24'd16384;
    value.level_high_on = 24'd16384;
    value.level_high_off = 24'd8192;
    value.voq_state_pack_timer = 16'd64;
    value.voq_refresh_step = 16'd8;
    value.credit_pack_timer = 16'd32;
    value.credit_refresh = 16'd512;
    value.window_cells = 9'd256;
    value.pool_bytes = 24'd262144;
    value.reorder_timeout = 24'd8192;
    value.reach_age_timeout = 24'd16384;
    value.source_lost_timeout = 24'd65536;
    value.port_rate = 16'd7529;
    value.root_rate = 16'd60235;
    return value;
  endfunction

  function automatic int unsigned quantum();
    return 1 << regs.credit_quantum_log2;
  endfunction

  function automatic logic [23:0] quanta_of(input longint unsigned bytes);
    return 24'((bytes + quantum() - 1) >> regs.credit_quantum_log2);
  endfunction

  // ---------------------------------------------------------------------
  // VOQ-state cells toward the unit
  // ---------------------------------------------------------------------

  typedef aln_voq_state_entry_t entry_list_t[$];

  aln_cell_t cell_queue[$];
  longint unsigned cell_accept_cycle[$];
  int unsigned input_gap_per_mille = 0;
  logic input_accepted = 1'b0;
  int unsigned cells_accepted = 0;

  function automatic aln_cell_t state_cell(input int source, input bit fresh,
                                           input aln_session_t session,
                                           input aln_voq_state_entry_t entries[$]);
    aln_cell_t message;
    aln_cell_hdr_t header;
    aln_voq_state_flags_t flags;
    int unsigned payload;
    message = '0;
    payload = 4 + 16 * entries.size();
    header = '0;
    header.unit = UnitVoqState;
    header.len_words = cell_words(8'(payload));
    header.session = fresh ? '0 : session;
    header.src_card = aln_card_t'(source);
    header.dst_card = regs.card_id;
    header.payload_bytes = 8'(payload);
    flags = '0;
    flags.fresh = fresh;
    flags.num_entries = 8'(entries.size());
    message[0] = {flags, header};
    foreach (entries[index]) message[index+1] = entries[index];
    return message;
  endfunction

  function automatic aln_voq_state_entry_t make_entry(
      input int row, input aln_level_e level, input longint unsigned need, input logic [15:0] stamp,
      input logic [23:0] received, input logic [31:0] returned);
    aln_voq_state_entry_t entry;
    entry = '0;
    entry.port = aln_port_t'(row >> ClassBits);
    entry.tclass = aln_class_t'(row);
    entry.level = level;
    entry.need = aln_bytes_t'(need);
    entry.stamp = stamp;
    entry.received = received;
    entry.returned_bytes = returned;
    return entry;
  endfunction

  always @(posedge clk) begin
    if (voq_state_valid && voq_state_ready) begin
      input_accepted <= 1'b1;
      cells_accepted++;
      cell_accept_cycle.push_back(cycle);
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      voq_state_valid = 1'b0;
      input_accepted  = 1'b0;
    end else begin
      if (input_accepted) begin
        voq_state_valid = 1'b0;
        input_accepted  = 1'b0;
      end
      if (!voq_state_valid && cell_queue.size() != 0 && !chance(input_gap_per_mille)) begin
        voq_state_cell  = cell_queue.pop_front();
        voq_state_valid = 1'b1;
      end
    end
    if (!init_done && voq_state_ready) fail("VOQ-state input ready before the table was cleared");
  end

  task automatic wait_input_idle();
    while (cell_queue.size() != 0 || voq_state_valid) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Credit cells from the unit
  // ---------------------------------------------------------------------

  class CreditCell;
    longint unsigned cycle;
    int source;
    aln_session_t session;
    bit answer;
    bit resend;
    aln_window_entry_t window[NumClasses];
    aln_credit_entry_t entries[$];
  endclass

  CreditCell credit_log[NumCards][$];
  int unsigned credit_ready_per_mille = 1000;
  int unsigned credit_drop_per_mille = 0;
  int unsigned credit_dropped = 0;
  int unsigned credit_cells = 0;
  int unsigned credit_entries = 0;
  aln_session_t opened_session[NumCards];
  bit opened_valid[NumCards];
  bit lost_closed[NumCards];
  bit straggler_ok[NumCards];
  aln_session_t previous_session[NumCards];
  longint unsigned granted_total[NumCards];
  longint unsigned returned_total[NumCards];
  bit model_enabled[NumCards];

  function automatic CreditCell decode_credit(input aln_cell_t message);
    CreditCell decoded;
    aln_cell_hdr_t header;
    aln_ctrl_cell_flags_t flags;
    int unsigned payload;
    int unsigned entry_count;
    decoded = new();
    header = cell_header(message[0]);
    flags = aln_ctrl_cell_flags_t'(message[0][127:96]);
    entry_count = flags.num_entries;
    payload = header.payload_bytes;
    if (header.unit != UnitCredit) fail($sformatf("credit cell of unit %0h", header.unit));
    if (header.src_card != regs.card_id) fail("credit cell with a foreign source card");
    if (32'(header.dst_card) >= NumCards) fail("credit cell for a card out of range");
    if (entry_count > CreditEntriesPerCell) fail($sformatf("%0d credit entries", entry_count));
    if (payload != 20 + 4 * entry_count)
      fail($sformatf("payload %0d for %0d entries", payload, entry_count));
    if (header.len_words != cell_words(header.payload_bytes)) fail("credit cell length");
    if (header.link_seq != '0 || header.sop || header.eop || header.ctx_seq != '0 ||
        header.reserved_b1 != '0 || header.reserved_b5 != '0 || header.reserved_b6 != '0 ||
        header.reserved_b8 != '0 || header.reserved_b10 != '0 || header.dst_port != '0 ||
        header.tclass != '0) begin
      fail("credit cell header field not zero");
    end
    if (flags.reserved != '0 || flags.reserved_flags != '0) fail("credit cell flag bits");
    decoded.resend = flags.resend;
    for (int byte_index = 12 + payload; byte_index < CellBytes; byte_index++) begin
      if (message[byte_index/16][(byte_index%16)*8+:8] != '0) begin
        fail($sformatf("credit cell byte %0d beyond the payload is not zero", byte_index));
      end
    end
    decoded.cycle   = cycle;
    decoded.source  = header.dst_card;
    decoded.session = header.session;
    decoded.answer  = flags.session_answer;
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      decoded.window[tclass] = aln_window_entry_t'(message[1][tclass*16+:16]);
      if (decoded.window[tclass].reserved) fail("window entry reserved bit");
    end
    for (int index = 0; index < entry_count; index++) begin
      aln_credit_entry_t entry;
      entry = aln_credit_entry_t'(message[2+index/4][(index%4)*32+:32]);
      if (entry.reserved || 32'(entry.port) >= NumPorts) fail("credit entry port field");
      decoded.entries.push_back(entry);
    end
    return decoded;
  endfunction

  always @(posedge clk) begin
    if (rst_n && credit_valid && credit_ready) begin
      CreditCell decoded;
      decoded = decode_credit(credit_cell);
      credit_cells++;
      credit_entries += decoded.entries.size();
      // One cell already waiting in the output register may still leave in
      // the old session after a session opens or closes
      if (opened_valid[decoded.source] && !lost_closed[decoded.source] &&
          decoded.session == opened_session[decoded.source]) begin
        straggler_ok[decoded.source] = 1'b0;
      end else if (straggler_ok[decoded.source] &&
                   decoded.session == previous_session[decoded.source]) begin
        straggler_ok[decoded.source] = 1'b0;
      end else begin
        fail($sformatf(
             "credit cell for source %0d in session %0d, open %0d, valid %0d, closed %0d",
             decoded.source,
             decoded.session,
             opened_session[decoded.source],
             opened_valid[decoded.source],
             lost_closed[decoded.source]
             ));
      end
      credit_log[decoded.source].push_back(decoded);
      if (model_enabled[decoded.source] && chance(credit_drop_per_mille)) begin
        credit_dropped++;
      end else if (model_enabled[decoded.source]) begin
        model_credit(decoded);
      end
    end
  end

  always @(negedge clk) credit_ready = chance(credit_ready_per_mille);

  // Session openings toward the reorder unit
  int unsigned session_opens = 0;
  aln_session_open_t open_log[$];
  longint unsigned open_cycle[$];

  always @(posedge clk) begin
    if (rst_n && session_open.valid) begin
      session_opens++;
      open_log.push_back(session_open);
      open_cycle.push_back(cycle);
      straggler_ok[session_open.src_card] = opened_valid[session_open.src_card];
      previous_session[session_open.src_card] = opened_session[session_open.src_card];
      opened_session[session_open.src_card] = session_open.session;
      opened_valid[session_open.src_card] = 1'b1;
      model_session_open(int'(session_open.src_card));
    end
  end

  // Event counters
  int unsigned count_session_opened = 0;
  int unsigned count_stale_state = 0;
  int unsigned count_wrong_session = 0;
  int unsigned count_pool_full = 0;
  int unsigned count_source_lost = 0;
  int unsigned count_credit_issued = 0;
  int unsigned count_credit_returned = 0;
  int unsigned count_audit_repaired = 0;
  int unsigned count_state_dropped = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      count_session_opened += int'(events.session_opened);
      count_stale_state += int'(events.stale_state);
      count_wrong_session += int'(events.wrong_session);
      count_pool_full += int'(events.pool_full);
      count_source_lost += int'(events.source_lost);
      count_credit_issued += int'(events.credit_issued);
      count_credit_returned += int'(events.credit_returned);
      count_audit_repaired += int'(events.audit_repaired);
      count_state_dropped += int'(events.state_dropped);
    end
  end

  // Detail words
  // The word belongs to the lowest error kind firing in its cycle. The last
  // word of each kind is kept for the tests to compare.
  typedef enum int {
    DetailStale,
    DetailWrongSession,
    DetailPoolFull,
    DetailSourceLost,
    DetailStateDropped,
    DetailKinds
  } detail_kind_e;

  aln_credit_detail_t last_detail[DetailKinds];
  int unsigned detail_seen[DetailKinds];

  // A lost source can meet pool refusals of the other sources, which then
  // take the word, so its own word is also taken inside the unit
  aln_credit_detail_t lost_detail;

  always @(posedge clk) begin
    if (rst_n && u_dut.source_lost) lost_detail = u_dut.source_lost_detail;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      detail_kind_e kind;
      kind = DetailKinds;
      if (events.state_dropped) kind = DetailStateDropped;
      if (events.source_lost) kind = DetailSourceLost;
      if (events.pool_full) kind = DetailPoolFull;
      if (events.wrong_session) kind = DetailWrongSession;
      if (events.stale_state) kind = DetailStale;
      if (kind != DetailKinds) begin
        last_detail[kind] = detail.credit;
        detail_seen[kind]++;
        if (detail.credit.reserved_hi != '0 || detail.credit.reserved != '0 ||
            detail.credit.reserved_lo != '0) begin
          fail($sformatf("reserved detail bits set: %08h", detail.credit));
        end
      end else if (detail.credit != '0) begin
        fail($sformatf("detail %08h without an error", detail.credit));
      end
    end
  end

  // Expected detail of a flow event, and of a cell or source event
  function automatic void check_detail(input detail_kind_e kind, input int source,
                                       input aln_session_t session, input int row,
                                       input bit names_flow);
    aln_credit_detail_t expected;
    expected = '0;
    expected.card = aln_card_t'(source);
    expected.session = session;
    if (names_flow) begin
      expected.voq.card   = aln_card_t'(source);
      expected.voq.port   = aln_port_t'(row / NumClasses);
      expected.voq.tclass = aln_class_t'(row % NumClasses);
    end
    if (detail_seen[kind] == 0) fail($sformatf("no detail word of kind %0d", kind));
    if (last_detail[kind] != expected) begin
      fail($sformatf("detail of kind %0d is %08h, expected %08h", kind, last_detail[kind], expected
           ));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Pool releases toward the unit
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    int source;
    int unsigned bytes;
    bit drop;
  } release_t;

  release_t release_queue[$];
  longint tb_share[NumCards];
  int unsigned drop_per_mille = 0;

  function automatic void schedule_release(input int source, input int unsigned bytes,
                                           input int unsigned delay);
    release_t item;
    int position;
    item.due = cycle + delay;
    item.source = source;
    item.bytes = bytes;
    item.drop = chance(drop_per_mille);
    position = release_queue.size();
    while (position > 0 && release_queue[position-1].due > item.due) position--;
    release_queue.insert(position, item);
  endfunction

  function automatic void queue_release(input int source, input int unsigned bytes, input bit drop);
    release_t item;
    item.due = cycle;
    item.source = source;
    item.bytes = bytes;
    item.drop = drop;
    release_queue.push_front(item);
  endfunction

  // A release and a drop can meet in one cycle, also for one source
  always @(negedge clk) begin
    automatic int release_index = -1;
    automatic int drop_index = -1;
    pool_release = '0;
    pool_drop = '0;
    if (rst_n) begin
      for (
          int index = 0; index < release_queue.size() && release_queue[index].due <= cycle; index++
      ) begin
        if (release_queue[index].drop && drop_index < 0) drop_index = index;
        if (!release_queue[index].drop && release_index < 0) release_index = index;
      end
      if (drop_index >= 0) begin
        pool_drop.valid = 1'b1;
        pool_drop.src_card = aln_card_t'(release_queue[drop_index].source);
        pool_drop.bytes = aln_bytes_t'(release_queue[drop_index].bytes);
        tb_share[release_queue[drop_index].source] -= release_queue[drop_index].bytes;
      end
      if (release_index >= 0) begin
        pool_release.valid = 1'b1;
        pool_release.src_card = aln_card_t'(release_queue[release_index].source);
        pool_release.bytes = aln_bytes_t'(release_queue[release_index].bytes);
        tb_share[release_queue[release_index].source] -= release_queue[release_index].bytes;
      end
      if (drop_index > release_index) begin
        release_queue.delete(drop_index);
        if (release_index >= 0) release_queue.delete(release_index);
      end else begin
        if (release_index >= 0) release_queue.delete(release_index);
        if (drop_index >= 0) release_queue.delete(drop_index);
      end
    end
  end

  // Granted bytes seen in credit cells less bytes released can never pass
  // the pool, because the unit grants before we see it and releases after.
  // After a pool reduction the bytes already held may stay above the new
  // size, so the check keeps the larger size until they have come down.
  longint unsigned pool_check_bytes = 0;

  function automatic void check_pool();
    longint total = 0;
    longint unsigned limit;
    foreach (tb_share[source]) total += tb_share[source];
    limit = (pool_check_bytes > regs.pool_bytes) ? pool_check_bytes : regs.pool_bytes;
    if (total > longint'(limit)) begin
      fail($sformatf("%0d bytes granted and not released, pool is %0d", total, limit));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Source model
  // ---------------------------------------------------------------------

  class FlowModel;
    int row;
    int unsigned packets[$];
    longint unsigned depth;
    longint unsigned balance;
    logic [23:0] last_seen;
    logic [31:0] returned;
    logic [15:0] stamp;
    aln_level_e level;
    longint unsigned need_sent;
    aln_level_e level_sent;
    logic [23:0] expected[$];
    int unsigned grants;
    int unsigned delivered;
    longint unsigned last_need_cycle;
  endclass

  FlowModel flows[NumCards][Rows];
  bit source_adopted[NumCards];
  bit source_fresh[NumCards];
  aln_session_t source_session[NumCards];
  aln_voq_state_entry_t pending[NumCards][$];
  longint unsigned pending_since[NumCards];
  int unsigned source_pack_cycles = 16;
  int unsigned release_delay_low = 100;
  int unsigned release_delay_high = 400;
  int unsigned adoptions = 0;
  int unsigned resend_requests = 0;
  int unsigned refused_cells = 0;

  function automatic FlowModel flow_of(input int source, input int row);
    if (flows[source][row] == null) begin
      flows[source][row] = new();
      flows[source][row].row = row;
      flows[source][row].level = LevelEmpty;
      flows[source][row].level_sent = LevelEmpty;
    end
    return flows[source][row];
  endfunction

  function automatic longint unsigned flow_need(input FlowModel flow);
    longint unsigned head;
    longint unsigned backlog;
    longint unsigned wanted;
    head = (flow.packets.size() != 0) ? flow.packets[0] : 0;
    backlog = (flow.depth < regs.need_cap) ? flow.depth : regs.need_cap;
    wanted = (head > backlog) ? head : backlog;
    return (wanted > flow.balance) ? wanted - flow.balance : 0;
  endfunction

  // Entry for a changed flow, queued for the source's next cell
  function automatic void flow_update(input int source, input FlowModel flow, input bit forced);
    longint unsigned need;
    aln_level_e level;
    need = flow_need(flow);
    if (flow.depth == 0) level = LevelEmpty;
    else if (flow.depth >= regs.level_high_on) level = LevelHigh;
    else if (flow.level == LevelHigh && flow.depth >= regs.level_high_off) level = LevelHigh;
    else level = LevelLow;
    flow.level = level;
    if (!forced && need == flow.need_sent && level == flow.level_sent) return;
    flow.need_sent  = need;
    flow.level_sent = level;
    flow.stamp++;
    if (need != 0 && flow.last_need_cycle == 0) flow.last_need_cycle = cycle;
    if (need == 0) flow.last_need_cycle = 0;
    flow.expected.push_back(flow.last_seen + quanta_of(need));
    if (flow.expected.size() > Candidates) void'(flow.expected.pop_front());
    if (pending[source].size() == 0) pending_since[source] = cycle;
    pending[source].push_back(make_entry(
                              flow.row, level, need, flow.stamp, flow.last_seen, flow.returned));
  endfunction

  function automatic void flow_return(input int source, input FlowModel flow);
    returned_total[source] += flow.balance;
    flow.returned += 32'(flow.balance);
    tb_share[source] -= longint'(flow.balance);
    flow.balance = 0;
  endfunction

  // Dequeue against credit, then return what cannot be used
  function automatic void flow_dequeue(input int source, input FlowModel flow);
    bit sent = 1'b0;
    while (flow.packets.size() != 0 && flow.packets[0] <= flow.balance) begin
      int unsigned bytes;
      bytes = flow.packets.pop_front();
      flow.depth -= bytes;
      flow.balance -= bytes;
      flow.delivered++;
      schedule_release(source, bytes, random_range(release_delay_low, release_delay_high));
      sent = 1'b1;
    end
    if (flow.depth == 0 || (sent && flow.packets[0] > flow.balance)) flow_return(source, flow);
  endfunction

  function automatic void flow_enqueue(input int source, input int row, input int unsigned bytes);
    FlowModel flow;
    flow = flow_of(source, row);
    flow.packets.push_back(bytes);
    flow.depth += bytes;
    if (source_adopted[source] || source_fresh[source]) flow_update(source, flow, 1'b0);
  endfunction

  // A credit cell at the source: session rules, then every newer count
  function automatic void model_credit(input CreditCell message);
    int source;
    aln_session_t ahead;
    FlowModel first;
    source = message.source;
    ahead  = message.session - source_session[source];
    if (source_adopted[source] && message.session == source_session[source]) begin
      // applied below
    end else if ((source_adopted[source] && ahead >= 1 && ahead <= 7) ||
                 (source_fresh[source] && message.answer)) begin
      adoptions++;
      source_adopted[source] = 1'b1;
      source_fresh[source]   = 1'b0;
      source_session[source] = message.session;
      pending[source].delete();
      for (int row = 0; row < Rows; row++) begin
        if (flows[source][row] != null) begin
          flows[source][row].balance   = 0;
          flows[source][row].last_seen = '0;
          flows[source][row].returned  = '0;
        end
      end
      for (int row = 0; row < Rows; row++) begin
        if (flows[source][row] != null) flow_update(source, flows[source][row], 1'b1);
      end
      // With no flow at all, one empty entry still carries the session
      if (pending[source].size() == 0) begin
        first = flow_of(source, 0);
        first.stamp++;
        pending_since[source] = cycle;
        pending[source].push_back(make_entry(0, LevelEmpty, 0, first.stamp, '0, '0));
      end
    end else begin
      refused_cells++;
      return;
    end

    // A resend request brings the state of every backlogged VOQ again
    if (message.resend) begin
      resend_requests++;
      for (int row = 0; row < Rows; row++) begin
        if (flows[source][row] != null && flows[source][row].depth != 0) begin
          flow_update(source, flows[source][row], 1'b1);
        end
      end
    end

    foreach (message.entries[index]) begin
      FlowModel flow;
      logic [23:0] delta;
      bit expected;
      int row;
      row = (int'(message.entries[index].port) << ClassBits) | int'(message.entries[index].tclass);
      flow = flow_of(source, row);
      delta = message.entries[index].granted - flow.last_seen;
      if (delta == '0 || delta[23]) continue;
      expected = 1'b0;
      foreach (flow.expected[position]) begin
        if (flow.expected[position] == message.entries[index].granted) expected = 1'b1;
      end
      if (!expected) begin
        foreach (flow.expected[position]) $display("  expected %0d", flow.expected[position]);
        $display("  last seen %0d adopted %0d fresh %0d", flow.last_seen, source_adopted[source],
                 source_fresh[source]);
        fail($sformatf(
             "source %0d row %0d granted up to %0d, no entry sent asks for that",
             source,
             row,
             message.entries[index].granted
             ));
      end
      flow.grants++;
      flow.last_seen = message.entries[index].granted;
      flow.balance += longint'(delta) << regs.credit_quantum_log2;
      tb_share[source] += longint'(delta) << regs.credit_quantum_log2;
      granted_total[source] += longint'(delta) << regs.credit_quantum_log2;
      check_pool();

      // The need drops with the credit before the dequeue, as at the VOQ unit
      flow_update(source, flow, 1'b0);
      flow_dequeue(source, flow);
      flow_update(source, flow, 1'b0);
    end
  endfunction

  // A new session at the unit ends everything of the old one for the pool
  function automatic void model_session_open(input int source);
    for (int index = release_queue.size() - 1; index >= 0; index--) begin
      if (release_queue[index].source == source) release_queue.delete(index);
    end
    tb_share[source] = 0;
  endfunction

  // Sources pack their entries like the VOQ unit does
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      for (int source = 0; source < NumCards; source++) begin
        if (model_enabled[source] && pending[source].size() != 0 &&
            (pending[source].size() >= EntriesPerVoqCell ||
             cycle - pending_since[source] >= source_pack_cycles)) begin
          automatic aln_voq_state_entry_t entries[$];
          while (entries.size() < EntriesPerVoqCell && pending[source].size() != 0) begin
            entries.push_back(pending[source].pop_front());
          end
          pending_since[source] = cycle;
          cell_queue.push_back(state_cell(
                               source, source_fresh[source], source_session[source], entries));
        end
      end
    end
  end

  function automatic void model_start_source(input int source);
    model_enabled[source]  = 1'b1;
    source_fresh[source]   = 1'b1;
    source_adopted[source] = 1'b0;
    source_session[source] = '0;
    pending_since[source]  = cycle;
    cell_queue.push_back(state_cell(source, 1'b1, '0, pending[source]));
    pending[source].delete();
  endfunction

  // Every flow of the enabled sources has sent all its packets, and every
  // byte granted has come back
  task automatic wait_model_drained(input longint unsigned limit);
    longint unsigned start;
    bit busy;
    start = cycle;
    do begin
      repeat (64) @(negedge clk);
      busy = release_queue.size() != 0 || cell_queue.size() != 0;
      for (int source = 0; source < NumCards; source++) begin
        if (!model_enabled[source]) continue;
        if (pending[source].size() != 0) busy = 1'b1;
        for (int row = 0; row < Rows; row++) begin
          if (flows[source][row] != null && flows[source][row].depth != 0) busy = 1'b1;
        end
      end
      if (cycle - start > limit) begin
        report_stuck_flows();
        fail("packets still waiting for credit");
      end
    end while (busy);
  endtask

  function automatic void report_stuck_flows();
    for (int source = 0; source < NumCards; source++) begin
      if (!model_enabled[source]) continue;
      for (int row = 0; row < Rows; row++) begin
        if (flows[source][row] != null && flows[source][row].depth != 0) begin
          $display("  source %0d row %0d: depth %0d balance %0d need %0d seen %0d", source, row,
                   flows[source][row].depth, flows[source][row].balance, flow_need(
                   flows[source][row]), flows[source][row].last_seen);
        end
      end
    end
  endfunction

  // With nothing granted and unreleased, the unit's pool room must be the
  // whole pool again
  task automatic check_shares_zero();
    foreach (tb_share[source]) begin
      if (tb_share[source] != 0) begin
        fail($sformatf("source %0d still holds %0d granted bytes", source, tb_share[source]));
      end
    end
    repeat (50) @(negedge clk);
    if (u_dut.u_pool.room_o != regs.pool_bytes) begin
      fail($sformatf(
           "pool room %0d after everything was released, pool is %0d",
           u_dut.u_pool.room_o,
           regs.pool_bytes
           ));
    end
  endtask

  // ---------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------

  task automatic reset_dut();
    rst_n = 1'b0;
    cell_queue.delete();
    release_queue.delete();
    repeat (3) @(negedge clk);
    if (voq_state_ready !== 1'b0 || credit_valid !== 1'b0 || session_open.valid !== 1'b0) begin
      fail("outputs active in reset");
    end
    for (int source = 0; source < NumCards; source++) begin
      opened_valid[source] = 1'b0;
      lost_closed[source] = 1'b0;
      straggler_ok[source] = 1'b0;
      tb_share[source] = 0;
    end
    rst_n = 1'b1;
    #1;
    if (voq_state_ready !== 1'b0) fail("VOQ-state input ready in the first cycle after reset");
    while (!init_done) @(negedge clk);
  endtask

  // Raw credit cells of one source, in arrival order
  task automatic next_credit(input int source, input longint unsigned limit,
                             output CreditCell message);
    longint unsigned start;
    start = cycle;
    while (credit_log[source].size() == 0) begin
      @(negedge clk);
      if (cycle - start > limit) fail($sformatf("no credit cell for source %0d", source));
    end
    message = credit_log[source].pop_front();
  endtask

  // Every known source gets a cell each refresh interval, so only cells
  // with credit entries count as unexpected here
  task automatic expect_no_credit(input int source, input longint unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      while (credit_log[source].size() != 0 && credit_log[source][0].entries.size() == 0) begin
        void'(credit_log[source].pop_front());
      end
      if (credit_log[source].size() != 0) begin
        fail($sformatf("unexpected credit entry for source %0d", source));
      end
    end
  endtask

  task automatic expect_silence(input int source, input longint unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (credit_log[source].size() != 0) begin
        fail($sformatf("unexpected credit cell for source %0d", source));
      end
    end
  endtask

  // Next cell with credit entries, refresh cells are passed over
  task automatic next_grant(input int source, input longint unsigned limit,
                            output CreditCell message);
    longint unsigned start;
    start = cycle;
    forever begin
      while (credit_log[source].size() == 0) begin
        @(negedge clk);
        if (cycle - start > limit) fail($sformatf("no credit entry for source %0d", source));
      end
      message = credit_log[source].pop_front();
      if (message.entries.size() != 0) break;
    end
  endtask

  function automatic logic [23:0] granted_for(input CreditCell message, input int row,
                                              input bit found);
    foreach (message.entries[index]) begin
      if (((int'(message.entries[index].port) << ClassBits) | int'(message.entries[index].tclass)) == row)
        return message.entries[index].granted;
    end
    if (found) fail($sformatf("credit cell without an entry for row %0d", row));
    return '0;
  endfunction

  // Opens a session for a raw source and syncs it, returns the session
  task automatic raw_sync(input int source, output aln_session_t session);
    CreditCell message;
    aln_voq_state_entry_t none[$];
    cell_queue.push_back(state_cell(source, 1'b1, '0, none));
    next_credit(source, 2000, message);
    if (!message.answer || message.entries.size() != 0) fail("announcement of a fresh source");
    session = message.session;
    cell_queue.push_back(state_cell(source, 1'b0, session, none));
    wait_input_idle();

    // The new session clears every flow of the source first
    repeat (Rows + 40) @(negedge clk);
  endtask

  task automatic send_entries(input int source, input bit fresh, input aln_session_t session,
                              input aln_voq_state_entry_t entries[$]);
    cell_queue.push_back(state_cell(source, fresh, session, entries));
  endtask

  function automatic entry_list_t one(input aln_voq_state_entry_t entry);
    entry_list_t list;
    list.push_back(entry);
    return list;
  endfunction

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Random traffic with a pool that never limits: every grant must be the
  // need of an entry the source sent, rounded up to quanta, and every packet
  // must get its credit.
  task automatic test_grant();
    int sources[$] = '{0, 1, 2, 7, 13, 40, 62, 63};
    int rows[NumCards][$];
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    credit_ready_per_mille = 700;
    input_gap_per_mille = 200;
    drop_per_mille = 200;
    foreach (sources[index]) begin
      int source = sources[index];
      for (int count = 0; count < 6; count++) rows[source].push_back(random_range(0, Rows - 1));
      model_start_source(source);
    end
    for (int step = 0; step < 30000; step++) begin
      @(negedge clk);
      foreach (sources[index]) begin
        int source = sources[index];
        if (chance(6)) begin
          flow_enqueue(source, rows[source][random_range(0, 5)], random_range(64, 9216));
        end
      end
    end
    wait_model_drained(40000);
    check_shares_zero();
    if (adoptions != sources.size() || credit_entries < 1000) begin
      fail($sformatf("weak run (%0d adoptions, %0d credit entries)", adoptions, credit_entries));
    end
    $display("%s: %0d credit cells, %0d entries", test_name, credit_cells, credit_entries);
  endtask

  // The quantum register changes the rounding of every grant
  task automatic test_quantum();
    int source = 9;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    for (int log2 = 6; log2 <= 12; log2 += 3) begin
      regs.credit_quantum_log2 = 4'(log2);
      model_start_source(source);
      for (int count = 0; count < 200; count++) begin
        flow_enqueue(source, random_range(0, Rows - 1), random_range(64, 9216));
        repeat (random_range(5, 60)) @(negedge clk);
      end
      wait_model_drained(30000);
      check_shares_zero();
      source++;
    end
  endtask

  // DR-01: many flows with 9,216-byte heads into one port and the pool
  // nearly full. Grants must keep coming as the pool is released.
  task automatic test_pool();
    int sources[$] = '{3, 11, 20, 33, 50};
    int port = 3;
    int unsigned per_flow = 8;
    int unsigned delivered = 0;
    regs.need_cap = 24'd9216;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    // The egress holds each packet long enough that the pool, not the
    // shapers, limits the grants
    release_delay_low = 1500;
    release_delay_high = 3000;
    drop_per_mille = 300;
    foreach (sources[index]) model_start_source(sources[index]);
    repeat (200) @(negedge clk);
    foreach (sources[index]) begin
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        for (int count = 0; count < per_flow; count++) begin
          flow_enqueue(sources[index], port * NumClasses + tclass, 9216);
        end
      end
    end
    wait_model_drained(150000);
    check_shares_zero();
    foreach (sources[index]) begin
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        delivered += flow_of(sources[index], port * NumClasses + tclass).delivered;
      end
    end
    if (delivered != sources.size() * NumClasses * per_flow) fail("packets missing");
    if (count_pool_full == 0) fail("the pool never limited the grants");
    if (!(int'(last_detail[DetailPoolFull].card) inside {sources}) ||
        last_detail[DetailPoolFull].voq.card != last_detail[DetailPoolFull].card ||
        last_detail[DetailPoolFull].session != '0) begin
      fail($sformatf("detail of a pool refusal %08h", last_detail[DetailPoolFull]));
    end
    $display("%s: %0d packets, pool refusals %0d", test_name, delivered, count_pool_full);
  endtask

  // DR-05: entries overtaking each other, and stamps that wrap
  task automatic test_stamp();
    int source = 21;
    int row = 37;
    aln_session_t session;
    CreditCell message;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    raw_sync(source, session);

    // Newer backlogged entry first, then the older empty one
    send_entries(source, 1'b0, session, one(make_entry(row, LevelLow, 8192, 16'd2, '0, '0)));
    send_entries(source, 1'b0, session, one(make_entry(row, LevelEmpty, 0, 16'd1, '0, '0)));
    next_grant(source, 500, message);
    if (granted_for(message, row, 1'b1) != 24'd16) fail("grant for the newer entry");
    wait_input_idle();
    repeat (20) @(negedge clk);
    if (count_stale_state != 1) fail("older entry not counted as stale");
    check_detail(DetailStale, source, session, row, 1'b1);

    // A repeated stamp and an older one asking for more change nothing
    send_entries(source, 1'b0, session, one(make_entry(row, LevelHigh, 30000, 16'd2, '0, '0)));
    send_entries(source, 1'b0, session, one(make_entry(row, LevelHigh, 30000, 16'hF000, '0, '0)));
    expect_no_credit(source, 300);
    if (count_stale_state != 3) fail("repeated stamps not counted as stale");

    // Wrap from 0xFFFF to 0x0001 through the half-range rule
    send_entries(source, 1'b0, session, one(make_entry(row, LevelLow, 12000, 16'h7FFF, 24'd16, '0)
                 ));
    next_grant(source, 500, message);
    if (granted_for(message, row, 1'b1) != 24'd16 + quanta_of(12000)) fail("grant after a jump");
    send_entries(source, 1'b0, session, one(make_entry(row, LevelLow, 16000, 16'hF000, 24'd16, '0)
                 ));
    next_grant(source, 500, message);
    if (granted_for(message, row, 1'b1) != 24'd16 + quanta_of(16000)) fail("grant at stamp F000");
    send_entries(source, 1'b0, session, one(make_entry(row, LevelLow, 20000, 16'hFFFF, 24'd16, '0)
                 ));
    next_grant(source, 500, message);
    if (granted_for(message, row, 1'b1) != 24'd16 + quanta_of(20000)) fail("grant at stamp FFFF");
    send_entries(source, 1'b0, session, one(make_entry(row, LevelLow, 30000, 16'h0001, 24'd16, '0)
                 ));
    next_grant(source, 500, message);
    if (granted_for(message, row, 1'b1) != 24'd16 + quanta_of(30000)) fail("grant after the wrap");

    // Reordered pairs on many flows at once. Each newer entry asks for one
    // more quantum than the source has received so far.
    for (int round = 0; round < 40; round++) begin
      aln_voq_state_entry_t newer[$];
      aln_voq_state_entry_t older[$];
      logic [23:0] target[6];
      int base = random_range(40, Rows - 6);
      for (int index = 0; index < 6; index++) begin
        int flow_row = base + index;
        newer.push_back(make_entry(
                        flow_row,
                        LevelLow,
                        512 * (round + 1),
                        raw_stamp[source][flow_row] + 16'd2,
                        raw_granted[source][flow_row],
                        '0
                        ));
        older.push_back(make_entry(
                        flow_row,
                        LevelEmpty,
                        0,
                        raw_stamp[source][flow_row] + 16'd1,
                        raw_granted[source][flow_row],
                        '0
                        ));
        raw_stamp[source][flow_row] += 16'd2;
      end
      for (int index = 0; index < 6; index++) begin
        target[index] = raw_granted[source][base+index] + 24'(round + 1);
      end
      send_entries(source, 1'b0, session, newer);
      send_entries(source, 1'b0, session, older);
      for (int index = 0; index < 6; index++) wait_grant(source, base + index, target[index]);
    end
    if (count_stale_state != 3 + 40 * 6) fail("stale entries of the reordered pairs");
  endtask

  logic [15:0] raw_stamp[NumCards][Rows];

  // Waits until one row of a raw source shows the granted count
  logic [23:0] raw_granted[NumCards][Rows];

  aln_window_entry_t last_window[NumCards][NumClasses];

  task automatic drive_window(input int source, input int tclass, input aln_ctx_seq_t value);
    window.valid = 1'b1;
    window.ctx.card = aln_card_t'(source);
    window.ctx.tclass = aln_class_t'(tclass);
    window.receive_point = value;
    @(negedge clk);
    window = '0;
  endtask

  task automatic wait_grant(input int source, input int row, input logic [23:0] granted);
    CreditCell message;
    longint unsigned start;
    start = cycle;
    while (raw_granted[source][row] != granted) begin
      if (credit_log[source].size() != 0) begin
        message = credit_log[source].pop_front();
        last_window[source] = message.window;
        foreach (message.entries[index]) begin
          raw_granted[source][(int'(message.entries[index].port) << ClassBits) |
                              int'(message.entries[index].tclass)] = message.entries[index].granted;
        end
      end else begin
        @(negedge clk);
      end
      if (cycle - start > 2000) begin
        fail($sformatf(
             "source %0d row %0d granted %0d, expected %0d",
             source,
             row,
             raw_granted[source][row],
             granted
             ));
      end
    end
  endtask

  // Packing: timer, full cells, refresh of moving windows, backpressure
  task automatic test_pack();
    int source = 30;
    aln_session_t session;
    CreditCell message;
    longint unsigned sent;
    aln_voq_state_entry_t entries[$];
    int unsigned total;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    raw_sync(source, session);

    // Refresh cells would carry the queued entries early, so they wait
    // until the refresh part below
    regs.credit_refresh = 16'hFFFF;

    // One grant goes out after the packing timer and not before
    for (int round = 0; round < 10; round++) begin
      regs.credit_pack_timer = 16'(random_range(20, 200));
      send_entries(source, 1'b0, session, one(make_entry(round, LevelLow, 1000, 16'd1, '0, '0)));
      wait_input_idle();
      sent = cell_accept_cycle[$];
      next_credit(source, 2000, message);
      if (message.entries.size() != 1) fail("one grant, one entry");
      if (message.cycle < sent + regs.credit_pack_timer ||
          message.cycle > sent + regs.credit_pack_timer + EntryToGrantCycles + BuildCycles) begin
        fail($sformatf(
             "credit cell %0d cycles after the entry, timer %0d",
             message.cycle - sent,
             regs.credit_pack_timer
             ));
      end
    end

    // A full cell goes out at once with 52 entries, the rest after the timer
    regs.credit_pack_timer = 16'd3000;
    for (int row = 0; row < 60; row++) begin
      entries.push_back(make_entry(16 + row, LevelLow, 700, 16'd1, '0, '0));
      if (entries.size() == EntriesPerVoqCell || row == 59) begin
        send_entries(source, 1'b0, session, entries);
        entries.delete();
      end
    end
    wait_input_idle();
    sent = cycle;
    next_credit(source, 500, message);
    if (message.entries.size() != CreditEntriesPerCell) fail("first cell not full");
    next_credit(source, 4000, message);
    if (message.entries.size() != 60 - CreditEntriesPerCell) fail("second cell size");
    if (message.cycle < sent + 2900) fail("partial cell before its timer");

    // Moving windows bring a cell at least every refresh interval
    regs.credit_pack_timer = 16'd32;
    regs.credit_refresh = 16'd300;
    test_refresh(source);

    // Many sources with grants and a slow output
    credit_ready_per_mille = 150;
    total = 0;
    for (int other = 0; other < 12; other++) begin
      aln_session_t other_session;
      raw_sync(other, other_session);
      entries.delete();
      for (int row = 0; row < 20; row++) begin
        entries.push_back(make_entry(row, LevelLow, 100 + row, 16'd1, '0, '0));
        if (entries.size() == EntriesPerVoqCell || row == 19) begin
          send_entries(other, 1'b0, other_session, entries);
          entries.delete();
        end
      end
    end
    for (int other = 0; other < 12; other++) begin
      for (int row = 0; row < 20; row++) wait_grant(other, row, quanta_of(100 + row));
    end
  endtask

  // Window reports in random classes, checked against every cell
  aln_ctx_seq_t window_sent[NumClasses][$];
  longint unsigned window_cycle[NumClasses][$];

  task automatic test_refresh(input int source);
    CreditCell message;
    aln_ctx_seq_t receive_point[NumClasses];
    bit reported[NumClasses];
    longint unsigned last_cell;
    longint unsigned first_move;
    longint unsigned deadline;
    bit moved;
    int unsigned cells = 0;
    credit_log[source].delete();
    last_cell = cycle;
    moved = 1'b0;
    first_move = 0;
    foreach (receive_point[tclass]) begin
      receive_point[tclass] = '0;
      reported[tclass] = 1'b0;
    end
    for (int step = 0; step < 6000; step++) begin
      @(negedge clk);
      window = '0;
      if (chance(20)) begin
        int tclass = random_range(0, NumClasses - 2);
        receive_point[tclass] += 14'(random_range(1, 40));
        reported[tclass] = 1'b1;
        window.valid = 1'b1;
        window.ctx.card = aln_card_t'(source);
        window.ctx.tclass = aln_class_t'(tclass);
        window.receive_point = receive_point[tclass];
        window_sent[tclass].push_back(receive_point[tclass]);
        window_cycle[tclass].push_back(cycle);
        if (!moved) first_move = cycle;
        moved = 1'b1;
      end
      if (credit_log[source].size() != 0) begin
        message = credit_log[source].pop_front();
        cells++;
        check_window_row(message, reported);
        last_cell = message.cycle;
        moved = window.valid;
        first_move = cycle;
      end

      // Windows that moved since the last cell bring the next one within
      // the refresh interval of that cell, or at once if it has passed
      deadline = last_cell + regs.credit_refresh;
      if (first_move > deadline) deadline = first_move;
      if (moved && cycle > deadline + 8) begin
        fail($sformatf("no refresh for %0d cycles while windows moved", cycle - last_cell));
      end
    end
    window = '0;
    if (cells < 6000 / (regs.credit_refresh + 50)) fail("too few refresh cells");

    // Quiet windows still bring a cell every refresh interval, and the row
    // keeps the last values
    repeat (regs.credit_refresh + 20) @(negedge clk);
    credit_log[source].delete();
    for (int round = 0; round < 3; round++) begin
      next_credit(source, regs.credit_refresh + 80, message);
      check_window_row(message, reported);
      if (message.entries.size() != 0) fail("credit entry in a refresh cell");
    end
  endtask

  // A window entry must be a value we reported, no older than the newest
  // value reported a few cycles before the cell
  function automatic void check_window_row(input CreditCell message,
                                           input bit reported[NumClasses]);
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      int newest_before = -1;
      int match = -1;
      if (message.window[tclass].valid != reported[tclass] && reported[tclass] == 1'b0) begin
        fail($sformatf("window class %0d valid without a report", tclass));
      end
      if (!message.window[tclass].valid) continue;
      foreach (window_sent[tclass][index]) begin
        if (window_cycle[tclass][index] + BuildCycles < message.cycle) newest_before = index;
        if (window_sent[tclass][index] == message.window[tclass].receive_point) match = index;
      end
      if (match < 0 || match < newest_before) begin
        fail($sformatf(
             "window class %0d carries %0d, stale or never reported",
             tclass,
             message.window[tclass].receive_point
             ));
      end
    end
  endfunction

  // Sessions: fresh sources, repeated restarts, stale cells, our own reset
  task automatic test_session();
    int source = 44;
    int other = 45;
    aln_session_t session;
    aln_session_t next;
    CreditCell message;
    int unsigned opens;
    int unsigned wrong;
    longint unsigned asked;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    regs.reorder_timeout = 24'd3000;

    // Fresh source: session 1 with an answer and a flush toward the reorder unit
    raw_sync(source, session);
    if (session != 4'd1) fail("first session is not 1");
    if (open_log.size() != 1 || open_log[0].src_card != source || open_log[0].session != 1) begin
      fail("session open toward the reorder unit");
    end

    // Fill the whole pool with grants the source keeps
    for (int row = 0; row < 16; row++) begin
      send_entries(source, 1'b0, session, one(make_entry(row, LevelHigh, 16384, 16'd1, '0, '0)));
    end
    for (int row = 0; row < 16; row++) wait_grant(source, row, 24'd32);
    raw_sync(other, next);
    send_entries(other, 1'b0, next, one(make_entry(0, LevelLow, 4096, 16'd1, '0, '0)));
    expect_no_credit(other, 400);
    if (count_pool_full == 0) fail("full pool not counted");

    // The source restarts: new session, its share is released. A window
    // report that the reorder unit made just after the flush still belongs
    // to the old session and must not reach the source.
    credit_log[source].delete();
    drive_window(source, 3, 14'd500);
    next_credit(source, regs.credit_refresh + 100, message);
    if (!message.window[3].valid) next_credit(source, regs.credit_refresh + 100, message);
    if (!message.window[3].valid || message.window[3].receive_point != 14'd500) begin
      fail("refresh with the window report");
    end
    while (cycle < open_cycle[$] + regs.reorder_timeout) @(negedge clk);
    opens = open_log.size();
    cell_queue.push_back(state_cell(
                         source, 1'b1, '0, one(make_entry(0, LevelLow, 1000, 16'd1, '0, '0))));
    while (open_log.size() == opens) @(negedge clk);
    credit_log[source].delete();
    repeat (5) @(negedge clk);
    drive_window(source, 3, 14'd777);
    next_credit(source, 500, message);
    if (message.session == 4'd1) next_credit(source, 500, message);
    if (message.session != 4'd2 || !message.answer) fail("second session announcement");
    if (message.window[3].valid) fail("old window row in the announcement");
    if (open_log.size() != opens + 1 || open_log[$].session != 2) fail("second session open");
    wait_grant(other, 0, 24'd8);

    // A cell of the old session is refused and answered with the new one,
    // which still carries the answer flag because the source is not synced
    credit_log[source].delete();
    send_entries(source, 1'b0, 4'd1, one(make_entry(1, LevelLow, 5000, 16'd2, '0, '0)));
    next_credit(source, 500, message);
    if (message.session != 4'd2 || !message.answer || message.entries.size() != 0) begin
      fail("announcement after a stale cell");
    end
    if (count_wrong_session != 1) fail("stale cell not counted");
    check_detail(DetailWrongSession, source, 4'd1, 0, 1'b0);

    // A fresh cell while not yet synced repeats the answer, no new session
    cell_queue.push_back(state_cell(
                         source, 1'b1, '0, one(make_entry(0, LevelLow, 1000, 16'd1, '0, '0))));
    next_credit(source, 500, message);
    if (message.session != 4'd2 || !message.answer) fail("repeated answer");
    if (open_log.size() != opens + 1) fail("repeated fresh cell opened a session");

    // Synced in session 2: counts start from zero, fresh entries were ignored
    clear_raw(source);
    send_entries(source, 1'b0, 4'd2, one(make_entry(5, LevelLow, 2000, 16'd1, '0, '0)));
    wait_grant(source, 5, quanta_of(2000));
    if (last_window[source][3].valid) fail("window report of the old session kept");
    repeat (200) @(negedge clk);
    wait_grant(source, 0, 24'd0);

    // A report after the flush is carried
    drive_window(source, 3, 14'd900);
    send_entries(source, 1'b0, 4'd2, one(make_entry(6, LevelLow, 2000, 16'd1, '0, '0)));
    wait_grant(source, 6, quanta_of(2000));
    if (!last_window[source][3].valid || last_window[source][3].receive_point != 14'd900) begin
      fail("window report of the new session missing");
    end

    // A fresh cell soon after the last opening is dropped and counted, not
    // remembered. The source repeats it, and one after the hold-off opens.
    asked = cycle;
    if (asked + 500 > open_cycle[$] + regs.reorder_timeout) fail("restart not early enough");
    opens = open_log.size();
    wrong = count_wrong_session;
    cell_queue.push_back(state_cell(
                         source, 1'b1, '0, one(make_entry(0, LevelLow, 1000, 16'd1, '0, '0))));
    wait_input_idle();
    repeat (20) @(negedge clk);
    if (count_wrong_session != wrong + 1) fail("early fresh cell not counted");
    while (cycle < open_cycle[$] + regs.reorder_timeout + 10) begin
      @(negedge clk);
      if (open_log.size() != opens) fail("early fresh cell opened a session");
    end
    credit_log[source].delete();
    cell_queue.push_back(state_cell(
                         source, 1'b1, '0, one(make_entry(0, LevelLow, 1000, 16'd1, '0, '0))));
    next_credit(source, 500, message);
    if (message.session != 4'd3 || !message.answer) fail("session announcement after the hold-off");
    if (open_log.size() != opens + 1) fail("session open after the hold-off");
    send_entries(source, 1'b0, 4'd3, one(make_entry(1, LevelLow, 512, 16'd2, '0, '0)));
    clear_raw(source);
    wait_grant(source, 1, 24'd1);

    // Many restarts wrap the session number
    regs.reorder_timeout = 24'd300;
    for (int round = 0; round < 17; round++) begin
      while (cycle < open_cycle[$] + regs.reorder_timeout + 5) @(negedge clk);
      credit_log[source].delete();
      next = session_after(source);
      cell_queue.push_back(state_cell(
                           source, 1'b1, '0, one(make_entry(0, LevelLow, 1000, 16'd1, '0, '0))));
      next_credit(source, 500, message);
      if (message.session != next || !message.answer) fail("session number after a restart");
      send_entries(source, 1'b0, next, one(make_entry(1, LevelLow, 512, 16'd1, '0, '0)));
      clear_raw(source);
      wait_grant(source, 1, 24'd1);
    end

    // Our own reset: the source keeps its session, we learn it and open the next
    session = session_after(source) - 1'b1;
    reset_dut();
    clear_raw(source);
    opens = open_log.size();
    send_entries(source, 1'b0, session, one(make_entry(2, LevelLow, 3000, 16'd9, '0, '0)));
    next_credit(source, 500, message);
    if (message.session != session + 1'b1 || message.answer)
      fail("session learned after our reset");
    if (open_log.size() != opens + 1 || open_log[$].session != session + 1'b1) begin
      fail("session open after our reset");
    end
    expect_no_credit(source, 200);
    send_entries(source, 1'b0, session + 1'b1, one(make_entry(2, LevelLow, 3000, 16'd10, '0, '0)));
    wait_grant(source, 2, quanta_of(3000));
    if (count_wrong_session != 2) fail("wrong-session count after our reset");
  endtask

  function automatic aln_session_t session_after(input int source);
    return opened_session[source] + 1'b1;
  endfunction

  function automatic void clear_raw(input int source);
    credit_log[source].delete();
    for (int row = 0; row < Rows; row++) raw_granted[source][row] = '0;
  endfunction

  // Closed-loop sources across a restart of one source and our own reset
  task automatic test_session_traffic();
    int sources[$] = '{4, 8, 15, 16, 23, 42};
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    foreach (sources[index]) model_start_source(sources[index]);
    for (int step = 0; step < 24000; step++) begin
      @(negedge clk);
      foreach (sources[index]) begin
        if (chance(5)) flow_enqueue(sources[index], random_range(0, 15), random_range(64, 9216));
      end
      // A source restarts and loses everything it had queued
      if (step == 8000) begin
        for (int row = 0; row < Rows; row++) flows[15][row] = null;
        pending[15].delete();
        model_start_source(15);
      end
      // We restart; sources keep their sessions and get a new one
      if (step == 16000) begin
        reset_dut();
        foreach (sources[index]) pending[sources[index]].delete();
        foreach (sources[index]) begin
          for (int row = 0; row < Rows; row++) begin
            if (flows[sources[index]][row] != null) begin
              flow_update(sources[index], flows[sources[index]][row], 1'b1);
            end
          end
        end
      end
    end
    wait_model_drained(60000);
    check_shares_zero();
    if (adoptions < sources.size() + 1 + sources.size()) fail("sources did not adopt sessions");
  endtask

  // Source lost: the session closes after the timeout and the share returns
  task automatic test_lost();
    int source = 60;
    int other = 61;
    aln_session_t session;
    aln_session_t other_session;
    CreditCell message;
    longint unsigned dark;
    int unsigned opens;
    regs.source_lost_timeout = 24'd700;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    raw_sync(source, session);
    raw_sync(other, other_session);
    for (int row = 0; row < 15; row++) begin
      send_entries(source, 1'b0, session, one(make_entry(row, LevelHigh, 16384, 16'd1, '0, '0)));
    end
    for (int row = 0; row < 15; row++) wait_grant(source, row, 24'd32);

    // Short outage: nothing happens
    opens = open_log.size();
    src_reachable[source] = 1'b0;
    repeat (regs.source_lost_timeout - 5) @(negedge clk);
    src_reachable[source] = 1'b1;
    repeat (100) @(negedge clk);
    if (open_log.size() != opens || count_source_lost != 0) fail("short outage closed a session");

    // A grant queued just before the loss is never sent. Refresh cells are
    // held back here, because they would carry it.
    regs.credit_pack_timer = 16'd2000;
    regs.credit_refresh = 16'hFFFF;
    send_entries(source, 1'b0, session, one(make_entry(20, LevelLow, 100, 16'd1, '0, '0)));
    send_entries(other, 1'b0, other_session, one(make_entry(0, LevelLow, 20480, 16'd1, '0, '0)));
    wait_input_idle();
    repeat (40) @(negedge clk);
    expect_no_credit(other, 1);
    src_reachable[source] = 1'b0;
    dark = cycle;
    while (open_log.size() == opens) begin
      @(negedge clk);
      if (cycle - dark > regs.source_lost_timeout + 40) fail("lost source not closed");
    end
    if (cycle - dark < regs.source_lost_timeout) fail("lost source closed early");
    if (open_log[$].src_card != source || open_log[$].session != session + 1'b1) begin
      fail("flush of the lost source");
    end
    lost_closed[source] = 1'b1;
    credit_log[source].delete();
    repeat (10) @(negedge clk);
    if (count_source_lost != 1) fail("source lost not counted");
    if (detail_seen[DetailSourceLost] != 0) begin
      check_detail(DetailSourceLost, source, '0, 0, 1'b0);
    end else if (lost_detail != aln_credit_detail_t'(aln_card_t'(source))) begin
      fail($sformatf("detail of the lost source %08h", lost_detail));
    end
    regs.credit_pack_timer = 16'd32;
    regs.credit_refresh = 16'd512;

    // Its share went back to the pool, so the other source is granted
    wait_grant(other, 0, 24'd40);
    expect_silence(source, 2500);

    // Heard again: we learn its session and open the next one
    src_reachable[source] = 1'b1;
    lost_closed[source]   = 1'b0;
    clear_raw(source);
    send_entries(source, 1'b0, session, one(make_entry(3, LevelLow, 600, 16'd2, '0, '0)));
    next_credit(source, 500, message);
    if (message.session != session + 1'b1 || message.answer)
      fail("session after the source came back");
    send_entries(source, 1'b0, session + 1'b1, one(make_entry(3, LevelLow, 600, 16'd3, '0, '0)));
    wait_grant(source, 3, quanta_of(600));
  endtask

  // Returned bytes in entries release the pool
  task automatic test_returned();
    int source = 12;
    int other = 13;
    aln_session_t session;
    aln_session_t other_session;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    raw_sync(source, session);
    raw_sync(other, other_session);
    for (int row = 0; row < 16; row++) begin
      send_entries(source, 1'b0, session, one(make_entry(row, LevelHigh, 16384, 16'd1, '0, '0)));
    end
    for (int row = 0; row < 16; row++) wait_grant(source, row, 24'd32);

    // The pool is full, so a need of 6,000 bytes waits
    send_entries(other, 1'b0, other_session, one(make_entry(7, LevelLow, 6000, 16'd1, '0, '0)));
    expect_no_credit(other, 400);

    // 5,000 returned bytes are not enough for 12 quanta, 7,000 more are
    send_entries(source, 1'b0, session, one(make_entry(0, LevelEmpty, 0, 16'd2, 24'd32, 32'd5000)));
    expect_no_credit(other, 400);
    send_entries(source, 1'b0, session, one(make_entry(1, LevelEmpty, 0, 16'd2, 24'd32, 32'd7000)));
    wait_grant(other, 7, quanta_of(6000));

    // A cumulative count that wraps still releases only the difference
    send_entries(source, 1'b0, session, one(
                 make_entry(2, LevelEmpty, 0, 16'd2, 24'd32, 32'hFFFF_F000)));
    send_entries(source, 1'b0, session, one(
                 make_entry(2, LevelEmpty, 0, 16'd3, 24'd32, 32'h0000_0400)));
    send_entries(other, 1'b0, other_session, one(make_entry(8, LevelLow, 12000, 16'd1, '0, '0)));
    expect_no_credit(other, 400);
    send_entries(source, 1'b0, session, one(make_entry(3, LevelEmpty, 0, 16'd2, 24'd32, 32'd2000)));
    wait_grant(other, 8, quanta_of(12000));

    // A release and a drop of one source in the same cycle both count. The
    // room is 688 bytes before and 8,880 after.
    queue_release(source, 4096, 1'b0);
    queue_release(source, 4096, 1'b1);
    send_entries(other, 1'b0, other_session, one(make_entry(9, LevelLow, 8704, 16'd1, '0, '0)));
    wait_grant(other, 9, quanta_of(8704));
    send_entries(other, 1'b0, other_session, one(make_entry(10, LevelLow, 512, 16'd1, '0, '0)));
    expect_no_credit(other, 400);
  endtask

  // Port shaping: the bytes one port's grants leave in use follow its rate,
  // because returned bytes are refunded to the port
  task automatic test_shaping();
    int sources[$] = '{1, 2, 3, 4};
    longint unsigned start;
    longint unsigned granted_bytes = 0;
    real rate;
    real expected;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'd7529;
    regs.root_rate = 16'(MaxRate);
    regs.need_cap = 24'd4096;
    release_delay_low = 20;
    release_delay_high = 40;
    foreach (sources[index]) model_start_source(sources[index]);
    repeat (300) @(negedge clk);
    foreach (sources[index]) begin
      for (int count = 0; count < 300; count++) flow_enqueue(sources[index], 5 * 8 + index, 1500);
    end
    repeat (2000) @(negedge clk);
    start = cycle;
    foreach (sources[index]) begin
      tb_granted_start[index] = granted_total[sources[index]] - returned_total[sources[index]];
    end
    repeat (20000) @(negedge clk);
    foreach (sources[index]) begin
      granted_bytes += granted_total[sources[index]] - returned_total[sources[index]] -
          tb_granted_start[index];
    end
    rate = real'(granted_bytes) / real'(cycle - start);
    expected = real'(regs.port_rate) / 256.0;
    $display("%s: port used %0.2f bytes a cycle, rate register %0.2f", test_name, rate, expected);
    if (rate > expected * 1.03 || rate < expected * 0.97) fail("port rate not kept");
    wait_model_drained(200000);
  endtask

  longint unsigned tb_granted_start[4];

  // One entry a cycle while grants run, and entries of one flow back to back
  task automatic test_entry_rate();
    int sources[$] = '{20, 21, 22, 23};
    aln_session_t sessions[4];
    aln_voq_state_entry_t entries[$];
    CreditCell message;
    longint unsigned start;
    int unsigned applied = 0;
    int unsigned offered = 0;
    int unsigned stale_before;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    foreach (sources[index]) raw_sync(sources[index], sessions[index]);

    // Full cells from four sources, every entry a new need, one cell every
    // 14 cycles, which is the rate the entry path must keep
    start = cycle;
    fork
      for (int round = 0; round < 40; round++) begin
        foreach (sources[index]) begin
          entries.delete();
          for (int count = 0; count < EntriesPerVoqCell; count++) begin
            int row = (round * EntriesPerVoqCell + count) % Rows;
            raw_stamp[sources[index]][row] += 16'd1;
            entries.push_back(make_entry(
                              row,
                              LevelLow,
                              512 * (round + 1),
                              raw_stamp[sources[index]][row],
                              raw_granted[sources[index]][row],
                              '0
                              ));
          end
          send_entries(sources[index], 1'b0, sessions[index], entries);
          offered += EntriesPerVoqCell;
          repeat (EntriesPerVoqCell) @(negedge clk);
        end
      end
      while (applied < 40 * 4 * EntriesPerVoqCell && cycle < start + 20000) begin
        @(posedge clk);
        for (int lane = 0; lane < aln_csched_pkg::EntryLanes; lane++) begin
          applied += int'(u_dut.entry_update[lane].valid) + int'(u_dut.stale_state[lane]);
        end
      end
    join
    $display("%s: %0d entries applied in %0d cycles, %0d grants, %0d cells dropped", test_name,
             applied, cycle - start, count_credit_issued, count_state_dropped);
    if (applied != offered) fail($sformatf("%0d of %0d entries applied", applied, offered));
    if (count_state_dropped != 0) fail("cells dropped at one entry a cycle");
    if (cycle - start > offered + 200) fail("entries applied slower than one a cycle");
    if (count_credit_issued == 0) fail("no grants beside the entries");

    // Fourteen entries of one flow in one cell: each sees the one before it.
    // Stamps 2, 1, 4, 3, 6, 5 ... leave every second one stale. The first
    // part's needs are still being granted, so a fresh start keeps this
    // part clear of them.
    reset_dut();
    raw_sync(27, sessions[0]);
    entries.delete();
    stale_before = count_stale_state;
    for (int count = 0; count < EntriesPerVoqCell; count++) begin
      logic [15:0] stamp;
      stamp = 16'((count % 2 == 0) ? count + 2 : count);
      entries.push_back(make_entry(100, LevelLow, 512 * (count + 1), stamp, '0, '0));
    end
    send_entries(27, 1'b0, sessions[0], entries);
    wait_input_idle();
    repeat (40) @(negedge clk);
    if (count_stale_state != stale_before + EntriesPerVoqCell / 2) begin
      fail($sformatf(
           "%0d stale entries in a reordered run of one flow", count_stale_state - stale_before));
    end
    wait_grant(27, 100, quanta_of(512 * (EntriesPerVoqCell - 1)));
  endtask

  // R3-2: a late fresh cell inside the hold-off opens no second session
  task automatic test_late_fresh();
    int source = 33;
    aln_session_t session;
    aln_voq_state_entry_t none[$];
    CreditCell message;
    int unsigned opens;
    int unsigned wrong;
    longint unsigned opened;
    regs.reorder_timeout = 24'd4000;
    raw_sync(source, session);
    opened = open_cycle[$];
    opens  = open_log.size();
    wrong  = count_wrong_session;

    // Duplicates of the fresh request keep arriving after the adoption
    for (int count = 0; count < 10; count++) begin
      cell_queue.push_back(state_cell(source, 1'b1, '0, none));
      repeat (300) @(negedge clk);
    end
    wait_input_idle();
    while (cycle < opened + regs.reorder_timeout + 200) @(negedge clk);
    if (open_log.size() != opens) fail("late fresh cell opened a session");
    if (count_wrong_session != wrong + 10) fail("late fresh cells not counted");

    // Still synchronized: an entry of the session is granted
    send_entries(source, 1'b0, session, one(make_entry(4, LevelLow, 2048, 16'd1, '0, '0)));
    wait_grant(source, 4, 24'd4);

    // A real restart after the hold-off opens exactly one session
    credit_log[source].delete();
    cell_queue.push_back(state_cell(source, 1'b1, '0, none));
    cell_queue.push_back(state_cell(source, 1'b1, '0, none));
    next_credit(source, 500, message);
    if (message.session != session + 1'b1 || !message.answer) fail("restart after the hold-off");
    repeat (200) @(negedge clk);
    if (open_log.size() != opens + 1) fail("restart opened other than one session");
  endtask

  // R3-3: a lost announcement is repeated by the refresh, and a source that
  // can never adopt our number gets one it can
  task automatic test_lost_announce();
    int source = 50;
    aln_voq_state_entry_t none[$];
    CreditCell message;
    aln_session_t session;
    int unsigned opens;
    longint unsigned sent;
    regs.credit_refresh  = 16'd400;
    regs.reorder_timeout = 24'd2000;

    // The first announcement is lost, the refresh brings the answer again
    cell_queue.push_back(state_cell(source, 1'b1, '0, none));
    next_credit(source, 500, message);
    session = message.session;
    sent = message.cycle;
    next_credit(source, regs.credit_refresh + 100, message);
    if (message.session != session || !message.answer) fail("answer not repeated");
    if (message.cycle > sent + regs.credit_refresh + 80) fail("refresh late");

    // After the sync the answer flag is gone and refreshes keep coming
    cell_queue.push_back(state_cell(source, 1'b0, session, none));
    wait_input_idle();
    repeat (100) @(negedge clk);
    credit_log[source].delete();
    for (int count = 0; count < 3; count++) begin
      next_credit(source, regs.credit_refresh + 100, message);
      if (message.session != session || message.answer) fail("refresh after the sync");
    end

    // A cell of a session eight behind ours: dropped inside the hold-off,
    // then answered with its session plus one
    opens = open_log.size();
    send_entries(source, 1'b0, session - 4'd8, one(make_entry(1, LevelLow, 512, 16'd1, '0, '0)));
    wait_input_idle();
    repeat (100) @(negedge clk);
    if (open_log.size() != opens) fail("far session opened inside the hold-off");
    while (cycle < open_cycle[$] + regs.reorder_timeout + 10) @(negedge clk);
    credit_log[source].delete();
    send_entries(source, 1'b0, session - 4'd8, one(make_entry(1, LevelLow, 512, 16'd1, '0, '0)));
    next_credit(source, 500, message);
    if (message.session == session) next_credit(source, 500, message);
    if (message.session != session - 4'd7 || message.answer) fail("far session not answered");
    if (open_log.size() != opens + 1 || open_log[$].session != session - 4'd7) begin
      fail("far session open");
    end

    // A cell one behind is a straggler and only counted
    opens = open_log.size();
    send_entries(source, 1'b0, session - 4'd8, one(make_entry(1, LevelLow, 512, 16'd2, '0, '0)));
    wait_input_idle();
    repeat (100) @(negedge clk);
    if (open_log.size() != opens) fail("straggler opened a session");
  endtask

  // POOL_BYTES lowered below the bytes held and raised again in mid-traffic
  task automatic test_pool_write();
    int sources[$] = '{6, 7, 8, 9};
    longint unsigned held;
    regs.need_cap = 24'd9216;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    release_delay_low = 800;
    release_delay_high = 1600;
    foreach (sources[index]) model_start_source(sources[index]);
    repeat (200) @(negedge clk);
    for (int step = 0; step < 30000; step++) begin
      @(negedge clk);
      foreach (sources[index]) begin
        if (chance(20))
          flow_enqueue(sources[index], random_range(0, Rows - 1), random_range(64, 9216));
      end
      if (step % 5000 == 2500) begin
        held = 0;
        foreach (tb_share[source]) held += tb_share[source];
        if (regs.pool_bytes > pool_check_bytes) pool_check_bytes = regs.pool_bytes;
        regs.pool_bytes = 24'(random_range(17000, (held > 20000) ? held - 1000 : 20000));
        $display("%s: pool %0d bytes with %0d held", test_name, regs.pool_bytes, held);
      end
      if (step % 5000 == 4000) regs.pool_bytes = 24'(random_range(100000, 262144));
      // A raise can land below the bytes still held, so the larger size stays
      // the limit until they have come under the new one
      if (step % 5000 >= 4000 && pool_check_bytes != 0) begin
        held = 0;
        foreach (tb_share[source]) held += tb_share[source];
        if (held <= regs.pool_bytes) pool_check_bytes = 0;
      end
    end
    regs.pool_bytes  = 24'd262144;
    pool_check_bytes = 0;
    wait_model_drained(100000);
    check_shares_zero();
  endtask

  // A reset of one and then of two cycles while the pool holds bytes. The
  // unit must come back with an empty pool and grant again.
  task automatic test_pool_reset();
    int round_sources[2][3] = '{'{3, 11, 20}, '{33, 50, 61}};
    longint unsigned start;
    regs.need_cap = 24'd9216;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    release_delay_low = 4000;
    release_delay_high = 6000;
    for (int round = 0; round < 2; round++) begin
      foreach (round_sources[round][index]) model_start_source(round_sources[round][index]);
      repeat (200) @(negedge clk);
      foreach (round_sources[round][index]) begin
        for (int count = 0; count < 8; count++) begin
          flow_enqueue(round_sources[round][index], random_range(0, Rows - 1), 9216);
        end
      end
      start = cycle;
      while (u_dut.u_pool.held_o < 20000) begin
        @(negedge clk);
        if (cycle - start > 20000) fail("the pool never held 20,000 bytes");
      end
      $display("%s: reset over %0d edges with %0d bytes held", test_name, round + 1,
               u_dut.u_pool.held_o);

      // The sources go quiet, as the block's reset ends their sessions
      foreach (round_sources[round][index]) model_enabled[round_sources[round][index]] = 1'b0;
      rst_n = 1'b0;
      repeat (round + 1) @(posedge clk);
      cell_queue.delete();
      release_queue.delete();
      for (int source = 0; source < NumCards; source++) begin
        opened_valid[source] = 1'b0;
        lost_closed[source] = 1'b0;
        straggler_ok[source] = 1'b0;
        tb_share[source] = 0;
      end
      @(negedge clk);
      rst_n = 1'b1;
      start = cycle;
      while (!init_done) begin
        @(negedge clk);
        if (cycle - start > 20000) fail("no init_done after the reset");
      end
      repeat (50) @(negedge clk);
      if (u_dut.u_pool.held_o != 0 || u_dut.u_pool.room_o != regs.pool_bytes) begin
        fail($sformatf("pool holds %0d with room %0d after the reset", u_dut.u_pool.held_o,
                       u_dut.u_pool.room_o));
      end
    end
  endtask

  // The audit re-sends the counts that lost credit cells carried
  task automatic test_audit();
    int sources[$] = '{40, 41, 42};
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    regs.audit_interval = 24'd16384;
    foreach (sources[index]) model_start_source(sources[index]);
    repeat (500) @(negedge clk);
    credit_drop_per_mille = 150;
    for (int step = 0; step < 20000; step++) begin
      @(negedge clk);
      foreach (sources[index]) begin
        if (chance(4)) flow_enqueue(sources[index], random_range(0, 31), random_range(64, 9216));
      end
    end
    credit_drop_per_mille = 0;
    wait_model_drained(200000);
    check_shares_zero();
    $display("%s: %0d credit cells dropped, %0d counts re-sent", test_name, credit_dropped,
             count_audit_repaired);
    if (credit_dropped == 0 || count_audit_repaired == 0) fail("audit not exercised");
  endtask

  // A burst of full cells overflows the input queue. Sixteen sources of 128
  // entries each make about 150 cells in as many cycles, while the four lanes
  // empty a cell of 14 spread entries about every four cycles. The dropped
  // cells are asked for again, one source per refresh interval, and every
  // packet still gets its credit.
  task automatic test_overflow();
    int sources[$] = '{10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25};
    longint unsigned sent[NumCards];
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    regs.credit_refresh = 16'd1000;
    foreach (sources[index]) model_start_source(sources[index]);
    repeat (2000) @(negedge clk);
    foreach (sources[index]) begin
      for (int row = 0; row < Rows; row++) flow_enqueue(sources[index], row, 1000);
    end
    wait_model_drained(100000);

    // Returned bytes of a VOQ that emptied while its last entry was dropped
    // come back only with the source's refresh sweep, which this stands for
    // at the sweep's pace of one VOQ every 8 cycles
    for (int row = 0; row < Rows; row++) begin
      foreach (sources[index]) begin
        if (flows[sources[index]][row] != null) begin
          flow_update(sources[index], flows[sources[index]][row], 1'b1);
        end
        repeat (8) @(negedge clk);
      end
    end
    wait_model_drained(100000);
    check_shares_zero();
    $display("%s: %0d cells dropped, %0d resend requests", test_name, count_state_dropped,
             resend_requests);
    if (count_state_dropped == 0 || resend_requests == 0) fail("queue never overflowed");
    if (!(int'(last_detail[DetailStateDropped].card) inside {sources}) ||
        last_detail[DetailStateDropped].voq != '0) begin
      fail($sformatf("detail of a dropped cell %08h", last_detail[DetailStateDropped]));
    end
    if (resend_requests > cycle / regs.credit_refresh + 1) begin
      fail("more than one resend request per refresh interval");
    end
  endtask

  // Returned bytes reach the selection block with their flow
  aln_csched_pkg::grant_t refund_log[$];

  always @(posedge clk) begin
    for (int lane = 0; lane < aln_csched_pkg::EntryLanes; lane++) begin
      if (rst_n && u_dut.refund[lane].valid) refund_log.push_back(u_dut.refund[lane]);
    end
  end

  task automatic test_refund();
    int source = 25;
    aln_session_t session;
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    raw_sync(source, session);
    send_entries(source, 1'b0, session, one(
                 make_entry(3 * NumClasses + 2, LevelLow, 4096, 16'd1, '0, '0)));
    send_entries(source, 1'b0, session, one(
                 make_entry(7 * NumClasses + 5, LevelLow, 4096, 16'd1, '0, '0)));
    wait_grant(source, 3 * NumClasses + 2, 24'd8);
    wait_grant(source, 7 * NumClasses + 5, 24'd8);
    refund_log.delete();

    send_entries(source, 1'b0, session, one(
                 make_entry(3 * NumClasses + 2, LevelEmpty, 0, 16'd2, 24'd8, 32'd1000)));
    send_entries(source, 1'b0, session, one(
                 make_entry(7 * NumClasses + 5, LevelEmpty, 0, 16'd2, 24'd8, 32'd2500)));
    // A stale entry and a repeated count refund nothing
    send_entries(source, 1'b0, session, one(
                 make_entry(7 * NumClasses + 5, LevelEmpty, 0, 16'd1, 24'd8, 32'd9000)));
    send_entries(source, 1'b0, session, one(
                 make_entry(7 * NumClasses + 5, LevelEmpty, 0, 16'd3, 24'd8, 32'd2500)));
    wait_input_idle();
    repeat (40) @(negedge clk);
    if (refund_log.size() != 2) fail($sformatf("%0d refunds", refund_log.size()));
    if (refund_log[0].flow != {6'(source), 7'(3 * NumClasses + 2)} || refund_log[0].bytes != 1000 ||
        refund_log[1].flow != {6'(source), 7'(7 * NumClasses + 5)} || refund_log[1].bytes != 2500) begin
      fail("refund flow or bytes");
    end
    if (count_credit_returned != 2) fail("returned credit not counted");
  endtask

  // Input waits: cycles a VOQ-state cell is offered and not taken
  longint unsigned input_wait = 0;
  longint unsigned input_wait_max = 0;
  longint unsigned input_wait_total = 0;

  always @(posedge clk) begin
    if (rst_n && voq_state_valid && !voq_state_ready) begin
      input_wait <= input_wait + 1;
      input_wait_total <= input_wait_total + 1;
      if (input_wait + 1 > input_wait_max) input_wait_max <= input_wait + 1;
    end else begin
      input_wait <= 0;
    end
  end

  // Every other card opens a session at once while VOQ-state cells keep
  // arriving. A cell must never wait at the input, because the merge in
  // front of us can hold no link.
  task automatic test_open_burst();
    aln_voq_state_entry_t none[$];
    aln_voq_state_entry_t entries[$];
    int sources[$];
    CreditCell message;
    for (int source = 0; source < NumCards; source++) begin
      if (source != int'(regs.card_id)) sources.push_back(source);
    end
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);

    // Fresh requests from every peer, one a cycle
    foreach (sources[index]) cell_queue.push_back(state_cell(sources[index], 1'b1, '0, none));
    foreach (sources[index]) begin
      next_credit(sources[index], 20000, message);
      if (!message.answer) fail("announcement without the answer flag");
      source_session[sources[index]] = message.session;
    end

    // Each peer synchronizes with a full cell while the next peer opens
    foreach (sources[index]) begin
      entries.delete();
      for (int row = 0; row < EntriesPerVoqCell; row++) begin
        entries.push_back(make_entry(row, LevelLow, 512, 16'd1, '0, '0));
      end
      cell_queue.push_back(state_cell(sources[index], 1'b0, source_session[sources[index]], entries
                           ));
    end
    wait_input_idle();
    $display("%s: %0d cells, longest wait at the input %0d cycles, %0d wait cycles in all",
             test_name, cells_accepted, input_wait_max, input_wait_total);
    if (input_wait_max > 0)
      fail($sformatf("a cell waited %0d cycles at the input", input_wait_max));
    foreach (sources[index]) wait_grant(sources[index], EntriesPerVoqCell - 1, 24'd1);
  endtask

  // Entry lanes: the lane of a flow from its source, port and class, as the
  // specification gives it
  function automatic int lane_of_flow(input int source, input int row);
    int port;
    port = row >> ClassBits;
    return (source ^ row ^ port) & (aln_csched_pkg::EntryLanes - 1);
  endfunction

  int unsigned lane_applied[aln_csched_pkg::EntryLanes];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < aln_csched_pkg::EntryLanes; lane++) begin
        if (u_dut.entry_update[lane].valid || u_dut.stale_state[lane]) lane_applied[lane]++;
      end
    end
  end

  // Sixteen sources whose card numbers are all 0 modulo 4 send full cells at
  // 3.5 entries a cycle. The four lanes must take all of them without a drop
  // and share them about evenly.
  task automatic test_lane_rate();
    int sources[$];
    aln_session_t sessions[16];
    aln_voq_state_entry_t entries[$];
    longint unsigned start;
    int unsigned offered = 0;
    int unsigned applied = 0;
    int unsigned dropped_before;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    for (int index = 0; index < 16; index++) sources.push_back(4 * index);
    foreach (sources[index]) raw_sync(sources[index], sessions[index]);
    dropped_before = count_state_dropped;
    foreach (lane_applied[lane]) lane_applied[lane] = 0;

    start = cycle;
    for (int round = 0; round < 40; round++) begin
      foreach (sources[index]) begin
        entries.delete();
        for (int count = 0; count < EntriesPerVoqCell; count++) begin
          int row = (round * EntriesPerVoqCell + count) % Rows;
          raw_stamp[sources[index]][row] += 16'd1;
          entries.push_back(make_entry(
                            row,
                            LevelLow,
                            512 * (round + 1),
                            raw_stamp[sources[index]][row],
                            raw_granted[sources[index]][row],
                            '0
                            ));
        end
        send_entries(sources[index], 1'b0, sessions[index], entries);
        offered += EntriesPerVoqCell;
        repeat (4) @(negedge clk);
      end
    end
    wait_input_idle();
    repeat (20) @(negedge clk);
    foreach (lane_applied[lane]) applied += lane_applied[lane];
    $display("%s: %0d of %0d entries in %0d cycles, per lane %0d %0d %0d %0d, %0d cells dropped",
             test_name, applied, offered, cycle - start, lane_applied[0], lane_applied[1],
             lane_applied[2], lane_applied[3], count_state_dropped - dropped_before);
    if (count_state_dropped != dropped_before) fail("cells dropped at 3.5 entries a cycle");
    if (applied != offered) fail($sformatf("%0d of %0d entries applied", applied, offered));
    if (cycle - start > offered / 3 + 200) fail("entries applied slower than offered");
    foreach (lane_applied[lane]) begin
      if (lane_applied[lane] < offered / 8)
        fail($sformatf("lane %0d took only %0d entries", lane, lane_applied[lane]));
    end
  endtask

  // Every entry of a source in one lane: that lane alone must keep one entry
  // a cycle, and entries of one flow keep their order through it
  task automatic test_lane_skew();
    int source = 36;
    int rows[$];
    aln_session_t session;
    aln_voq_state_entry_t entries[$];
    longint unsigned start;
    int unsigned offered = 0;
    int unsigned stale_before;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    for (int row = 0; row < Rows; row++) begin
      if (lane_of_flow(source, row) == 2) rows.push_back(row);
    end
    raw_sync(source, session);
    foreach (lane_applied[lane]) lane_applied[lane] = 0;

    start = cycle;
    for (int round = 0; round < 24; round++) begin
      entries.delete();
      for (int count = 0; count < EntriesPerVoqCell; count++) begin
        int row = rows[(round*EntriesPerVoqCell+count)%rows.size()];
        raw_stamp[source][row] += 16'd1;
        entries.push_back(
            make_entry(
            row, LevelLow, 512 * (round + 1), raw_stamp[source][row], raw_granted[source][row], '0
            ));
      end
      send_entries(source, 1'b0, session, entries);
      offered += EntriesPerVoqCell;
      repeat (EntriesPerVoqCell) @(negedge clk);
    end
    wait_input_idle();
    repeat (20) @(negedge clk);
    $display("%s: %0d entries offered to lane 2, per lane %0d %0d %0d %0d in %0d cycles",
             test_name, offered, lane_applied[0], lane_applied[1], lane_applied[2],
             lane_applied[3], cycle - start);
    if (lane_applied[2] != offered) fail("lane 2 did not take every entry");
    if (lane_applied[0] + lane_applied[1] + lane_applied[3] != 0) fail("entries in other lanes");
    if (count_state_dropped != 0) fail("cells dropped at one entry a cycle in one lane");

    // One flow three times in one cell, stamps 3, 2, 4 ahead: the middle one
    // is stale
    stale_before = count_stale_state;
    entries.delete();
    entries.push_back(make_entry(
                      rows[0],
                      LevelLow,
                      4096,
                      raw_stamp[source][rows[0]] + 16'd3,
                      raw_granted[source][rows[0]],
                      '0
                      ));
    entries.push_back(make_entry(
                      rows[0],
                      LevelLow,
                      2048,
                      raw_stamp[source][rows[0]] + 16'd2,
                      raw_granted[source][rows[0]],
                      '0
                      ));
    entries.push_back(make_entry(
                      rows[0],
                      LevelLow,
                      8192,
                      raw_stamp[source][rows[0]] + 16'd4,
                      raw_granted[source][rows[0]],
                      '0
                      ));
    send_entries(source, 1'b0, session, entries);
    wait_input_idle();
    repeat (40) @(negedge clk);
    if (count_stale_state != stale_before + 1) begin
      fail($sformatf(
           "%0d stale entries in a reordered run of one flow", count_stale_state - stale_before));
    end
  endtask

  // Two cells in a row in which every VOQ returns bytes: every refund must
  // reach the buckets at once and the tag update lane through the queues
  aln_csched_pkg::grant_t tag_log[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.tag_refund.valid) tag_log.push_back(u_dut.tag_refund);
  end

  task automatic test_tag_refunds();
    int sources[$] = '{40, 41};
    aln_session_t sessions[2];
    longint unsigned bucket_bytes = 0;
    longint unsigned tag_bytes = 0;
    aln_voq_state_entry_t entries[$];
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    foreach (sources[index]) raw_sync(sources[index], sessions[index]);
    foreach (sources[index]) begin
      entries.delete();
      for (int row = 0; row < EntriesPerVoqCell; row++) begin
        entries.push_back(make_entry(row, LevelLow, 512, 16'd2, '0, '0));
      end
      send_entries(sources[index], 1'b0, sessions[index], entries);
    end
    foreach (sources[index]) begin
      for (int row = 0; row < EntriesPerVoqCell; row++) wait_grant(sources[index], row, 24'd1);
    end
    refund_log.delete();
    tag_log.delete();

    foreach (sources[index]) begin
      entries.delete();
      for (int row = 0; row < EntriesPerVoqCell; row++) begin
        entries.push_back(make_entry(row, LevelEmpty, 0, 16'd3, 24'd1, 32'(100 + row)));
      end
      send_entries(sources[index], 1'b0, sessions[index], entries);
    end
    wait_input_idle();
    repeat (80) @(negedge clk);
    foreach (refund_log[index]) bucket_bytes += refund_log[index].bytes;
    foreach (tag_log[index]) tag_bytes += tag_log[index].bytes;
    $display("%s: %0d refunds of %0d bytes to the buckets, %0d of %0d bytes to the tags",
             test_name, refund_log.size(), bucket_bytes, tag_log.size(), tag_bytes);
    if (refund_log.size() != 2 * EntriesPerVoqCell) fail("refunds missing at the buckets");
    if (tag_log.size() != 2 * EntriesPerVoqCell) fail("refunds missing at the tags");
    if (tag_bytes != bucket_bytes) fail("tag refund bytes differ from the bucket refunds");
  endtask

  // Tag charge with late returns
  // One flow of weight 1 takes 2,048-byte grants and gives part of each back
  // only after a flow of weight 4 in its row has moved the virtual time on
  // with grants of its own. The testbench makes one thing happen at a time
  // and never lets the virtual time pass the first flow's tag, so the rule of
  // the specification gives every tag exactly. The first flow's tag must then
  // end at the advance of its grants less that of its returns. The class
  // version puts the second flow in the next class of the port, and checks
  // the class tags with class weights 1 and 4 in the same way.
  localparam int ChargeSource = 20;
  localparam int ChargeOther = 21;
  localparam int ChargePort = 1;
  localparam int ChargeClass = 2;
  localparam int ChargeRow = ChargePort * NumClasses + ChargeClass;
  localparam int unsigned ChargeGrant = 2048;
  localparam int unsigned ChargeFinal = 8192;
  localparam int unsigned ChargeRounds = 40;

  longint charge_tag_model  [2];
  longint charge_carry_model[2];
  longint charge_time_model;

  function automatic longint spec_advance(input longint bytes, input int weight);
    longint divisor;
    longint reciprocal;
    divisor = (weight == 0) ? 1 : weight;
    reciprocal = ((longint'(1) << 20) + divisor / 2) / divisor;
    return (bytes * reciprocal) >>> 16;
  endfunction

  function automatic void model_charge_grant(input int index, input longint advance);
    longint start;
    longint taken;
    start = (charge_tag_model[index] > charge_time_model) ? charge_tag_model[index] :
        charge_time_model;
    taken = (charge_carry_model[index] < advance) ? charge_carry_model[index] : advance;
    charge_tag_model[index] = start + advance - taken;
    charge_carry_model[index] -= taken;
    charge_time_model = start;
  endfunction

  function automatic void model_charge_refund(input int index, input longint advance);
    if (charge_tag_model[index] - advance >= charge_time_model) begin
      charge_tag_model[index] -= advance;
    end else begin
      charge_carry_model[index] += (charge_tag_model[index] >= charge_time_model) ?
          charge_time_model - (charge_tag_model[index] - advance) : advance;
      charge_tag_model[index] = charge_time_model;
    end
  endfunction

  function automatic longint charge_tag(input int index, input bit class_level);
    if (class_level) return longint'(u_dut.u_grant.u_class.tag_q[ChargeRow+index]);
    if (index == 0)
      return longint'(u_dut.u_grant.u_tags.g_ram[ChargeSource].u_tags.memory[ChargeRow]);
    return longint'(u_dut.u_grant.u_tags.g_ram[ChargeOther].u_tags.memory[ChargeRow]);
  endfunction

  function automatic int unsigned other_bytes();
    return random_range(1, 4) * quantum();
  endfunction

  // One grant of a flow that asks for the given bytes, after which the flow
  // asks for nothing
  task automatic charge_grant(input int source, input int row, input aln_session_t session,
                              inout logic [15:0] stamp, inout logic [23:0] issued,
                              input longint returned, input int unsigned bytes,
                              output longint granted_bytes);
    CreditCell message;
    logic [23:0] granted;
    send_entries(source, 1'b0, session, one(
                 make_entry(row, LevelLow, bytes, stamp++, issued, 32'(returned))));
    next_grant(source, 2000, message);
    granted = granted_for(message, row, 1'b1);
    granted_bytes = longint'(granted - issued) * quantum();
    issued = granted;
    send_entries(source, 1'b0, session, one(
                 make_entry(row, LevelEmpty, 0, stamp++, issued, 32'(returned))));
    wait_input_idle();
    repeat (30) @(negedge clk);
  endtask

  task automatic test_tag_charge(input bit class_level);
    int sources[2] = '{ChargeSource, ChargeOther};
    int rows[2] = '{ChargeRow, class_level ? ChargeRow + 1 : ChargeRow};
    int weights[2];
    aln_session_t sessions[2];
    logic [23:0] issued[2];
    logic [15:0] stamps[2];
    longint returned = 0;
    longint granted_bytes;
    longint charge = 0;
    int unsigned clamps = 0;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate  = 16'(MaxRate);
    regs.root_rate  = 16'(MaxRate);
    if (class_level) regs.class_weight[ChargePort][ChargeClass+1] = 8'd4;
    else regs.source_weight[ChargeOther] = 8'd4;
    foreach (sources[index]) begin
      weights[index] = class_level ? int'(regs.class_weight[ChargePort][ChargeClass+index]) :
          int'(regs.source_weight[sources[index]]);
      raw_sync(sources[index], sessions[index]);
      issued[index] = '0;
      stamps[index] = 16'd2;
      charge_tag_model[index] = 0;
      charge_carry_model[index] = 0;
    end
    charge_time_model = 0;

    for (int round = 0; round < ChargeRounds; round++) begin
      int unsigned return_bytes;
      bit clamp;

      // Grant of the flow, the unused part comes back later
      charge_grant(sources[0], rows[0], sessions[0], stamps[0], issued[0], returned, ChargeGrant,
                   granted_bytes);
      if (granted_bytes != ChargeGrant) fail("grant size of the flow");
      model_charge_grant(0, spec_advance(granted_bytes, weights[0]));
      charge += spec_advance(granted_bytes, weights[0]);

      // The other flow moves the virtual time up to at most the flow's tag,
      // or stops short now and then
      forever begin
        if (charge_tag_model[1] > charge_tag_model[0] || chance(40)) break;
        charge_grant(sources[1], rows[1], sessions[1], stamps[1], issued[1], 0, other_bytes(),
                     granted_bytes);
        model_charge_grant(1, spec_advance(granted_bytes, weights[1]));
      end

      // Late return
      return_bytes = random_range(256, 1792);
      returned += return_bytes;
      clamp = charge_tag_model[0] - spec_advance(return_bytes, weights[0]) < charge_time_model;
      if (clamp) clamps++;
      model_charge_refund(0, spec_advance(return_bytes, weights[0]));
      charge -= spec_advance(return_bytes, weights[0]);
      send_entries(sources[0], 1'b0, sessions[0], one(
                   make_entry(ChargeRow, LevelEmpty, 0, stamps[0]++, issued[0], 32'(returned))));
      wait_input_idle();
      repeat (30) @(negedge clk);
      foreach (sources[index]) begin
        if (charge_tag(index, class_level) != charge_tag_model[index]) begin
          $display("round %0d: tag of source %0d row %0d is %0d, the rule gives %0d", round,
                   sources[index], rows[index], charge_tag(index, class_level),
                   charge_tag_model[index]);
          fail("tag differs from the rule");
        end
      end
    end

    // A last grant takes up the carry
    charge_grant(sources[0], rows[0], sessions[0], stamps[0], issued[0], returned, ChargeFinal,
                 granted_bytes);
    model_charge_grant(0, spec_advance(granted_bytes, weights[0]));
    charge += spec_advance(granted_bytes, weights[0]);
    if (charge_carry_model[0] != 0) fail("carry left after the last grant");
    $display("%s: %0d rounds, %0d returns below the virtual time", test_name, ChargeRounds, clamps);
    $display("%s: tag %0d, used bytes charged %0d", test_name, charge_tag(0, class_level), charge);
    if (clamps == 0) fail("no return came back below the virtual time");
    if (charge_tag(0, class_level) != charge) fail("tag charge differs from the used bytes");
  endtask

  // ---------------------------------------------------------------------
  // Pool-byte audit
  // ---------------------------------------------------------------------

  // The testbench plays the source's segmenter and the reorder unit of one
  // context each. The reference model applies the audit rule of the
  // specification in the order the testbench makes things happen, so every
  // step is given time to pass through the unit before the next one.
  localparam int unsigned AuditSettle = 40;
  localparam longint unsigned CountMask = (1 << 24) - 1;

  typedef struct {
    aln_ctx_seq_t start;
    int unsigned cells;
    int unsigned bytes;
    int unsigned lost_cell;
    bit lost;
  } audit_packet_t;

  class AuditContext;
    int source;
    int tclass;
    aln_session_t session;
    // Source
    aln_ctx_seq_t next_seq;
    longint unsigned sent;
    audit_packet_t packets[$];
    // Reorder
    aln_ctx_seq_t point;
    longint unsigned seen;
    longint unsigned pending;
    longint unsigned beyond;
    longint unsigned lost;
    // Reference model of the audit
    bit report_valid;
    aln_ctx_seq_t start;
    longint unsigned since;
    longint unsigned report_sent;
    aln_ctx_seq_t model_point;
    longint unsigned point_seen;
    bit point_settled;
    longint unsigned released;
    longint unsigned expected;
  endclass

  AuditContext audit_contexts[NumCards][NumClasses];
  longint unsigned audit_released[NumCards];
  int unsigned audit_releases = 0;
  int unsigned audit_queries = 0;
  int unsigned model_queries = 0;
  aln_rob_seen_t seen_drive[$];
  int unsigned answer_delay = 2;

  function automatic AuditContext audit_context(input int source, input int tclass);
    if (audit_contexts[source][tclass] == null) begin
      audit_contexts[source][tclass] = new();
      audit_contexts[source][tclass].source = source;
      audit_contexts[source][tclass].tclass = tclass;
    end
    return audit_contexts[source][tclass];
  endfunction

  // Releases the unit makes
  always @(posedge clk) begin
    if (rst_n && u_dut.audit_release.valid) begin
      audit_released[u_dut.audit_release.src_card] += u_dut.audit_release.bytes;
      audit_releases++;
    end
  end

  // Reference model of the rule
  // A start is old two reorder timeouts after it was first reported. The
  // unit counts in steps of 256 cycles, so the tests keep clear of the 512
  // cycles after that.
  function automatic bit audit_old(input AuditContext context_model);
    longint unsigned age;
    age = cycle - context_model.since;
    if (age >= 2 * longint'(regs.reorder_timeout) + 512) return 1'b1;
    if (age < 2 * longint'(regs.reorder_timeout)) return 1'b0;
    fail($sformatf("report age %0d too close to the reorder timeout", age));
    return 1'b0;
  endfunction

  function automatic bit audit_late(input AuditContext context_model);
    aln_ctx_seq_t short_by;
    short_by = context_model.start - context_model.model_point;
    return context_model.report_valid && short_by != '0 &&
        32'(short_by) <= 32'(regs.window_cells) && audit_old(context_model);
  endfunction

  // A release of the bytes sent before a start less those seen, at most W
  // full cells, and nothing for a negative difference
  function automatic void model_release(input AuditContext context_model,
                                        input longint unsigned sent,
                                        input longint unsigned seen_bytes);
    longint unsigned amount;
    amount = (sent - seen_bytes - context_model.released) & CountMask;
    context_model.report_valid = 1'b0;
    if (amount != 0 && amount < (1 << 23)) begin
      if (amount > 240 * longint'(regs.window_cells)) amount = 240 * longint'(regs.window_cells);
      context_model.expected += amount;
      context_model.released = (context_model.released + amount) & CountMask;
      tb_share[context_model.source] -= longint'(amount);
    end
  endfunction

  // A report at a settled E decides from what the last answer left there
  function automatic void model_audit_report(input AuditContext context_model, input aln_ctx_seq_t start,
                                             input longint unsigned sent);
    aln_ctx_seq_t ahead;
    ahead = start - context_model.model_point;
    if (32'(ahead) > 32'(regs.window_cells)) return;
    if (start == context_model.model_point && context_model.point_settled) begin
      model_release(context_model, sent, context_model.point_seen);
      return;
    end
    if (!(context_model.report_valid && context_model.start == start)) context_model.since = cycle;
    context_model.report_valid = 1'b1;
    context_model.start = start;
    context_model.report_sent = sent;
    if (start == context_model.model_point || audit_late(context_model)) model_queries++;
  endfunction

  // Settled means seen holds every cell before the answer's E. Quiet also
  // needs no accepted cell beyond E, which only the aged start asks for.
  function automatic void model_audit_seen(input AuditContext context_model, input bit answer,
                                           input aln_ctx_seq_t point, input bit settled,
                                           input longint unsigned seen_bytes);
    aln_ctx_seq_t behind;
    bit quiet;
    quiet = settled && context_model.beyond == 0;
    if (!answer) begin
      context_model.model_point = point;
      context_model.point_seen = seen_bytes;
      context_model.point_settled = settled;
    end
    if (!context_model.report_valid) return;
    behind = context_model.model_point - context_model.start;
    if ((behind == '0 && settled && (!answer || point == context_model.model_point)) ||
        (answer && point == context_model.model_point && audit_late(context_model) && quiet)) begin
      model_release(context_model, context_model.report_sent, seen_bytes);
    end else if (behind != '0 && !behind[CtxSeqBits-1]) begin
      context_model.report_valid = 1'b0;
    end
  endfunction

  // Seen reports and answers toward the unit, one a cycle
  function automatic aln_rob_seen_t seen_of(input AuditContext context_model, input bit answer,
                                            input aln_ctx_seq_t point);
    aln_rob_seen_t value;
    value.valid = 1'b1;
    value.answer = answer;
    value.ctx.card = aln_card_t'(context_model.source);
    value.ctx.tclass = aln_class_t'(context_model.tclass);
    value.receive_point = point;
    value.tag = '0;
    value.quiet = context_model.pending == 0 && context_model.beyond == 0;
    value.settled = context_model.pending == 0;
    value.seen_bytes = aln_bytes_t'(context_model.seen);
    return value;
  endfunction

  // The window report goes with each seen report, as reorder sends both.
  // With audit_flood set, every cycle without another answer carries a
  // window answer of source 31, which holds no report, and no window report.
  bit audit_window = 1'b0;
  bit audit_flood = 1'b0;
  int unsigned flood_answers = 0;

  always @(negedge clk) begin
    seen = '0;
    if (audit_window) begin
      window = '0;
      audit_window = 1'b0;
    end
    if (rst_n && seen_drive.size() != 0) begin
      seen = seen_drive.pop_front();
      if (!seen.answer) begin
        window.valid = 1'b1;
        window.ctx = seen.ctx;
        window.receive_point = seen.receive_point;
        audit_window = 1'b1;
      end
    end else if (rst_n && audit_flood) begin
      seen.valid = 1'b1;
      seen.ctx.card = aln_card_t'(31);
      seen.ctx.tclass = aln_class_t'(flood_answers % NumClasses);
      seen.receive_point = aln_ctx_seq_t'(flood_answers / NumClasses);
      seen.quiet = 1'b1;
      seen.settled = 1'b1;
      flood_answers++;
    end
  end

  // Queries are answered from the reorder model a few cycles later
  always @(posedge clk) begin
    if (rst_n && seen_query.valid) begin
      automatic aln_seen_query_t query = seen_query;
      audit_queries++;
      fork
        begin
          AuditContext context_model;
          repeat (answer_delay) @(negedge clk);
          context_model = audit_context(int'(query.ctx.card), int'(query.ctx.tclass));
          model_audit_seen(context_model, 1'b1, query.receive_point, context_model.pending == 0,
                           context_model.seen);
          seen_drive.push_back(seen_of(context_model, 1'b1, query.receive_point));
          seen_drive[$].tag = query.tag;
        end
      join_none
    end
  end

  // A context report in the spare bytes of a VOQ-state cell
  function automatic aln_cell_t with_report(input aln_cell_t message, input int tclass,
                                            input aln_ctx_seq_t start, input longint unsigned sent,
                                            input bit valid);
    aln_context_report_t report;
    aln_cell_hdr_t header;
    header = cell_header(message[0]);
    report = '0;
    report.valid = valid;
    report.tclass = aln_class_t'(tclass);
    report.ctx_seq = start;
    report.bytes = 32'(sent);
    message[header.len_words-1][$bits(aln_context_report_t)-1:0] = report;
    return message;
  endfunction

  // A VOQ-state cell of our session with a context report and no entries
  function automatic aln_cell_t report_cell(input AuditContext context_model,
                                            input aln_ctx_seq_t start,
                                            input longint unsigned sent);
    aln_voq_state_entry_t none[$];
    return with_report(state_cell(context_model.source, 1'b0, context_model.session, none),
                       context_model.tclass, start, sent, 1'b1);
  endfunction

  task automatic send_report(input AuditContext context_model, input aln_ctx_seq_t start,
                             input longint unsigned sent);
    cell_queue.push_back(report_cell(context_model, start, sent));
    wait_input_idle();
    model_audit_report(context_model, start, sent);
    repeat (AuditSettle) @(negedge clk);
    repeat (AuditSettle) @(negedge clk);
  endtask

  task automatic report_now(input AuditContext context_model);
    send_report(context_model, context_model.next_seq, context_model.sent);
  endtask

  // A synchronized source with a grant that covers everything it sends
  task automatic audit_source(input int source, input longint unsigned need,
                              output aln_session_t session);
    CreditCell message;
    longint unsigned granted;
    raw_sync(source, session);
    send_entries(source, 1'b0, session, one(make_entry(0, LevelHigh, need, 16'd1, '0, '0)));
    next_grant(source, 2000, message);
    granted = longint'(granted_for(message, 0, 1'b1)) << regs.credit_quantum_log2;
    tb_share[source] += longint'(granted);
    repeat (AuditSettle) @(negedge clk);
  endtask

  // Source side: a packet, with one lost cell when asked
  function automatic void audit_send(input AuditContext context_model, input int unsigned bytes,
                                     input int lost_cell);
    audit_packet_t packet;
    packet.start = context_model.next_seq;
    packet.cells = (bytes + 239) / 240;
    packet.bytes = bytes;
    packet.lost = lost_cell >= 0;
    packet.lost_cell = (lost_cell >= 0) ? lost_cell : 0;
    context_model.packets.push_back(packet);
    context_model.next_seq += aln_ctx_seq_t'(packet.cells);
    context_model.sent += bytes;
  endfunction

  function automatic int unsigned cell_bytes(input audit_packet_t packet, input int unsigned index);
    return (index + 1 < packet.cells) ? 240 : packet.bytes - 240 * (packet.cells - 1);
  endfunction

  // Reorder side: the oldest packet is released whole, or dropped at a
  // timeout without its lost cell. With early set the window report leaves
  // before the pool release, as the release engine can make it.
  task automatic audit_deliver(input AuditContext context_model, input bit early);
    audit_packet_t packet;
    int unsigned present;
    packet = context_model.packets.pop_front();
    present = packet.bytes;
    if (packet.lost) begin
      present -= cell_bytes(packet, packet.lost_cell);
      context_model.lost += cell_bytes(packet, packet.lost_cell);
    end
    context_model.pending += present;
    context_model.point = packet.start + aln_ctx_seq_t'(packet.cells);
    if (early) begin
      model_audit_seen(context_model, 1'b0, context_model.point, 1'b0, context_model.seen);
      seen_drive.push_back(seen_of(context_model, 1'b0, context_model.point));
      repeat (AuditSettle) @(negedge clk);
    end
    if (present != 0) queue_release(context_model.source, present, packet.lost);
    context_model.pending -= present;
    context_model.seen += present;
    if (!early) begin
      model_audit_seen(context_model, 1'b0, context_model.point, 1'b1, context_model.seen);
      seen_drive.push_back(seen_of(context_model, 1'b0, context_model.point));
    end
    repeat (AuditSettle) @(negedge clk);
  endtask

  function automatic AuditContext audit_start(input int source, input int tclass,
                                              input aln_session_t session);
    AuditContext context_model;
    audit_contexts[source][tclass] = null;
    context_model = audit_context(source, tclass);
    context_model.session = session;
    audit_released[source] = 0;
    return context_model;
  endfunction

  // The unit released what the model expects, and its share of the pool
  // holds what was granted less every release
  task automatic check_audit(input int source, input longint unsigned lost_bytes);
    longint unsigned expected;
    expected = 0;
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      if (audit_contexts[source][tclass] != null) expected += audit_contexts[source][tclass].expected;
    end
    repeat (AuditSettle) @(negedge clk);
    if (expected != lost_bytes) begin
      fail($sformatf("model releases %0d bytes of source %0d, %0d were lost", expected, source,
                     lost_bytes));
    end
    if (audit_queries != model_queries) begin
      fail($sformatf("%0d queries of the seen count, the model expects %0d", audit_queries,
                     model_queries));
    end
    if (audit_released[source] != expected) begin
      fail($sformatf("audit released %0d bytes of source %0d, expected %0d",
                     audit_released[source], source, expected));
    end
    if (longint'(u_dut.u_pool.share_q[source]) != tb_share[source]) begin
      fail($sformatf("share of source %0d is %0d, expected %0d", source,
                     u_dut.u_pool.share_q[source], tb_share[source]));
    end
  endtask

  // One lost cell is released once, when E reaches the reported start
  task automatic test_audit_single();
    aln_session_t session;
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    audit_source(21, 100000, session);
    context_model = audit_start(21, 2, session);
    audit_send(context_model, 1000, -1);
    audit_send(context_model, 700, 1);
    audit_send(context_model, 300, -1);
    report_now(context_model);
    repeat (3) audit_deliver(context_model, 1'b0);
    check_audit(21, 240);
    if (audit_releases != 1) fail($sformatf("%0d releases for one loss", audit_releases));

    // Nothing more is released for a second report at the same start, which
    // finds E settled there and needs no query
    report_now(context_model);
    check_audit(21, 240);
    if (audit_releases != 1 || audit_queries != 0) begin
      fail($sformatf("%0d releases and %0d queries after a repeated report", audit_releases,
                     audit_queries));
    end
    $display("%s: released %0d bytes in %0d release", test_name, audit_released[21],
             audit_releases);
  endtask

  // PA-3: a context that always holds cells beyond E loses a cell, and the
  // settled answer that brings E to the reported start releases it,
  // although the context is never empty
  task automatic test_audit_busy();
    aln_session_t session;
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    audit_source(24, 100000, session);
    context_model = audit_start(24, 3, session);
    context_model.beyond = 2;
    audit_send(context_model, 1000, -1);
    audit_send(context_model, 700, 1);
    audit_send(context_model, 300, -1);
    report_now(context_model);
    repeat (3) audit_deliver(context_model, 1'b0);
    check_audit(24, 240);
    if (audit_releases != 1) fail($sformatf("%0d releases for one loss", audit_releases));

    // A second loss, reported while E already sits at its start, decides
    // from the settled E without a query, still with cells beyond E
    audit_send(context_model, 500, 2);
    audit_deliver(context_model, 1'b0);
    report_now(context_model);
    check_audit(24, 260);
    if (audit_releases != 2 || audit_queries != 0) begin
      fail($sformatf("%0d releases and %0d queries for two losses", audit_releases, audit_queries));
    end
    $display("%s: released %0d bytes in %0d releases with cells beyond E", test_name,
             audit_released[24], audit_releases);
  endtask

  // R5-7: the same loss reported again and again, and E passing several
  // reported starts, releases it once
  task automatic test_audit_repeat();
    aln_session_t session;
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    audit_source(22, 100000, session);
    context_model = audit_start(22, 5, session);
    audit_send(context_model, 2000, 3);
    audit_deliver(context_model, 1'b0);
    for (int round = 0; round < 6; round++) begin
      report_now(context_model);
      audit_send(context_model, 64 + 100 * round, -1);
      audit_deliver(context_model, 1'b0);
    end
    repeat (4) report_now(context_model);
    check_audit(22, 240);
    if (audit_releases != 1) fail($sformatf("%0d releases for one loss", audit_releases));
    $display("%s: %0d queries, %0d release", test_name, audit_queries, audit_releases);
  endtask

  // R5-8: a timeout leaves E inside the lost packet, the late cell after it
  // is skipped and released by reorder, and only the cell that never came
  // is released by the audit
  task automatic test_audit_late_tail();
    aln_session_t session;
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    audit_source(23, 100000, session);
    context_model = audit_start(23, 0, session);

    // Cells 0 (SOP) and 1 present, 2 late, 3 (EOP, 100 bytes) never
    audit_send(context_model, 820, 3);
    void'(context_model.packets.pop_front());
    context_model.lost += 100;
    queue_release(23, 480, 1'b1);
    context_model.seen += 480;
    context_model.point = 2;
    model_audit_seen(context_model, 1'b0, 2, 1'b1, context_model.seen);
    seen_drive.push_back(seen_of(context_model, 1'b0, 2));
    repeat (AuditSettle) @(negedge clk);
    report_now(context_model);

    // The late cell is skipped (E = 3)
    queue_release(23, 240, 1'b1);
    context_model.seen += 240;
    context_model.point = 3;
    model_audit_seen(context_model, 1'b0, 3, 1'b1, context_model.seen);
    seen_drive.push_back(seen_of(context_model, 1'b0, 3));
    repeat (AuditSettle) @(negedge clk);
    if (audit_releases != 0) fail("released before E reached the reported start");

    // The next packet's cells time out the lost EOP, E moves to 4 and on
    audit_send(context_model, 500, -1);
    context_model.point = 4;
    model_audit_seen(context_model, 1'b0, 4, 1'b1, context_model.seen);
    seen_drive.push_back(seen_of(context_model, 1'b0, 4));
    repeat (AuditSettle) @(negedge clk);
    audit_deliver(context_model, 1'b0);
    report_now(context_model);
    check_audit(23, 100);
    if (audit_releases != 1) fail($sformatf("%0d releases", audit_releases));
    $display("%s: released %0d bytes", test_name, audit_released[23]);
  endtask

  // R5-9: reports that pair an old session's counts with the new session
  // release nothing, and the new session's own reports still work
  task automatic test_audit_session();
    aln_session_t session;
    CreditCell message;
    aln_voq_state_entry_t none[$];
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    // A short hold-off lets the source restart soon after its first session
    regs.reorder_timeout = 24'd100;
    audit_source(24, 100000, session);
    context_model = audit_start(24, 6, session);
    for (int packet = 0; packet < 40; packet++) audit_send(context_model, 1500, -1);
    repeat (40) audit_deliver(context_model, 1'b0);

    // A report of the old session still queued when the source restarts
    cell_queue.push_back(report_cell(context_model, context_model.next_seq + 14'd8, 1000000));
    cell_queue.push_back(state_cell(24, 1'b1, '0, none));
    next_credit(24, 2000, message);
    while (!message.answer) next_credit(24, 2000, message);
    session = message.session;
    cell_queue.push_back(state_cell(24, 1'b0, session, none));
    wait_input_idle();
    repeat (Rows + 80) @(negedge clk);
    tb_share[24] = 0;
    audit_send_grant(24, session);

    context_model = audit_start(24, 6, session);
    // Old counts in a new-session cell: far ahead of E, then inside the
    // window with a negative difference
    send_report(context_model, 14'd280, 67200);
    send_report(context_model, 14'd0, CountMask);
    send_report(context_model, 14'd10, CountMask - 300000);
    if (audit_releases != 0) fail("released on an old report");

    audit_send(context_model, 2400, 4);
    audit_send(context_model, 240, -1);
    audit_deliver(context_model, 1'b0);
    audit_deliver(context_model, 1'b0);
    if (audit_releases != 0) fail("released at an old start");
    report_now(context_model);
    check_audit(24, 240);
    $display("%s: released %0d bytes, %0d queries", test_name, audit_released[24], audit_queries);
  endtask

  // A report with valid = 0 is ignored, whatever its other fields hold
  task automatic test_audit_invalid();
    aln_session_t session;
    AuditContext context_model;
    aln_voq_state_entry_t none[$];
    regs.pool_bytes = 24'(MaxPool);
    audit_source(27, 100000, session);
    context_model = audit_start(27, 3, session);
    audit_send(context_model, 1000, 2);
    audit_send(context_model, 300, -1);
    repeat (2) audit_deliver(context_model, 1'b0);

    // E = s and the bytes of the lost cell, but not valid
    cell_queue.push_back(with_report(state_cell(27, 1'b0, session, none), 3,
                                     context_model.next_seq, context_model.sent, 1'b0));
    cell_queue.push_back(with_report(state_cell(27, 1'b0, session, none), 0, '0, 0, 1'b0));
    wait_input_idle();
    repeat (2 * AuditSettle) @(negedge clk);
    if (audit_releases != 0 || audit_queries != 0) fail("an invalid report was used");

    report_now(context_model);
    check_audit(27, 240);
    if (audit_releases != 1) fail($sformatf("%0d releases", audit_releases));
    $display("%s: released %0d bytes, %0d queries", test_name, audit_released[27], audit_queries);
  endtask

  // A loss of more than W full cells between two decisions is released W
  // cells at a time, by the reports that follow
  task automatic test_audit_cap();
    aln_session_t session;
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    regs.window_cells = 9'd64;
    audit_source(29, 100000, session);
    context_model = audit_start(29, 5, session);
    for (int packet = 0; packet < 70; packet++) audit_send(context_model, 480, 1);
    audit_send(context_model, 300, -1);
    repeat (71) audit_deliver(context_model, 1'b0);
    report_now(context_model);
    if (audit_releases != 1 || audit_released[29] != 15360) begin
      fail($sformatf("first decision released %0d bytes in %0d", audit_released[29],
                     audit_releases));
    end
    report_now(context_model);
    report_now(context_model);
    check_audit(29, 70 * 240);
    if (audit_releases != 2) fail($sformatf("%0d releases", audit_releases));
    $display("%s: released %0d bytes in %0d releases", test_name, audit_released[29],
             audit_releases);
  endtask

  // The cell that synchronizes a new session carries a report, which is not
  // used, and the first applied cell's report is
  task automatic test_audit_sync_report();
    aln_session_t session;
    CreditCell message;
    aln_voq_state_entry_t none[$];
    AuditContext context_model;
    regs.pool_bytes = 24'(MaxPool);
    regs.reorder_timeout = 24'd100;
    audit_source(28, 100000, session);
    repeat (1000) @(negedge clk);

    cell_queue.push_back(state_cell(28, 1'b1, '0, none));
    next_credit(28, 2000, message);
    while (!message.answer) next_credit(28, 2000, message);
    session = message.session;
    cell_queue.push_back(with_report(state_cell(28, 1'b0, session, none), 4, 14'd2, 480, 1'b1));
    wait_input_idle();
    repeat (Rows + 80) @(negedge clk);
    tb_share[28] = 0;
    audit_send_grant(28, session);

    context_model = audit_start(28, 4, session);
    audit_send(context_model, 240, 0);
    audit_send(context_model, 240, -1);
    repeat (2) audit_deliver(context_model, 1'b0);
    if (audit_releases != 0 || audit_queries != 0) begin
      fail("the report of the synchronizing cell was used");
    end
    report_now(context_model);
    check_audit(28, 240);
    if (audit_releases != 1) fail($sformatf("%0d releases", audit_releases));
    $display("%s: released %0d bytes, %0d queries", test_name, audit_released[28], audit_queries);
  endtask

  // PA-4: window answers of a context with no report stream in every cycle
  // while eight contexts of another source report their losses at E = s.
  // The answers must not keep the reports from the table, so each loss is
  // released once.
  task automatic test_audit_answer_load();
    aln_session_t session;
    AuditContext contexts[NumClasses];
    regs.pool_bytes = 24'(MaxPool);
    audit_source(30, 100000, session);
    foreach (contexts[tclass]) begin
      contexts[tclass] = audit_start(30, tclass, session);
      audit_send(contexts[tclass], 1000, 2);
      audit_send(contexts[tclass], 300, -1);
      repeat (2) audit_deliver(contexts[tclass], 1'b0);
    end
    audit_flood = 1'b1;
    foreach (contexts[tclass]) report_now(contexts[tclass]);
    repeat (200) @(negedge clk);
    audit_flood = 1'b0;
    check_audit(30, NumClasses * 240);
    if (audit_releases != NumClasses) fail($sformatf("%0d releases", audit_releases));
    $display("%s: %0d releases beside %0d window answers", test_name, audit_releases,
             flood_answers);
  endtask

  // PA-2: the answer to a query carries the generation it was asked in. An
  // answer of the old generation that arrives long after a session step is
  // ignored, even at E = s with a stored report, and the answer of the new
  // generation decides.
  task automatic test_audit_late_answer();
    aln_session_t session;
    CreditCell message;
    aln_voq_state_entry_t none[$];
    AuditContext context_model;
    aln_rob_seen_t stale;
    logic [AuditTagBits-1:0] old_tag;
    regs.pool_bytes = 24'(MaxPool);
    regs.reorder_timeout = 24'd100;
    audit_source(24, 100000, session);
    repeat (1000) @(negedge clk);
    old_tag = u_dut.u_audit.tag_q[24];

    cell_queue.push_back(state_cell(24, 1'b1, '0, none));
    next_credit(24, 2000, message);
    while (!message.answer) next_credit(24, 2000, message);
    session = message.session;
    cell_queue.push_back(state_cell(24, 1'b0, session, none));
    wait_input_idle();
    repeat (Rows + 80) @(negedge clk);
    if (u_dut.u_audit.tag_q[24] == old_tag) fail("no session step");
    tb_share[24] = 0;
    audit_send_grant(24, session);

    context_model = audit_start(24, 6, session);
    audit_send(context_model, 1000, 1);
    audit_send(context_model, 300, -1);
    audit_deliver(context_model, 1'b0);
    audit_deliver(context_model, 1'b1);
    answer_delay = 300;
    report_now(context_model);
    if (audit_queries != 1) fail($sformatf("%0d queries", audit_queries));

    // Nothing seen and nothing waiting, which would release every byte sent
    stale = seen_of(context_model, 1'b1, context_model.point);
    stale.seen_bytes = '0;
    stale.quiet = 1'b1;
    stale.settled = 1'b1;
    stale.tag = old_tag;
    seen_drive.push_back(stale);
    repeat (2 * AuditSettle) @(negedge clk);
    if (audit_releases != 0) fail("released on an answer of the old generation");
    repeat (300) @(negedge clk);
    answer_delay = 2;
    check_audit(24, 240);
    if (audit_releases != 1) fail($sformatf("%0d releases", audit_releases));
    $display("%s: released %0d bytes, %0d queries", test_name, audit_released[24], audit_queries);
  endtask

  task automatic audit_send_grant(input int source, input aln_session_t session);
    CreditCell message;
    longint unsigned granted;
    send_entries(source, 1'b0, session, one(make_entry(1, LevelHigh, 100000, 16'd1, '0, '0)));
    next_grant(source, 2000, message);
    granted = longint'(granted_for(message, 1, 1'b1)) << regs.credit_quantum_log2;
    tb_share[source] += longint'(granted);
    repeat (AuditSettle) @(negedge clk);
  endtask

  // A report whose start is behind E or beyond E + W is ignored, and one at
  // the far edge of the window is kept
  task automatic test_audit_range();
    aln_session_t session;
    AuditContext context_model;
    longint unsigned lost_before;
    regs.pool_bytes = 24'(MaxPool);
    audit_source(25, 150000, session);
    context_model = audit_start(25, 1, session);
    for (int packet = 0; packet < 20; packet++) audit_send(context_model, 240, -1);
    audit_send(context_model, 240, 0);
    for (int packet = 0; packet < 300; packet++) audit_send(context_model, 240, -1);

    // Behind E after the first 21 packets
    repeat (21) audit_deliver(context_model, 1'b0);
    send_report(context_model, 14'd20, 4800);
    // Beyond E + W
    send_report(context_model, context_model.point + 14'd257, 240 * (21 + 257));
    lost_before = context_model.lost;
    repeat (257) audit_deliver(context_model, 1'b0);
    if (audit_releases != 0) fail("released on a report outside the window");

    // Exactly E + W is kept
    send_report(context_model, context_model.point + 14'd256, 240 * (278 + 256));
    repeat (22) audit_deliver(context_model, 1'b0);
    if (audit_releases != 0) fail("released before E reached the report");
    check_audit(25, 0);
    while (context_model.packets.size() != 0) audit_deliver(context_model, 1'b0);
    report_now(context_model);
    check_audit(25, lost_before);
    $display("%s: released %0d bytes", test_name, audit_released[25]);
  endtask

  // The last cell of a context's last packet is lost, so E stays on it. The
  // bytes are released once the reported start is two reorder timeouts old,
  // and not before. A release after one timeout would meet a cell rescued
  // late, so the report at 5,400 cycles must still release nothing.
  task automatic test_audit_idle_tail();
    aln_session_t session;
    AuditContext context_model;
    audit_packet_t packet;
    regs.pool_bytes = 24'(MaxPool);
    regs.reorder_timeout = 24'd3000;
    audit_source(26, 100000, session);
    context_model = audit_start(26, 7, session);
    audit_send(context_model, 1000, -1);
    audit_send(context_model, 600, 2);
    audit_deliver(context_model, 1'b0);

    // Cells 5 and 6 arrive, 7 (EOP) is lost, and the timeout leaves E on it
    packet = context_model.packets.pop_front();
    context_model.lost += 120;
    queue_release(26, 480, 1'b1);
    context_model.seen += 480;
    context_model.point = 7;
    model_audit_seen(context_model, 1'b0, 7, 1'b1, context_model.seen);
    seen_drive.push_back(seen_of(context_model, 1'b0, 7));
    repeat (AuditSettle) @(negedge clk);

    report_now(context_model);
    repeat (2000) @(negedge clk);
    report_now(context_model);
    repeat (3400) @(negedge clk);
    report_now(context_model);
    if (audit_releases != 0 || audit_queries != 0) fail("released before the start was old");
    repeat (1200) @(negedge clk);
    report_now(context_model);
    check_audit(26, 120);
    if (audit_releases != 1) fail($sformatf("%0d releases", audit_releases));

    // Once released, an old start releases nothing more
    repeat (3600) @(negedge clk);
    report_now(context_model);
    check_audit(26, 120);
    if (audit_releases != 1) fail($sformatf("%0d releases after a second old report",
                                            audit_releases));
    $display("%s: released %0d bytes, %0d queries", test_name, audit_released[26], audit_queries);
  endtask

  // Sessions of one source open while window reports of another stream
  // through the table, one a cycle. Every round the other source's reported
  // start sits one step further into the stream, so that one round puts the
  // report's E = s exactly on the opening. Each opening must leave the
  // first source's contexts empty and take nothing of the other's.
  task automatic test_audit_session_traffic();
    aln_session_t session_a;
    aln_session_t session_b;
    CreditCell message;
    aln_voq_state_entry_t none[$];
    AuditContext context_a;
    AuditContext context_b;
    longint unsigned lost_b = 0;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    regs.reorder_timeout = 24'd100;
    audit_source(27, 100000, session_a);
    audit_source(28, 400000, session_b);
    context_b = audit_start(28, 3, session_b);
    for (int round = 0; round < 24; round++) begin
      aln_ctx_seq_t first;
      longint unsigned sent_before;
      context_a = audit_start(27, 3, session_a);
      audit_send(context_a, 500, -1);
      audit_deliver(context_a, 1'b0);
      send_report(context_a, context_a.point + 14'd5, context_a.sent + 1000);

      // One lost cell, then a stream of whole one-cell packets
      first = context_b.next_seq;
      sent_before = context_b.sent;
      audit_send(context_b, 240, 0);
      repeat (39) audit_send(context_b, 240, -1);
      send_report(context_b, first + aln_ctx_seq_t'(1 + round), sent_before + 240 * (1 + round));

      cell_queue.push_back(state_cell(27, 1'b1, '0, none));
      repeat (2) @(negedge clk);
      while (context_b.packets.size() != 0) begin
        audit_packet_t packet;
        packet = context_b.packets.pop_front();
        if (packet.lost) begin
          context_b.lost += 240;
          lost_b += 240;
        end else begin
          queue_release(28, 240, 1'b0);
          context_b.seen += 240;
        end
        context_b.point = packet.start + 1'b1;
        model_audit_seen(context_b, 1'b0, context_b.point, 1'b1, context_b.seen);
        seen_drive.push_back(seen_of(context_b, 1'b0, context_b.point));
      end

      next_credit(27, 2000, message);
      while (!message.answer) next_credit(27, 2000, message);
      session_a = message.session;
      cell_queue.push_back(state_cell(27, 1'b0, session_a, none));
      wait_input_idle();
      repeat (Rows + 80) @(negedge clk);
      tb_share[27] = 0;
      audit_send_grant(27, session_a);

      // The new session starts from E = 0 with no report
      context_a = audit_start(27, 3, session_a);
      send_report(context_a, 14'd0, 0);
      audit_send(context_a, 300, 0);
      audit_deliver(context_a, 1'b0);
      report_now(context_a);
      check_audit(27, 240);

      // A missed release would be made up at the next one, so the other
      // source is checked every round
      check_audit(28, lost_b);
    end
    $display("%s: %0d bytes of the other source released, %0d queries", test_name,
             audit_released[28], audit_queries);
  endtask

  // Cycles in which a session step meets a current op of another source at S2
  int unsigned steps_beside_op = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_audit.clear_i.valid && u_dut.u_audit.s2_q.valid &&
        u_dut.u_audit.s2_current_q &&
        u_dut.u_audit.s2_q.ctx[ClassBits+:aln_csched_pkg::SourceBits] != u_dut.u_audit.clear_i.source) begin
      steps_beside_op++;
    end
  end

  // A session step must kill only the ops of its own source. Each round
  // opens a new session of one source and sends the answer that decides
  // another source's lost cell one cycle later than the round before, from
  // eight cycles ahead of the opening cell to 23 after it, so some round
  // puts that answer at S2 in the cycle of the step. Every round must
  // release the lost cell.
  task automatic test_audit_step_other_source();
    aln_session_t session_a;
    aln_session_t session_b;
    CreditCell message;
    aln_voq_state_entry_t none[$];
    AuditContext context_b;
    longint unsigned lost_b = 0;
    int unsigned rounds_met = 0;
    string delays_met = "";
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    regs.reorder_timeout = 24'd100;
    audit_source(27, 100000, session_a);
    audit_source(28, 400000, session_b);
    context_b = audit_start(28, 3, session_b);
    for (int delay = -8; delay < 24; delay++) begin
      audit_packet_t packet;
      int unsigned met_before;

      // A one-cell packet that is lost, reported at the start behind it
      audit_send(context_b, 240, 0);
      report_now(context_b);

      met_before = steps_beside_op;
      if (delay >= 0) begin
        cell_queue.push_back(state_cell(27, 1'b1, '0, none));
        repeat (delay) @(negedge clk);
      end
      packet = context_b.packets.pop_front();
      context_b.lost += 240;
      lost_b += 240;
      context_b.point = packet.start + 1'b1;
      model_audit_seen(context_b, 1'b0, context_b.point, 1'b1, context_b.seen);
      seen_drive.push_back(seen_of(context_b, 1'b0, context_b.point));
      if (delay < 0) begin
        repeat (-delay) @(negedge clk);
        cell_queue.push_back(state_cell(27, 1'b1, '0, none));
      end

      next_credit(27, 2000, message);
      while (!message.answer) next_credit(27, 2000, message);
      session_a = message.session;
      cell_queue.push_back(state_cell(27, 1'b0, session_a, none));
      wait_input_idle();
      repeat (Rows + 80) @(negedge clk);
      tb_share[27] = 0;
      audit_send_grant(27, session_a);
      if (steps_beside_op != met_before) begin
        rounds_met++;
        delays_met = $sformatf("%s %0d", delays_met, delay);
      end
      check_audit(28, lost_b);
    end
    if (rounds_met == 0) fail("no session step met the other source's answer at S2");
    $display("%s: the step met the answer at delays%s, %0d bytes released", test_name,
             delays_met, audit_released[28]);
  endtask

  // Lost, repeated and late reports over eight contexts of two sources,
  // with losses, window reports ahead of their releases and slow answers.
  // The audit may never release a lost cell's bytes before reorder has
  // passed the cell, and it releases every lost byte once the contexts end
  // on a whole packet and report.
  task automatic test_audit_reports();
    int sources[$] = '{30, 47};
    aln_session_t sessions[NumCards];
    AuditContext contexts[$];
    aln_cell_t late_cells[$];
    longint unsigned lost_total[NumCards];
    int unsigned reports_sent = 0;
    int unsigned reports_lost = 0;
    int unsigned reports_repeated = 0;
    int unsigned reports_late = 0;
    regs.pool_bytes = 24'(MaxPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    foreach (sources[index]) begin
      audit_source(sources[index], 400000, sessions[sources[index]]);
      for (int tclass = 0; tclass < 4; tclass++) begin
        contexts.push_back(audit_start(sources[index], tclass, sessions[sources[index]]));
      end
      lost_total[sources[index]] = 0;
    end
    for (int step = 0; step < 600; step++) begin
      AuditContext context_model;
      context_model = contexts[random_range(0, contexts.size() - 1)];
      answer_delay = random_range(1, 30);
      case (random_range(0, 5))
        0, 1: begin
          int unsigned bytes;
          bytes = random_range(64, 4000);
          audit_send(context_model, bytes, chance(150) ? int'(random_range(0, (bytes + 239) / 240 - 1)) : -1);
        end
        2, 3: if (context_model.packets.size() > 1) audit_deliver(context_model, chance(300));
        default: begin
          aln_cell_t message;
          reports_sent++;
          message = report_cell(context_model, context_model.next_seq, context_model.sent);
          if (chance(200)) begin
            reports_lost++;
          end else if (chance(200)) begin
            late_cells.push_back(message);
            reports_late++;
          end else begin
            send_report(context_model, context_model.next_seq, context_model.sent);
            if (chance(300)) begin
              send_report(context_model, context_model.next_seq, context_model.sent);
              reports_repeated++;
            end
          end
          if (late_cells.size() != 0 && chance(300)) begin
            aln_cell_t late;
            aln_context_report_t report;
            aln_cell_hdr_t header;
            AuditContext owner;
            late = late_cells.pop_front();
            header = cell_header(late[0]);
            report = aln_context_report_t'(late[header.len_words-1][$bits(aln_context_report_t)-1:0]);
            owner = audit_context(int'(header.src_card), int'(report.tclass));
            send_report(owner, report.ctx_seq, longint'(report.bytes));
          end
        end
      endcase

      // Never more than the bytes of lost cells that reorder has passed
      foreach (sources[index]) begin
        longint unsigned passed = 0;
        foreach (contexts[position]) begin
          if (contexts[position].source == sources[index]) passed += contexts[position].lost;
        end
        if (audit_released[sources[index]] > passed) begin
          fail($sformatf("source %0d: %0d bytes released, only %0d lost behind E",
                         sources[index], audit_released[sources[index]], passed));
        end
      end
    end

    // Every context ends on a whole packet and reports
    foreach (contexts[position]) begin
      audit_send(contexts[position], 500, -1);
      while (contexts[position].packets.size() != 0) audit_deliver(contexts[position], 1'b0);
      report_now(contexts[position]);
      lost_total[contexts[position].source] += contexts[position].lost;
    end
    foreach (sources[index]) check_audit(sources[index], lost_total[sources[index]]);
    $display("%s: %0d reports (%0d lost, %0d repeated, %0d late), %0d queries, %0d releases",
             test_name, reports_sent, reports_lost, reports_repeated, reports_late, audit_queries,
             audit_releases);
    if (audit_releases < 10 || reports_late == 0 || reports_lost == 0) fail("weak run");
  endtask

  // Pool claims
  // Every flow asks for 9,216-byte packets with NEED_CAP 9,216 and POOL_BYTES
  // 16,384, so the pool holds one grant at a time. The source releases each
  // packet a fixed delay after its credit cell, as reorder would, and asks
  // again as soon as the cell arrives. The pool still holds its grant then,
  // so that request is refused and the flow becomes the claimant. The other
  // flows join after it with tags that put them ahead of it in the selection.
  localparam int ClaimPort = 9;
  localparam int unsigned ClaimPacket = 9216;
  localparam int unsigned ClaimPool = 16384;
  localparam int unsigned ClaimPackets = 12;
  localparam int unsigned ClaimReleaseDelay = 300;

  // A grant waits for the release of the grant before it, which takes the
  // credit cell of that grant, the release delay, and the decision on the
  // claimant once the room is back
  localparam int unsigned ClaimGapLimit = BuildCycles + ClaimReleaseDelay + EntryToGrantCycles;

  int claim_sources[$];
  int claim_rows[$];
  int unsigned claim_grants_start[$];
  int unsigned claim_grants_seen[$];
  bit claim_watch = 1'b0;
  int unsigned claim_issued_seen = 0;
  int unsigned claim_refusals_seen = 0;
  longint unsigned claim_grant_cycle = 0;
  longint unsigned claim_gap_max = 0;
  int claim_last_source = -1;
  int claim_last_row = -1;
  longint unsigned claim_last_cell_cycle = 0;

  function automatic string claim_last_grant();
    if (claim_last_source < 0) return "no grant seen";
    return $sformatf("last grant to source %0d row %0d (its grant %0d) in a cell at cycle %0d",
                     claim_last_source, claim_last_row,
                     flow_of(claim_last_source, claim_last_row).grants, claim_last_cell_cycle);
  endfunction

  // Claim latency, read inside the unit: from the first cycle in which the
  // room covers the claim to the claimant's decision, leaving out cycles in
  // which a bucket is below zero or the claimant's source is closed. The
  // steer gives 12 cycles, and a full pick register or an audit of the flow
  // in the pipeline can hold the steered pick up to four more.
  localparam int unsigned ClaimDecideLimit = 16;

  longint unsigned claim_covered = 0;
  bit claim_covering = 1'b0;
  longint unsigned claim_latency_max = 0;

  always @(negedge clk) begin
    if (claim_watch) begin
      automatic aln_csched_pkg::flow_t claimant = u_dut.u_flow.claim_flow_q;
      automatic bit decided = u_dut.u_flow.grant_o.valid && u_dut.u_flow.grant_o.flow == claimant;
      if (claim_covering && decided) begin
        if (cycle - claim_covered > claim_latency_max) claim_latency_max = cycle - claim_covered;
        if (cycle - claim_covered > longint'(ClaimDecideLimit)) begin
          fail($sformatf("claimant decided %0d cycles after the room covered its claim",
                         cycle - claim_covered));
        end
        claim_covering = 1'b0;
      end else if (u_dut.u_flow.claim_valid_q &&
                   u_dut.u_flow.claim_bytes_q <= u_dut.u_flow.room_i) begin
        automatic bit held_back = !u_dut.u_grant.root_ok ||
            !u_dut.u_grant.port_ok[claimant.row[aln_csched_pkg::RowBits-1:ClassBits]] ||
            !u_dut.u_grant.open_sources[claimant.source];
        if (!claim_covering) claim_covered = cycle;
        else if (held_back) claim_covered++;
        claim_covering = 1'b1;
      end else begin
        claim_covering = 1'b0;
      end
    end
  end

  // Gaps between the unit's grants while a watched flow has packets waiting
  always @(negedge clk) begin
    if (claim_watch) begin
      automatic bit waiting = 1'b0;
      foreach (claim_sources[index]) begin
        FlowModel flow;
        flow = flow_of(claim_sources[index], claim_rows[index]);
        if (flow.grants != claim_grants_seen[index]) begin
          claim_grants_seen[index] = flow.grants;
          claim_last_source = claim_sources[index];
          claim_last_row = claim_rows[index];
          claim_last_cell_cycle = cycle;
        end
        if (flow.depth != 0) waiting = 1'b1;
      end

      if (count_credit_issued != claim_issued_seen) begin
        if (cycle - claim_grant_cycle > claim_gap_max) claim_gap_max = cycle - claim_grant_cycle;
        claim_issued_seen = count_credit_issued;
        claim_refusals_seen = count_pool_full;
        claim_grant_cycle = cycle;
      end else if (waiting && cycle - claim_grant_cycle > longint'(ClaimGapLimit)) begin
        report_stuck_flows();
        fail($sformatf("no grant for %0d cycles after the one at cycle %0d, %0d pool refusals, %s",
                       cycle - claim_grant_cycle, claim_grant_cycle,
                       count_pool_full - claim_refusals_seen, claim_last_grant()));
      end
    end
  end

  task automatic claim_setup(input int sources[$]);
    regs.need_cap = 24'(ClaimPacket);
    regs.pool_bytes = 24'(ClaimPool);
    regs.port_rate = 16'(MaxRate);
    regs.root_rate = 16'(MaxRate);
    release_delay_low = ClaimReleaseDelay;
    release_delay_high = ClaimReleaseDelay;
    drop_per_mille = 0;
    foreach (sources[index]) model_start_source(sources[index]);
    repeat (400) @(negedge clk);
    foreach (sources[index]) begin
      if (!source_adopted[sources[index]]) begin
        fail($sformatf("source %0d has no session", sources[index]));
      end
    end
  endtask

  // One packet, granted and released before the next step
  task automatic claim_single(input int source, input int row);
    int unsigned grants;
    longint unsigned start;
    grants = flow_of(source, row).grants;
    flow_enqueue(source, row, ClaimPacket);
    start = cycle;
    while (flow_of(source, row).grants == grants || release_queue.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 2000) fail($sformatf("single packet of source %0d", source));
    end
  endtask

  // The watch starts with the first backlog, as if a grant had just been made
  task automatic claim_backlog(input int source, input int row);
    if (!claim_watch) begin
      claim_issued_seen = count_credit_issued;
      claim_refusals_seen = count_pool_full;
      claim_grant_cycle = cycle;
    end
    claim_sources.push_back(source);
    claim_rows.push_back(row);
    claim_grants_start.push_back(flow_of(source, row).grants);
    claim_grants_seen.push_back(flow_of(source, row).grants);
    claim_watch = 1'b1;
    for (int count = 0; count < ClaimPackets; count++) flow_enqueue(source, row, ClaimPacket);
  endtask

  // A pool refusal of the source after its first grant of the backlog
  task automatic claim_wait_claimant(input int source, input int row);
    longint unsigned start;
    int unsigned grants = 0;
    int unsigned refusals;
    foreach (claim_sources[index]) begin
      if (claim_sources[index] == source && claim_rows[index] == row) begin
        grants = claim_grants_start[index];
      end
    end
    start = cycle;
    while (flow_of(source, row).grants == grants) begin
      @(negedge clk);
      if (cycle - start > 2000) fail($sformatf("no first grant for source %0d", source));
    end
    refusals = detail_seen[DetailPoolFull];
    while (detail_seen[DetailPoolFull] == refusals ||
           int'(last_detail[DetailPoolFull].card) != source) begin
      @(negedge clk);
      if (cycle - start > 2000) fail($sformatf("source %0d was never refused", source));
    end
  endtask

  // Every watched flow must get its whole backlog granted, at most
  // ClaimGapLimit cycles apart over all flows
  task automatic claim_finish();
    longint unsigned start;
    longint unsigned limit;
    bit missing;
    start = cycle;
    limit = longint'(claim_sources.size() * ClaimPackets) * ClaimGapLimit;
    do begin
      @(negedge clk);
      missing = 1'b0;
      foreach (claim_sources[index]) begin
        if (flow_of(claim_sources[index], claim_rows[index]).grants - claim_grants_start[index] <
            ClaimPackets) begin
          missing = 1'b1;
        end
      end
      if (missing && cycle - start > limit) begin
        foreach (claim_sources[index]) begin
          $display("  source %0d row %0d: %0d grants", claim_sources[index], claim_rows[index],
                   flow_of(claim_sources[index], claim_rows[index]).grants);
        end
        fail($sformatf("grants missing after %0d cycles, %s", limit, claim_last_grant()));
      end
    end while (missing);
    claim_watch = 1'b0;

    wait_model_drained(20000);
    check_shares_zero();
    $display("%s: %0d grants in %0d cycles, largest gap %0d cycles (limit %0d), pool refusals %0d",
             test_name, count_credit_issued, cycle - start, claim_gap_max, ClaimGapLimit,
             count_pool_full);
    $display("%s: claimant decided at most %0d cycles after the room covered its claim (limit %0d)",
             test_name, claim_latency_max, ClaimDecideLimit);
  endtask

  // Four sources in one row with one grant each at the same virtual time.
  // Source 3 claims, and sources 0 to 2 then tie with it on their keys. With
  // only one or two sources ahead of it the claimant is still offered now and
  // then between their picks, which hides the stall.
  task automatic test_claim_tie();
    int sources[$] = '{0, 1, 2, 3};
    int row = ClaimPort * NumClasses + 7;
    claim_setup(sources);
    claim_single(0, row);
    claim_single(1, row);
    claim_single(2, row);
    claim_backlog(3, row);
    claim_wait_claimant(3, row);
    claim_backlog(0, row);
    claim_backlog(1, row);
    claim_backlog(2, row);
    claim_finish();
  endtask

  // Source 3 claims 16,384 bytes while source 4 holds a grant on another
  // port, and sources 0 to 2 join tied with it and ahead of it. Before the
  // holder's grant is released, the pool is cut to 9,728 bytes with NEED_CAP
  // 9,216, which the old claim can never fit. The claim must end at the
  // write, and the needs the sources then send, as their refresh would, must
  // all be granted.
  task automatic test_claim_pool_write();
    int sources[$] = '{0, 1, 2, 3, 4};
    int row = ClaimPort * NumClasses + 7;
    int holder_row = 2 * NumClasses + 7;
    int unsigned refusals;
    longint unsigned start;
    claim_setup(sources);
    regs.pool_bytes = 24'd24576;
    for (int source = 0; source < 4; source++) claim_single(source, row);
    regs.need_cap = 24'd16384;
    flow_enqueue(4, holder_row, ClaimPacket);
    start = cycle;
    while (flow_of(4, holder_row).grants == 0) begin
      @(negedge clk);
      if (cycle - start > 2000) fail("no grant for the holder");
    end
    refusals = detail_seen[DetailPoolFull];
    claim_backlog(3, row);
    while (detail_seen[DetailPoolFull] == refusals || int'(last_detail[DetailPoolFull].card) != 3)
    begin
      @(negedge clk);
      if (cycle - start > 2000) fail("source 3 was never refused");
    end
    claim_backlog(0, row);
    claim_backlog(1, row);
    claim_backlog(2, row);
    repeat (100) @(negedge clk);
    if (flow_of(4, holder_row).depth != 0 || release_queue.size() == 0) begin
      fail("the holder's grant was released before the pool write");
    end
    regs.pool_bytes = 24'd9728;
    regs.need_cap = 24'(ClaimPacket);
    for (int source = 0; source < 4; source++) flow_update(source, flow_of(source, row), 1'b1);
    claim_finish();
  endtask

  // Source 4 holds a grant on another port for 3,000 cycles, source 3 is
  // refused and claims, and sources 0 to 2 are refused for the claim. Card 3
  // is then removed, and its session is closed as lost. The claim must end
  // with the session, so the others are granted once the holder's bytes are
  // released.
  task automatic test_claim_lost();
    int sources[$] = '{0, 1, 2, 3, 4};
    int row = ClaimPort * NumClasses + 7;
    int holder_row = 2 * NumClasses + 7;
    int unsigned refusals;
    int unsigned lost;
    longint unsigned start;
    bit granted;
    regs.source_lost_timeout = 24'd700;
    claim_setup(sources);
    release_delay_low  = 3000;
    release_delay_high = 3000;
    flow_enqueue(4, holder_row, ClaimPacket);
    start = cycle;
    while (flow_of(4, holder_row).delivered == 0) begin
      @(negedge clk);
      if (cycle - start > 2000) fail("the holder sent nothing");
    end
    release_delay_low  = ClaimReleaseDelay;
    release_delay_high = ClaimReleaseDelay;

    refusals = detail_seen[DetailPoolFull];
    for (int count = 0; count < ClaimPackets; count++) flow_enqueue(3, row, ClaimPacket);
    while (detail_seen[DetailPoolFull] == refusals || int'(last_detail[DetailPoolFull].card) != 3)
    begin
      @(negedge clk);
      if (cycle - start > 2000) fail("source 3 was never refused");
    end
    for (int source = 0; source < 3; source++) begin
      claim_sources.push_back(source);
      claim_rows.push_back(row);
      claim_grants_start.push_back(flow_of(source, row).grants);
      claim_grants_seen.push_back(flow_of(source, row).grants);
      for (int count = 0; count < ClaimPackets; count++) flow_enqueue(source, row, ClaimPacket);
    end

    lost = count_source_lost;
    model_enabled[3] = 1'b0;
    src_reachable[3] = 1'b0;
    start = cycle;
    while (count_source_lost == lost) begin
      @(negedge clk);
      if (cycle - start > regs.source_lost_timeout + 200) fail("source 3 was not closed");
    end

    // The holder's release lets the others in
    start = cycle;
    do begin
      @(negedge clk);
      granted = 1'b0;
      for (int source = 0; source < 3; source++) begin
        if (flow_of(source, row).grants != claim_grants_start[source]) granted = 1'b1;
      end
      if (!granted && cycle - start > 3000) begin
        fail($sformatf("no grant %0d cycles after the claimant's session closed, %0d pool refusals",
                       cycle - start, count_pool_full));
      end
    end while (!granted);
    claim_issued_seen = count_credit_issued;
    claim_refusals_seen = count_pool_full;
    claim_grant_cycle = cycle;
    claim_watch = 1'b1;
    claim_finish();
  endtask

  // Source 1 in class 7 claims with the key of one grant, and sources 2 and
  // 3 then join classes 6 and 5 of the port with key 0
  task automatic test_claim_class();
    int sources[$] = '{1, 2, 3};
    claim_setup(sources);
    claim_backlog(1, ClaimPort * NumClasses + 7);
    claim_wait_claimant(1, ClaimPort * NumClasses + 7);
    claim_backlog(2, ClaimPort * NumClasses + 6);
    claim_backlog(3, ClaimPort * NumClasses + 5);
    claim_finish();
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "csched_grant";
    random_state = seed_of(test_name);
    regs = default_regs();
    for (int source = 0; source < NumCards; source++) begin
      opened_valid[source] = 1'b0;
      lost_closed[source] = 1'b0;
      model_enabled[source] = 1'b0;
      tb_share[source] = 0;
      for (int row = 0; row < Rows; row++) begin
        raw_granted[source][row] = '0;
        raw_stamp[source][row]   = 16'd1;
      end
      granted_total[source]  = 0;
      returned_total[source] = 0;
    end
    reset_dut();

    setup_done = 1'b1;
  end

  // Each test runs in its own process, which keeps the generated code of
  // every process small enough to compile quickly
  function automatic void finish_test();
    $display("PASS %s", test_name);
    $finish;
  endfunction

  initial begin
    wait (setup_done);
    if (test_name == "csched_grant") begin
      watchdog_limit = 120000;
      test_grant();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_quantum") begin
      watchdog_limit = 200000;
      test_quantum();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_pool") begin
      watchdog_limit = 200000;
      test_pool();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_stamp") begin
      watchdog_limit = 100000;
      test_stamp();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_pack") begin
      watchdog_limit = 150000;
      test_pack();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_session") begin
      watchdog_limit = 150000;
      test_session();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_session_traffic") begin
      watchdog_limit = 150000;
      test_session_traffic();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_lost") begin
      watchdog_limit = 100000;
      test_lost();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_returned") begin
      watchdog_limit = 60000;
      test_returned();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_shaping") begin
      watchdog_limit = 300000;
      test_shaping();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_open_burst") begin
      watchdog_limit = 60000;
      test_open_burst();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_entry_rate") begin
      watchdog_limit = 60000;
      test_entry_rate();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_late_fresh") begin
      watchdog_limit = 60000;
      test_late_fresh();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_lost_announce") begin
      watchdog_limit = 60000;
      test_lost_announce();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_pool_write") begin
      watchdog_limit = 300000;
      test_pool_write();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_pool_reset") begin
      watchdog_limit = 200000;
      test_pool_reset();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit") begin
      watchdog_limit = 400000;
      test_audit();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_refund") begin
      watchdog_limit = 40000;
      test_refund();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_overflow") begin
      watchdog_limit = 200000;
      test_overflow();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    #1;
    if (!(test_name inside {"csched_grant", "csched_quantum", "csched_pool", "csched_stamp", "csched_pack", "csched_session", "csched_session_traffic", "csched_lost", "csched_returned", "csched_shaping", "csched_open_burst", "csched_entry_rate", "csched_late_fresh", "csched_lost_announce", "csched_pool_write", "csched_pool_reset", "csched_audit", "csched_refund", "csched_overflow", "csched_lane_rate", "csched_lane_skew", "csched_tag_refunds", "csched_tag_charge", "csched_class_tag_charge", "csched_audit_single", "csched_audit_busy", "csched_audit_repeat", "csched_audit_late_tail", "csched_audit_session", "csched_audit_range", "csched_audit_reports", "csched_audit_idle_tail", "csched_audit_session_traffic", "csched_audit_invalid", "csched_audit_sync_report", "csched_audit_cap", "csched_audit_answer_load", "csched_audit_late_answer", "csched_audit_step_other_source", "csched_claim_tie", "csched_claim_class", "csched_claim_pool_write", "csched_claim_lost"}))
      fail("unknown test");
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_lane_rate") begin
      watchdog_limit = 200000;
      test_lane_rate();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_lane_skew") begin
      watchdog_limit = 200000;
      test_lane_skew();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_tag_refunds") begin
      watchdog_limit = 200000;
      test_tag_refunds();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_tag_charge") begin
      watchdog_limit = 200000;
      test_tag_charge(1'b0);
      finish_test();
    end
    if (test_name == "csched_class_tag_charge") begin
      watchdog_limit = 200000;
      test_tag_charge(1'b1);
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_busy") begin
      watchdog_limit = 400000;
      test_audit_busy();
      finish_test();
    end
    if (test_name == "csched_audit_single") begin
      watchdog_limit = 400000;
      test_audit_single();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_repeat") begin
      watchdog_limit = 400000;
      test_audit_repeat();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_late_tail") begin
      watchdog_limit = 400000;
      test_audit_late_tail();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_session") begin
      watchdog_limit = 400000;
      test_audit_session();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_range") begin
      watchdog_limit = 400000;
      test_audit_range();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_reports") begin
      watchdog_limit = 400000;
      test_audit_reports();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_idle_tail") begin
      watchdog_limit = 400000;
      test_audit_idle_tail();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_invalid") begin
      watchdog_limit = 400000;
      test_audit_invalid();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_cap") begin
      watchdog_limit = 400000;
      test_audit_cap();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_sync_report") begin
      watchdog_limit = 400000;
      test_audit_sync_report();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_session_traffic") begin
      watchdog_limit = 400000;
      test_audit_session_traffic();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_step_other_source") begin
      watchdog_limit = 400000;
      test_audit_step_other_source();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_answer_load") begin
      watchdog_limit = 400000;
      test_audit_answer_load();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_audit_late_answer") begin
      watchdog_limit = 400000;
      test_audit_late_answer();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_claim_tie") begin
      watchdog_limit = 100000;
      test_claim_tie();
      finish_test();
    end
    if (test_name == "csched_claim_class") begin
      watchdog_limit = 100000;
      test_claim_class();
      finish_test();
    end
    if (test_name == "csched_claim_pool_write") begin
      watchdog_limit = 100000;
      test_claim_pool_write();
      finish_test();
    end
    if (test_name == "csched_claim_lost") begin
      watchdog_limit = 100000;
      test_claim_lost();
      finish_test();
    end
  end

endmodule
