// aln_reasm against a byte-level packet model
module tb_aln_reasm;
  import aln_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned RandomPackets = 1500;
  localparam int unsigned RatePackets = 300;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned CellPayload = MaxPayloadBytes;
  localparam logic [31:0] SeedPacketMix = 32'h5245_4153;  // "REAS"
  localparam logic [31:0] SeedRateRun = 32'h4245_4154;  // "BEAT"

  typedef enum int {
    KindClean,
    KindEcc,
    KindNoSop,
    KindShort,
    KindNoEop,
    KindOversize
  } kind_e;

  typedef struct {
    kind_e kind;
    int unsigned length;
    aln_egress_user_t user;
    byte unsigned payload[$];
  } packet_t;

  typedef struct {
    aln_cell_t data;
    logic ecc;
    int packet;
    int unsigned index;
    logic last;
  } cell_entry_t;

  // Outcome of a packet as the model sees it
  typedef enum int {
    OutcomeDeliver,
    OutcomeDrop,
    OutcomeErrorEnd,
    OutcomePending
  } outcome_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  aln_regs_t regs;
  aln_release_cell_t [1:0] release_cells;
  logic release_ready;
  logic tvalid;
  logic tready;
  logic [BeatBits-1:0] tdata;
  logic [BeatBytes-1:0] tkeep;
  logic tlast;
  aln_egress_user_t tuser;
  aln_reasm_events_t events;

  aln_reasm u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs),
      .release_i      (release_cells),
      .release_ready_o(release_ready),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .events_o       (events)
  );

  initial forever #5 clk = ~clk;

  task automatic fail(input string reason);
    $display("FAIL reasm_stream: %s (cycle %0d)", reason, cycle);
    exit(1);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog expired");
  end

  // Random source
  logic [31:0] random_state = SeedPacketMix;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return random32() % bound;
  endfunction

  // Model state
  packet_t packets[$];
  outcome_e outcome[$];
  int unsigned prefix[$];
  logic prefix_set[$];
  int first_visible[$];
  cell_entry_t cells[$];
  int expected_malformed = 0;
  int expected_ecc_drop = 0;
  int expected_error_end = 0;
  int expected_packets_out = 0;
  int counted_malformed = 0;
  int counted_ecc_drop = 0;
  int counted_error_end = 0;
  int counted_packets_out = 0;

  function automatic aln_cell_t make_cell(packet_t packet, int unsigned index, logic sop, logic eop,
                                          int unsigned payload_bytes);
    aln_cell_hdr_t header;
    logic [CellBits-1:0] flat;
    header = '0;
    header.unit = UnitData;
    header.len_words = cell_words(8'(payload_bytes));
    header.src_card = packet.user.src_card;
    header.dst_port = packet.user.port;
    header.tclass = packet.user.tclass;
    header.ctx_seq = aln_ctx_seq_t'(index);
    header.sop = sop;
    header.eop = eop;
    header.payload_bytes = 8'(payload_bytes);
    flat = '0;
    flat[HeaderBits-1:0] = header;
    for (int unsigned offset = 0; offset < payload_bytes; offset++) begin
      flat[8*(HeaderBytes+offset)+:8] = packet.payload[index*CellPayload+offset];
    end
    return aln_cell_t'(flat);
  endfunction

  // Builds one packet of the given kind and queues its cells
  task automatic add_packet(input kind_e kind, input int unsigned length);
    packet_t packet;
    int id;
    int unsigned count;
    int unsigned ecc_index;
    packet.kind = kind;
    packet.length = length;
    packet.user = '{
        error: 1'b0,
        tclass: aln_class_t'(random_below(NumClasses)),
        port: aln_port_t'(random_below(NumPorts)),
        src_card: aln_card_t'(random_below(NumCards))
    };
    for (int unsigned offset = 0; offset < length; offset++) begin
      packet.payload.push_back(8'(random32()));
    end
    id = packets.size();
    packets.push_back(packet);
    prefix.push_back(0);
    prefix_set.push_back(1'b0);
    first_visible.push_back(-1);
    count = (length + CellPayload - 1) / CellPayload;
    ecc_index = (kind == KindEcc) ? random_below(count) : count;
    case (kind)
      KindNoSop, KindShort: begin
        outcome.push_back(OutcomeDrop);
        expected_malformed++;
      end
      KindNoEop: begin
        outcome.push_back(OutcomeDrop);
        expected_malformed++;
      end
      KindEcc, KindOversize: outcome.push_back(OutcomePending);
      default: begin
        outcome.push_back(OutcomeDeliver);
        expected_packets_out++;
      end
    endcase
    for (int unsigned index = 0; index < count; index++) begin
      cell_entry_t entry;
      logic last = index == count - 1;
      int unsigned bytes = last ? length - index * CellPayload : CellPayload;
      logic sop = (index == 0) && (kind != KindNoSop);
      logic eop = last && (kind != KindNoEop);
      entry.data = make_cell(packet, index, sop, eop, bytes);
      entry.ecc  = index == ecc_index;
      if (entry.ecc) begin
        // Corrupt payload so a wrong delivery shows
        entry.data[5] = ~entry.data[5];
      end
      entry.packet = id;
      entry.index  = index;
      entry.last   = last;
      cells.push_back(entry);
    end
  endtask

  // Driver
  int unsigned idle_percent = 20;
  int unsigned pair_percent = 70;
  int unsigned ready_percent = 70;
  int unsigned presented_lane0 = 0;
  logic presented_pair = 1'b0;

  task automatic present();
    aln_release_cell_t [1:0] next = '0;
    logic next_pair = 1'b0;
    if (cells.size() != 0 && random_below(100) >= idle_percent) begin
      next[0] = '{valid: 1'b1, ecc_error: cells[0].ecc, data: cells[0].data};
      if (cells.size() > 1 && !cells[0].last && cells[1].packet == cells[0].packet && random_below(
              100
          ) < pair_percent) begin
        next[1]   = '{valid: 1'b1, ecc_error: cells[1].ecc, data: cells[1].data};
        next_pair = 1'b1;
      end
    end
    release_cells  <= next;
    presented_pair <= next_pair;
  endtask

  // A broken pair sits in the input register until the ring takes it, at the
  // first later edge that shows release_ready high, and decides at the edge
  // after that whether the packet had a beat out.
  typedef struct {
    int id;
    int unsigned cycle;
    logic taken;
    logic ecc;
  } resolution_t;
  resolution_t resolutions[$];

  function automatic logic awaiting(int id);
    foreach (resolutions[index]) if (resolutions[index].id == id) return 1'b1;
    return 1'b0;
  endfunction

  task automatic accept_pair();
    int id = cells[0].packet;
    int unsigned taken = presented_pair ? 2 : 1;
    logic ecc = cells[0].ecc || (presented_pair && cells[1].ecc);
    logic oversize = 1'b0;
    if (packets[id].kind == KindOversize) begin
      int unsigned end_index = cells[0].index + taken;
      oversize = end_index * CellPayload > AlnCfg.max_packet_bytes;
    end
    if (outcome[id] == OutcomePending && (ecc || oversize) && !awaiting(id)) begin
      resolutions.push_back('{id: id, cycle: cycle, taken: 1'b0, ecc: ecc});
      prefix[id] = cells[0].index * CellPayload;
      prefix_set[id] = 1'b1;
    end
    for (int unsigned count = 0; count < taken; count++) void'(cells.pop_front());
  endtask

  task automatic mark_taken();
    foreach (resolutions[index]) begin
      if (!resolutions[index].taken && cycle > resolutions[index].cycle && release_ready) begin
        resolutions[index].taken = 1'b1;
        resolutions[index].cycle = cycle;
      end
    end
  endtask

  task automatic resolve();
    int   id;
    logic left;
    logic resolve_ecc;
    if (resolutions.size() == 0) return;
    if (!resolutions[0].taken || cycle < resolutions[0].cycle + 1) return;
    id = resolutions[0].id;
    resolve_ecc = resolutions[0].ecc;
    left = first_visible[id] >= 0;
    if (outcome[id] == OutcomePending) begin
      if (left) begin
        outcome[id] = OutcomeErrorEnd;
        expected_error_end++;
        if (!resolve_ecc) expected_malformed++;
      end else begin
        outcome[id] = OutcomeDrop;
        if (resolve_ecc) expected_ecc_drop++;
        else expected_malformed++;
      end
    end
    void'(resolutions.pop_front());
  endtask

  // Output checker
  int check_packet = 0;
  int unsigned check_offset = 0;
  int unsigned beats_out = 0;

  function automatic int next_output_packet(int from);
    int id = from;
    while (id < packets.size() && outcome[id] == OutcomeDrop) id++;
    return id;
  endfunction

  task automatic check_beat();
    int id = next_output_packet(check_packet);
    int unsigned keep_bytes = 0;
    int unsigned limit;
    check_packet = id;
    if (id >= packets.size()) fail("beat with no packet expected");
    if (tuser.src_card != packets[id].user.src_card || tuser.port != packets[id].user.port ||
        tuser.tclass != packets[id].user.tclass)
      fail($sformatf("packet %0d: tuser differs", id));
    for (int index = 0; index < BeatBytes; index++) begin
      if (tkeep[index]) keep_bytes++;
    end
    if (tkeep != ((keep_bytes == BeatBytes) ? '1 : ({BeatBytes{1'b1}} >> (BeatBytes - keep_bytes))))
      fail($sformatf("packet %0d: tkeep not contiguous", id));
    if (!tlast && keep_bytes != BeatBytes)
      fail($sformatf("packet %0d: short beat before tlast", id));
    // Bytes from the broken pair on are not compared
    limit = prefix_set[id] ? prefix[id] : packets[id].length;
    for (int unsigned index = 0; index < keep_bytes; index++) begin
      int unsigned offset = check_offset + index;
      if (!prefix_set[id] && offset >= packets[id].length)
        fail($sformatf("packet %0d: more bytes than its length", id));
      if (offset < limit && tdata[8*index+:8] != packets[id].payload[offset])
        fail($sformatf(
             "packet %0d byte %0d: got %02x, expected %02x",
             id,
             offset,
             tdata[8*index+:8],
             packets[id].payload[offset]
             ));
    end
    check_offset += keep_bytes;
    if (tlast) begin
      if (outcome[id] == OutcomeDeliver) begin
        if (tuser.error) fail($sformatf("packet %0d: error flag on a clean packet", id));
        if (check_offset != packets[id].length)
          fail($sformatf(
               "packet %0d: %0d bytes delivered, %0d sent", id, check_offset, packets[id].length));
      end else if (outcome[id] == OutcomeErrorEnd) begin
        if (!tuser.error) fail($sformatf("packet %0d: error end without the error flag", id));
      end else begin
        fail($sformatf("packet %0d: ended before its outcome was known", id));
      end
      check_packet = id + 1;
      check_offset = 0;
    end else if (tuser.error) begin
      fail($sformatf("packet %0d: error flag before tlast", id));
    end
  endtask

  // Stimulus and checking loop
  logic rate_phase = 1'b0;
  int unsigned rate_start = 0;
  int unsigned rate_beats = 0;
  int unsigned rate_cells = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tvalid) begin
        int shown;
        shown = next_output_packet(check_packet);
        if (shown < packets.size() && first_visible[shown] < 0) first_visible[shown] = cycle;
      end
      if (tvalid && tready) begin
        check_beat();
        beats_out++;
        if (rate_phase) rate_beats++;
      end
      mark_taken();
      resolve();
      if (release_cells[0].valid && release_ready) begin
        if (rate_phase) rate_cells += presented_pair ? 2 : 1;
        accept_pair();
      end
      if (events.malformed) counted_malformed++;
      if (events.ecc_drop) counted_ecc_drop++;
      if (events.error_end) counted_error_end++;
      if (events.packet_out) counted_packets_out++;
      if (!(release_cells[0].valid && !release_ready)) present();
      tready <= random_below(100) < ready_percent;
    end
  end

  function automatic int unsigned random_length();
    int unsigned pick = random_below(100);
    if (pick < 30) return 64 + random_below(200);
    if (pick < 60) return 64 + random_below(1500);
    if (pick < 80) return 64 + random_below(9216 - 64 + 1);
    return CellPayload * (1 + random_below(38)) + random_below(2);
  endfunction

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited = 0;
    while ((cells.size() != 0 || release_cells[0].valid || tvalid || next_output_packet(
        check_packet
    ) < packets.size()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("stream did not drain");
  endtask

  initial begin
    regs = '0;
    release_cells = '0;
    tready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Random mix with errors and backpressure
    for (int unsigned count = 0; count < RandomPackets; count++) begin
      int unsigned pick;
      pick = random_below(100);
      if (pick < 6) add_packet(KindEcc, random_length());
      else if (pick < 8) add_packet(KindNoSop, CellPayload + 1 + random_below(2000));
      else if (pick < 10) add_packet(KindShort, 1 + random_below(63));
      else if (pick < 12) begin
        // A clean packet follows so the missing EOP is seen at its SOP
        add_packet(KindNoEop, CellPayload);
        add_packet(KindClean, random_length());
      end else if (pick < 13) add_packet(KindOversize, 40 * CellPayload);
      else add_packet(KindClean, random_length());
    end
    add_packet(KindClean, random_length());
    wait_drained(300000);

    // Throughput on full-size cells with the sink always ready
    random_state  = SeedRateRun;
    idle_percent  = 0;
    pair_percent  = 100;
    ready_percent = 100;
    @(posedge clk);
    for (int unsigned count = 0; count < RatePackets; count++) begin
      add_packet(KindClean, CellPayload * 38);
    end
    @(posedge clk);
    rate_phase = 1'b1;
    rate_start = cycle;
    while (cells.size() > 100) @(posedge clk);
    rate_phase = 1'b0;
    begin
      real beats_per_cycle;
      real cells_per_cycle;
      beats_per_cycle = real'(rate_beats) / real'(cycle - rate_start);
      cells_per_cycle = real'(rate_cells) / real'(cycle - rate_start);
      $display("reasm_stream: %0.3f beats per cycle out, %0.3f cells per cycle in",
               beats_per_cycle, cells_per_cycle);
      if (beats_per_cycle < 0.98) fail($sformatf("only %0.3f beats per cycle", beats_per_cycle));
    end
    wait_drained(100000);
    repeat (5) @(posedge clk);

    if (counted_malformed != expected_malformed)
      fail($sformatf("malformed counted %0d, expected %0d", counted_malformed, expected_malformed));
    if (counted_ecc_drop != expected_ecc_drop)
      fail($sformatf("ecc drops counted %0d, expected %0d", counted_ecc_drop, expected_ecc_drop));
    if (counted_error_end != expected_error_end)
      fail($sformatf("error ends counted %0d, expected %0d", counted_error_end, expected_error_end
           ));
    if (counted_packets_out != expected_packets_out + expected_error_end)
      fail($sformatf(
           "packets out counted %0d, expected %0d",
           counted_packets_out,
           expected_packets_out + expected_error_end
           ));
    $display("reasm_stream: %0d packets, %0d beats, %0d ecc drops, %0d error ends, %0d malformed",
             packets.size(), beats_out, expected_ecc_drop, expected_error_end, expected_malformed);
    $display("PASS reasm_stream");
    $finish;
  end

endmodule
