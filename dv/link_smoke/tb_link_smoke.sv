// Link smoke test: two ends back to back through lossy channels
// The testbench wires every port and reads only what it checks
/* verilator lint_off UNUSEDSIGNAL */
module tb_link_smoke;
  import aln_pkg::*;

  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned CellsPerDirection = 400;
  localparam aln_card_t CardA = 6'd5;
  localparam aln_card_t CardB = 6'd9;

  // Named seeds
  localparam int unsigned SeedTrafficA = 32'h5EED_0A01;
  localparam int unsigned SeedTrafficB = 32'h5EED_0B01;
  localparam int unsigned SeedWireAB = 32'h5EED_AB01;
  localparam int unsigned SeedWireBA = 32'h5EED_BA01;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end


  // One end of the link: ltx, lrx and lmgr
  typedef struct {
    aln_ring_write_t [SprayLanes-1:0] ring_write;
    logic cell_pop;
    logic corrupt_arm;
  } drive_t;

  aln_regs_t regs_a;
  aln_regs_t regs_b;
  drive_t drive_a;
  drive_t drive_b;

  function automatic aln_regs_t default_regs(aln_card_t card);
    aln_regs_t regs;
    regs = '0;
    regs.card_id = card;
    regs.link_enable = NumLinks'(1);
    regs.ack_latency = 16'd213;
    regs.replay_timeout = 16'd639;
    regs.align_interval = 16'd128;
    regs.align_loss_cycles = 16'd320;
    regs.flow_refresh = 16'd256;
    regs.handshake_timeout = 16'd8192;
    return regs;
  endfunction

  // End A
  logic strobe_a;
  aln_word_t tx_word_a;
  logic rx_valid_a;
  aln_word_t rx_word_a;
  aln_rx_to_tx_t rx_to_tx_a;
  aln_tx_to_rx_t tx_to_rx_a;
  aln_tx_to_lmgr_t [NumLinks-1:0] tx_to_lmgr_a;
  aln_lmgr_to_tx_t [NumLinks-1:0] lmgr_to_tx_a;
  aln_rx_to_lmgr_t [NumLinks-1:0] rx_to_lmgr_a;
  aln_lmgr_to_rx_t [NumLinks-1:0] lmgr_to_rx_a;
  aln_tx_status_t status_a;
  aln_ltx_events_t ltx_events_a;
  aln_lrx_events_t lrx_events_a;
  aln_lmgr_events_t [NumLinks-1:0] lmgr_events_a;
  aln_link_state_e [NumLinks-1:0] state_a;
  aln_link_mask_t up_a;
  aln_rx_cell_t cell_a;
  logic rescue_valid_a;
  aln_cell_t rescue_cell_a;

  // End B
  logic strobe_b;
  aln_word_t tx_word_b;
  logic rx_valid_b;
  aln_word_t rx_word_b;
  aln_rx_to_tx_t rx_to_tx_b;
  aln_tx_to_rx_t tx_to_rx_b;
  aln_tx_to_lmgr_t [NumLinks-1:0] tx_to_lmgr_b;
  aln_lmgr_to_tx_t [NumLinks-1:0] lmgr_to_tx_b;
  aln_rx_to_lmgr_t [NumLinks-1:0] rx_to_lmgr_b;
  aln_lmgr_to_rx_t [NumLinks-1:0] lmgr_to_rx_b;
  aln_tx_status_t status_b;
  aln_ltx_events_t ltx_events_b;
  aln_lrx_events_t lrx_events_b;
  aln_lmgr_events_t [NumLinks-1:0] lmgr_events_b;
  aln_link_state_e [NumLinks-1:0] state_b;
  aln_link_mask_t up_b;
  aln_rx_cell_t cell_b;
  logic rescue_valid_b;
  aln_cell_t rescue_cell_b;

  // Only link 0 of each link manager is wired
  for (genvar link = 1; link < NumLinks; link++) begin : g_unused
    assign tx_to_lmgr_a[link] = '0;
    assign rx_to_lmgr_a[link] = '0;
    assign tx_to_lmgr_b[link] = '0;
    assign rx_to_lmgr_b[link] = '0;
  end

  aln_ltx #(
      .LinkIndex(0)
  ) u_a_ltx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs_a),
      .ring_write_i   (drive_a.ring_write),
      .pcs_tx_strobe_i(strobe_a),
      .pcs_tx_word_o  (tx_word_a),
      .rx_to_tx_i     (rx_to_tx_a),
      .tx_to_rx_o     (tx_to_rx_a),
      .lmgr_i         (lmgr_to_tx_a[0]),
      .lmgr_o         (tx_to_lmgr_a[0]),
      .status_o       (status_a),
      .events_o       (ltx_events_a)
  );

  aln_lrx #(
      .LinkIndex(0)
  ) u_a_lrx (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .regs_i        (regs_a),
      .pcs_rx_valid_i(rx_valid_a),
      .pcs_rx_word_i (rx_word_a),
      .rx_to_tx_o    (rx_to_tx_a),
      .tx_to_rx_i    (tx_to_rx_a),
      .lmgr_o        (rx_to_lmgr_a[0]),
      .lmgr_i        (lmgr_to_rx_a[0]),
      .cell_o        (cell_a),
      .cell_pop_i    (drive_a.cell_pop),
      .events_o      (lrx_events_a)
  );

  aln_lmgr u_a_lmgr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs_a),
      .tx_i           (tx_to_lmgr_a),
      .tx_o           (lmgr_to_tx_a),
      .rx_i           (rx_to_lmgr_a),
      .rx_o           (lmgr_to_rx_a),
      .link_state_o   (state_a),
      .link_up_o      (up_a),
      .spray_drained_i('1),
      .rescue_valid_o (rescue_valid_a),
      .rescue_ready_i (1'b1),
      .rescue_cell_o  (rescue_cell_a),
      .events_o       (lmgr_events_a)
  );

  aln_ltx #(
      .LinkIndex(0)
  ) u_b_ltx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs_b),
      .ring_write_i   (drive_b.ring_write),
      .pcs_tx_strobe_i(strobe_b),
      .pcs_tx_word_o  (tx_word_b),
      .rx_to_tx_i     (rx_to_tx_b),
      .tx_to_rx_o     (tx_to_rx_b),
      .lmgr_i         (lmgr_to_tx_b[0]),
      .lmgr_o         (tx_to_lmgr_b[0]),
      .status_o       (status_b),
      .events_o       (ltx_events_b)
  );

  aln_lrx #(
      .LinkIndex(0)
  ) u_b_lrx (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .regs_i        (regs_b),
      .pcs_rx_valid_i(rx_valid_b),
      .pcs_rx_word_i (rx_word_b),
      .rx_to_tx_o    (rx_to_tx_b),
      .tx_to_rx_i    (tx_to_rx_b),
      .lmgr_o        (rx_to_lmgr_b[0]),
      .lmgr_i        (lmgr_to_rx_b[0]),
      .cell_o        (cell_b),
      .cell_pop_i    (drive_b.cell_pop),
      .events_o      (lrx_events_b)
  );

  aln_lmgr u_b_lmgr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs_b),
      .tx_i           (tx_to_lmgr_b),
      .tx_o           (lmgr_to_tx_b),
      .rx_i           (rx_to_lmgr_b),
      .rx_o           (lmgr_to_rx_b),
      .link_state_o   (state_b),
      .link_up_o      (up_b),
      .spray_drained_i('1),
      .rescue_valid_o (rescue_valid_b),
      .rescue_ready_i (1'b1),
      .rescue_cell_o  (rescue_cell_b),
      .events_o       (lmgr_events_b)
  );

  // Channels
  int unsigned cells_seen_ab, cell_crc_errors_ab, ctrl_crc_errors_ab, framing_errors_ab;
  int unsigned   corrupted_ab;
  aln_link_seq_t bad_seq_ab;
  int unsigned cells_seen_ba, cell_crc_errors_ba, ctrl_crc_errors_ba, framing_errors_ba;
  int unsigned   corrupted_ba;
  aln_link_seq_t bad_seq_ba;

  link_smoke_channel #(
      .Seed(SeedWireAB)
  ) u_wire_ab (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .strobe_o         (strobe_a),
      .tx_word_i        (tx_word_a),
      .rx_valid_o       (rx_valid_b),
      .rx_word_o        (rx_word_b),
      .corrupt_arm_i    (drive_a.corrupt_arm),
      .cells_seen_o     (cells_seen_ab),
      .cell_crc_errors_o(cell_crc_errors_ab),
      .ctrl_crc_errors_o(ctrl_crc_errors_ab),
      .framing_errors_o (framing_errors_ab),
      .corrupted_o      (corrupted_ab),
      .last_bad_seq_o   (bad_seq_ab)
  );

  link_smoke_channel #(
      .Seed(SeedWireBA)
  ) u_wire_ba (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .strobe_o         (strobe_b),
      .tx_word_i        (tx_word_b),
      .rx_valid_o       (rx_valid_a),
      .rx_word_o        (rx_word_a),
      .corrupt_arm_i    (drive_b.corrupt_arm),
      .cells_seen_o     (cells_seen_ba),
      .cell_crc_errors_o(cell_crc_errors_ba),
      .ctrl_crc_errors_o(ctrl_crc_errors_ba),
      .framing_errors_o (framing_errors_ba),
      .corrupted_o      (corrupted_ba),
      .last_bad_seq_o   (bad_seq_ba)
  );

  // Reference model of one direction
  // Cells written by the spray side, stamped with the sequence the link
  // must give them, and the cells the far receiver must pass up.
  typedef struct {
    aln_cell_t expected[$];
    int unsigned written = 0;
    int unsigned delivered = 0;
    int unsigned malformed = 0;
    int unsigned nulls = 0;
    int unsigned random_state = 1;
  } direction_t;

  direction_t dir_ab;
  direction_t dir_ba;

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [31:0] crc32_cell(aln_cell_t data, int unsigned len);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int index = 0; index < 16 * len - CrcBytes; index++) begin
      crc ^= {24'd0, data[index/16][8*(index%16)+:8]};
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  typedef enum int {
    KindData,
    KindCredit,
    KindMalformed,
    KindNull
  } kind_e;

  // Builds a cell as the spray would hand it over. Words past the cell and
  // the CRC field carry junk, which the link must not pass on.
  function automatic aln_cell_t make_cell(ref direction_t dir, input kind_e kind,
                                          input aln_card_t src, input aln_card_t dst);
    aln_cell_t new_cell;
    aln_cell_hdr_t header;
    int unsigned payload;
    int unsigned len;
    header = '0;
    header.src_card = src;
    header.dst_card = dst;
    header.dst_port = aln_port_t'(next_random(dir.random_state) % NumPorts);
    header.tclass = aln_class_t'(next_random(dir.random_state) % NumClasses);
    header.ctx_seq = aln_ctx_seq_t'(dir.written);
    header.session = 4'd3;
    header.link_seq = 12'hABC;
    header.sop = 1'b1;
    header.eop = next_random(dir.random_state) % 3 == 0;
    payload = header.eop ? 1 + next_random(dir.random_state) % MaxPayloadBytes : MaxPayloadBytes;
    header.unit = UnitData;
    unique case (kind)
      KindCredit: begin
        header.unit = UnitCredit;
        payload = MaxPayloadBytes;
      end
      KindMalformed: header.dst_card = dst + 1'b1;
      KindNull: header.unit = UnitNull;
      default: ;
    endcase
    header.payload_bytes = 8'(payload);
    len = int'(cell_words(8'(payload)));
    header.len_words = 5'(len);
    for (int word = 0; word < CellWords; word++) begin
      for (int part = 0; part < 4; part++) begin
        new_cell[word][32*part+:32] = next_random(dir.random_state);
      end
    end
    for (int index = HeaderBytes + payload; index < 16 * CellWords; index++) begin
      if (index < 16 * len - CrcBytes) begin
        new_cell[index/16][8*(index%16)+:8] = '0;
      end
    end
    new_cell[0][HeaderBits-1:0] = header;
    return new_cell;
  endfunction

  // What the far receiver must show for a written cell
  function automatic aln_cell_t expected_cell(aln_cell_t written, aln_link_seq_t seq);
    aln_cell_t result;
    aln_cell_hdr_t header;
    int unsigned len;
    result = written;
    header = aln_cell_hdr_t'(written[0][HeaderBits-1:0]);
    header.link_seq = seq;
    result[0][HeaderBits-1:0] = header;
    len = int'(header.len_words);
    result[len-1][127:96] = crc32_cell(result, len);
    for (int word = len; word < CellWords; word++) begin
      result[word] = '0;
    end
    return result;
  endfunction

  string failure = "";

  task automatic fail(string reason);
    if (failure == "") begin
      failure = reason;
    end
  endtask

  // Test plan, by cycle once both ends are up
  int unsigned up_cycle = 0;
  logic traffic_on = 1'b0;
  logic stall_b = 1'b0;
  aln_link_seq_t ecc_single_seq = '0;
  aln_link_seq_t ecc_double_seq = '0;
  logic ecc_single_done = 1'b0;
  logic ecc_double_done = 1'b0;
  int unsigned ecc_corrected_a = 0;
  int unsigned nak_received_a = 0;
  int unsigned replay_started_a = 0;
  int unsigned crc32_errors_b = 0;
  int unsigned overruns_b = 0;
  int unsigned null_cells_b = 0;
  int unsigned malformed_b = 0;
  int unsigned link_failures = 0;

  // Spray side and merge side of each end
  task automatic write_cell(ref direction_t dir, ref drive_t drive, input aln_tx_status_t status,
                            input logic up, input aln_card_t src, input aln_card_t dst,
                            input aln_link_seq_t next_seq);
    kind_e kind;
    aln_cell_t new_cell;
    int unsigned choice;
    drive.ring_write = '0;
    if (!traffic_on || !up || status.full || status.xoff || dir.written >= CellsPerDirection) begin
      return;
    end
    if (next_random(dir.random_state) % 4 == 0) begin
      return;
    end
    if (next_seq != aln_link_seq_t'(dir.written)) begin
      fail($sformatf("ring would stamp %0d, %0d cells written", next_seq, dir.written));
    end
    choice = next_random(dir.random_state) % 40;
    kind = (choice == 0) ? KindMalformed : (choice == 1) ? KindNull :
        (choice < 6) ? KindCredit : KindData;
    new_cell = make_cell(dir, kind, src, dst);
    drive.ring_write[2].valid = 1'b1;
    drive.ring_write[2].link_select = NumLinks'(1);
    drive.ring_write[2].data = new_cell;
    if (kind == KindMalformed) begin
      dir.malformed++;
    end else if (kind == KindNull) begin
      dir.nulls++;
    end else begin
      dir.expected.push_back(expected_cell(new_cell, aln_link_seq_t'(dir.written)));
    end
    dir.written++;
  endtask

  task automatic check_delivery(ref direction_t dir, input aln_rx_cell_t offered, input logic pop,
                                input string name);
    if (!pop) begin
      return;
    end
    if (dir.expected.size() == 0) begin
      fail($sformatf("%s: cell delivered that was never written", name));
      return;
    end
    if (offered.data != dir.expected[0]) begin
      fail($sformatf("%s: delivered cell %0d differs from the written one", name, dir.delivered));
    end
    void'(dir.expected.pop_front());
    dir.delivered++;
  endtask

  // Stimulus at the falling edge
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      drive_a.corrupt_arm = 1'b0;
      drive_b.corrupt_arm = 1'b0;
      write_cell(dir_ab, drive_a, status_a, up_a[0], CardA, CardB,
                 tx_to_lmgr_a[0].next_transmit_seq);
      write_cell(dir_ba, drive_b, status_b, up_b[0], CardB, CardA,
                 tx_to_lmgr_b[0].next_transmit_seq);
      drive_a.cell_pop = cell_a.valid && next_random(dir_ba.random_state) % 10 < 8;
      drive_b.cell_pop = cell_b.valid && !stall_b && next_random(dir_ab.random_state) % 10 < 7;
    end
  end

  // Checks at the rising edge
  initial begin
    forever begin
      @(posedge clk);
      check_delivery(dir_ab, cell_b, drive_b.cell_pop, "A to B");
      check_delivery(dir_ba, cell_a, drive_a.cell_pop, "B to A");
      ecc_corrected_a += int'(ltx_events_a.ecc_corrected);
      nak_received_a += int'(ltx_events_a.nak_received);
      replay_started_a += int'(ltx_events_a.replay_started);
      crc32_errors_b += int'(lrx_events_b.crc32_error);
      overruns_b += int'(lrx_events_b.overrun);
      null_cells_b += int'(lrx_events_b.null_cell);
      malformed_b += int'(lrx_events_b.malformed);
      link_failures += int'(lmgr_events_a[0].link_failed) + int'(lmgr_events_b[0].link_failed);
      if (rescue_valid_a || rescue_valid_b) begin
        fail("a cell was rescued although the link never failed");
      end
    end
  end

  // Flips bits of one word of a ring slot after the cell was written
  task automatic flip_ring_bits(int unsigned slot, int unsigned word, int unsigned bits);
    aln_ecc_word_t mask;
    mask = '0;
    mask[17] = 1'b1;
    if (bits > 1) begin
      mask[93] = 1'b1;
    end
    unique case (word)
      0: u_a_ltx.u_ring.g_word[0].u_ram.memory[slot] ^= mask;
      3: u_a_ltx.u_ring.g_word[3].u_ram.memory[slot] ^= mask;
      default: fail("flip_ring_bits: word position not wired");
    endcase
  endtask

  initial begin
    regs_a = default_regs(CardA);
    regs_b = default_regs(CardB);
    drive_a = '{ring_write: '0, cell_pop: 1'b0, corrupt_arm: 1'b0};
    drive_b = '{ring_write: '0, cell_pop: 1'b0, corrupt_arm: 1'b0};
    dir_ab.random_state = SeedTrafficA;
    dir_ba.random_state = SeedTrafficB;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Bring-up
    while (!(up_a[0] && up_b[0]) && cycle < 5000) @(posedge clk);
    if (!(up_a[0] && up_b[0])) begin
      fail("links did not come up within 5000 cycles");
    end
    up_cycle = cycle;
    $display("link_smoke: both ends up at cycle %0d", cycle);

    // Traffic, with one corrupted word and ECC errors on the way
    traffic_on = 1'b1;
    while (dir_ab.written < 60 && cycle < WatchdogCycles) @(negedge clk);
    @(negedge clk);
    drive_a.corrupt_arm = 1'b1;

    while (dir_ab.written < 120 && cycle < WatchdogCycles) @(negedge clk);
    while (!ecc_single_done && cycle < WatchdogCycles) begin
      @(posedge clk);
      #1;
      if (drive_a.ring_write[2].valid) begin
        ecc_single_seq = tx_to_lmgr_a[0].next_transmit_seq - 1'b1;
        flip_ring_bits(int'(ecc_single_seq) % RingSlots, 0, 1);
        ecc_single_done = 1'b1;
      end
    end

    while (dir_ab.written < 200 && cycle < WatchdogCycles) @(negedge clk);
    // Take the next written data cell and break word 3 beyond repair
    while (!ecc_double_done && cycle < WatchdogCycles) begin
      @(posedge clk);
      #1;
      if (drive_a.ring_write[2].valid && drive_a.ring_write[2].data[0][7:0] == UnitData &&
          drive_a.ring_write[2].data[0][12:8] > 5'd4) begin
        ecc_double_seq = tx_to_lmgr_a[0].next_transmit_seq - 1'b1;
        flip_ring_bits(int'(ecc_double_seq) % RingSlots, 3, 2);
        // The slot turns into a null cell, so the far end will not see it
        void'(dir_ab.expected.pop_back());
        dir_ab.nulls++;
        ecc_double_done = 1'b1;
      end
    end

    // Stall the merge at B long enough for XOFF and overruns
    while (dir_ab.written < 260 && cycle < WatchdogCycles) @(negedge clk);
    stall_b = 1'b1;
    repeat (300) @(negedge clk);
    stall_b = 1'b0;

    // Drain
    while ((dir_ab.written < CellsPerDirection || dir_ba.written < CellsPerDirection ||
            dir_ab.expected.size() != 0 || dir_ba.expected.size() != 0 ||
            tx_to_lmgr_a[0].acked_seq + 1'b1 != tx_to_lmgr_a[0].next_transmit_seq ||
            tx_to_lmgr_b[0].acked_seq + 1'b1 != tx_to_lmgr_b[0].next_transmit_seq) &&
           cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);

    // Verdict
    if (cycle >= WatchdogCycles) begin
      fail($sformatf(
           "watchdog: %0d and %0d cells still expected, rings %0d..%0d and %0d..%0d",
           dir_ab.expected.size(),
           dir_ba.expected.size(),
           tx_to_lmgr_a[0].acked_seq,
           tx_to_lmgr_a[0].next_transmit_seq,
           tx_to_lmgr_b[0].acked_seq,
           tx_to_lmgr_b[0].next_transmit_seq
           ));
    end
    if (corrupted_ab != 1) fail("the wire corruption was never applied");
    if (nak_received_a == 0) fail("no Nak reached A");
    if (replay_started_a == 0) fail("A never replayed");
    if (crc32_errors_b < 2) fail("B saw fewer than two CRC-32 errors");
    if (ecc_corrected_a == 0) fail("the single-bit ring error was not corrected");
    if (cell_crc_errors_ab == 0 || bad_seq_ab != ecc_double_seq) begin
      fail("the cell with the double-bit ring error did not leave with a stomped CRC");
    end
    if (cell_crc_errors_ba != 0) fail("B sent a cell with a bad CRC-32");
    if (ctrl_crc_errors_ab != 0 || ctrl_crc_errors_ba != 0) fail("control word with bad CRC-16");
    if (framing_errors_ab != 0 || framing_errors_ba != 0) fail("transmitter broke framing");
    if (null_cells_b != dir_ab.nulls) begin
      fail($sformatf("B dropped %0d null cells, %0d expected", null_cells_b, dir_ab.nulls));
    end
    if (malformed_b != dir_ab.malformed) begin
      fail($sformatf("B dropped %0d malformed cells, %0d expected", malformed_b, dir_ab.malformed));
    end
    if (link_failures != 0) fail("a link failed");
    if (!(up_a[0] && up_b[0])) fail("link not up at the end");

    $display("link_smoke: wire A to B %0d cells, %0d bad CRC-32 (last %0d), double error at %0d",
             cells_seen_ab, cell_crc_errors_ab, bad_seq_ab, ecc_double_seq);
    $display("link_smoke: %0d and %0d cells delivered, %0d Naks, %0d replays, %0d overruns",
             dir_ab.delivered, dir_ba.delivered, nak_received_a, replay_started_a, overruns_b);
    if (failure == "") begin
      $display("PASS link_smoke");
      $finish;
    end else begin
      $display("FAIL link_smoke: %s", failure);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #(10 * (WatchdogCycles + 20000));
    $display("FAIL link_smoke: hard watchdog");
    $fatal(1);
  end

endmodule
