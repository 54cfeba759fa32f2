// aln_voq against its own TM, segmenter and destination models

// The models are behavioural: they count in 32-bit integers, decode only the
// fields they check, keep their own state in blocking assignments at the clock
// edge and give their variables starting values. The reset is also sampled by
// the clocked models, which is harmless in a testbench.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off SYNCASYNCNET */
module tb_aln_voq;

  import aln_pkg::*;

  localparam int unsigned OurCard = 5;
  localparam int unsigned FabricDelay = 100;
  localparam int unsigned VoqsPerCard = NumPorts * NumClasses;
  localparam int unsigned QuantaMask = (1 << QuantaBits) - 1;
  localparam int unsigned ClosedTimeoutMin = 14 * 4096;
  localparam int unsigned ClosedTimeoutMax = 15 * 4096;

  // Seeds, one per test
  localparam longint unsigned SeedBasic = 64'h0BA5_1C00_0000_0001;
  localparam longint unsigned SeedReturn = 64'h0BE7_0124_0000_0002;
  localparam longint unsigned SeedNeedCap = 64'h0CA9_0004_0000_0003;
  localparam longint unsigned SeedCloseFirst = 64'h0D04_C105_0000_0004;
  localparam longint unsigned SeedWindow = 64'h0F11_1000_0000_0005;
  localparam longint unsigned SeedCreditLoss = 64'h0C4E_D170_0000_0006;
  localparam longint unsigned SeedSession = 64'h05E5_5104_0000_0007;
  localparam longint unsigned SeedTmErrors = 64'h0E44_0425_0000_0008;
  localparam longint unsigned SeedRandomMix = 64'h4A4D_0313_0000_0009;
  localparam longint unsigned SeedReset = 64'h4E5E_7000_0000_000A;
  localparam longint unsigned SeedAdoptBacklog = 64'h0AD0_9B10_0000_000B;
  localparam longint unsigned SeedTableRate = 64'h7AB1_E4A7_0000_000C;
  localparam longint unsigned SeedContextBurst = 64'h0C7B_0457_0000_000D;
  localparam longint unsigned SeedAdoptInflight = 64'h0AD0_F117_0000_000E;
  localparam longint unsigned SeedResend = 64'h05E5_E4D0_0000_000F;
  localparam longint unsigned SeedHotVoq = 64'h0407_0000_0000_0010;
  localparam longint unsigned SeedRefreshShare = 64'h4EF4_5A4E_0000_0011;
  localparam longint unsigned SeedChargePacket = 64'h0C4A_4E9E_0000_0012;
  localparam longint unsigned SeedReceivedEntry = 64'h4ECE_17ED_0000_0013;
  localparam longint unsigned SeedDecisionRate = 64'h0DEC_1510_0000_0014;
  localparam longint unsigned SeedEntryQueue = 64'h0E47_40E0_0000_0015;
  localparam longint unsigned SeedNeedQuanta = 64'h4EED_0A47_0000_0016;
  localparam longint unsigned SeedPowerUp = 64'h90E4_0F00_0000_0017;
  localparam longint unsigned SeedAnnounceOnce = 64'hA440_0C0E_0000_0018;
  localparam longint unsigned SeedAdoptRetire = 64'h0AD0_4E71_0000_0019;
  localparam longint unsigned SeedAdoptReport = 64'h0AD0_4E90_0000_001A;

  // Clock, reset and test bookkeeping

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned watchdog_limit = 200000;
  string test_name;

  always #5 clk = ~clk;

  import "DPI-C" function void exit(input int status);

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    exit(1);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog expired after %0d cycles", watchdog_limit));
    end
  end

  // Random numbers, xorshift64
  longint unsigned rng_state = 64'h1;

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  // A +seed=N run replays a test on another seed. CI runs the named ones.
  function automatic longint unsigned seed_for(longint unsigned named);
    longint unsigned chosen;
    if ($value$plusargs("seed=%d", chosen)) begin
      return chosen;
    end
    return named;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return (limit == 0) ? 0 : random32() % limit;
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  // Register defaults

  aln_regs_t regs;

  function automatic aln_regs_t default_regs();
    aln_regs_t value;
    value = '0;
    value.card_id = aln_card_t'(OurCard);
    value.credit_quantum_log2 = 4'd9;
    value.allowance_cap = 24'd16384;
    value.need_cap = 24'd16384;
    value.level_high_on = 24'd16384;
    value.level_high_off = 24'd8192;
    value.voq_state_pack_timer = 16'd64;
    value.voq_refresh_step = 16'd8;
    value.window_cells = 9'd256;
    return value;
  endfunction

  function automatic int unsigned quantum();
    return 1 << regs.credit_quantum_log2;
  endfunction

  // Device under test

  logic tm_report_valid = 1'b0;
  logic tm_report_ready;
  aln_depth_report_t tm_report = '0;
  logic tm_dequeue_valid;
  logic tm_dequeue_ready = 1'b0;
  aln_dequeue_cmd_t tm_dequeue;
  logic seg_report_valid = 1'b0;
  aln_seg_report_t seg_report = '0;
  logic seg_restart_valid;
  aln_seg_restart_t seg_restart;
  aln_voq_id_t seg_old_voq = '0;
  logic seg_old;
  logic credit_valid = 1'b0;
  logic credit_ready;
  aln_cell_t credit_cell = '0;
  aln_card_mask_t reachable = '1;
  logic state_valid;
  logic state_ready = 1'b0;
  aln_cell_t state_cell;
  logic init_done;
  aln_voq_events_t events;
  aln_voq_detail_t detail;

  aln_voq u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .regs_i             (regs),
      .tm_report_valid_i  (tm_report_valid),
      .tm_report_ready_o  (tm_report_ready),
      .tm_report_i        (tm_report),
      .tm_dequeue_valid_o (tm_dequeue_valid),
      .tm_dequeue_ready_i (tm_dequeue_ready),
      .tm_dequeue_o       (tm_dequeue),
      .seg_report_valid_i (seg_report_valid),
      .seg_report_i       (seg_report),
      .seg_restart_valid_o(seg_restart_valid),
      .seg_restart_o      (seg_restart),
      .seg_old_voq_i      (seg_old_voq),
      .seg_old_o          (seg_old),
      .credit_cell_valid_i(credit_valid),
      .credit_cell_ready_o(credit_ready),
      .credit_cell_i      (credit_cell),
      .dst_reachable_i    (reachable),
      .voq_state_valid_o  (state_valid),
      .voq_state_ready_i  (state_ready),
      .voq_state_cell_o   (state_cell),
      .init_done_o        (init_done),
      .events_o           (events),
      .detail_o           (detail)
  );

  // Cell count reference and the unit under its own check
  aln_pkt_len_t cells_length = '0;
  logic [6:0] cells_result;

  aln_voq_cells u_cells (
      .length_i(cells_length),
      .cells_o (cells_result)
  );

  function automatic int unsigned cells_of(int unsigned length);
    return (length + 239) / 240;
  endfunction

  // VOQ numbering

  function automatic int unsigned voq_number(int unsigned card, int unsigned port,
                                             int unsigned tclass);
    return (card * NumPorts + port) * NumClasses + tclass;
  endfunction

  function automatic int unsigned card_of(int unsigned voq);
    return voq / VoqsPerCard;
  endfunction

  function automatic int unsigned context_of(int unsigned voq);
    return card_of(voq) * NumClasses + voq % NumClasses;
  endfunction

  function automatic aln_voq_id_t voq_id_of(int unsigned voq);
    aln_voq_id_t id;
    id.card = aln_card_t'(card_of(voq));
    id.port = aln_port_t'((voq / NumClasses) % NumPorts);
    id.tclass = aln_class_t'(voq % NumClasses);
    return id;
  endfunction

  function automatic int unsigned voq_of_id(aln_voq_id_t id);
    return voq_number(id.card, id.port, id.tclass);
  endfunction

  // Stimulus knobs

  int unsigned command_ready_permille = 1000;
  int unsigned state_ready_permille = 1000;
  int unsigned report_gap_permille = 0;
  int unsigned tm_delay_min = 2;
  int unsigned tm_delay_max = 6;
  int unsigned seg_delay_min = 2;
  int unsigned seg_delay_max = 8;
  int unsigned close_delay_min = 2;
  int unsigned close_delay_max = 8;
  int unsigned close_error_permille = 0;
  int unsigned dequeue_report_permille = 0;
  bit close_extra_packet = 1'b0;
  int unsigned extra_packet_close_cycle = 0;
  bit auto_grant = 1'b1;
  int unsigned extra_grant_permille = 0;
  int unsigned credit_loss_permille = 0;
  int unsigned credit_duplicate_permille = 0;
  int unsigned credit_delay_min = 20;
  int unsigned credit_delay_max = 20;
  bit freeze_receive_point = 1'b0;
  bit card_paused[NumCards];
  bit audit_enable = 1'b1;

  // Expected event counts

  int unsigned expected_mismatch = 0;
  int unsigned expected_no_command = 0;
  int unsigned expected_stale = 0;
  int unsigned expected_adopted = 0;
  int unsigned expected_refused = 0;
  int unsigned seen_mismatch = 0;
  int unsigned seen_no_command = 0;
  int unsigned seen_stale = 0;
  int unsigned seen_adopted = 0;
  int unsigned seen_refused = 0;
  int unsigned mismatch_voq = 0;
  int unsigned no_command_voq = 0;

  // TM model

  typedef struct {
    int unsigned voq;
    int unsigned due;
    int unsigned allowance;
  } command_work_t;

  typedef struct {
    int unsigned voq;
    int unsigned due;
    int unsigned packets;
    int unsigned bytes;
  } close_work_t;

  typedef struct {
    int unsigned due;
    aln_seg_report_t report;
    bit counted;
    int unsigned id;
  } seg_work_t;

  int unsigned tm_packets[NumVoqs][$];
  int unsigned tm_depth[NumVoqs];
  int unsigned tm_backlog = 0;
  int unsigned commands_in_flight = 0;
  bit command_open[NumVoqs];
  bit command_closed[NumVoqs];
  int unsigned command_seg_left[NumVoqs];
  int unsigned command_worst[NumVoqs];
  int unsigned command_sent_cells[NumVoqs];
  int unsigned command_count[NumVoqs];
  int unsigned command_allowance_log[NumVoqs][$];
  int unsigned last_command_cycle[NumVoqs];
  longint unsigned charged[NumVoqs];
  int unsigned command_bytes[NumVoqs];
  int unsigned command_adoptions[NumVoqs];
  int unsigned adoptions[NumCards];
  int unsigned seg_work_ids = 0;
  int unsigned seg_query_id = '1;
  int unsigned packets_discarded = 0;
  aln_depth_report_t report_queue[$];
  command_work_t command_queue[$];
  close_work_t close_queue[$];
  seg_work_t seg_queue[$];
  int unsigned last_seg_due = 0;
  int unsigned last_seg_cycle[NumVoqs];
  int unsigned commands_seen = 0;
  int unsigned packets_sent = 0;

  // The unit charges a command only if no adoption came between its issue
  // and its retirement.
  function automatic void retire_model(int unsigned voq);
    if (command_adoptions[voq] == adoptions[card_of(voq)]) begin
      charged[voq] += command_bytes[voq];
    end
  endfunction

  function automatic aln_pkt_len_t head_of(int unsigned voq);
    return (tm_packets[voq].size() == 0) ? '0 : aln_pkt_len_t'(tm_packets[voq][0]);
  endfunction

  function automatic void push_report(int unsigned voq, bit done, int unsigned done_bytes,
                                      int unsigned done_packets);
    aln_depth_report_t report;
    report.voq = voq_id_of(voq);
    report.depth = aln_bytes_t'(tm_depth[voq]);
    report.head_length = head_of(voq);
    report.done = done;
    report.done_bytes = aln_bytes_t'(done_bytes);
    report.done_packets = 16'(done_packets);
    report_queue.push_back(report);
  endfunction

  function automatic void tm_enqueue(int unsigned voq, int unsigned length);
    tm_packets[voq].push_back(length);
    tm_backlog++;
    tm_depth[voq] += length;
    push_report(voq, 1'b0, 0, 0);
  endfunction

  // Window bound of a context as the spec defines it: cells beyond the
  // receive point the unit can know, plus what outstanding commands may
  // still send.
  int unsigned seg_next[NumContexts];
  int unsigned seg_session[NumCards];
  int unsigned known_point[NumContexts];
  int unsigned known_point_session[NumContexts];

  function automatic int unsigned known_receive_point(int unsigned context_index);
    int unsigned card = context_index / NumClasses;
    return (known_point_session[context_index] == seg_session[card]) ?
        known_point[context_index] : 0;
  endfunction

  function automatic int unsigned window_bound(int unsigned context_index);
    int unsigned bound;
    bound = (seg_next[context_index] - known_receive_point(context_index)) & 16'h3FFF;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      int unsigned voq = voq_number(context_index / NumClasses, port,
                                    context_index % NumClasses);
      if (command_open[voq]) begin
        bound += command_worst[voq] - command_sent_cells[voq];
      end
    end
    return bound;
  endfunction

  // Destination models, one per card

  bit dest_known[NumCards];
  bit dest_synced[NumCards];
  int unsigned dest_session[NumCards];
  int unsigned dest_receive_point[NumContexts];
  int unsigned dest_held_cells[NumContexts];
  bit dest_point_moved[NumCards];
  int unsigned dest_last_cell[NumCards];
  bit dest_announce[NumCards];
  bit dest_answer[NumCards];
  int unsigned dest_pending[NumCards][$];
  int unsigned dest_pending_since[NumCards];
  bit dest_pending_flag[NumVoqs];
  int unsigned issued[NumVoqs];
  int unsigned flow_need[NumVoqs];
  aln_level_e flow_level[NumVoqs];
  int unsigned flow_stamp[NumVoqs];
  int unsigned flow_received[NumVoqs];
  int unsigned flow_last_grant[NumVoqs];
  int unsigned dirty_flows[$];
  bit dirty_flag[NumVoqs];

  typedef struct {
    int unsigned due;
    int unsigned context_index;
    int unsigned cells;
    int unsigned session;
  } fabric_work_t;

  fabric_work_t fabric_queue[$];
  int unsigned held_contexts[$];

  typedef struct {
    int unsigned due;
    aln_cell_t cell_data;
  } credit_work_t;

  credit_work_t credit_network[$];
  bit resend_request = 1'b0;
  int unsigned credit_cells_sent = 0;
  int unsigned credit_cells_taken = 0;
  int unsigned commands_retired = 0;
  int unsigned credit_cells_lost = 0;

  function automatic aln_cell_t credit_cell_for(int unsigned card, int unsigned session,
                                                bit answer, int unsigned voqs[$]);
    aln_cell_t cell_data;
    aln_cell_hdr_t header;
    aln_ctrl_cell_flags_t flags;
    int unsigned payload;
    cell_data = '0;
    payload = 20 + 4 * voqs.size();
    header = '0;
    header.unit = UnitCredit;
    header.len_words = cell_words(8'(payload));
    header.payload_bytes = 8'(payload);
    header.src_card = aln_card_t'(card);
    header.dst_card = aln_card_t'(OurCard);
    header.session = aln_session_t'(session);
    flags = '0;
    flags.num_entries = 8'(voqs.size());
    flags.session_answer = answer;
    flags.resend = resend_request;
    cell_data[0] = {flags, header};
    for (int unsigned class_index = 0; class_index < NumClasses; class_index++) begin
      aln_window_entry_t entry;
      entry.valid = 1'b1;
      entry.reserved = 1'b0;
      entry.receive_point = aln_ctx_seq_t'(dest_receive_point[card*NumClasses+class_index]);
      cell_data[1][16*class_index+:16] = entry;
    end
    foreach (voqs[index]) begin
      aln_credit_entry_t entry;
      aln_voq_id_t id = voq_id_of(voqs[index]);
      entry.reserved = 1'b0;
      entry.port = id.port;
      entry.tclass = id.tclass;
      entry.granted = aln_quanta_t'(issued[voqs[index]]);
      cell_data[2+index/4][32*(index%4)+:32] = entry;
    end
    return cell_data;
  endfunction

  function automatic void network_send(aln_cell_t cell_data);
    credit_cells_sent++;
    if (chance(credit_loss_permille)) begin
      credit_cells_lost++;
      return;
    end
    credit_network.push_back('{due: cycle + between(credit_delay_min, credit_delay_max),
                               cell_data: cell_data});
    if (chance(credit_duplicate_permille)) begin
      credit_network.push_back('{due: cycle + between(credit_delay_min, credit_delay_max),
                                 cell_data: cell_data});
    end
  endfunction

  function automatic void dest_open(int unsigned card, int unsigned session, bit answer);
    dest_session[card] = session & 15;
    dest_known[card] = 1'b1;
    dest_synced[card] = 1'b0;
    dest_announce[card] = 1'b1;
    dest_answer[card] = answer;
    for (int unsigned class_index = 0; class_index < NumClasses; class_index++) begin
      dest_receive_point[card*NumClasses+class_index] = 0;
      dest_held_cells[card*NumClasses+class_index] = 0;
    end
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      int unsigned voq = card * VoqsPerCard + offset;
      issued[voq] = 0;
      flow_need[voq] = 0;
      flow_level[voq] = LevelEmpty;
      flow_stamp[voq] = 0;
      flow_received[voq] = 0;
      dest_pending_flag[voq] = 1'b0;
    end
    dest_pending[card].delete();
  endfunction

  function automatic void grant(int unsigned voq, int unsigned quanta);
    int unsigned card = card_of(voq);
    issued[voq] = (issued[voq] + quanta) & QuantaMask;
    flow_last_grant[voq] = cycle;
    if (!dest_pending_flag[voq]) begin
      if (dest_pending[card].size() == 0) begin
        dest_pending_since[card] = cycle;
      end
      dest_pending[card].push_back(voq);
      dest_pending_flag[voq] = 1'b1;
    end
  endfunction

  // VOQ-state cells as the unit states them
  bit dut_adopted[NumCards];
  int unsigned dut_session[NumCards];
  int unsigned dut_state_change[NumCards];
  bit dut_previous_adopted[NumCards];
  int unsigned dut_previous_session[NumCards];
  int unsigned voq_state_cells = 0;
  int unsigned voq_state_entries = 0;
  bit last_entry_valid[NumVoqs];
  aln_voq_state_entry_t last_entry[NumVoqs];
  int unsigned last_entry_cycle[NumVoqs];
  // Cycle a probe changed a VOQ, and the wait for its first entry after that
  int unsigned probe_start[NumVoqs];
  int unsigned probe_latency[NumVoqs];

  // Context reports
  // Every packet boundary of a context in the current session, as the
  // segmenter model numbered it, and those of the session before for cells
  // built across an adoption. A report must name one of them.
  typedef struct {
    int unsigned start;
    longint unsigned bytes;
  } boundary_t;

  boundary_t boundaries[NumContexts][$];
  boundary_t previous_boundaries[NumContexts][$];
  longint unsigned context_bytes[NumContexts];
  int unsigned reports_checked = 0;

  // The cells to a card report its classes in turn, so between two valid
  // reports the class moves on by the number of cells. An adoption can drop
  // a cell that was read, so it restarts the count.
  bit rotation_known[NumCards];
  int unsigned rotation_class[NumCards];
  int unsigned rotation_cells[NumCards];
  longint unsigned rotation_since[NumCards];
  int unsigned rotations_checked = 0;

  function automatic void check_report(aln_cell_t cell_data, aln_cell_hdr_t header, int unsigned card);
    aln_context_report_t report;
    int unsigned context_index;
    bit found;
    bit current;
    report = aln_context_report_t'(cell_data[header.len_words-1][$bits(aln_context_report_t)-1:0]);
    if (report.reserved_hi != '0 || report.reserved_mid != '0 || report.reserved_lo != '0) begin
      fail("context report with reserved bits set");
    end
    rotation_cells[card]++;
    if (rotation_since[card] != dut_state_change[card]) begin
      rotation_known[card] = 1'b0;
      rotation_since[card] = dut_state_change[card];
    end
    if (!report.valid) begin
      if (report != '0) fail("context report fields without its valid bit");
      return;
    end
    if (rotation_known[card]) begin
      if (int'(report.tclass) != (rotation_class[card] + rotation_cells[card]) % NumClasses) begin
        fail($sformatf("card %0d reports class %0d after class %0d and %0d cells", card,
                       report.tclass, rotation_class[card], rotation_cells[card]));
      end
      rotations_checked++;
    end
    rotation_known[card] = 1'b1;
    rotation_class[card] = report.tclass;
    rotation_cells[card] = 0;
    context_index = card * NumClasses + int'(report.tclass);
    current = header.session == aln_session_t'(dut_session[card]);
    found = 1'b0;
    if (current) begin
      foreach (boundaries[context_index][index]) begin
        if (boundaries[context_index][index].start == int'(report.ctx_seq) &&
            boundaries[context_index][index].bytes == longint'(report.bytes)) found = 1'b1;
      end
    end
    if (!found && cycle - dut_state_change[card] < 16 &&
        header.session == aln_session_t'(dut_previous_session[card])) begin
      foreach (previous_boundaries[context_index][index]) begin
        if (previous_boundaries[context_index][index].start == int'(report.ctx_seq) &&
            previous_boundaries[context_index][index].bytes == longint'(report.bytes)) found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("context %0d reports start %0d after %0d bytes, no packet of session %0d ends there",
                     context_index, report.ctx_seq, report.bytes, header.session));
    end
    reports_checked++;
  endfunction

  function automatic void receive_voq_state(aln_cell_t cell_data);
    aln_cell_hdr_t header;
    aln_voq_state_flags_t flags;
    int unsigned card;
    int unsigned count;
    bit state_ok;
    header = aln_cell_hdr_t'(cell_data[0][HeaderBits-1:0]);
    flags = aln_voq_state_flags_t'(cell_data[0][WordBits-1:HeaderBits]);
    card = header.dst_card;
    count = flags.num_entries;
    voq_state_cells++;
    if (header.unit != UnitVoqState || header.src_card != aln_card_t'(OurCard)) begin
      fail("VOQ-state cell with a wrong unit or source card");
    end
    if (count == 0 || count > VoqStateEntriesPerCell
        || header.payload_bytes != 8'(4 + 16 * count)
        || header.len_words != cell_words(header.payload_bytes)) begin
      fail($sformatf("VOQ-state cell with %0d entries and %0d payload bytes", count,
                     header.payload_bytes));
    end
    for (int unsigned word = count + 1; word < CellWords; word++) begin
      automatic aln_word_t expected_zero = cell_data[word];
      if (word == int'(header.len_words) - 1) begin
        expected_zero[$bits(aln_context_report_t)-1:0] = '0;
      end
      if (expected_zero != '0) begin
        fail("VOQ-state cell not zero past its entries and report");
      end
    end
    check_report(cell_data, header, card);

    // Fresh flag and session follow the adoptions seen on seg_restart
    state_ok = (flags.fresh == !dut_adopted[card])
        && (header.session == aln_session_t'(dut_adopted[card] ? dut_session[card] : 0));
    if (!state_ok && cycle - dut_state_change[card] < 16) begin
      state_ok = (flags.fresh == !dut_previous_adopted[card])
          && (header.session == aln_session_t'(dut_previous_adopted[card] ?
              dut_previous_session[card] : 0));
    end
    if (!state_ok) begin
      fail($sformatf("VOQ-state cell to card %0d with fresh %0d session %0d", card, flags.fresh,
                     header.session));
    end

    // Destination session handling
    if (flags.fresh) begin
      if (dest_synced[card] || !dest_known[card]) begin
        dest_open(card, dest_known[card] ? dest_session[card] + 1 : 1, 1'b1);
      end else begin
        dest_announce[card] = 1'b1;
        dest_answer[card] = 1'b1;
      end
      return;
    end
    if (!dest_known[card]) begin
      dest_open(card, header.session + 1, 1'b0);
      return;
    end
    if (header.session != aln_session_t'(dest_session[card])) begin
      // A source that has not taken our session yet is told again, so a lost
      // announcement cannot stall the pair
      if (!dest_synced[card]) begin
        dest_announce[card] = 1'b1;
        dest_answer[card] = 1'b0;
      end
      return;
    end
    dest_synced[card] = 1'b1;

    for (int unsigned index = 0; index < count; index++) begin
      aln_voq_state_entry_t entry;
      int unsigned voq;
      int unsigned stamp_step;
      entry = aln_voq_state_entry_t'(cell_data[1+index]);
      voq = voq_number(card, entry.port, entry.tclass);
      voq_state_entries++;
      if (entry.port >= NumPorts) begin
        fail("VOQ-state entry for a port out of range");
      end
      if (last_entry_valid[voq] && entry.stamp == last_entry[voq].stamp) begin
        fail($sformatf("VOQ %0d sent stamp %0d twice", voq, entry.stamp));
      end
      last_entry_valid[voq] = 1'b1;
      last_entry[voq] = entry;
      last_entry_cycle[voq] = cycle;
      if (probe_start[voq] != 0 && probe_latency[voq] == 0) begin
        probe_latency[voq] = cycle - probe_start[voq];
      end
      stamp_step = (entry.stamp - flow_stamp[voq]) & 16'hFFFF;
      if (stamp_step != 0 && stamp_step < 32768) begin
        flow_stamp[voq] = entry.stamp;
        flow_level[voq] = entry.level;
        flow_need[voq] = entry.need;
        flow_received[voq] = entry.received;
        if (!dirty_flag[voq]) begin
          dirty_flows.push_back(voq);
          dirty_flag[voq] = 1'b1;
        end
      end
    end
  endfunction

  // Grants for the needs the destination has seen
  function automatic void grant_flow(int unsigned voq);
    int unsigned card = card_of(voq);
    longint outstanding;
    int unsigned unreceived;
    if (!dest_synced[card] || flow_level[voq] == LevelEmpty) begin
      return;
    end
    unreceived = (issued[voq] - flow_received[voq]) & QuantaMask;
    if (unreceived >= (1 << 23)) begin
      unreceived = 0;
    end
    outstanding = longint'(flow_need[voq]) - (longint'(unreceived) << regs.credit_quantum_log2);
    if (outstanding > 0) begin
      grant(voq, int'((outstanding + quantum() - 1) >> regs.credit_quantum_log2));
    end
  endfunction

  // Mirror of the unit's session and credit rules, applied at the port
  bit mirror_adopted[NumCards];
  int unsigned mirror_session[NumCards];
  int unsigned mirror_seen[NumVoqs];

  function automatic void account_credit_cell(aln_cell_t cell_data);
    aln_cell_hdr_t header;
    aln_ctrl_cell_flags_t flags;
    int unsigned card;
    int unsigned ahead;
    bit same;
    bit adopt;
    header = aln_cell_hdr_t'(cell_data[0][HeaderBits-1:0]);
    flags = aln_ctrl_cell_flags_t'(cell_data[0][WordBits-1:HeaderBits]);
    card = header.src_card;
    same = mirror_adopted[card] && header.session == aln_session_t'(mirror_session[card]);
    ahead = (header.session - mirror_session[card]) & 15;
    adopt = !same && (mirror_adopted[card] ? (ahead >= 1 && ahead <= 7) : flags.session_answer);
    if (!same && !adopt) begin
      expected_refused++;
      return;
    end
    if (adopt) begin
      expected_adopted++;
      mirror_adopted[card] = 1'b1;
      mirror_session[card] = header.session;
      for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
        mirror_seen[card*VoqsPerCard+offset] = 0;
      end
    end
    for (int unsigned class_index = 0; class_index < NumClasses; class_index++) begin
      aln_window_entry_t entry = cell_data[1][16*class_index+:16];
      int unsigned context_index = card * NumClasses + class_index;
      int unsigned base = (known_point_session[context_index] == header.session && !adopt) ?
          known_point[context_index] : 0;
      int unsigned step = (entry.receive_point - base) & 16'h3FFF;
      if (entry.valid && step != 0 && step < 8192) begin
        known_point[context_index] = entry.receive_point;
      end else begin
        known_point[context_index] = base;
      end
      known_point_session[context_index] = header.session;
    end
    for (int unsigned index = 0; index < flags.num_entries; index++) begin
      aln_credit_entry_t entry = cell_data[2+index/4][32*(index%4)+:32];
      int unsigned voq = voq_number(card, entry.port, entry.tclass);
      int unsigned step = (entry.granted - mirror_seen[voq]) & QuantaMask;
      if (step != 0 && step < (1 << 23)) begin
        mirror_seen[voq] = entry.granted;
      end else begin
        expected_stale++;
      end
    end
  endfunction

  // Per-cycle models

  bit seg_emit;
  aln_seg_report_t seg_emit_report;

  always @(posedge clk) begin
    if (rst_n) begin
      // Events
      seen_mismatch += int'(events.tm_count_mismatch);
      seen_no_command += int'(events.tm_no_command);
      seen_stale += int'(events.credit_stale);
      seen_adopted += int'(events.session_adopted);
      seen_refused += int'(events.session_refused);
      if (events.tm_count_mismatch) begin
        mismatch_voq = voq_of_id(detail.tm.voq);
      end
      if (events.tm_no_command) begin
        no_command_voq = voq_of_id(detail.tm.voq);
      end
      if (events.credit_stale && 32'(detail.credit.card) != card_of(voq_of_id(detail.credit.voq))) begin
        fail("stale credit detail names a VOQ of another card");
      end

      // Depth reports
      if (tm_report_valid && tm_report_ready) begin
        void'(report_queue.pop_front());
      end

      // Dequeue commands
      if (tm_dequeue_valid && tm_dequeue_ready) begin
        automatic int unsigned voq = voq_of_id(tm_dequeue.voq);
        automatic int unsigned allowance = tm_dequeue.allowance;
        automatic int unsigned head = head_of(voq);
        automatic int unsigned cap = (regs.allowance_cap > head) ? regs.allowance_cap : head;
        automatic int unsigned head_cells = cells_of(head);
        automatic int unsigned worst = head_cells + (allowance - head) / 64;
        automatic longint available;
        commands_seen++;
        if (command_open[voq]) begin
          fail($sformatf("second command for VOQ %0d before the first was retired", voq));
        end
        if (head == 0 || allowance < head) begin
          fail($sformatf("VOQ %0d allowance %0d does not cover head %0d", voq, allowance, head));
        end
        if (allowance > cap) begin
          fail($sformatf("VOQ %0d allowance %0d above the cap", voq, allowance));
        end
        available = (longint'(mirror_seen[voq]) << regs.credit_quantum_log2) - charged[voq]
            - longint'(last_entry_valid[voq] ? last_entry[voq].returned_bytes : 0);
        if (longint'(allowance) > available) begin
          fail($sformatf("VOQ %0d allowance %0d above the credit it can hold (%0d)", voq,
                         allowance, available));
        end
        if (!dut_adopted[card_of(voq)] || !reachable[card_of(voq)]) begin
          fail($sformatf("command for VOQ %0d toward an unusable card", voq));
        end
        if (window_bound(context_of(voq)) + worst > regs.window_cells) begin
          fail($sformatf("command for VOQ %0d overfills the window (%0d + %0d)", voq,
                         window_bound(context_of(voq)), worst));
        end
        command_open[voq] = 1'b1;
        commands_in_flight++;
        if (commands_in_flight > 64) begin
          fail("more than 64 commands outstanding");
        end
        command_closed[voq] = 1'b0;
        command_seg_left[voq] = 0;
        command_worst[voq] = worst;
        command_sent_cells[voq] = 0;
        command_count[voq]++;
        command_bytes[voq] = 0;
        command_adoptions[voq] = adoptions[card_of(voq)];
        command_allowance_log[voq].push_back(allowance);
        last_command_cycle[voq] = cycle;
        command_queue.push_back('{voq: voq, due: cycle + between(tm_delay_min, tm_delay_max),
                                  allowance: allowance});
      end

      // The TM sends whole packets while they fit
      for (int index = 0; index < command_queue.size(); index++) begin
        if (command_queue[index].due <= cycle) begin
          automatic int unsigned voq = command_queue[index].voq;
          automatic int unsigned left = command_queue[index].allowance;
          automatic int unsigned packets = 0;
          automatic int unsigned bytes = 0;
          while (tm_packets[voq].size() != 0 && tm_packets[voq][0] <= left) begin
            automatic int unsigned length = tm_packets[voq].pop_front();
            automatic seg_work_t work;
            tm_backlog--;
            left -= length;
            packets++;
            bytes += length;
            tm_depth[voq] -= length;
            command_bytes[voq] += length;
            packets_sent++;
            work.due = cycle + between(seg_delay_min, seg_delay_max);
            if (work.due < last_seg_due) begin
              work.due = last_seg_due;
            end
            last_seg_due = work.due;
            work.report = '0;
            work.report.voq = voq_id_of(voq);
            work.report.session = aln_session_t'(seg_session[card_of(voq)]);
            work.report.bytes = aln_pkt_len_t'(length);
            work.report.cells = 6'(cells_of(length));
            work.counted = 1'b1;
            work.id = seg_work_ids++;
            seg_queue.push_back(work);
          end
          command_seg_left[voq] = packets;
          // The TM may report the new depth before it closes the command
          if (chance(dequeue_report_permille)) begin
            push_report(voq, 1'b0, 0, 0);
          end
          close_queue.push_back('{voq: voq, due: cycle + between(close_delay_min,
                                                                  close_delay_max),
                                  packets: packets, bytes: bytes});
          command_queue.delete(index);
          index--;
        end
      end

      // Closing reports
      for (int index = 0; index < close_queue.size(); index++) begin
        if (close_queue[index].due <= cycle) begin
          automatic int unsigned voq = close_queue[index].voq;
          automatic int unsigned bytes = close_queue[index].bytes;
          automatic int unsigned packets = close_queue[index].packets;
          if (chance(close_error_permille)) begin
            bytes += 7;
            expected_mismatch++;
          end
          if (close_extra_packet) begin
            packets++;
            expected_mismatch++;
            close_extra_packet = 1'b0;
            extra_packet_close_cycle = cycle;
          end
          push_report(voq, 1'b1, bytes, packets);
          command_closed[voq] = 1'b1;
          if (command_seg_left[voq] == 0) begin
            command_open[voq] = 1'b0;
            commands_in_flight--;
            commands_retired++;
            retire_model(voq);
          end
          close_queue.delete(index);
          index--;
        end
      end

      // Segmenter reports, one a cycle in stream order
      // The unit is asked about a packet's VOQ a cycle before its report,
      // as the segmenter asks at the packet's first beat.
      seg_emit = 1'b0;
      if (seg_queue.size() != 0 && seg_queue[0].due <= cycle && seg_query_id == seg_queue[0].id)
          begin
        automatic seg_work_t work = seg_queue.pop_front();
        automatic int unsigned voq = voq_of_id(work.report.voq);
        automatic int unsigned context_index = context_of(voq);
        automatic int unsigned card = card_of(voq);
        seg_emit = 1'b1;
        work.report.session = aln_session_t'(seg_session[card]);
        work.report.discarded = seg_old;
        if (seg_old) begin
          packets_discarded++;
          if ($test$plusargs("show_discards")) begin
            $display("cycle %0d: packet of VOQ %0d discarded", cycle, voq);
          end
          work.report.cells = '0;
          if (!command_open[voq]) begin
            fail($sformatf("packet of VOQ %0d discarded without a command", voq));
          end
        end
        seg_emit_report = work.report;
        last_seg_cycle[voq] = cycle;
        seg_next[context_index] += work.report.cells;
        if (!work.report.discarded && dut_adopted[card] &&
            work.report.session == aln_session_t'(dut_session[card])) begin
          context_bytes[context_index] += work.report.bytes;
          boundaries[context_index].push_back('{start: seg_next[context_index] & 16'h3FFF,
                                                bytes: context_bytes[context_index] & 32'hFFFFFFFF});
          if (boundaries[context_index].size() > 64) void'(boundaries[context_index].pop_front());
        end
        if (((seg_next[context_index] - known_receive_point(context_index)) & 16'h3FFF)
            > regs.window_cells) begin
          fail($sformatf("context %0d sends cell %0d with receive point %0d", context_index,
                         seg_next[context_index], known_receive_point(context_index)));
        end
        if (!work.report.discarded) begin
          fabric_queue.push_back('{due: cycle + FabricDelay, context_index: context_index,
                                   cells: work.report.cells, session: work.report.session});
        end
        if (command_open[voq] && work.counted) begin
          command_sent_cells[voq] += work.report.cells;
          command_seg_left[voq]--;
          if (command_seg_left[voq] == 0 && command_closed[voq]) begin
            command_open[voq] = 1'b0;
            commands_in_flight--;
            commands_retired++;
            retire_model(voq);
          end
        end
      end

      if (seg_queue.size() != 0) begin
        seg_old_voq <= seg_queue[0].report.voq;
        seg_query_id = seg_queue[0].id;
      end else begin
        seg_query_id = '1;
      end

      // Restarts toward the segmenter, after this cycle's segmenter report,
      // which the unit judged on the state before the restart
      if (seg_restart_valid) begin
        automatic int unsigned card = seg_restart.card;
        dut_previous_adopted[card] = dut_adopted[card];
        dut_previous_session[card] = dut_session[card];
        dut_adopted[card] = 1'b1;
        adoptions[card]++;
        dut_session[card] = seg_restart.session;
        dut_state_change[card] = cycle;
        seg_session[card] = seg_restart.session;
        for (int unsigned class_index = 0; class_index < NumClasses; class_index++) begin
          seg_next[card*NumClasses+class_index] = 0;
          previous_boundaries[card*NumClasses+class_index] = boundaries[card*NumClasses+class_index];
          boundaries[card*NumClasses+class_index].delete();
          context_bytes[card*NumClasses+class_index] = 0;
        end
        // Charges restart here rather than where the cell is taken, because
        // a command that retires in between still charges the old session
        for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
          last_entry_valid[card*VoqsPerCard+offset] = 1'b0;
          charged[card*VoqsPerCard+offset] = 0;
        end
      end


      // Cells reach the destinations
      while (fabric_queue.size() != 0 && fabric_queue[0].due <= cycle) begin
        automatic fabric_work_t work = fabric_queue.pop_front();
        automatic int unsigned card = work.context_index / NumClasses;
        if (dest_synced[card] && work.session == dest_session[card]) begin
          dest_held_cells[work.context_index] += work.cells;
          held_contexts.push_back(work.context_index);
        end
      end
      if (!freeze_receive_point) begin
        while (held_contexts.size() != 0) begin
          automatic int unsigned context_index = held_contexts.pop_front();
          if (dest_held_cells[context_index] != 0) begin
            dest_receive_point[context_index] =
                (dest_receive_point[context_index] + dest_held_cells[context_index]) & 16'h3FFF;
            dest_held_cells[context_index] = 0;
            dest_point_moved[context_index/NumClasses] = 1'b1;
          end
        end
      end

      // VOQ-state cells
      if (state_valid && state_ready) begin
        receive_voq_state(state_cell);
      end

      // Grants
      if (auto_grant) begin
        for (int step = 0; step < 4 && dirty_flows.size() != 0; step++) begin
          automatic int unsigned voq = dirty_flows.pop_front();
          dirty_flag[voq] = 1'b0;
          grant_flow(voq);
        end
      end
      if (extra_grant_permille != 0 && chance(extra_grant_permille)) begin
        automatic int unsigned voq = below(NumVoqs);
        if (dest_synced[card_of(voq)] && !card_paused[card_of(voq)]) begin
          grant(voq, between(1, 3));
        end
      end

      // Audit of counts the source has not echoed
      if (audit_enable && cycle % 1024 == 0) begin
        for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
          if (dest_synced[card_of(voq)] && issued[voq] != flow_received[voq]
              && cycle - flow_last_grant[voq] > 1500) begin
            grant(voq, 0);
          end
        end
      end

      // Credit cells out of the destinations
      for (int unsigned card = 0; card < NumCards; card++) begin
        if (dest_announce[card]) begin
          automatic int unsigned none[$];
          network_send(credit_cell_for(card, dest_session[card], dest_answer[card], none));
          dest_announce[card] = 1'b0;
          dest_last_cell[card] = cycle;
        end else if (dest_synced[card] && (dest_pending[card].size() >= CreditEntriesPerCell
            || (dest_pending[card].size() != 0 && cycle - dest_pending_since[card] >= 32)
            || (dest_point_moved[card] && cycle - dest_last_cell[card] >= 128))) begin
          automatic int unsigned voqs[$];
          while (voqs.size() < CreditEntriesPerCell && dest_pending[card].size() != 0) begin
            automatic int unsigned voq = dest_pending[card].pop_front();
            dest_pending_flag[voq] = 1'b0;
            voqs.push_back(voq);
          end
          dest_pending_since[card] = cycle;
          network_send(credit_cell_for(card, dest_session[card], 1'b0, voqs));
          dest_point_moved[card] = 1'b0;
          dest_last_cell[card] = cycle;
        end
      end

      // Credit port
      if (credit_valid && credit_ready) begin
        credit_cells_taken++;
        account_credit_cell(credit_cell);
        credit_valid <= 1'b0;
      end
      if (!credit_valid || credit_ready) begin
        automatic int pick = -1;
        foreach (credit_network[index]) begin
          if (credit_network[index].due <= cycle
              && (pick < 0 || credit_network[index].due < credit_network[pick].due)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          credit_valid <= 1'b1;
          credit_cell <= credit_network[pick].cell_data;
          credit_network.delete(pick);
        end
      end

      // Drives for the next cycle
      if (report_queue.size() != 0 && !chance(report_gap_permille)) begin
        tm_report_valid <= 1'b1;
        tm_report <= report_queue[0];
      end else begin
        tm_report_valid <= 1'b0;
      end
      seg_report_valid <= seg_emit;
      seg_report <= seg_emit_report;
      tm_dequeue_ready <= chance(command_ready_permille);
      state_ready <= chance(state_ready_permille);
    end else begin
      tm_report_valid <= 1'b0;
      seg_report_valid <= 1'b0;
      credit_valid <= 1'b0;
      tm_dequeue_ready <= 1'b0;
      state_ready <= 1'b0;
    end
  end

  // Scenario helpers

  task automatic step(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    step(4);
    for (int unsigned card = 0; card < NumCards; card++) begin
      dut_adopted[card] = 1'b0;
      dut_session[card] = 0;
      mirror_adopted[card] = 1'b0;
      mirror_session[card] = 0;
      seg_session[card] = 0;
    end
    for (int unsigned context_index = 0; context_index < NumContexts; context_index++) begin
      seg_next[context_index] = 0;
      rotation_known[context_index/NumClasses] = 1'b0;
      boundaries[context_index].delete();
      previous_boundaries[context_index].delete();
      context_bytes[context_index] = 0;
      known_point[context_index] = 0;
      known_point_session[context_index] = 0;
    end
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      mirror_seen[voq] = 0;
      last_entry_valid[voq] = 1'b0;
      charged[voq] = 0;
    end
    report_queue.delete();
    credit_network.delete();
    // Cells the unit had taken but not yet processed are lost in the reset
    expected_stale = seen_stale;
    expected_adopted = seen_adopted;
    expected_refused = seen_refused;
    rst_n = 1'b1;
    step(2);
    if (tm_report_ready || credit_ready) begin
      fail("a port is ready before the table is initialized");
    end
    while (!init_done) begin
      if (tm_report_ready || credit_ready) begin
        fail("a port is ready during initialization");
      end
      step(1);
    end
  endtask

  function automatic bit quiet();
    if (report_queue.size() != 0 || command_queue.size() != 0 || close_queue.size() != 0
        || seg_queue.size() != 0 || tm_dequeue_valid || commands_in_flight != 0) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit credit_settled();
    if (credit_network.size() != 0 || credit_valid) begin
      return 1'b0;
    end
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      if (dest_synced[card_of(voq)] && issued[voq] != mirror_seen[voq]) begin
        return 1'b0;
      end
    end
    for (int unsigned card = 0; card < NumCards; card++) begin
      if (dest_pending[card].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit backlog_empty();
    return tm_backlog == 0;
  endfunction

  task automatic wait_quiet(input int unsigned settle);
    int unsigned calm = 0;
    while (calm < settle) begin
      step(1);
      calm = quiet() ? calm + 1 : 0;
    end
  endtask

  task automatic wait_entry(input int unsigned voq, input int unsigned need,
                            input int unsigned returned, input int unsigned limit);
    int unsigned waited = 0;
    while (!(last_entry_valid[voq] && last_entry[voq].need == need
             && last_entry[voq].returned_bytes == returned)) begin
      step(1);
      waited++;
      if (waited > limit) begin
        fail($sformatf("VOQ %0d entry need %0d returned %0d, expected %0d and %0d", voq,
                       last_entry[voq].need, last_entry[voq].returned_bytes, need, returned));
      end
    end
  endtask

  task automatic expect_level(input int unsigned voq, input aln_level_e level);
    if (last_entry[voq].level != level) begin
      fail($sformatf("VOQ %0d reports level %0d, expected %0d", voq, last_entry[voq].level,
                     level));
    end
  endtask

  task automatic wait_commands(input int unsigned voq, input int unsigned count,
                               input int unsigned limit);
    int unsigned waited = 0;
    while (command_count[voq] < count) begin
      step(1);
      waited++;
      if (waited > limit) begin
        dump_stuck();
        fail($sformatf("VOQ %0d got %0d commands, expected %0d", voq, command_count[voq],
                       count));
      end
    end
  endtask

  task automatic expect_allowance(input int unsigned voq, input int unsigned index,
                                  input int unsigned allowance);
    if (command_allowance_log[voq].size() <= index) begin
      fail($sformatf("VOQ %0d has no command %0d", voq, index));
    end
    if (command_allowance_log[voq][index] != allowance) begin
      fail($sformatf("VOQ %0d command %0d allowance %0d, expected %0d", voq, index,
                     command_allowance_log[voq][index], allowance));
    end
  endtask

  // Sessions are set up before any traffic: one enqueue per card announces
  // the fresh state and the destination answers.
  task automatic open_sessions(input int unsigned cards[$]);
    foreach (cards[index]) begin
      tm_enqueue(voq_number(cards[index], 0, 0), 64);
    end
    foreach (cards[index]) begin
      int unsigned waited = 0;
      while (!(dut_adopted[cards[index]] && dest_synced[cards[index]])) begin
        step(1);
        waited++;
        if (waited > 20000) begin
          fail($sformatf("no session with card %0d", cards[index]));
        end
      end
    end
    wait_quiet(50);
  endtask

  // Dequeue copy and state row of a VOQ, from the rows of its decision bank
  function automatic aln_voq_pkg::aln_voq_issue_entry_t dut_issue_entry(int unsigned voq);
    aln_voq_pkg::aln_voq_local_t row = aln_voq_pkg::voq_local(aln_voq_index_t'(voq));
    case (aln_voq_pkg::voq_bank(aln_voq_index_t'(voq)))
      2'd0: return u_dut.u_table.g_bank[0].u_decide.u_issue_table.memory[row];
      2'd1: return u_dut.u_table.g_bank[1].u_decide.u_issue_table.memory[row];
      2'd2: return u_dut.u_table.g_bank[2].u_decide.u_issue_table.memory[row];
      default: return u_dut.u_table.g_bank[3].u_decide.u_issue_table.memory[row];
    endcase
  endfunction

  function automatic aln_voq_pkg::aln_voq_state_t dut_state_row(int unsigned voq);
    aln_voq_pkg::aln_voq_local_t row = aln_voq_pkg::voq_local(aln_voq_index_t'(voq));
    case (aln_voq_pkg::voq_bank(aln_voq_index_t'(voq)))
      2'd0: return u_dut.u_table.g_bank[0].u_decide.u_state_table.memory[row];
      2'd1: return u_dut.u_table.g_bank[1].u_decide.u_state_table.memory[row];
      2'd2: return u_dut.u_table.g_bank[2].u_decide.u_state_table.memory[row];
      default: return u_dut.u_table.g_bank[3].u_decide.u_state_table.memory[row];
    endcase
  endfunction

  function automatic void dump_stuck();
    int unsigned shown = 0;
    $display("queues: reports %0d commands %0d closes %0d segs %0d network %0d", report_queue.size(),
             command_queue.size(), close_queue.size(), seg_queue.size(), credit_network.size());
    for (int unsigned voq = 0; voq < NumVoqs && shown < 8; voq++) begin
      if (tm_packets[voq].size() != 0 || command_open[voq]
          || (dest_synced[card_of(voq)] && issued[voq] != mirror_seen[voq])) begin
        shown++;
        $display("VOQ %0d packets %0d head %0d open %0d issued %0d seen %0d echo %0d need %0d level %0d ready %0d pending %0d side %p ctxopen %0d inflight %0d reserved %0d",
                 voq, tm_packets[voq].size(), head_of(voq), command_open[voq], issued[voq],
                 mirror_seen[voq], flow_received[voq], flow_need[voq], flow_level[voq],
                 u_dut.u_sched.ready_q[voq], u_dut.u_sched.pending_q[voq],
                 dut_issue_entry(voq), u_dut.context_open[context_of(voq)],
                 u_dut.u_window.inflight_q[context_of(voq)],
                 u_dut.u_window.reserved_q[context_of(voq)]);
      end
    end
  endfunction

  // Credit invariant after the drain: every VOQ has sent its backlog, so all
  // credit it was granted has been either charged or returned.
  task automatic drain_and_check(input int unsigned limit);
    int unsigned waited = 0;
    int unsigned checked = 0;
    extra_grant_permille = 0;
    while (!(backlog_empty() && quiet() && credit_settled())) begin
      step(16);
      waited += 16;
      if (waited > limit) begin
        dump_stuck();
        fail("backlog did not drain");
      end
    end
    regs.voq_refresh_step = 16'd1;
    begin
      automatic int unsigned sweep_start = cycle;
      automatic bit swept = 1'b0;
      while (!swept) begin
        step(64);
        swept = 1'b1;
        for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
          swept &= !dut_adopted[card_of(voq)] || last_entry_cycle[voq] > sweep_start;
        end
        if (cycle - sweep_start > 4 * NumVoqs) begin
          fail("the refresh sweep did not reach every VOQ");
        end
      end
      $display("refresh sweep took %0d cycles", cycle - sweep_start);
    end
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      longint unsigned granted_bytes = longint'(mirror_seen[voq]) << regs.credit_quantum_log2;
      longint unsigned returned = last_entry_valid[voq] ? last_entry[voq].returned_bytes : 0;
      if (!dut_adopted[card_of(voq)]) begin
        continue;
      end
      if (!last_entry_valid[voq]) begin
        fail($sformatf("VOQ %0d was never refreshed", voq));
      end
      if (granted_bytes != charged[voq] + returned) begin
        fail($sformatf("VOQ %0d granted %0d bytes, charged %0d, returned %0d", voq,
                       granted_bytes, charged[voq], returned));
      end
      if (last_entry[voq].received != aln_quanta_t'(mirror_seen[voq])) begin
        fail($sformatf("VOQ %0d reports %0d quanta received, %0d were applied", voq,
                       last_entry[voq].received, mirror_seen[voq]));
      end
      if (last_entry[voq].need != '0 || last_entry[voq].level != LevelEmpty) begin
        fail($sformatf("VOQ %0d still reports need %0d", voq, last_entry[voq].need));
      end
      if (dut_issue_entry(voq).balance != '0
          && dut_issue_entry(voq).epoch == u_dut.epoch[card_of(voq)]) begin
        fail($sformatf("VOQ %0d keeps a balance of %0d while empty", voq,
                       dut_issue_entry(voq).balance));
      end
      if (granted_bytes != 0) begin
        checked++;
      end
    end
    if (checked == 0) begin
      fail("no VOQ was granted any credit");
    end

    // The unit's window counts agree with what was sent and reported
    for (int unsigned context_index = 0; context_index < NumContexts; context_index++) begin
      automatic int unsigned sent = (seg_next[context_index]
          - known_receive_point(context_index)) & 16'h3FFF;
      if (!dut_adopted[context_index/NumClasses]) begin
        continue;
      end
      if (u_dut.u_window.inflight_q[context_index] != sent
          || u_dut.u_window.reserved_q[context_index] != '0) begin
        fail($sformatf("context %0d holds %0d cells in flight and %0d reserved, expected %0d",
                       context_index, u_dut.u_window.inflight_q[context_index],
                       u_dut.u_window.reserved_q[context_index], sent));
      end
    end
    $display("credit invariant holds on %0d VOQs", checked);
  endtask

  task automatic check_events();
    // Counts are compared once every credit cell taken has been processed
    while (credit_network.size() != 0 || credit_valid || u_dut.u_credit.head_valid
           || u_dut.u_credit.state_q != 0) begin
      step(1);
    end
    step(4);
    if (seen_mismatch != expected_mismatch || seen_no_command != expected_no_command
        || seen_stale != expected_stale || seen_adopted != expected_adopted
        || seen_refused != expected_refused) begin
      fail($sformatf({"events mismatch %0d/%0d, no command %0d/%0d, stale %0d/%0d, ",
                      "adopted %0d/%0d, refused %0d/%0d (seen/expected)"}, seen_mismatch,
                     expected_mismatch, seen_no_command, expected_no_command, seen_stale,
                     expected_stale, seen_adopted, expected_adopted, seen_refused,
                     expected_refused));
    end
  endtask

  // Tests

  task automatic test_cells();
    for (int unsigned length = 1; length < 16384; length++) begin
      cells_length = aln_pkt_len_t'(length);
      #1;
      if (32'(cells_result) != cells_of(length)) begin
        fail($sformatf("cells(%0d) = %0d, expected %0d", length, cells_result,
                       cells_of(length)));
      end
    end
  endtask

  task automatic test_basic();
    int unsigned single = voq_number(1, 2, 3);
    int unsigned busy = voq_number(1, 7, 3);
    int unsigned cards[$] = '{1, 2, 3};
    rng_state = seed_for(SeedBasic);
    open_sessions(cards);

    // One VOQ, one grant, one command. With the refresh sweep off, the
    // entries of the three reports leave together one packing time after
    // the first.
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd0;
    step(200);
    begin
      automatic int unsigned start = cycle;
      repeat (3) tm_enqueue(single, 1000);
      wait_entry(single, 3000, 0, 2000);
      if (last_entry_cycle[single] - start < regs.voq_state_pack_timer
          || last_entry_cycle[single] - start > regs.voq_state_pack_timer + 24) begin
        fail($sformatf("VOQ-state cell left %0d cycles after the report",
                       last_entry_cycle[single] - start));
      end
    end
    regs.voq_refresh_step = 16'd8;
    grant(single, 6);
    wait_commands(single, 1, 5000);
    expect_allowance(single, 0, 3072);
    wait_entry(single, 0, 72, 5000);

    // Back-to-back commands of one VOQ under the allowance cap
    regs.allowance_cap = 24'd2048;
    repeat (20) tm_enqueue(busy, 700);
    wait_entry(busy, 14000, 0, 2000);
    grant(busy, 28);
    wait_commands(busy, 10, 20000);
    for (int index = 0; index < 9; index++) begin
      expect_allowance(busy, index, 2048);
    end
    expect_allowance(busy, 9, 14336 - 9 * 1400);
    wait_entry(busy, 0, 336, 5000);
    regs.allowance_cap = 24'd16384;
    auto_grant = 1'b1;

    // Many VOQs at once, under a TM slow enough to run out of command slots
    tm_delay_min = 300;
    tm_delay_max = 600;
    for (int unsigned count = 0; count < 300; count++) begin
      tm_enqueue(voq_number(cards[below(3)], below(NumPorts), below(NumClasses)),
                 between(64, 3000));
    end
    begin
      automatic int unsigned most = 0;
      repeat (3000) begin
        step(1);
        most = (commands_in_flight > most) ? commands_in_flight : most;
      end
      if (most < 60) begin
        fail($sformatf("only %0d commands were outstanding at once", most));
      end
    end
    tm_delay_min = 2;
    tm_delay_max = 6;
    drain_and_check(100000);
  endtask

  task automatic test_return();
    int unsigned voq = voq_number(2, 4, 6);
    int unsigned empty = voq_number(2, 9, 1);
    int unsigned cards[$] = '{2};
    rng_state = seed_for(SeedReturn);
    open_sessions(cards);
    auto_grant = 1'b0;

    // A 1,024-byte grant against 520-byte packets leaves 504 bytes that
    // cannot send the next head, so they go back at once.
    repeat (2) tm_enqueue(voq, 520);
    wait_entry(voq, 1040, 0, 2000);
    grant(voq, 2);
    wait_commands(voq, 1, 2000);
    expect_allowance(voq, 0, 1024);
    wait_entry(voq, 520, 504, 2000);
    grant(voq, 2);
    wait_commands(voq, 2, 2000);
    expect_allowance(voq, 1, 1024);
    wait_entry(voq, 0, 1008, 2000);

    // Credit reaching an empty VOQ goes straight back
    grant(empty, 3);
    wait_entry(empty, 0, 1536, 2000);
    auto_grant = 1'b1;
    drain_and_check(20000);
  endtask

  task automatic test_need_cap();
    int unsigned voq = voq_number(3, 1, 0);
    int unsigned levels = voq_number(3, 9, 4);
    int unsigned cards[$] = '{3};
    rng_state = seed_for(SeedNeedCap);
    open_sessions(cards);
    auto_grant = 1'b0;

    // The need asks for the backlog up to the cap
    repeat (40) tm_enqueue(voq, 9000);
    wait_entry(voq, 16384, 0, 2000);
    grant(voq, 10);
    wait_entry(voq, 16384 - 5120, 0, 2000);
    grant(voq, 8);
    wait_commands(voq, 1, 2000);
    expect_allowance(voq, 0, 9216);
    wait_entry(voq, 16384, 216, 2000);

    // A lower cap still asks for the whole head packet
    regs.need_cap = 24'd4096;
    tm_enqueue(voq, 9000);
    wait_entry(voq, 9000, 216, 2000);
    regs.need_cap = 24'd16384;

    // Levels: high from 16,384 bytes, low again only below 8,192
    repeat (2) tm_enqueue(levels, 9000);
    wait_entry(levels, 16384, 0, 2000);
    expect_level(levels, LevelHigh);
    grant(levels, 18);
    wait_entry(levels, 9000, 216, 2000);
    expect_level(levels, LevelHigh);
    grant(levels, 18);
    wait_entry(levels, 0, 432, 2000);
    expect_level(levels, LevelEmpty);
    tm_enqueue(levels, 9000);
    wait_entry(levels, 9000, 432, 2000);
    expect_level(levels, LevelLow);
    auto_grant = 1'b1;
    drain_and_check(200000);
  endtask

  task automatic test_close_first();
    int unsigned first = voq_number(2, 0, 1);
    int unsigned second = voq_number(2, 5, 1);
    int unsigned cards[$] = '{2};
    int unsigned last_first_seg;
    rng_state = seed_for(SeedCloseFirst);
    regs.window_cells = 9'd64;
    open_sessions(cards);
    auto_grant = 1'b0;
    freeze_receive_point = 1'b1;

    // The closing report arrives long before the segmenter's reports
    close_delay_min = 2;
    close_delay_max = 4;
    seg_delay_min = 300;
    seg_delay_max = 300;
    repeat (30) tm_enqueue(first, 240);
    grant(first, 9);
    wait_commands(first, 1, 3000);
    expect_allowance(first, 0, 240 + 63 * 64);
    tm_enqueue(second, 240);
    grant(second, 1);
    while (seg_queue.size() != 0) begin
      step(1);
      if (command_count[second] != 0 || command_count[first] != 1) begin
        fail("a command went out before the segmenter reported the closed one");
      end
    end
    last_first_seg = last_seg_cycle[first];
    seg_delay_min = 2;
    seg_delay_max = 8;
    wait_commands(second, 1, 3000);
    if (last_command_cycle[second] <= last_first_seg) begin
      fail("second VOQ served before the first command was retired");
    end
    expect_allowance(second, 0, 512);
    freeze_receive_point = 1'b0;
    auto_grant = 1'b1;
    drain_and_check(50000);
  endtask

  // A credit cell that reports one receive point for the VOQ's context
  task automatic window_point_cell(input int unsigned voq, input int unsigned point);
    automatic int unsigned none[$];
    automatic int unsigned context_index = context_of(voq);
    automatic int unsigned saved = dest_receive_point[context_index];
    dest_receive_point[context_index] = point;
    network_send(credit_cell_for(card_of(voq), dest_session[card_of(voq)], 1'b0, none));
    dest_receive_point[context_index] = saved;
  endtask

  task automatic test_window();
    int unsigned voq = voq_number(4, 3, 2);
    int unsigned cards[$] = '{4};
    rng_state = seed_for(SeedWindow);
    regs.window_cells = 9'd32;
    open_sessions(cards);

    // Heads of five cells: the window takes 10, 10, 5 and 5 cells, and then
    // two cells of room are open but too few for the next head.
    freeze_receive_point = 1'b1;
    repeat (60) tm_enqueue(voq, 1000);
    step(4000);
    if (seg_next[context_of(voq)] != 30) begin
      fail($sformatf("window of 32 cells let %0d cells out, expected 30",
                     seg_next[context_of(voq)]));
    end
    expect_allowance(voq, 0, 1000 + 27 * 64);
    expect_allowance(voq, 2, 1000 + 7 * 64);

    // Receive points out of order: 30, then an older 10, then 30 again. Only
    // the first may open the window, so at most 30 + 32 cells go out.
    window_point_cell(voq, 30);
    step(300);
    window_point_cell(voq, 10);
    step(300);
    window_point_cell(voq, 30);
    step(2000);
    if (seg_next[context_of(voq)] > 62 || seg_next[context_of(voq)] < 55) begin
      fail($sformatf("%0d cells out after the receive point 30 in a window of 32",
                     seg_next[context_of(voq)]));
    end
    freeze_receive_point = 1'b0;
    drain_and_check(200000);
    if (seg_next[context_of(voq)] < 300) begin
      fail("sending did not resume after the window opened");
    end
  endtask

  task automatic test_credit_loss();
    int unsigned cards[$] = '{1, 6};
    rng_state = seed_for(SeedCreditLoss);
    open_sessions(cards);
    credit_loss_permille = 100;
    credit_duplicate_permille = 150;
    dequeue_report_permille = 300;
    extra_grant_permille = 5;
    credit_delay_min = 10;
    credit_delay_max = 400;
    for (int unsigned round = 0; round < 20; round++) begin
      for (int unsigned count = 0; count < 40; count++) begin
        tm_enqueue(voq_number(cards[below(2)], below(NumPorts), below(NumClasses)),
                   between(64, 4000));
      end
      step(500);
    end
    drain_and_check(400000);
    credit_loss_permille = 0;
    credit_duplicate_permille = 0;
    if (expected_stale == 0 || credit_cells_lost == 0) begin
      fail("no credit cell was lost or duplicated");
    end
  endtask

  task automatic test_session();
    int unsigned card = 7;
    int unsigned voq = voq_number(card, 2, 5);
    int unsigned idle = voq_number(card, 11, 0);
    int unsigned cards[$] = '{7};
    aln_cell_t old_cell;
    automatic int unsigned none[$];
    rng_state = seed_for(SeedSession);
    open_sessions(cards);
    if (dut_session[card] != 1) begin
      fail("first session is not 1");
    end

    // A VOQ that holds credit state from the first session and is left alone
    // afterwards. More adoptions follow than the epoch can count, so its old
    // state must be cleared by the full rebase sweep.
    regs.voq_refresh_step = 16'd0;
    repeat (2) tm_enqueue(idle, 300);
    grant(idle, 4);
    wait_quiet(300);

    // The destination loses its state and learns our session again
    for (int unsigned round = 2; round <= 20; round++) begin
      int unsigned waited = 0;
      old_cell = credit_cell_for(card, dest_session[card], 1'b0, none);
      if (round == 20) begin
        // The segmenter reports these packets only after the adoption, so
        // they retire the command but stay out of the new session's window.
        seg_delay_min = 4000;
        seg_delay_max = 4000;
        repeat (3) tm_enqueue(voq, between(64, 2000));
        while (seg_queue.size() == 0) begin
          step(1);
        end
        seg_delay_min = 2;
        seg_delay_max = 8;
      end else begin
        repeat (3) tm_enqueue(voq, between(64, 2000));
        wait_quiet(200);
      end
      dest_known[card] = 1'b0;
      dest_synced[card] = 1'b0;
      tm_enqueue(voq, 100);
      while (!(dut_session[card] == round % 16 && dest_synced[card])) begin
        step(1);
        waited++;
        if (waited > 20000) begin
          fail($sformatf("session %0d not adopted", round));
        end
      end
      // A stale cell of the previous session is refused
      network_send(old_cell);
      wait_quiet(200);
    end
    drain_and_check(100000);
    check_events();

    // A cell eight sessions ahead is refused
    network_send(credit_cell_for(card, dest_session[card] + 8, 1'b0, none));
    step(300);
    check_events();

    // After our own reset a plain cell of the old session 4 is refused,
    // because a fresh source takes only an answer. Our fresh request then
    // makes the destination open session 5 and answer with it.
    regs.voq_refresh_step = 16'd0;
    reset_unit();
    network_send(credit_cell_for(card, 4, 1'b0, none));
    step(300);
    check_events();
    if (dut_adopted[card]) begin
      fail("a fresh source adopted a session without an answer");
    end
    tm_enqueue(voq, 500);
    begin
      int unsigned waited = 0;
      while (!(dut_adopted[card] && dest_synced[card])) begin
        step(1);
        waited++;
        if (waited > 20000) begin
          fail("fresh source did not adopt the answer");
        end
      end
    end
    if (dut_session[card] != 5) begin
      fail($sformatf("fresh source adopted session %0d, expected 5", dut_session[card]));
    end
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      charged[card*VoqsPerCard+offset] = 0;
    end
    drain_and_check(50000);
  endtask

  task automatic test_tm_errors();
    int unsigned voq = voq_number(6, 6, 6);
    int unsigned other = voq_number(6, 1, 1);
    int unsigned third = voq_number(6, 12, 7);
    int unsigned cards[$] = '{6};
    rng_state = seed_for(SeedTmErrors);
    open_sessions(cards);
    auto_grant = 1'b0;

    // A closing report that overstates its bytes settles to the count of the
    // segmenter, so the leftover is what the segmenter saw.
    repeat (2) tm_enqueue(voq, 1000);
    grant(voq, 4);
    close_error_permille = 1000;
    wait_commands(voq, 1, 3000);
    expect_allowance(voq, 0, 2048);
    wait_entry(voq, 0, 48, 3000);
    close_error_permille = 0;

    // A packet with no command behind it is counted and charged. The card
    // is unreachable meanwhile, so the balance waits for the next command.
    reachable[6] = 1'b0;
    tm_enqueue(other, 1000);
    grant(other, 4);
    step(600);
    expected_no_command++;
    charged[other] += 300;
    last_seg_due = cycle;
    begin
      automatic seg_work_t stray;
      stray.due = cycle;
      stray.report = '0;
      stray.report.voq = voq_id_of(other);
      stray.report.bytes = 14'd300;
      stray.report.cells = 6'd2;
      stray.report.session = aln_session_t'(seg_session[6]);
      stray.counted = 1'b0;
      stray.id = seg_work_ids++;
      seg_queue.push_back(stray);
    end
    step(100);
    if (no_command_voq != other) begin
      fail($sformatf("packet without command captured as VOQ %0d", no_command_voq));
    end
    reachable[6] = 1'b1;
    wait_commands(other, 1, 3000);
    expect_allowance(other, 0, 2048 - 300);
    wait_entry(other, 0, 2048 - 300 - 1000, 3000);

    // A closing report that names a packet more than was sent holds the
    // command until the slot timeout retires it with the segmented bytes.
    regs.allowance_cap = 24'd1000;
    repeat (3) tm_enqueue(third, 500);
    grant(third, 4);
    close_extra_packet = 1'b1;
    wait_commands(third, 2, ClosedTimeoutMax + 3000);
    if (last_command_cycle[third] - extra_packet_close_cycle < ClosedTimeoutMin
        || last_command_cycle[third] - extra_packet_close_cycle > ClosedTimeoutMax + 300) begin
      fail($sformatf("command held for %0d cycles after the over-counted closing report",
                     last_command_cycle[third] - extra_packet_close_cycle));
    end
    $display("over-counted command retired after %0d cycles",
             last_command_cycle[third] - extra_packet_close_cycle);
    expect_allowance(third, 1, 1000);
    wait_entry(third, 0, 2048 - 1500, 3000);
    regs.allowance_cap = 24'd16384;

    // A closing report with no command is counted and ignored
    expected_mismatch++;
    push_report(other, 1'b1, 100, 1);
    step(200);
    if (mismatch_voq != other) begin
      fail($sformatf("closing report without command captured as VOQ %0d", mismatch_voq));
    end
    check_events();
    auto_grant = 1'b1;
    drain_and_check(50000);
    check_events();
  endtask

  // Reset in mid-traffic: commands, reports and credit in flight are lost,
  // the TM reports its backlog again and every pair opens a new session.
  task automatic test_reset();
    int unsigned cards[$] = '{1, 3};
    rng_state = seed_for(SeedReset);
    open_sessions(cards);
    tm_delay_min = 20;
    tm_delay_max = 200;
    seg_delay_min = 1;
    seg_delay_max = 60;
    repeat (3000) begin
      if (chance(150)) begin
        tm_enqueue(voq_number(cards[below(2)], below(NumPorts), below(NumClasses)),
                   between(64, 9216));
      end
      step(1);
    end
    while (commands_in_flight < 4 || seg_queue.size() == 0 || report_queue.size() == 0) begin
      tm_enqueue(voq_number(cards[below(2)], below(NumPorts), below(NumClasses)),
                 between(64, 9216));
      step(1);
    end
    if (commands_in_flight == 0 || seg_queue.size() == 0) begin
      fail($sformatf("no traffic in flight at the reset (%0d commands, %0d reports, %0d sent)", commands_in_flight, seg_queue.size(), packets_sent));
    end
    command_queue.delete();
    close_queue.delete();
    seg_queue.delete();
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      command_open[voq] = 1'b0;
    end
    commands_in_flight = 0;
    reset_unit();
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      if (tm_packets[voq].size() != 0) begin
        push_report(voq, 1'b0, 0, 0);
      end
    end
    tm_delay_min = 2;
    tm_delay_max = 6;
    seg_delay_min = 2;
    seg_delay_max = 8;
    drain_and_check(200000);
  endtask

  // After an adoption every non-empty VOQ toward the card must reach the
  // destination with its need, although nothing about it has changed.
  task automatic expect_backlog_announced(input int unsigned card, input int unsigned session);
    int unsigned waited = 0;
    int unsigned adopted_at;
    int unsigned limit;
    bit announced;
    while (!(dut_adopted[card] && dut_session[card] == session)) begin
      step(1);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("session %0d with card %0d not adopted", session, card));
      end
    end
    adopted_at = cycle;

    // The adoption may visit every VOQ of the card, one a cycle, and the card
    // gets at most one cell of 14 entries per packing time
    limit = regs.voq_state_pack_timer * (VoqsPerCard / VoqStateEntriesPerCell + 1) + VoqsPerCard
        + 48;
    announced = 1'b0;
    while (!announced) begin
      if (cycle - adopted_at < 12 && chance(250)) begin
        tm_enqueue(voq_number(card, below(NumPorts), below(NumClasses)), between(64, 9216));
      end
      step(1);
      announced = dest_synced[card];
      for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
        automatic int unsigned voq = card * VoqsPerCard + offset;
        automatic int unsigned capped = (tm_depth[voq] < regs.need_cap) ? tm_depth[voq] :
            regs.need_cap;
        automatic int unsigned need = (head_of(voq) > capped) ? head_of(voq) : capped;
        if (tm_depth[voq] != 0) begin
          announced &= last_entry_valid[voq] && flow_level[voq] != LevelEmpty
              && flow_need[voq] == need;
        end
      end
      if (!announced && cycle - adopted_at > limit) begin
        for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
          automatic int unsigned voq = card * VoqsPerCard + offset;
          if (tm_depth[voq] != 0
              && !(last_entry_valid[voq] && flow_level[voq] != LevelEmpty)) begin
            fail($sformatf("VOQ %0d (depth %0d) not announced %0d cycles after adopting %0d",
                           voq, tm_depth[voq], cycle - adopted_at, session));
          end
        end
        fail($sformatf("session %0d: synchronized %0d, needs out of date after %0d cycles",
                       session, dest_synced[card], cycle - adopted_at));
      end
    end
  endtask

  task automatic test_adopt_backlog();
    int unsigned card = 9;
    int unsigned backlogged = 0;
    rng_state = seed_for(SeedAdoptBacklog);
    regs.voq_refresh_step = 16'd0;
    auto_grant = 1'b0;

    // The answer to our fresh request is slow, so the backlog builds while
    // its entries go out in fresh cells that the destination ignores.
    credit_delay_min = 1500;
    credit_delay_max = 1500;
    repeat (1200) begin
      if (chance(40)) begin
        tm_enqueue(voq_number(card, below(NumPorts), below(NumClasses)), between(64, 9216));
      end
      step(1);
    end
    if (dut_adopted[card] || voq_state_cells == 0) begin
      fail("the backlog was not built while fresh");
    end
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      backlogged += int'(tm_depth[card*VoqsPerCard+offset] != 0);
    end
    $display("%0d VOQs backlogged before the first adoption", backlogged);
    expect_backlog_announced(card, 1);
    credit_delay_min = 20;
    credit_delay_max = 20;

    // The destination loses its state and opens the next session, sixteen
    // times, so the 4-bit epoch of the card comes round.
    for (int unsigned round = 2; round <= 17; round++) begin
      repeat (between(1, 4)) begin
        tm_enqueue(voq_number(card, below(NumPorts), below(NumClasses)), between(64, 9216));
      end
      step(200);
      dest_known[card] = 1'b0;
      dest_synced[card] = 1'b0;
      // Only a change of level or of the need in quanta sends an entry, and
      // the refresh sweep is off, so the trigger is an empty VOQ
      begin
        automatic int unsigned offset = 0;
        while (tm_depth[card*VoqsPerCard+offset] != 0) offset++;
        tm_enqueue(card * VoqsPerCard + offset, 600);
      end
      expect_backlog_announced(card, round % 16);
    end

    auto_grant = 1'b1;
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      automatic int unsigned voq = card * VoqsPerCard + offset;
      if (!dirty_flag[voq]) begin
        dirty_flows.push_back(voq);
        dirty_flag[voq] = 1'b1;
      end
    end
    drain_and_check(400000);
  endtask

  // Table rate. Reports are offered every cycle, first on distinct VOQs,
  // then on one VOQ, then together with a stream of full credit cells and
  // the retirements of a busy card. Each phase states the rate it needs.
  task automatic offer_credit_cells(input int unsigned card, input int unsigned cells);
    for (int unsigned index = 0; index < cells; index++) begin
      automatic int unsigned voqs[$];
      for (int unsigned entry = 0; entry < CreditEntriesPerCell; entry++) begin
        automatic int unsigned voq = card * VoqsPerCard + (index * 7 + entry) % VoqsPerCard;
        issued[voq] = (issued[voq] + 1) & QuantaMask;
        voqs.push_back(voq);
      end
      credit_network.push_back('{due: cycle, cell_data: credit_cell_for(card,
                                                                  dest_session[card], 1'b0,
                                                                  voqs)});
    end
  endtask

  int unsigned rate_shortfalls = 0;

  function automatic void expect_rate(input string what, input int unsigned done,
                                      input int unsigned cycles, input real needed);
    real rate = real'(done) / real'(cycles);
    $display("%s: %0d in %0d cycles, %0.3f a cycle (needs %0.2f)", what, done, cycles, rate,
             needed);
    if (rate < needed) begin
      $display("%s at %0.3f a cycle, below %0.2f", what, rate, needed);
      rate_shortfalls++;
    end
  endfunction

  task automatic test_table_rate();
    int unsigned cards[$] = '{1, 2, 3};
    int unsigned reports;
    int unsigned entries;
    int unsigned retired;
    int unsigned start;
    int unsigned cells_before;
    int unsigned commands_before;
    rng_state = seed_for(SeedTableRate);
    open_sessions(cards);
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd0;
    step(200);

    // Distinct VOQs, one report a cycle
    for (int unsigned index = 0; index < 2000; index++) begin
      tm_enqueue(voq_number(1 + index % 2, (index / 2) % NumPorts, (index / 32) % NumClasses),
                 64 + index % 200);
    end
    start = cycle;
    while (report_queue.size() != 0) step(1);
    expect_rate("reports on distinct VOQs", 2000, cycle - start, 0.95);
    step(500);

    // One VOQ, back to back
    for (int unsigned index = 0; index < 400; index++) begin
      tm_enqueue(voq_number(2, 5, 5), 64);
    end
    start = cycle;
    while (report_queue.size() != 0) step(1);
    expect_rate("reports on one VOQ", 400, cycle - start, 0.95);
    step(500);

    // Reports, credit entries and retirements together. Card 3 holds a
    // backlog with credit, so commands keep retiring meanwhile.
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned tclass = 0; tclass < NumClasses; tclass++) begin
        repeat (8) tm_enqueue(voq_number(3, port, tclass), 64);
        grant(voq_number(3, port, tclass), 1);
      end
    end
    dest_pending[3].delete();
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      dest_pending_flag[3*VoqsPerCard+offset] = 1'b0;
    end
    begin
      automatic int unsigned voqs[$];
      for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
        voqs.push_back(3 * VoqsPerCard + offset);
        if (voqs.size() == CreditEntriesPerCell || offset == VoqsPerCard - 1) begin
          credit_network.push_back('{due: cycle, cell_data: credit_cell_for(3, dest_session[3],
                                                                      1'b0, voqs)});
          voqs.delete();
        end
      end
    end
    while (report_queue.size() != 0 || credit_network.size() != 0 || credit_valid) step(1);
    step(20);
    for (int unsigned index = 0; index < 3000; index++) begin
      tm_enqueue(voq_number(1 + index % 2, (index / 2) % NumPorts, (index / 32) % NumClasses),
                 64);
    end
    offer_credit_cells(2, 60);
    start = cycle;
    cells_before = credit_cells_taken;
    commands_before = commands_retired;
    repeat (2000) step(1);
    reports = 3000 - report_queue.size();
    entries = (credit_cells_taken - cells_before) * CreditEntriesPerCell;
    retired = commands_retired - commands_before;
    $display("together: %0d reports, %0d credit entries, %0d retirements in 2000 cycles",
             reports, entries, retired);
    expect_rate("reports beside credit entries", reports, 2000, 0.95);
    expect_rate("credit entries beside reports", entries, 2000, 0.95);
    expect_rate("table operations", reports + entries + retired, 2000, 1.9);
    report_queue.delete();
    credit_network.delete();
    step(3000);
    if (rate_shortfalls != 0) begin
      fail($sformatf("%0d rates below need", rate_shortfalls));
    end
  endtask

  // Every port of one context has backlog and credit, so candidates of the
  // context arrive on consecutive cycles. Each command is checked against the
  // window bound when the TM takes it, which fails if two decisions shared
  // one room.
  task automatic test_context_burst();
    int unsigned cards[$] = '{6};
    int unsigned context_index = context_of(voq_number(6, 0, 2));
    int unsigned most = 0;
    rng_state = seed_for(SeedContextBurst);
    regs.window_cells = 9'd40;
    open_sessions(cards);
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        repeat (4) tm_enqueue(voq_number(6, port, 2), between(64, 600));
      end
      repeat (400) begin
        step(1);
        most = (window_bound(context_index) > most) ? window_bound(context_index) : most;
      end
    end
    drain_and_check(200000);
    $display("largest window bound of the context: %0d of %0d cells", most, regs.window_cells);
    if (most < regs.window_cells / 2) begin
      fail($sformatf("the context never filled half its window (%0d cells)", most));
    end
  endtask

  // A command is outstanding when a new session is adopted, and the TM
  // sends its packets only afterwards. They must be discarded at the
  // segmenter, the command must still retire, and the new session's window
  // must start empty.
  task automatic test_adopt_inflight();
    int unsigned voq = voq_number(7, 1, 1);
    int unsigned context_index = context_of(voq);
    int unsigned cards[$] = '{7};
    int unsigned discarded_before;
    rng_state = seed_for(SeedAdoptInflight);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    tm_delay_min = 600;
    tm_delay_max = 600;
    repeat (5) tm_enqueue(voq, 300);
    wait_commands(voq, 1, 5000);
    discarded_before = packets_discarded;

    // The destination opens the next session while the packets wait at the TM
    dest_open(7, dest_session[7] + 1, 1'b0);
    begin
      automatic int unsigned waited = 0;
      while (adoptions[7] < 2) begin
        step(1);
        if (++waited > 2000) fail("the new session was not adopted");
      end
    end
    if (command_seg_left[voq] != 0 || !command_open[voq]) begin
      fail("the packets left the TM before the adoption");
    end
    tm_delay_min = 2;
    tm_delay_max = 6;
    begin
      automatic int unsigned waited = 0;
      while (command_open[voq]) begin
        step(1);
        if (++waited > 3000) fail("the command from before the adoption did not retire");
      end
    end
    if (packets_discarded - discarded_before != 5) begin
      fail($sformatf("%0d packets discarded, expected 5", packets_discarded - discarded_before));
    end
    step(50);
    if (u_dut.u_window.inflight_q[context_index] != 0
        || u_dut.u_window.reserved_q[context_index] != 0) begin
      fail($sformatf("new window holds %0d cells in flight and %0d reserved",
                     u_dut.u_window.inflight_q[context_index],
                     u_dut.u_window.reserved_q[context_index]));
    end

    // Discarded packets are charged neither in part nor at the retirement
    if (dut_state_row(voq).written_off != '0
        || u_dut.u_table.u_lanes.u_charge_table.memory[voq].charged != '0) begin
      fail($sformatf("new session charged %0d bytes and wrote off %0d",
                     u_dut.u_table.u_lanes.u_charge_table.memory[voq].charged,
                     dut_state_row(voq).written_off));
    end

    // The next packets go in the new session from sequence 0
    repeat (3) tm_enqueue(voq, 500);
    wait_commands(voq, 2, 20000);
    drain_and_check(100000);
    if (packets_discarded - discarded_before != 5) begin
      fail("a packet of the new session was discarded");
    end
    if (seg_next[context_index] != 9) begin
      fail($sformatf("new session used %0d sequences, expected 9", seg_next[context_index]));
    end
  endtask

  // Retirements across an adoption
  // A command is outstanding when the destination opens a new session and
  // we adopt it. The command's retirement charges nothing, but it ends the
  // command, so new packets get their command as soon as credit covers the
  // head. The retirement lands before or after the VOQ's first decision in
  // the new session, and some rounds step the session once more a
  // REORDER_TIMEOUT (8,192 cycles by default) later.
  localparam int unsigned ReorderTimeout = 8192;
  localparam int unsigned RetirePacket = 2000;
  localparam int unsigned ParkedAtTm = 1000000;
  localparam int unsigned SweepTmDelay = 40;

  // The credit intake and the lanes take a few cycles, the decision waits at
  // most 64 turns of up to two cycles while only its group holds changes,
  // and the decision and dequeue stages take a few more. We allow 64 cycles
  // for all but the turns.
  localparam int unsigned CommandAfterCredit = 2 * 64 + 64;

  typedef enum int unsigned {
    AdoptBeforeRetire = 0,
    AdoptRetireUnseen = 1,
    AdoptRetireSeen = 2
  } adopt_order_e;

  // Order of the retirement and the adoption, taken in the adoption cycle.
  // A retirement written in that cycle still carries the old epoch.
  int unsigned order_voq = '1;
  bit order_retired = 1'b0;
  adopt_order_e order_last = AdoptBeforeRetire;

  always @(posedge clk) begin
    if (rst_n && order_voq != '1) begin
      if (u_dut.u_table.u_lanes.charge_write
          && u_dut.u_table.u_lanes.charge_kind_2_q == aln_voq_pkg::OpRetire
          && 32'(u_dut.u_table.u_lanes.charge_voq_2_q) == order_voq) begin
        order_retired = 1'b1;
      end
      if (seg_restart_valid && 32'(seg_restart.card) == card_of(order_voq)) begin
        if (!order_retired) begin
          order_last = AdoptBeforeRetire;
        end else if (u_dut.u_sched.pending_q[order_voq]) begin
          order_last = AdoptRetireUnseen;
        end else begin
          order_last = AdoptRetireSeen;
        end
      end
    end
  end

  // Packets parked at the TM leave when the test lets them go
  task automatic tm_release(input int unsigned voq);
    foreach (command_queue[index]) begin
      if (command_queue[index].voq == voq) begin
        command_queue[index].due = cycle;
      end
    end
  endtask

  task automatic adopt_next(input int unsigned card);
    int unsigned adopted = adoptions[card];
    int unsigned waited = 0;
    dest_open(card, dest_session[card] + 1, 1'b0);
    while (adoptions[card] == adopted) begin
      step(1);
      if (++waited > 2000) begin
        fail($sformatf("session %0d of card %0d not adopted", dest_session[card], card));
      end
    end
  endtask

  task automatic wait_retired(input int unsigned voq);
    int unsigned waited = 0;
    while (command_open[voq]) begin
      step(1);
      if (++waited > 5000) begin
        fail($sformatf("the command of VOQ %0d did not retire", voq));
      end
    end
  endtask

  task automatic wait_settled(input int unsigned card);
    int unsigned waited = 0;
    while (!(backlog_empty() && quiet() && dest_synced[card])) begin
      step(1);
      if (++waited > 50000) begin
        dump_stuck();
        fail($sformatf("traffic toward card %0d did not settle", card));
      end
    end
  endtask

  // Every other VOQ of the card queues an entry while no VOQ-state cell can
  // leave, which fills the entry queues of all four banks and holds their
  // decisions, as in voq_entry_queue
  task automatic hold_decisions(input int unsigned card, input int unsigned except);
    state_ready_permille = 0;
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      automatic int unsigned voq = card * VoqsPerCard + offset;
      if (voq == except || tm_depth[voq] != 0 || command_open[voq]) continue;
      tm_enqueue(voq, 64);
    end
    step(4 * regs.voq_state_pack_timer + 500);
  endtask

  // Two new packets need 4,000 bytes, so the destination grants 8 quanta
  // and the allowance is min(4,096, ALLOWANCE_CAP, 2,000 + (256 - 9) x 64)
  task automatic expect_command_on_credit(input int unsigned voq);
    int unsigned count = command_count[voq];
    int unsigned seen_before = mirror_seen[voq];
    int unsigned quanta = (2 * RetirePacket + quantum() - 1) / quantum();
    int unsigned waited = 0;
    int unsigned covered;
    repeat (2) tm_enqueue(voq, RetirePacket);
    while (mirror_seen[voq] == seen_before && command_count[voq] == count) begin
      step(1);
      if (++waited > 20000) begin
        fail($sformatf("VOQ %0d got no credit for its new packets", voq));
      end
    end
    covered = cycle;
    if (((mirror_seen[voq] - seen_before) & QuantaMask) != quanta) begin
      fail($sformatf("VOQ %0d was granted %0d quanta, expected %0d", voq,
                     (mirror_seen[voq] - seen_before) & QuantaMask, quanta));
    end
    wait_commands(voq, count + 1, CommandAfterCredit);
    $display("cycle %0d: command for VOQ %0d %0d cycles after its credit", cycle, voq,
             cycle - covered);
    expect_allowance(voq, command_allowance_log[voq].size() - 1, quanta * quantum());
  endtask

  // One round on a command whose packets wait at the TM until the test lets
  // them go. With retire_first the command retires while the decisions are
  // held, so the first decision after the last adoption is the one that
  // must see the retirement. Otherwise the VOQ is announced in the new
  // session first and the retirement follows.
  task automatic adopt_retire_round(input int unsigned voq, input int unsigned steps,
                                    input bit retire_first, input bit step_after);
    int unsigned card = card_of(voq);
    int unsigned count = command_count[voq];
    int unsigned first_adoption = 0;
    int unsigned last_adoption = 0;
    $display("cycle %0d: round of %0d steps, retirement %0s the first decision%0s", cycle, steps,
             retire_first ? "before" : "after", step_after ? ", one more step later" : "");
    tm_delay_min = ParkedAtTm;
    tm_delay_max = ParkedAtTm;
    repeat (2) tm_enqueue(voq, RetirePacket);
    wait_commands(voq, count + 1, 5000);
    tm_delay_min = 2;
    tm_delay_max = 6;
    order_voq = voq;
    order_retired = 1'b0;

    for (int unsigned step_index = 1; step_index <= steps; step_index++) begin
      automatic bit last = step_index == steps;
      while (step_index > 1 && cycle < first_adoption + ReorderTimeout) step(1);
      if (last && retire_first) begin
        hold_decisions(card, voq);
        tm_release(voq);
        wait_retired(voq);
        step(100);
        if (!order_retired || !u_dut.u_sched.pending_q[voq]) begin
          fail($sformatf("VOQ %0d retirement was not held back from its decision", voq));
        end
      end
      adopt_next(card);
      last_adoption = cycle;
      if (step_index == 1) first_adoption = cycle;
      if (last && retire_first) begin
        state_ready_permille = 1000;
        if (order_last != AdoptRetireUnseen) begin
          fail($sformatf("VOQ %0d adoption met retirement order %0d", voq, order_last));
        end
      end else begin
        automatic int unsigned waited = 0;
        while (!last_entry_valid[voq]) begin
          step(1);
          if (++waited > 5000) fail($sformatf("VOQ %0d was not announced", voq));
        end
        if (!command_open[voq]) fail($sformatf("VOQ %0d command left the TM early", voq));
      end
    end
    if (!retire_first) begin
      tm_release(voq);
      wait_retired(voq);
    end
    wait_settled(card);
    expect_command_on_credit(voq);
    wait_settled(card);

    if (step_after) begin
      while (cycle < last_adoption + ReorderTimeout) step(1);
      adopt_next(card);
      wait_settled(card);
      expect_command_on_credit(voq);
      wait_settled(card);
    end
    order_voq = '1;
  endtask

  // The adoption is moved over the retirement one cycle at a time, with the
  // delays of the models fixed, from before the packets leave the TM until
  // after the retirement has been decided
  task automatic adopt_retire_sweep(input int unsigned voq, input int unsigned span);
    int unsigned card = card_of(voq);
    int unsigned orders[3] = '{0, 0, 0};
    tm_delay_min = SweepTmDelay;
    tm_delay_max = SweepTmDelay;
    seg_delay_min = 4;
    seg_delay_max = 4;
    close_delay_min = 4;
    close_delay_max = 4;
    for (int unsigned offset = 0; offset <= span; offset++) begin
      automatic int unsigned count = command_count[voq];
      repeat (2) tm_enqueue(voq, RetirePacket);
      wait_commands(voq, count + 1, 5000);
      order_voq = voq;
      order_retired = 1'b0;
      while (cycle < last_command_cycle[voq] + offset) step(1);
      adopt_next(card);
      wait_retired(voq);
      orders[order_last]++;
      wait_settled(card);
      expect_command_on_credit(voq);
      wait_settled(card);
      order_voq = '1;
    end
    tm_delay_min = 2;
    tm_delay_max = 6;
    seg_delay_min = 2;
    seg_delay_max = 8;
    close_delay_min = 2;
    close_delay_max = 8;
    $display("adoptions before the retirement %0d, before its decision %0d, after both %0d",
             orders[AdoptBeforeRetire], orders[AdoptRetireUnseen], orders[AdoptRetireSeen]);
    foreach (orders[order]) begin
      if (orders[order] == 0) fail($sformatf("the sweep never met retirement order %0d", order));
    end
  endtask

  task automatic test_adopt_retire();
    int unsigned cards[$] = '{31};
    int unsigned voq = voq_number(31, 5, 3);
    rng_state = seed_for(SeedAdoptRetire);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    adopt_retire_round(voq, 1, 1'b1, 1'b1);
    adopt_retire_round(voq, 1, 1'b0, 1'b1);
    adopt_retire_round(voq, 2, 1'b1, 1'b0);
    adopt_retire_round(voq, 2, 1'b0, 1'b0);
    adopt_retire_sweep(voq, SweepTmDelay + 24);
    drain_and_check(200000);
  endtask

  // Depth reports in the cycle of a session change
  // A report written in the cycle in which its card takes a resend request or
  // adopts a session must still get its VOQ decided. Each round gives a new
  // packet to an empty VOQ one cycle later than the round before, so some
  // round meets the change cycle itself. The refresh sweep is off, because
  // it would repair a lost change only about 65,000 cycles later.
  //
  // Without the sweep a stale row is not rewritten, so 16 adoptions would
  // bring a card's epoch round to the value of an old row. The resend
  // requests therefore find the offset of the change cycle, and the
  // adoptions sweep only a few cycles either side of it.
  localparam int unsigned ResendSweepSpan = 40;
  localparam int unsigned AdoptSweepSide = 4;

  int unsigned meet_voq = '1;
  bit meet_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && meet_voq != '1 && ((u_dut.row_valid && u_dut.row_restart) || u_dut.resend)
        && 32'(u_dut.row_card) == card_of(meet_voq) && u_dut.u_table.u_lanes.report_valid_q
        && 32'(u_dut.u_table.u_lanes.report_voq) == meet_voq) begin
      meet_seen = 1'b1;
    end
  end

  task automatic report_at_change(input int unsigned voq, input int unsigned offset,
                                  input bit resend, output bit met);
    int unsigned card = card_of(voq);
    int unsigned changed;
    int unsigned waited = 0;
    meet_voq = voq;
    meet_seen = 1'b0;
    if (resend) begin
      automatic int unsigned none[$];
      resend_request = 1'b1;
      network_send(credit_cell_for(card, dest_session[card], 1'b0, none));
      resend_request = 1'b0;
    end else begin
      dest_open(card, dest_session[card] + 1, 1'b0);
    end
    changed = cycle;
    step(offset);
    tm_enqueue(voq, 200);
    while (!(last_entry_valid[voq] && last_entry_cycle[voq] > changed
             && last_entry[voq].level != LevelEmpty)) begin
      step(1);
      if (++waited > 3 * regs.voq_state_pack_timer + 2000) begin
        fail($sformatf("VOQ %0d sent no entry for a report %0d cycles after the %0s", voq,
                       offset, resend ? "resend request" : "new session"));
      end
    end
    met = meet_seen;
    meet_voq = '1;
    wait_settled(card);
  endtask

  task automatic test_adopt_report();
    int unsigned card = 33;
    int unsigned cards[$] = '{33};
    int unsigned position = 1;
    int unsigned met_offset = 0;
    int unsigned resend_met = 0;
    int unsigned adopt_met = 0;
    bit met;
    rng_state = seed_for(SeedAdoptReport);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    regs.voq_refresh_step = 16'd0;

    for (int unsigned offset = 0; offset <= ResendSweepSpan; offset++) begin
      report_at_change(voq_number(card, position % NumPorts, position / NumPorts), offset, 1'b1,
                       met);
      position++;
      if (met) begin
        resend_met++;
        met_offset = offset;
      end
    end
    if (resend_met == 0) fail("no report was written in the cycle of a resend request");

    for (int unsigned offset = met_offset - AdoptSweepSide; offset <= met_offset + AdoptSweepSide;
         offset++) begin
      report_at_change(voq_number(card, position % NumPorts, position / NumPorts), offset, 1'b0,
                       met);
      position++;
      if (met) adopt_met++;
    end
    if (adopt_met == 0) fail("no report was written in the cycle of an adoption");
    $display("reports in the change cycle: %0d of resend requests, %0d of adoptions", resend_met,
             adopt_met);

    regs.voq_refresh_step = 16'd8;
    drain_and_check(100000);
  endtask

  // A destination that dropped our entries asks for them again with the
  // resend flag. Every backlogged VOQ toward it must send a fresh entry,
  // and an empty one must not.
  task automatic test_resend();
    int unsigned cards[$] = '{11};
    int unsigned busy[$];
    int unsigned empty = voq_number(11, 15, 7);
    int unsigned asked;
    rng_state = seed_for(SeedResend);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd0;
    for (int unsigned index = 0; index < 20; index++) begin
      busy.push_back(voq_number(11, index % NumPorts, index / NumPorts));
      tm_enqueue(busy[index], between(64, 3000));
    end
    step(1500);
    asked = cycle;
    resend_request = 1'b1;
    begin
      automatic int unsigned none[$];
      network_send(credit_cell_for(11, dest_session[11], 1'b0, none));
    end
    resend_request = 1'b0;
    step(regs.voq_state_pack_timer * 3 + 300);
    foreach (busy[index]) begin
      if (last_entry_cycle[busy[index]] <= asked) begin
        fail($sformatf("VOQ %0d sent no entry after the resend request", busy[index]));
      end
    end
    if (last_entry_valid[empty] && last_entry_cycle[empty] > asked) begin
      fail("an empty VOQ answered the resend request");
    end
    regs.voq_refresh_step = 16'd8;
    auto_grant = 1'b1;
    foreach (busy[index]) begin
      if (!dirty_flag[busy[index]]) begin
        dirty_flows.push_back(busy[index]);
        dirty_flag[busy[index]] = 1'b1;
      end
    end
    drain_and_check(100000);
  endtask

  // Power-up from random contents
  // The make rule starts this run with random values in every flop and RAM
  // word, as silicon powers up. Flops without a reset must not act on what
  // they hold, so with the refresh sweep off and no traffic the unit sends no
  // VOQ-state cell and no command and reports no event. Traffic then runs
  // against the models as after any reset.
  task automatic test_power_up();
    int unsigned cards[$] = '{2, 3};
    rng_state = seed_for(SeedPowerUp);
    step(4 * regs.voq_state_pack_timer + 200);
    if (voq_state_cells != 0 || state_valid) begin
      fail($sformatf("%0d VOQ-state cells sent before any traffic", voq_state_cells + state_valid));
    end
    if (commands_seen != 0 || tm_dequeue_valid || seg_restart_valid) begin
      fail("a command or restart before any traffic");
    end
    if (seen_mismatch + seen_no_command + seen_stale + seen_adopted + seen_refused != 0) begin
      fail("an event before any traffic");
    end

    regs.voq_refresh_step = 16'd8;
    open_sessions(cards);
    for (int unsigned count = 0; count < 200; count++) begin
      tm_enqueue(voq_number(cards[below(2)], below(NumPorts), below(NumClasses)),
                 between(64, 3000));
      step(between(1, 8));
    end
    drain_and_check(100000);
  endtask

  // Announcement marks are used once
  // A resend request marks the backlogged VOQs of the card, and each answers
  // with one entry. A later report that moves neither the level, the need in
  // quanta nor received must queue nothing. The backlog sits above the need
  // cap and the high mark, so another packet changes neither.
  task automatic test_announce_once();
    int unsigned cards[$] = '{10};
    int unsigned voq = voq_number(10, 6, 2);
    int unsigned asked;
    int unsigned answered;
    int unsigned waited = 0;
    rng_state = seed_for(SeedAnnounceOnce);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd0;
    repeat (3) tm_enqueue(voq, 9000);
    wait_entry(voq, regs.need_cap, 0, 2000);
    expect_level(voq, LevelHigh);
    step(2 * regs.voq_state_pack_timer);

    asked = cycle;
    resend_request = 1'b1;
    begin
      automatic int unsigned none[$];
      network_send(credit_cell_for(10, dest_session[10], 1'b0, none));
    end
    resend_request = 1'b0;
    while (!(last_entry_valid[voq] && last_entry_cycle[voq] > asked)) begin
      step(1);
      waited++;
      if (waited > 3 * regs.voq_state_pack_timer + 300) begin
        fail($sformatf("VOQ %0d sent no entry after the resend request", voq));
      end
    end
    answered = last_entry_cycle[voq];
    step(2 * regs.voq_state_pack_timer);

    repeat (4) begin
      tm_enqueue(voq, between(64, 1500));
      step(between(20, 60));
    end
    step(3 * regs.voq_state_pack_timer + 300);
    if (last_entry_cycle[voq] != answered) begin
      fail($sformatf("VOQ %0d sent an entry at cycle %0d for reports that changed nothing", voq,
                     last_entry_cycle[voq]));
    end
    expect_level(voq, LevelHigh);

    regs.voq_refresh_step = 16'd8;
    auto_grant = 1'b1;
    if (!dirty_flag[voq]) begin
      dirty_flows.push_back(voq);
      dirty_flag[voq] = 1'b1;
    end
    drain_and_check(100000);
  endtask

  // One VOQ gets a new packet, and so a depth report, every cycle while it
  // holds credit. Reports must not hold its commands back.
  task automatic test_hot_voq();
    int unsigned cards[$] = '{12};
    int unsigned voq = voq_number(12, 3, 3);
    int unsigned commands_before;
    rng_state = seed_for(SeedHotVoq);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    regs.allowance_cap = 24'd1024;
    tm_enqueue(voq, 64);
    step(1000);
    commands_before = command_count[voq];
    repeat (3000) begin
      tm_enqueue(voq, 64);
      step(1);
    end
    $display("%0d commands while the VOQ was reported every cycle",
             command_count[voq] - commands_before);
    if (command_count[voq] - commands_before < 20) begin
      fail($sformatf("only %0d commands while the VOQ was reported every cycle",
                     command_count[voq] - commands_before));
    end
    regs.allowance_cap = 24'd16384;
    drain_and_check(200000);
  endtask

  // A fast refresh sweep and a VOQ reported every cycle. Changes of other
  // VOQs must still be decided and sent within a short time, and the sweep
  // must keep at least one decision in two.
  task automatic test_refresh_share();
    int unsigned cards[$] = '{7};
    int unsigned hot = voq_number(7, 0, 0);
    int unsigned probes[$];
    int unsigned started[$];
    int unsigned latency[$];
    int unsigned sweep_start;
    int unsigned sweep_cycles;
    int unsigned swept;
    int unsigned worst = 0;
    rng_state = seed_for(SeedRefreshShare);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd1;
    step(100);
    sweep_start = 32'(u_dut.u_table.refresh_count_q);
    sweep_cycles = cycle;
    for (int unsigned tick = 0; tick < 3000; tick++) begin
      tm_enqueue(hot, 64);
      if (tick % 100 == 50 && probes.size() < 25) begin
        automatic int unsigned probe = voq_number(7, 1 + probes.size() % 15, probes.size() / 15);
        probes.push_back(probe);
        started.push_back(cycle);
        latency.push_back(0);
        tm_enqueue(probe, 1000);
      end
      step(1);
      foreach (probes[index]) begin
        if (latency[index] == 0 && last_entry_valid[probes[index]]
            && last_entry_cycle[probes[index]] > started[index]
            && last_entry[probes[index]].need == 1000) begin
          latency[index] = cycle - started[index];
        end
      end
    end
    swept = (32'(u_dut.u_table.refresh_count_q) - sweep_start) % NumVoqs;
    sweep_cycles = cycle - sweep_cycles;
    foreach (probes[index]) begin
      if (latency[index] == 0) begin
        fail($sformatf("VOQ %0d sent no entry for its report within %0d cycles", probes[index],
                       cycle - started[index]));
      end
      if (latency[index] > worst) begin
        worst = latency[index];
      end
    end
    $display("worst entry delay %0d cycles, sweep %0d VOQs in %0d cycles", worst, swept,
             sweep_cycles);
    // The probes and the hot VOQ share two groups of 64, so a probe waits at
    // most 2 x 64 decisions at one in two cycles, then up to two packing times.
    if (worst > 4 * 64 + 2 * regs.voq_state_pack_timer + 32) begin
      fail($sformatf("an entry waited %0d cycles behind the refresh sweep", worst));
    end
    // One slot in two, less the cycles the entry queue holds both back
    if (20 * swept < 9 * sweep_cycles) begin
      fail($sformatf("the sweep took only %0d decisions in %0d cycles", swept, sweep_cycles));
    end
    regs.voq_refresh_step = 16'd8;
    auto_grant = 1'b1;
    drain_and_check(200000);
  endtask

  // A command of many packets whose closing report comes late. Each packet
  // is charged as the segmenter reports it, so the need asks for the rest of
  // the backlog before the command retires.
  // Credit and new packets merged into one decision
  // We hold the decisions by filling the entry path of card 6 while its
  // cells cannot leave, so the grant and the new packets meet in one
  // decision. The need keeps its quantum count, and only the change of
  // received tells the destination that its quantum has arrived.
  task automatic test_received_entry();
    int unsigned cards[$] = '{6};
    int unsigned voq = voq_number(6, 13, 5);
    rng_state = seed_for(SeedReceivedEntry);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    repeat (2) tm_enqueue(voq, 128);
    wait_entry(voq, 256, 0, 2000);

    state_ready_permille = 0;
    for (int unsigned index = 0; index < 40; index++) begin
      tm_enqueue(voq_number(6, index % NumPorts, (index / NumPorts) % NumClasses), 64);
    end
    step(500);
    grant(voq, 1);
    repeat (3) tm_enqueue(voq, 128);
    step(500);
    if (command_count[voq] != 0) fail("decisions were not held");

    state_ready_permille = 1000;
    wait_commands(voq, 1, 4000);
    expect_allowance(voq, 0, 512);
    wait_entry(voq, 128, 0, 4000);
    if (flow_received[voq] != 1) begin
      fail($sformatf("VOQ %0d echoes %0d quanta received, expected 1", voq, flow_received[voq]));
    end
    auto_grant = 1'b1;
    drain_and_check(40000);
  endtask

  // Decision rate. Every cycle a depth report reaches a distinct empty VOQ
  // and a credit entry a distinct idle VOQ, so every mark needs a decision
  // of its own and none can merge. That is two decisions a cycle, twice
  // what one pipeline could take. Each VOQ must announce its change within
  // four packing times, and the entries must keep up with the marks.
  task automatic test_decision_rate();
    int unsigned cards[$];
    int unsigned report_voqs[$];
    int unsigned start;
    int unsigned finish = 0;
    int unsigned worst = 0;
    longint unsigned total = 0;
    int unsigned probes = 0;
    int unsigned bank_count[4] = '{0, 0, 0, 0};
    int unsigned missing = 0;
    int unsigned credit_turn = 0;
    rng_state = seed_for(SeedDecisionRate);
    for (int unsigned card = 1; card <= 40 && card < NumCards; card++) begin
      if (card != OurCard) cards.push_back(card);
    end
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    step(100);

    // Reports go to the first half of the cards, credit to the second
    for (int unsigned index = 0; index < cards.size() / 2; index++) begin
      for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
        automatic int unsigned voq = cards[index] * VoqsPerCard + offset;
        if (tm_depth[voq] == 0 && !command_open[voq]) report_voqs.push_back(voq);
      end
    end
    report_voqs.shuffle();

    start = cycle;
    for (int unsigned tick = 0; tick < 2000; tick++) begin
      automatic int unsigned voq = report_voqs[tick];
      probe_start[voq] = cycle;
      tm_enqueue(voq, 64);
      // One cell of 14 entries every 14 cycles, since the credit intake takes
      // one entry a cycle, and the cards in turn, since a destination takes
      // at most 14 entries from us per packing time
      if (tick % 14 == 0) begin
        automatic int unsigned targets[$];
        automatic int unsigned card = cards[cards.size() / 2 + credit_turn % (cards.size()
                                                                      - cards.size() / 2)];
        credit_turn++;
        for (int unsigned offset = 0; offset < VoqsPerCard && targets.size() < 14; offset++) begin
          automatic int unsigned target = card * VoqsPerCard + offset;
          if (probe_start[target] != 0 || tm_depth[target] != 0 || command_open[target]) continue;
          issued[target] = (issued[target] + 1) & QuantaMask;
          probe_start[target] = cycle;
          targets.push_back(target);
        end
        credit_network.push_back('{due: cycle, cell_data: credit_cell_for(card,
            dest_session[card], 1'b0, targets)});
      end
      step(1);
    end
    step(4 * regs.voq_state_pack_timer + 200);

    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      if (probe_start[voq] == 0) continue;
      probes++;
      bank_count[aln_voq_pkg::voq_bank(aln_voq_index_t'(voq))]++;
      if (probe_latency[voq] == 0) begin
        $display("VOQ %0d sent no entry for its change at cycle %0d, bank %0d", voq,
                 probe_start[voq], aln_voq_pkg::voq_bank(aln_voq_index_t'(voq)));
        missing++;
        continue;
      end
      total += probe_latency[voq];
      if (probe_latency[voq] > worst) worst = probe_latency[voq];
      if (probe_start[voq] + probe_latency[voq] > finish) begin
        finish = probe_start[voq] + probe_latency[voq];
      end
    end
    $display("%0d changed VOQs over banks %0d %0d %0d %0d, entry wait mean %0d worst %0d cycles",
             probes, bank_count[0], bank_count[1], bank_count[2], bank_count[3],
             total / probes, worst);
    if (missing != 0) begin
      fail($sformatf("%0d of %0d changed VOQs sent no entry", missing, probes));
    end
    expect_rate("decided changes", probes, finish - start, 1.8);
    if (worst > 4 * regs.voq_state_pack_timer) begin
      fail($sformatf("an entry waited %0d cycles for its decision and cell", worst));
    end
    if (rate_shortfalls != 0) begin
      fail($sformatf("%0d rates below need", rate_shortfalls));
    end
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      probe_start[voq] = 0;
    end
    auto_grant = 1'b1;
    drain_and_check(400000);
  endtask

  task automatic test_charge_per_packet();
    int unsigned cards[$] = '{9};
    int unsigned voq = voq_number(9, 4, 2);
    bit rose = 1'b0;
    rng_state = seed_for(SeedChargePacket);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    close_delay_min = 3000;
    close_delay_max = 3000;
    dequeue_report_permille = 1000;
    repeat (100) tm_enqueue(voq, 256);
    wait_entry(voq, 16384, 0, 2000);
    grant(voq, 20);
    wait_commands(voq, 1, 2000);
    expect_allowance(voq, 0, 10240);
    // Entries follow the need in whole quanta, so the need that reaches the
    // count of 15360 bytes depends on which charges a decision merged
    while (command_open[voq] && !command_closed[voq]) begin
      if (last_entry_valid[voq] && quanta_of(last_entry[voq].need) == quanta_of(15360)) begin
        rose = 1'b1;
      end
      step(1);
    end
    if (!rose) begin
      fail($sformatf("need %0d before the command closed, expected %0d quanta (15360 bytes)",
                     last_entry[voq].need, quanta_of(15360)));
    end
    close_delay_min = 2;
    close_delay_max = 8;
    dequeue_report_permille = 0;
    auto_grant = 1'b1;
    drain_and_check(200000);
  endtask

  task automatic test_random();
    int unsigned cards[$] = '{0, 2, 5, 9, 33, 63};
    int unsigned active[$];
    int unsigned pause_card;
    int unsigned pause_state = 0;
    int unsigned pause_since = 0;
    int unsigned sessions_changed = 0;
    rng_state = seed_for(SeedRandomMix);
    open_sessions(cards);
    for (int unsigned count = 0; count < 400; count++) begin
      active.push_back(voq_number(cards[below(cards.size())], below(NumPorts),
                                  below(NumClasses)));
    end
    command_ready_permille = 800;
    state_ready_permille = 900;
    report_gap_permille = 100;
    seg_delay_min = 1;
    seg_delay_max = 40;
    close_delay_min = 1;
    close_delay_max = 40;
    close_error_permille = 10;
    dequeue_report_permille = 500;
    extra_grant_permille = 5;
    credit_loss_permille = 20;
    credit_duplicate_permille = 20;
    credit_delay_min = 20;
    credit_delay_max = 200;
    regs.window_cells = 9'd128;

    for (int unsigned time_step = 0; time_step < 60000 || pause_state != 0; time_step++) begin
      if (chance(80)) begin
        int unsigned voq = active[below(active.size())];
        if (!card_paused[card_of(voq)]) begin
          tm_enqueue(voq, chance(500) ? between(64, 300) : between(64, 9216));
        end
      end

      // Now and then one card goes quiet and its destination loses its state
      unique case (pause_state)
        0: begin
          if (time_step % 15000 == 5000 && time_step < 60000) begin
            pause_card = cards[below(cards.size())];
            card_paused[pause_card] = 1'b1;
            pause_state = 1;
          end
        end
        1: begin
          bit calm = 1'b1;
          for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
            int unsigned voq = pause_card * VoqsPerCard + offset;
            calm &= tm_packets[voq].size() == 0 && !command_open[voq]
                && issued[voq] == mirror_seen[voq];
          end
          foreach (credit_network[index]) begin
            calm &= cell_header(credit_network[index].cell_data).src_card != aln_card_t'(pause_card);
          end
          if (calm && !credit_valid) begin
            pause_since = time_step;
            pause_state = 2;
          end
        end
        2: begin
          if (time_step - pause_since > 600) begin
            for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
              int unsigned voq = pause_card * VoqsPerCard + offset;
              longint unsigned granted_bytes = longint'(mirror_seen[voq])
                  << regs.credit_quantum_log2;
              longint unsigned returned = last_entry_valid[voq] ?
                  last_entry[voq].returned_bytes : 0;
              if (granted_bytes != charged[voq] + returned) begin
                fail($sformatf("paused VOQ %0d granted %0d, charged %0d, returned %0d", voq,
                               granted_bytes, charged[voq], returned));
              end
            end
            dest_known[pause_card] = 1'b0;
            dest_synced[pause_card] = 1'b0;
            card_paused[pause_card] = 1'b0;
            sessions_changed++;
            pause_state = 0;
          end
        end
        default: ;
      endcase
      step(1);
    end
    drain_and_check(400000);
    check_events();
    if (sessions_changed < 3 || expected_mismatch == 0 || expected_stale == 0) begin
      fail($sformatf("the random mix missed sessions (%0d), TM errors (%0d) or stale credit (%0d)",
                     sessions_changed, expected_mismatch, expected_stale));
    end
    $display("%0d commands, %0d packets, %0d credit cells (%0d lost), %0d VOQ-state cells",
             commands_seen, packets_sent, credit_cells_sent, credit_cells_lost,
             voq_state_cells);
  endtask

  // Entry queue depth
  // With the VOQ-state cells held back, one card's changes pile up in every
  // bank until its entry queue holds exactly its stated depth.
  localparam int unsigned BankQueueEntries = 8;

  int unsigned queue_peak[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (queue_peak[bank]) queue_peak[bank] = 0;
    end else begin
      queue_peak[0] = max_of(queue_peak[0], u_dut.u_table.g_bank[0].u_decide.state_count);
      queue_peak[1] = max_of(queue_peak[1], u_dut.u_table.g_bank[1].u_decide.state_count);
      queue_peak[2] = max_of(queue_peak[2], u_dut.u_table.g_bank[2].u_decide.state_count);
      queue_peak[3] = max_of(queue_peak[3], u_dut.u_table.g_bank[3].u_decide.state_count);
    end
  end

  function automatic int unsigned max_of(int unsigned left, int unsigned right);
    return (left > right) ? left : right;
  endfunction

  task automatic test_entry_queue();
    int unsigned cards[$] = '{11};
    int unsigned changed[4] = '{0, 0, 0, 0};
    rng_state = seed_for(SeedEntryQueue);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd0;
    step(200);
    foreach (queue_peak[bank]) queue_peak[bank] = 0;

    state_ready_permille = 0;
    for (int unsigned offset = 0; offset < VoqsPerCard; offset++) begin
      automatic int unsigned voq = cards[0] * VoqsPerCard + offset;
      if (tm_depth[voq] != 0 || command_open[voq]) continue;
      changed[aln_voq_pkg::voq_bank(aln_voq_index_t'(voq))]++;
      tm_enqueue(voq, 64);
    end
    step(4 * regs.voq_state_pack_timer + 500);

    // The packer holds at most two cells and 16 waiting entries, and each
    // bank two more in its intake. The card's VOQs are spread evenly over
    // the banks, so 128 changes leave every bank with a full queue.
    if (changed.sum() < 2 * VoqStateEntriesPerCell + 16 + 4 * (2 + BankQueueEntries)) begin
      fail($sformatf("only %0d changed VOQs", changed.sum()));
    end
    for (int unsigned bank = 0; bank < 4; bank++) begin
      $display("bank %0d: %0d changed VOQs, queue peak %0d", bank, changed[bank],
               queue_peak[bank]);
      if (queue_peak[bank] != BankQueueEntries) begin
        fail($sformatf("bank %0d entry queue peaked at %0d, expected %0d", bank,
                       queue_peak[bank], BankQueueEntries));
      end
    end

    state_ready_permille = 1000;
    regs.voq_refresh_step = 16'd8;
    auto_grant = 1'b1;
    drain_and_check(200000);
  endtask

  // Need in quanta
  // An entry follows a change of the need in whole quanta. The level stays
  // low throughout, so only the need can queue one.
  function automatic int unsigned quanta_of(int unsigned bytes);
    return (bytes + quantum() - 1) / quantum();
  endfunction

  task automatic expect_need_step(input int unsigned voq, inout int unsigned need,
                                  input int unsigned added);
    int unsigned old_need = need;
    int unsigned new_need = need + added;
    aln_stamp_t stamp = last_entry[voq].stamp;
    bit entry_due = quanta_of(new_need) != quanta_of(old_need);
    tm_enqueue(voq, added);
    need = new_need;
    if (entry_due) begin
      wait_entry(voq, new_need, 0, 2000);
    end else begin
      step(4 * regs.voq_state_pack_timer + 200);
      if (dut_state_row(voq).need_sent != aln_bytes_t'(new_need)) begin
        fail($sformatf("VOQ %0d decided need %0d, expected %0d", voq,
                       dut_state_row(voq).need_sent, new_need));
      end
      if (last_entry[voq].stamp != stamp) begin
        fail($sformatf("VOQ %0d sent an entry for need %0d to %0d, both %0d quanta", voq,
                       old_need, last_entry[voq].need, quanta_of(new_need)));
      end
    end
    $display("need %0d to %0d bytes, %0d to %0d quanta, entry %0s", old_need, new_need,
             quanta_of(old_need), quanta_of(new_need), entry_due ? "sent" : "held");
  endtask

  task automatic test_need_quanta();
    int unsigned cards[$] = '{12};
    int unsigned voq = voq_number(12, 9, 4);
    int unsigned need;
    rng_state = seed_for(SeedNeedQuanta);
    open_sessions(cards);
    while (!backlog_empty() || !quiet()) step(1);
    auto_grant = 1'b0;
    regs.voq_refresh_step = 16'd0;
    step(200);
    tm_enqueue(voq, 100);
    wait_entry(voq, 100, 0, 2000);
    need = 100;

    // Inside one count, across one, then inside and across the next
    expect_need_step(voq, need, 300);
    expect_need_step(voq, need, 200);
    expect_need_step(voq, need, 400);
    expect_need_step(voq, need, 100);
    expect_need_step(voq, need, 64);

    regs.voq_refresh_step = 16'd8;
    auto_grant = 1'b1;
    drain_and_check(200000);
  endtask

  // VOQ-state cell spacing
  // A destination gets at most one VOQ-state cell per VOQ_STATE_PACK cycles.
  // We time each cell from the first cycle it is offered, because a cell held
  // back by ready can leave close to the next one, which was built later.
  int unsigned state_offer_cycle[NumCards];
  bit state_offer_seen[NumCards];
  bit state_offered_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_offered_q <= 1'b0;
      foreach (state_offer_seen[card]) state_offer_seen[card] = 1'b0;
    end else begin
      if (state_valid && !state_offered_q) begin
        automatic aln_cell_hdr_t header = aln_cell_hdr_t'(state_cell[0][HeaderBits-1:0]);
        automatic int unsigned card = header.dst_card;
        if (state_offer_seen[card]
            && cycle - state_offer_cycle[card] < regs.voq_state_pack_timer) begin
          fail($sformatf("two VOQ-state cells to card %0d within %0d cycles", card,
                         cycle - state_offer_cycle[card]));
        end
        state_offer_seen[card]  = 1'b1;
        state_offer_cycle[card] = cycle;
      end
      state_offered_q <= state_valid && !state_ready;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "voq_basic";
    end
    regs = default_regs();
    for (int unsigned voq = 0; voq < NumVoqs; voq++) begin
      flow_level[voq] = LevelEmpty;
    end
    if (test_name == "voq_cells") begin
      test_cells();
    end else begin
      watchdog_limit = (test_name == "voq_random") ? 900000 : 600000;
      if (test_name == "voq_power_up") regs.voq_refresh_step = 16'd0;
      reset_unit();
      if (test_name == "voq_basic") test_basic();
      else if (test_name == "voq_return") test_return();
      else if (test_name == "voq_need_cap") test_need_cap();
      else if (test_name == "voq_close_first") test_close_first();
      else if (test_name == "voq_window") test_window();
      else if (test_name == "voq_credit_loss") test_credit_loss();
      else if (test_name == "voq_session") test_session();
      else if (test_name == "voq_tm_errors") test_tm_errors();
      else if (test_name == "voq_random") test_random();
      else if (test_name == "voq_reset") test_reset();
      else if (test_name == "voq_adopt_backlog") test_adopt_backlog();
      else if (test_name == "voq_table_rate") test_table_rate();
      else if (test_name == "voq_context_burst") test_context_burst();
      else if (test_name == "voq_adopt_inflight") test_adopt_inflight();
      else if (test_name == "voq_resend") test_resend();
      else if (test_name == "voq_hot_voq") test_hot_voq();
      else if (test_name == "voq_refresh_share") test_refresh_share();
      else if (test_name == "voq_charge_per_packet") test_charge_per_packet();
      else if (test_name == "voq_received_entry") test_received_entry();
      else if (test_name == "voq_decision_rate") test_decision_rate();
      else if (test_name == "voq_entry_queue") test_entry_queue();
      else if (test_name == "voq_need_quanta") test_need_quanta();
      else if (test_name == "voq_power_up") test_power_up();
      else if (test_name == "voq_announce_once") test_announce_once();
      else if (test_name == "voq_adopt_retire") test_adopt_retire();
      else if (test_name == "voq_adopt_report") test_adopt_report();
      else fail("unknown test");
      check_events();
    end
    $display("%s: %0d context reports and %0d class turns checked", test_name, reports_checked,
             rotations_checked);
    if (test_name inside {"voq_random", "voq_session", "voq_adopt_inflight"} && reports_checked == 0) begin
      fail("no context report was checked");
    end
    if (test_name == "voq_random" && rotations_checked == 0) fail("no class turn was checked");
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
