// Segmenter testbench: packets in, cells rebuilt and checked against a model
module tb_aln_seg;
  import aln_pkg::*;

  localparam int unsigned SeedLengthSweep = 32'h5e9_0001;
  localparam int unsigned SeedRandomLengths = 32'h5e9_0002;
  localparam int unsigned SeedRestart = 32'h5e9_0003;
  localparam int unsigned CardId = 5;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned RandomPackets = 400;
  localparam int unsigned BurstPackets = 300;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    aln_voq_id_t voq;
    int unsigned length;
    longint unsigned first_accept_cycle;
    bit discarded;
  } packet_info_t;

  logic clk;
  logic rst_n = 1'b0;
  aln_regs_t regs;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BeatBits-1:0] s_axis_tdata;
  logic [BeatBytes-1:0] s_axis_tkeep;
  logic s_axis_tlast;
  aln_ingress_user_t s_axis_tuser;
  logic restart_valid;
  aln_seg_restart_t restart;
  aln_cell_req_t [1:0] cells;
  logic cells_ready;
  logic report_valid;
  aln_seg_report_t report;
  logic init_done;
  aln_voq_id_t old_voq;
  logic old;
  aln_seg_events_t events;

  // VOQs whose command is from before an adoption, as the VOQ unit marks them
  logic [NumVoqs-1:0] old_map = '0;
  int unsigned discard_events = 0;

  assign old = old_map[voq_index(old_voq)];

  aln_seg dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tkeep_i (s_axis_tkeep),
      .s_axis_tlast_i (s_axis_tlast),
      .s_axis_tuser_i (s_axis_tuser),
      .restart_valid_i(restart_valid),
      .restart_i      (restart),
      .old_voq_o      (old_voq),
      .old_i          (old),
      .cells_o        (cells),
      .cells_ready_i  (cells_ready),
      .report_valid_o (report_valid),
      .report_o       (report),
      .init_done_o    (init_done),
      .events_o       (events)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Shared state between driver, monitor and checker

  longint unsigned cycle;
  int unsigned errors = 0;
  bytes_t sent_packets[$];
  packet_info_t sent_info[$];
  int unsigned packets_sent = 0;
  int unsigned packets_lost = 0;
  int unsigned reports_lost = 0;
  logic flush_inputs = 1'b0;
  int unsigned packets_checked = 0;
  int unsigned cells_checked = 0;
  int unsigned reports_checked;

  // Model: expected context sequence and session per card
  aln_ctx_seq_t model_seq[NumCards][NumClasses];
  aln_session_t model_session[NumCards];
  logic restart_wait[NumCards];
  aln_session_t restart_new_session[NumCards];
  longint unsigned restart_cycle[NumCards];

  // Expected reports, pushed when a packet's last cell leaves
  aln_seg_report_t expected_reports[$];

  // Stimulus knobs
  int unsigned input_gap_percent = 0;
  int unsigned ready_percent = 100;
  logic burst_check = 1'b0;
  int unsigned burst_stall_cycles;
  int unsigned burst_input_stalls = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    cycle = 0;
    reports_checked = 0;
    burst_stall_cycles = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL seg_basic: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Input driver

  typedef struct {
    logic [BeatBits-1:0] data;
    logic [BeatBytes-1:0] keep;
    logic last;
    aln_voq_id_t voq;
    int unsigned packet;
    logic first;
  } beat_t;

  beat_t beat_queue[$];

  task automatic send_packet(aln_voq_id_t voq, int unsigned length);
    bytes_t data;
    packet_info_t info;
    beat_t beat;
    int unsigned beats;
    for (int unsigned index = 0; index < length; index++) begin
      data.push_back(byte'($urandom));
    end
    info.voq = voq;
    info.length = length;
    info.first_accept_cycle = 0;
    info.discarded = old_map[voq_index(voq)];
    sent_packets.push_back(data);
    sent_info.push_back(info);
    beats = (length + BeatBytes - 1) / BeatBytes;
    for (int unsigned beat_index = 0; beat_index < beats; beat_index++) begin
      for (int unsigned index = 0; index < BeatBytes; index++) begin
        int unsigned position = beat_index * BeatBytes + index;
        beat.data[8*index+:8] = (position < length) ? data[position] : 8'($urandom);
        beat.keep[index] = position < length;
      end
      beat.last = beat_index == beats - 1;
      beat.voq = voq;
      beat.packet = packets_sent;
      beat.first = beat_index == 0;
      beat_queue.push_back(beat);
    end
    packets_sent++;
  endtask

  // Beats are driven after the falling edge and taken at the rising edge.
  initial begin
    beat_t beat;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tkeep  = '0;
    s_axis_tlast  = 1'b0;
    s_axis_tuser  = '0;
    forever begin
      @(negedge clk);
      if (!rst_n || beat_queue.size() == 0 || (input_gap_percent != 0 && $urandom_range(
              99
          ) < input_gap_percent)) begin
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = {BeatBits / 32{$urandom}};
        s_axis_tkeep  = BeatBytes'($urandom);
        continue;
      end
      beat = beat_queue.pop_front();
      s_axis_tdata = beat.data;
      s_axis_tkeep = beat.keep;
      s_axis_tlast = beat.last;
      s_axis_tuser = '{voq: beat.voq};
      s_axis_tvalid = 1'b1;
      @(posedge clk);
      while (!s_axis_tready && !flush_inputs) begin
        if (burst_check) begin
          burst_input_stalls++;
        end
        @(posedge clk);
      end
      if (beat.first && !flush_inputs) begin
        sent_info[beat.packet].first_accept_cycle = cycle;
      end
    end
  end

  // Output ready

  always @(negedge clk) begin
    cells_ready <= (ready_percent >= 100) ? 1'b1 : ($urandom_range(99) < ready_percent);
  end

  // Cell monitor and checker

  bytes_t rebuild;
  int unsigned rebuild_packet = 0;
  int unsigned rebuild_cells = 0;
  aln_session_t rebuild_session;

  function automatic int unsigned expected_words(int unsigned payload);
    int unsigned words = (payload + 15) / 16 + 1;
    return (words < 4) ? 4 : words;
  endfunction

  // A discarded packet makes no cells. Its report is expected as soon as
  // every packet before it has been rebuilt.
  task automatic skip_discarded();
    while (rebuild_packet < sent_info.size() && sent_info[rebuild_packet].discarded
           && rebuild_cells == 0) begin
      expected_reports.push_back(
          '{voq: sent_info[rebuild_packet].voq,
          bytes: aln_pkt_len_t'(sent_info[rebuild_packet].length), cells: '0,
          session: model_session[sent_info[rebuild_packet].voq.card], discarded: 1'b1});
      rebuild_packet++;
      packets_checked++;
    end
  endtask

  task automatic check_cell(aln_cell_t cell_data);
    aln_cell_hdr_t header;
    packet_info_t info;
    bytes_t expected;
    int unsigned offset;
    int unsigned payload;
    int unsigned card;
    int unsigned tclass;
    logic [7:0] cell_byte;
    header = aln_cell_hdr_t'(cell_data[0][HeaderBits-1:0]);
    skip_discarded();
    if (rebuild_packet >= sent_packets.size()) begin
      fail("cell with no packet sent");
      return;
    end
    info = sent_info[rebuild_packet];
    expected = sent_packets[rebuild_packet];
    card = int'(info.voq.card);
    tclass = int'(info.voq.tclass);
    offset = rebuild_cells * MaxPayloadBytes;
    payload = (info.length - offset > MaxPayloadBytes) ? MaxPayloadBytes : info.length - offset;

    // Header fields
    if (header.unit != UnitData) fail($sformatf("unit %02x", header.unit));
    if (header.link_seq != 0) fail("link_seq not zero");
    if (header.src_card != aln_card_t'(CardId)) fail($sformatf("src_card %0d", header.src_card));
    if (header.dst_card != info.voq.card || header.dst_port != info.voq.port ||
        header.tclass != info.voq.tclass) begin
      fail($sformatf(
           "packet %0d destination %0d.%0d.%0d, cell says %0d.%0d.%0d",
           rebuild_packet,
           info.voq.card,
           info.voq.port,
           info.voq.tclass,
           header.dst_card,
           header.dst_port,
           header.tclass
           ));
    end
    if (header.sop != (rebuild_cells == 0)) fail($sformatf("packet %0d sop wrong", rebuild_packet));
    if (header.eop != (offset + payload == info.length)) begin
      fail($sformatf("packet %0d cell %0d eop wrong", rebuild_packet, rebuild_cells));
    end
    if (int'(header.payload_bytes) != payload) begin
      fail($sformatf(
           "packet %0d cell %0d payload_bytes %0d, expected %0d",
           rebuild_packet,
           rebuild_cells,
           header.payload_bytes,
           payload
           ));
    end
    if (int'(header.len_words) != expected_words(payload)) begin
      fail($sformatf("len_words %0d for payload %0d", header.len_words, payload));
    end
    if (header.reserved_b1 != 0 || header.reserved_b5 != 0 || header.reserved_b6 != 0 ||
        header.reserved_b8 != 0 || header.reserved_b10 != 0) begin
      fail("reserved header bits set");
    end

    // Session and context sequence
    if (rebuild_cells == 0) begin
      if (restart_wait[card]) begin
        if (header.session == restart_new_session[card]) begin
          if (cycle <= restart_cycle[card]) begin
            fail("new session used before the restart arrived");
          end
          restart_wait[card]  = 1'b0;
          model_session[card] = restart_new_session[card];
          for (int class_index = 0; class_index < NumClasses; class_index++) begin
            model_seq[card][class_index] = '0;
          end
        end else if (info.first_accept_cycle >= restart_cycle[card]) begin
          fail($sformatf(
               "packet %0d to card %0d entered after the restart with old session",
               rebuild_packet,
               card
               ));
        end
      end
      rebuild_session = header.session;
    end
    if (header.session != rebuild_session) fail("session changed inside a packet");
    if (header.session != model_session[card]) begin
      fail($sformatf(
           "packet %0d session %0d, expected %0d",
           rebuild_packet,
           header.session,
           model_session[card]
           ));
    end
    if (header.ctx_seq != model_seq[card][tclass]) begin
      fail($sformatf(
           "packet %0d cell %0d ctx_seq %0d, expected %0d (card %0d class %0d)",
           rebuild_packet,
           rebuild_cells,
           header.ctx_seq,
           model_seq[card][tclass],
           card,
           tclass
           ));
    end
    model_seq[card][tclass] = model_seq[card][tclass] + 1'b1;

    // Payload, padding and CRC field
    for (int unsigned index = 0; index < CellBytes - HeaderBytes; index++) begin
      cell_byte = cell_data[(HeaderBytes+index)/WordBytes][8*((HeaderBytes+index)%WordBytes)+:8];
      if (index < payload) begin
        rebuild.push_back(cell_byte);
      end else if (cell_byte != 0) begin
        fail($sformatf(
             "packet %0d cell %0d byte %0d after the payload is %02x",
             rebuild_packet,
             rebuild_cells,
             HeaderBytes + index,
             cell_byte
             ));
        break;
      end
    end
    rebuild_cells++;
    cells_checked++;

    // Whole packet
    if (header.eop) begin
      if (rebuild.size() != expected.size()) begin
        fail($sformatf(
             "packet %0d rebuilt %0d bytes, sent %0d",
             rebuild_packet,
             rebuild.size(),
             expected.size()
             ));
      end else begin
        for (int unsigned index = 0; index < expected.size(); index++) begin
          if (rebuild[index] != expected[index]) begin
            fail($sformatf(
                 "packet %0d byte %0d is %02x, sent %02x",
                 rebuild_packet,
                 index,
                 rebuild[index],
                 expected[index]
                 ));
            break;
          end
        end
      end
      expected_reports.push_back('{voq: info.voq, bytes: aln_pkt_len_t'(info.length),
                                 cells: 6'((info.length + MaxPayloadBytes - 1) / MaxPayloadBytes),
                                 session: rebuild_session, discarded: 1'b0});
      if (rebuild_cells != (info.length + MaxPayloadBytes - 1) / MaxPayloadBytes) begin
        fail("cell count of packet wrong");
      end
      rebuild.delete();
      rebuild_cells = 0;
      rebuild_packet++;
      packets_checked++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Reports are checked before this cycle's cells, so a report can never
      // be matched against a packet whose last cell leaves in the same cycle.
      skip_discarded();
      discard_events <= discard_events + int'(events.packet_discarded);
      if (events.packet_segmented == events.packet_discarded && report_valid) begin
        fail("segmenter events disagree with the report");
      end
      if (report_valid) begin
        if (expected_reports.size() == 0) begin
          fail("report before the packet's last cell left");
        end else begin
          if (report != expected_reports[0]) begin
            fail($sformatf(
                 "report voq %0h bytes %0d cells %0d, expected voq %0h bytes %0d cells %0d",
                 report.voq,
                 report.bytes,
                 report.cells,
                 expected_reports[0].voq,
                 expected_reports[0].bytes,
                 expected_reports[0].cells
                 ));
          end
          void'(expected_reports.pop_front());
          reports_checked <= reports_checked + 1;
        end
      end
      if (cells[1].valid && !cells[0].valid) fail("second cell valid without the first");
      if (cells[0].valid && cells_ready) begin
        check_cell(cells[0].data);
        if (cells[1].valid) begin
          check_cell(cells[1].data);
        end
      end
      if (burst_check) begin
        if (!(cells[0].valid && cells[1].valid && cells_ready)) begin
          burst_stall_cycles <= burst_stall_cycles + 1;
        end
      end
    end
  end

  // Sequence of phases

  function automatic aln_voq_id_t random_voq(int unsigned cards, int unsigned classes);
    aln_voq_id_t voq;
    voq.card   = aln_card_t'($urandom_range(cards - 1));
    voq.port   = aln_port_t'($urandom_range(NumPorts - 1));
    voq.tclass = aln_class_t'($urandom_range(classes - 1));
    return voq;
  endfunction

  task automatic wait_drained();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (beat_queue.size() == 0 && !s_axis_tvalid &&
          packets_checked + packets_lost == packets_sent &&
          expected_reports.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic issue_restart(aln_card_t card, aln_session_t session);
    @(negedge clk);
    restart_valid = 1'b1;
    restart = '{card: card, session: session};
    @(negedge clk);
    restart_valid = 1'b0;
    restart_wait[card] = 1'b1;
    restart_new_session[card] = session;
    restart_cycle[card] = cycle - 1;
  endtask

  initial begin
    aln_voq_id_t voq;
    regs = '0;
    regs.card_id = aln_card_t'(CardId);
    restart_valid = 1'b0;
    restart = '0;
    for (int card = 0; card < NumCards; card++) begin
      model_session[card] = '0;
      restart_wait[card]  = 1'b0;
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        model_seq[card][class_index] = '0;
      end
    end

    // Reset: no ready while in reset or before init is done
    repeat (5) begin
      @(posedge clk);
      if (s_axis_tready) fail("tready during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(posedge clk);
    end

    // Every length from 64 to 300, few contexts so packets of one context
    // follow each other closely
    void'($urandom(SeedLengthSweep));
    input_gap_percent = 10;
    ready_percent = 80;
    for (int unsigned length = 64; length <= 300; length++) begin
      send_packet(random_voq(2, 2), length);
    end
    wait_drained();
    $display("length sweep: %0d packets checked", packets_checked);

    // Random lengths up to 9216 with heavy backpressure
    void'($urandom(SeedRandomLengths));
    input_gap_percent = 30;
    ready_percent = 50;
    for (int unsigned packet = 0; packet < RandomPackets; packet++) begin
      send_packet(random_voq(4, 8), $urandom_range(9216, 64));
    end
    wait_drained();
    $display("random lengths: %0d packets checked", packets_checked);

    // 241-byte packets back to back, two cells every cycle
    input_gap_percent = 0;
    ready_percent = 100;
    for (int unsigned packet = 0; packet < BurstPackets; packet++) begin
      send_packet(random_voq(NumCards, NumClasses), 241);
    end
    while (!(cells[0].valid && cells_ready)) begin
      @(posedge clk);
    end
    @(negedge clk);
    burst_check = 1'b1;
    repeat (BurstPackets - 20) @(posedge clk);
    @(negedge clk);
    burst_check = 1'b0;
    if (burst_stall_cycles != 0 || burst_input_stalls != 0) begin
      fail($sformatf(
           "241-byte burst: %0d output cycles without two cells, %0d input stalls",
           burst_stall_cycles,
           burst_input_stalls
           ));
    end
    wait_drained();
    $display("241-byte burst: %0d packets checked", packets_checked);

    // Restart while a long packet toward the card is in progress
    void'($urandom(SeedRestart));
    input_gap_percent = 5;
    ready_percent = 70;
    voq = '{card: 6'd3, port: 4'd1, tclass: 3'd2};
    send_packet(voq, 9216);
    send_packet('{card: 6'd3, port: 4'd2, tclass: 3'd2}, 700);
    send_packet('{card: 6'd3, port: 4'd2, tclass: 3'd5}, 100);
    send_packet('{card: 6'd1, port: 4'd2, tclass: 3'd2}, 500);
    while (rebuild_packet == packets_sent - 4 && rebuild_cells == 0 ||
           rebuild_packet < packets_sent - 4) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    issue_restart(6'd3, 4'd6);
    wait_drained();
    if (restart_wait[3]) fail("restart toward card 3 never took effect");

    // Restart of an idle card, then traffic to it and to others
    issue_restart(6'd1, 4'd9);
    repeat (3) @(posedge clk);
    for (int unsigned packet = 0; packet < 60; packet++) begin
      send_packet(random_voq(4, 8), $urandom_range(1200, 64));
    end
    wait_drained();
    if (restart_wait[1]) fail("restart toward card 1 never took effect");

    // Restarts at every offset in a stream of one-beat packets of one
    // context, so a restart meets a packet start in the same cycle
    input_gap_percent = 0;
    ready_percent = 100;
    for (int unsigned offset = 0; offset < 12; offset++) begin
      for (int unsigned packet = 0; packet < 30; packet++) begin
        send_packet('{card: 6'd2, port: 4'd3, tclass: 3'd4}, $urandom_range(256, 64));
      end
      while (!(cells[0].valid && cells_ready)) begin
        @(posedge clk);
      end
      repeat (offset) @(posedge clk);
      issue_restart(6'd2, aln_session_t'(offset + 2));
      wait_drained();
      if (restart_wait[2]) fail("restart toward card 2 lost");
    end

    // Restarts landing at random points in random traffic
    for (int unsigned round = 0; round < 20; round++) begin
      for (int unsigned packet = 0; packet < 10; packet++) begin
        send_packet(random_voq(3, 4), $urandom_range(2000, 64));
      end
      repeat ($urandom_range(40, 1)) @(posedge clk);
      issue_restart(aln_card_t'($urandom_range(2)), aln_session_t'(round + 1));
      wait_drained();
      for (int card = 0; card < 3; card++) begin
        if (restart_wait[card]) begin
          // No packet toward the card followed the restart; send one.
          send_packet('{card: aln_card_t'(card), port: 4'd0, tclass: 3'd0}, 64);
          wait_drained();
          if (restart_wait[card]) fail($sformatf("restart toward card %0d lost", card));
        end
      end
    end

    // Two contexts at different sequences, one-beat packets back to back, so
    // a first beat follows the last beat of its own context and of the other
    input_gap_percent = 0;
    ready_percent = 100;
    for (int unsigned packet = 0; packet < 7; packet++) begin
      send_packet('{card: 6'd1, port: 4'd7, tclass: 3'd3}, 200);
    end
    wait_drained();
    for (int unsigned packet = 0; packet < 40; packet++) begin
      send_packet((packet % 4 < 2) ? '{card: 6'd1, port: 4'd7, tclass: 3'd3} :
                  '{card: 6'd0, port: 4'd2, tclass: 3'd6}, $urandom_range(256, 64));
    end
    wait_drained();
    $display("interleaved contexts: %0d packets checked", packets_checked);

    // Packets of an old command are discarded, and a packet of another VOQ
    // in the same context keeps its sequence
    input_gap_percent = 5;
    ready_percent = 70;
    old_map[voq_index('{card:6'd2, port:4'd5, tclass:3'd1})] = 1'b1;
    for (int unsigned packet = 0; packet < 3; packet++) begin
      send_packet('{card: 6'd2, port: 4'd5, tclass: 3'd1}, $urandom_range(900, 64));
      send_packet('{card: 6'd2, port: 4'd6, tclass: 3'd1}, $urandom_range(900, 64));
    end
    wait_drained();
    old_map = '0;
    send_packet('{card: 6'd2, port: 4'd5, tclass: 3'd1}, 300);
    wait_drained();
    if (discard_events != 3) fail($sformatf("%0d packets discarded, expected 3", discard_events));
    $display("old command: %0d packets discarded", discard_events);

    // Reset in mid-traffic. Whatever was in flight is lost, and the block
    // starts over with every context at sequence 0 and every session at 0.
    input_gap_percent = 5;
    ready_percent = 70;
    for (int unsigned packet = 0; packet < 30; packet++) begin
      send_packet(random_voq(4, 8), $urandom_range(3000, 64));
    end
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    flush_inputs = 1'b1;
    beat_queue.delete();
    repeat (3) begin
      @(posedge clk);
      if (s_axis_tready || cells[0].valid || cells[1].valid || report_valid || init_done) begin
        fail("activity during reset");
      end
    end
    packets_lost = packets_sent - packets_checked;
    // A packet rebuilt just before the reset can still lose its report
    reports_lost = packets_sent - reports_checked;
    rebuild.delete();
    rebuild_cells  = 0;
    rebuild_packet = packets_sent;
    expected_reports.delete();
    for (int card = 0; card < NumCards; card++) begin
      model_session[card] = '0;
      restart_wait[card]  = 1'b0;
      for (int class_index = 0; class_index < NumClasses; class_index++) begin
        model_seq[card][class_index] = '0;
      end
    end
    @(negedge clk);
    flush_inputs = 1'b0;
    rst_n = 1'b1;
    // A beat is offered in the first cycle after reset
    for (int unsigned packet = 0; packet < 40; packet++) begin
      send_packet(random_voq(4, 8), $urandom_range(3000, 64));
    end
    @(posedge clk);
    if (s_axis_tready) fail("tready in the first cycle after reset");
    wait_drained();
    $display("reset in traffic: %0d packets lost, later packets checked", packets_lost);

    $display("cells checked %0d, packets %0d, reports %0d", cells_checked, packets_checked,
             reports_checked);
    if (packets_checked + packets_lost != packets_sent ||
        reports_checked + reports_lost != packets_sent) begin
      fail("not every packet came back");
    end
    if (errors == 0) begin
      $display("PASS seg_basic");
      $finish(0);
    end else begin
      $display("FAIL seg_basic: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
