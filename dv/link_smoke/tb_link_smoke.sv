// Link smoke tests: two ends back to back through lossy channels
// The testbench wires every port and reads only what it checks
/* verilator lint_off UNUSEDSIGNAL */
module tb_link_smoke;
  import aln_pkg::*;
  import link_smoke_pkg::*;

  localparam int unsigned WatchdogCycles = 120000;
  localparam int unsigned RejoinCycles = 3000;
  localparam aln_link_seq_t WrapRecordFrom = 12'd2099;
  localparam aln_card_t CardA = 6'd5;
  localparam aln_card_t CardB = 6'd9;

  // Named seeds
  localparam int unsigned SeedTrafficA = 32'h5EED_0A01;
  localparam int unsigned SeedTrafficB = 32'h5EED_0B01;
  localparam int unsigned SeedWireAB = 32'h5EED_AB01;
  localparam int unsigned SeedWireBA = 32'h5EED_BA01;

  logic clk;
  logic rst_a_n = 1'b0;
  logic rst_b_n = 1'b0;
  int unsigned cycle = 0;
  string scenario;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    aln_ring_write_t [SprayLanes-1:0] ring_write;
    logic cell_pop;
    logic corrupt_arm;
  } drive_t;

  aln_regs_t regs_a;
  aln_regs_t regs_b;
  drive_t drive_a;
  drive_t drive_b;
  logic rescue_ready_a = 1'b0;
  logic rescue_ready_b = 1'b0;
  logic force_fail_b = 1'b0;
  logic corrupt_all_ab = 1'b0;
  logic blackout_ab = 1'b0;
  logic [3:0] drop_lm_ab = '0;
  logic [3:0] drop_lm_ba = '0;
  logic record_ab = 1'b0;
  logic inject_ab = 1'b0;
  aln_link_seq_t inject_seq_ab = '0;
  int unsigned injected_ab;
  int unsigned injected_ba;
  int unsigned cells_per_direction = 400;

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
    regs.handshake_timeout = 16'd1536;
    regs.damp_penalty = 16'd1000;
    regs.damp_suppress = 16'd2000;
    regs.damp_reuse = 16'd750;
    regs.damp_decay_cycles = 16'd4096;
    regs.damp_ceiling = 16'd8000;
    regs.err_window = 24'd65536;
    regs.err_threshold = 16'd64;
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
  aln_lmgr_detail_t [NumLinks-1:0] lmgr_detail_a;
  aln_link_state_e [NumLinks-1:0] state_a;
  aln_link_mask_t up_a;
  aln_rx_cell_t cell_a;
  logic rescue_valid_a;
  aln_cell_t rescue_cell_a;
  aln_copy_tag_t rescue_tag_a;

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
  aln_lmgr_detail_t [NumLinks-1:0] lmgr_detail_b;
  aln_tx_to_lmgr_t [NumLinks-1:0] tx_seen_b;
  aln_link_state_e [NumLinks-1:0] state_b;
  aln_link_mask_t up_b;
  aln_rx_cell_t cell_b;
  logic rescue_valid_b;
  aln_cell_t rescue_cell_b;
  aln_copy_tag_t rescue_tag_b;

  // Only link 0 of each link manager is wired
  for (genvar link = 1; link < NumLinks; link++) begin : g_unused
    assign tx_to_lmgr_a[link] = '0;
    assign rx_to_lmgr_a[link] = '0;
    assign tx_to_lmgr_b[link] = '0;
    assign rx_to_lmgr_b[link] = '0;
  end

  // The testbench can fail B's link in a chosen cycle, as the cell age limit
  // of its transmitter would
  always_comb begin
    tx_seen_b = tx_to_lmgr_b;
    tx_seen_b[0].fail_request = tx_to_lmgr_b[0].fail_request || force_fail_b;
  end

  aln_ltx #(
      .LinkIndex(0)
  ) u_a_ltx (
      .clk_i          (clk),
      .rst_ni         (rst_a_n),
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
      .rst_ni        (rst_a_n),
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
      .rst_ni         (rst_a_n),
      .regs_i         (regs_a),
      .tx_i           (tx_to_lmgr_a),
      .tx_o           (lmgr_to_tx_a),
      .rx_i           (rx_to_lmgr_a),
      .rx_o           (lmgr_to_rx_a),
      .link_state_o   (state_a),
      .link_up_o      (up_a),
      .spray_drained_i('1),
      .rescue_valid_o (rescue_valid_a),
      .rescue_ready_i (rescue_ready_a),
      .rescue_cell_o  (rescue_cell_a),
      .rescue_tag_o   (rescue_tag_a),
      .events_o       (lmgr_events_a),
      .detail_o       (lmgr_detail_a)
  );

  aln_ltx #(
      .LinkIndex(0)
  ) u_b_ltx (
      .clk_i          (clk),
      .rst_ni         (rst_b_n),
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
      .rst_ni        (rst_b_n),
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
      .rst_ni         (rst_b_n),
      .regs_i         (regs_b),
      .tx_i           (tx_seen_b),
      .tx_o           (lmgr_to_tx_b),
      .rx_i           (rx_to_lmgr_b),
      .rx_o           (lmgr_to_rx_b),
      .link_state_o   (state_b),
      .link_up_o      (up_b),
      .spray_drained_i('1),
      .rescue_valid_o (rescue_valid_b),
      .rescue_ready_i (rescue_ready_b),
      .rescue_cell_o  (rescue_cell_b),
      .rescue_tag_o   (rescue_tag_b),
      .events_o       (lmgr_events_b),
      .detail_o       (lmgr_detail_b)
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
      .rst_ni           (rst_a_n),
      .strobe_o         (strobe_a),
      .tx_word_i        (tx_word_a),
      .rx_valid_o       (rx_valid_b),
      .rx_word_o        (rx_word_b),
      .corrupt_arm_i    (drive_a.corrupt_arm),
      .corrupt_all_i    (corrupt_all_ab),
      .blackout_i       (blackout_ab),
      .drop_lm_steps_i  (drop_lm_ab),
      .record_i         (record_ab),
      .record_from_i    (WrapRecordFrom),
      .record_count_i   (2),
      .inject_i         (inject_ab),
      .inject_seq_i     (inject_seq_ab),
      .injected_o       (injected_ab),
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
      .rst_ni           (rst_b_n),
      .strobe_o         (strobe_b),
      .tx_word_i        (tx_word_b),
      .rx_valid_o       (rx_valid_a),
      .rx_word_o        (rx_word_a),
      .corrupt_arm_i    (drive_b.corrupt_arm),
      .corrupt_all_i    (1'b0),
      .blackout_i       (1'b0),
      .drop_lm_steps_i  (drop_lm_ba),
      .record_i         (1'b0),
      .record_from_i    ('0),
      .record_count_i   (0),
      .inject_i         (1'b0),
      .inject_seq_i     ('0),
      .injected_o       (injected_ba),
      .cells_seen_o     (cells_seen_ba),
      .cell_crc_errors_o(cell_crc_errors_ba),
      .ctrl_crc_errors_o(ctrl_crc_errors_ba),
      .framing_errors_o (framing_errors_ba),
      .corrupted_o      (corrupted_ba),
      .last_bad_seq_o   (bad_seq_ba)
  );

  // Link-management words as they leave each end
  aln_lm_body_t lm_sent_a;
  aln_lm_body_t lm_sent_b;
  logic lm_valid_a;
  logic lm_valid_b;

  always @(posedge clk) begin
    lm_valid_a <= strobe_a && rst_a_n && tx_word_a[7:0] == UnitLinkMgmt;
    lm_valid_b <= strobe_b && rst_b_n && tx_word_b[7:0] == UnitLinkMgmt;
    lm_sent_a  <= aln_lm_body_t'(tx_word_a[CtrlBodyBits+7:8]);
    lm_sent_b  <= aln_lm_body_t'(tx_word_b[CtrlBodyBits+7:8]);
  end

  // Scoreboards
  direction_model dir_ab = new("A to B", SeedTrafficA);
  direction_model dir_ba = new("B to A", SeedTrafficB);

  string failure = "";

  function automatic void fail(string reason);
    if (failure == "") begin
      failure = reason;
    end
  endfunction

  // A copy names the one link. A rescued cell is read in FAILED, so a cell
  // handed back in UP or RETRAIN is a copy.
  function automatic void check_hand_back(string name, logic taken, aln_copy_tag_t tag,
                                          aln_link_state_e state);
    if (taken && tag.valid && tag.link != '0) begin
      fail($sformatf("%s handed back a copy naming link %0d", name, tag.link));
    end
    if (taken && !tag.valid && state inside {LinkUp, LinkRetrain}) begin
      fail($sformatf("%s handed back a cell in %s without its link", name, state.name()));
    end
  endfunction

  logic traffic_on = 1'b0;
  logic stall_b = 1'b0;
  int unsigned ecc_corrected_a = 0;
  int unsigned nak_received_a = 0;
  int unsigned replay_started_a = 0;
  int unsigned retrain_requests_a = 0;
  int unsigned crc32_errors_b = 0;
  int unsigned duplicates_b = 0;
  int unsigned gaps_b = 0;
  int unsigned overruns_b = 0;
  int unsigned null_cells_b = 0;
  int unsigned malformed_b = 0;
  int unsigned malformed_destination_b = 0;
  int unsigned malformed_other_b = 0;
  int unsigned failures_a = 0;
  int unsigned failures_b = 0;
  int unsigned retrains_a = 0;
  int unsigned retrains_b = 0;
  int unsigned rescued_a = 0;
  int unsigned rescued_b = 0;
  int unsigned error_retrains_a = 0;
  int unsigned peer_retrains_b = 0;
  int unsigned suppressions_a = 0;
  int unsigned suppressions_b = 0;
  int unsigned releases_a = 0;
  int unsigned releases_b = 0;
  int unsigned nak_sent_b = 0;
  int unsigned nak_sent_overrun_b = 0;
  int unsigned nak_received_overrun_a = 0;
  int unsigned up_since_a = 0;
  int unsigned hold_expiries_a = 0;

  // Spray side of one end
  // It writes only to an UP link that is neither full nor under XOFF, like
  // the spray, and checks the sequence the ring will stamp.
  task automatic write_cell(direction_model dir, ref drive_t drive, input aln_tx_status_t status,
                            input logic up, input aln_card_t src, input aln_card_t dst,
                            input aln_link_seq_t next_seq);
    kind_e kind;
    aln_cell_t new_cell;
    int unsigned choice;
    drive.ring_write = '0;
    if (!traffic_on || !up || status.full || status.xoff || dir.written >= cells_per_direction ||
        dir.written >= dir.write_limit) begin
      return;
    end
    if (next_random(dir.random_state) % 4 == 0) begin
      return;
    end
    if (next_seq != dir.next_seq()) begin
      fail($sformatf(
           "%s: ring would stamp %0d, model expects %0d", dir.name, next_seq, dir.next_seq()));
    end
    choice = next_random(dir.random_state) % 40;
    kind = (choice == 0) ? KindMalformed : (choice == 1) ? KindNull :
        (choice < 6) ? KindCredit : KindData;
    new_cell = make_and_write(dir, kind, src, dst);
    drive.ring_write[2].valid = 1'b1;
    drive.ring_write[2].link_select = NumLinks'(1);
    drive.ring_write[2].data = new_cell;
  endtask

  function automatic aln_cell_t make_and_write(direction_model dir, kind_e kind, aln_card_t src,
                                               aln_card_t dst);
    aln_cell_t new_cell;
    new_cell = dir.make_cell(kind, src, dst);
    dir.write(new_cell, kind);
    return new_cell;
  endfunction

  // Stimulus at the falling edge
  initial begin
    drive_a = '{ring_write: '0, cell_pop: 1'b0, corrupt_arm: 1'b0};
    drive_b = '{ring_write: '0, cell_pop: 1'b0, corrupt_arm: 1'b0};
    forever begin
      @(negedge clk);
      cycle++;
      drive_a.corrupt_arm = 1'b0;
      drive_b.corrupt_arm = 1'b0;
      write_cell(dir_ab, drive_a, status_a, up_a[0] && rst_a_n, CardA, CardB,
                 tx_to_lmgr_a[0].next_transmit_seq);
      write_cell(dir_ba, drive_b, status_b, up_b[0] && rst_b_n, CardB, CardA,
                 tx_to_lmgr_b[0].next_transmit_seq);
      rescue_ready_a <= next_random(dir_ab.random_state) % 3 != 0;
      rescue_ready_b <= next_random(dir_ba.random_state) % 3 != 0;
      drive_a.cell_pop = cell_a.valid && next_random(dir_ba.random_state) % 10 < 8;
      drive_b.cell_pop = cell_b.valid && !stall_b && next_random(dir_ab.random_state) % 10 < 7;
    end
  end

  // Checks at the rising edge
  // A fresh bring-up numbers the ring from 0 again, which the models follow.
  initial begin
    forever begin
      @(posedge clk);
      if (drive_b.cell_pop && rst_b_n) dir_ab.deliver(cell_b.data);
      if (drive_a.cell_pop && rst_a_n) dir_ba.deliver(cell_a.data);
      if (rescue_valid_a && rescue_ready_a && rst_a_n) dir_ab.rescue(rescue_cell_a);
      if (rescue_valid_b && rescue_ready_b && rst_b_n) dir_ba.rescue(rescue_cell_b);
      check_hand_back("A", rescue_valid_a && rescue_ready_a && rst_a_n, rescue_tag_a, state_a[0]);
      check_hand_back("B", rescue_valid_b && rescue_ready_b && rst_b_n, rescue_tag_b, state_b[0]);
      if (lmgr_to_tx_a[0].reset_sequence && dir_ab.epoch_written != 0) dir_ab.new_epoch();
      if (lmgr_to_tx_b[0].reset_sequence && dir_ba.epoch_written != 0) dir_ba.new_epoch();
      if (rst_a_n && rst_b_n) begin
        ecc_corrected_a += int'(ltx_events_a.ecc_corrected);
        nak_received_a += int'(ltx_events_a.nak_received);
        replay_started_a += int'(ltx_events_a.replay_started);
        retrain_requests_a += int'(ltx_events_a.replay_rollover);
        crc32_errors_b += int'(lrx_events_b.crc32_error);
        duplicates_b += int'(lrx_events_b.duplicate);
        gaps_b += int'(lrx_events_b.sequence_gap);
        overruns_b += int'(lrx_events_b.overrun);
        null_cells_b += int'(lrx_events_b.null_cell);
        malformed_b += int'(lrx_events_b.malformed);
        malformed_destination_b += int'(lrx_events_b.malformed_destination);
        malformed_other_b += int'(lrx_events_b.malformed_type || lrx_events_b.malformed_length);
        failures_a += int'(lmgr_events_a[0].link_failed);
        failures_b += int'(lmgr_events_b[0].link_failed);
        retrains_a += int'(lmgr_events_a[0].retrain);
        retrains_b += int'(lmgr_events_b[0].retrain);
        rescued_a += int'(rescue_valid_a && rescue_ready_a);
        rescued_b += int'(rescue_valid_b && rescue_ready_b);
        error_retrains_a += int'(lmgr_events_a[0].retrain_error_rate);
        peer_retrains_b += int'(lmgr_events_b[0].retrain_peer);
        suppressions_a += int'(lmgr_events_a[0].damp_suppressed);
        suppressions_b += int'(lmgr_events_b[0].damp_suppressed);
        releases_a += int'(lmgr_events_a[0].damp_released);
        releases_b += int'(lmgr_events_b[0].damp_released);
        nak_sent_b += int'(lrx_events_b.nak_sent);
        nak_sent_overrun_b += int'(lrx_events_b.nak_sent_overrun);
        nak_received_overrun_a += int'(ltx_events_a.nak_received_overrun);
        hold_expiries_a += int'(ltx_events_a.hold_expired);
        if (lmgr_events_a[0].link_up) up_since_a = cycle;
        if (ltx_events_a.cell_sent && rx_to_tx_a.peer_xoff) fail("A started a cell under XOFF");
      end
    end
  end

  // Flips bits of one word of a ring slot at A after the cell was written.
  // The transmitter writes its ring through a register, so the cell reaches
  // the RAM a cycle after the spray write, and a flip made before that would
  // be overwritten. The flip waits until the slot has left the register.
  task automatic flip_ring_bits(int unsigned slot, int unsigned word, int unsigned bits);
    aln_ecc_word_t mask;
    while (u_a_ltx.ring_write_q && 32'(u_a_ltx.ring_write_slot_q) == slot) begin
      @(posedge clk);
      #1;
    end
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

  task automatic wait_written(int unsigned count);
    while (dir_ab.written < count && cycle < WatchdogCycles) @(negedge clk);
  endtask

  task automatic wait_up();
    while (!(up_a[0] && up_b[0]) && cycle < WatchdogCycles && failure == "") @(posedge clk);
  endtask

  // One corrupted word, ECC errors in the ring and a stalled merge
  task automatic run_smoke();
    logic done;
    aln_link_seq_t single_seq;
    aln_link_seq_t double_seq;
    wait_written(60);
    @(negedge clk);
    drive_a.corrupt_arm = 1'b1;

    wait_written(120);
    done = 1'b0;
    while (!done && cycle < WatchdogCycles) begin
      @(posedge clk);
      #1;
      if (drive_a.ring_write[2].valid) begin
        single_seq = tx_to_lmgr_a[0].next_transmit_seq - 1'b1;
        flip_ring_bits(int'(single_seq) % RingSlots, 0, 1);
        done = 1'b1;
      end
    end

    // The next data cell of five words or more loses word 3 beyond repair and
    // turns into a null cell
    wait_written(200);
    done = 1'b0;
    while (!done && cycle < WatchdogCycles) begin
      @(posedge clk);
      #1;
      if (drive_a.ring_write[2].valid && drive_a.ring_write[2].data[0][7:0] == UnitData &&
          drive_a.ring_write[2].data[0][12:8] > 5'd4) begin
        double_seq = tx_to_lmgr_a[0].next_transmit_seq - 1'b1;
        flip_ring_bits(int'(double_seq) % RingSlots, 3, 2);
        dir_ab.nulled(double_seq);
        done = 1'b1;
      end
    end

    wait_written(260);
    stall_b = 1'b1;
    repeat (300) @(negedge clk);
    stall_b = 1'b0;
    drain();

    if (corrupted_ab != 1) fail("the wire corruption was never applied");
    if (nak_received_a == 0) fail("no Nak reached A");
    if (replay_started_a == 0) fail("A never replayed");
    if (crc32_errors_b < 2) fail("B saw fewer than two CRC-32 errors");
    if (ecc_corrected_a == 0) fail("the single-bit ring error was not corrected");
    if (cell_crc_errors_ab == 0 || bad_seq_ab != double_seq) begin
      fail("the cell with the double-bit ring error did not leave with a stomped CRC");
    end
    if (null_cells_b != dir_ab.nulls) begin
      fail($sformatf("B dropped %0d null cells, %0d expected", null_cells_b, dir_ab.nulls));
    end
    if (malformed_b != dir_ab.malformed) begin
      fail($sformatf("B dropped %0d malformed cells, %0d expected", malformed_b, dir_ab.malformed));
    end
    if (malformed_destination_b != dir_ab.malformed || malformed_other_b != 0) begin
      fail("malformed cells counted under the wrong reason");
    end
    if (failures_a + failures_b != 0) fail("a link failed");
  endtask

  // Every cell from A corrupted until A rolls REPLAY_NUM over and retrains.
  // B joins the retrain, and A replays once both ends are UP again.
  task automatic run_retrain();
    wait_written(80);
    corrupt_all_ab = 1'b1;
    while (state_a[0] != LinkRetrain && cycle < WatchdogCycles) @(posedge clk);
    corrupt_all_ab = 1'b0;
    drain();
    if (retrain_requests_a != 1) fail("A did not roll REPLAY_NUM over exactly once");
    if (retrains_a != 1 || retrains_b != 1) begin
      fail($sformatf("retrains %0d at A and %0d at B, one each expected", retrains_a, retrains_b));
    end
    if (failures_a + failures_b != 0) fail("a link failed");
  endtask

  // The wire from A to B goes dark. B loses alignment and fails, A fails on
  // B's fresh training words, both rescue their rings and come up fresh.
  task automatic run_kill();
    wait_written(100);
    blackout_ab = 1'b1;
    repeat (1500) @(posedge clk);
    blackout_ab = 1'b0;
    drain();
    if (failures_a == 0 || failures_b == 0) fail("the dark link did not fail at both ends");
    if (rescued_a == 0) fail("A rescued nothing");
    if (retrains_a + retrains_b != 0) fail("a retrain was started");
  endtask

  // B is reset in mid-traffic. What B held is lost, A fails on B's fresh
  // training words and rescues its unacknowledged cells.
  task automatic run_reset();
    wait_written(100);
    @(negedge clk);
    rst_b_n = 1'b0;
    dir_ab.excuse_pending();
    dir_ba.excuse_pending();
    dir_ba.new_epoch();
    repeat (20) @(negedge clk);
    rst_b_n = 1'b1;
    drain();
    if (failures_a == 0) fail("A did not fail after the reset of B");
    if (rescued_a == 0) fail("A rescued nothing");
  endtask

  // The sequence wraps from 4095 to 0. With NEXT_RCV_SEQ at 52, a copy of
  // cell 2100 is a duplicate just inside the window and a copy of cell 2099
  // is a gap just outside it.
  task automatic run_wrap();
    int unsigned duplicates_before;
    int unsigned gaps_before;
    cells_per_direction = 4400;
    record_ab = 1'b1;
    dir_ab.write_limit = 4096 + 52;
    while (!(dir_ab.written == dir_ab.write_limit &&
             tx_to_lmgr_a[0].acked_seq + 1'b1 == tx_to_lmgr_a[0].next_transmit_seq) &&
           cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (rx_to_lmgr_b[0].next_rcv_seq != 12'd52) fail("B did not stop at NEXT_RCV_SEQ 52");

    duplicates_before = duplicates_b;
    gaps_before = gaps_b;
    @(negedge clk);
    inject_ab = 1'b1;
    inject_seq_ab = 12'd2100;
    @(negedge clk);
    inject_ab = 1'b0;
    repeat (200) @(posedge clk);
    if (duplicates_b != duplicates_before + 1) fail("copy of cell 2100 not taken as a duplicate");
    if (gaps_b != gaps_before) fail("copy of cell 2100 taken as a gap");

    @(negedge clk);
    inject_ab = 1'b1;
    inject_seq_ab = 12'd2099;
    @(negedge clk);
    inject_ab = 1'b0;
    repeat (200) @(posedge clk);
    if (gaps_b != gaps_before + 1) fail("copy of cell 2099 not taken as a gap");
    if (duplicates_b != duplicates_before + 1) fail("copy of cell 2099 taken as a duplicate");
    if (injected_ab != 2) fail("the recorded cells were not injected");

    dir_ab.write_limit = '1;
    drain();
    if (failures_a + failures_b != 0) fail("a link failed");
  endtask

  // A answers the first training attempt of B, which B never hears because
  // the wire from A carries no link-management words yet. The wire from A
  // then goes dark for longer than ALIGN_LOSS, so B gives its attempt up,
  // fails and starts a new one. With hide_train set, A never sees the new
  // attempt's LmTrain words and learns its id only from B's LmTrainAck.
  // Both ends must then come up at once, A without a failure, and each
  // LmConfirm must echo the other end's current attempt.
  logic [7:0] first_id_b;
  logic [7:0] second_id_b;
  logic [7:0] id_a;
  int unsigned rejoin_start;

  task automatic run_rejoin(logic hide_train);
    logic seen_ack;
    logic seen_second;
    logic seen_confirm_a;
    logic seen_confirm_b;

    // A in step 2, B still in step 1
    seen_ack = 1'b0;
    while (!(seen_ack && state_b[0] == LinkHandshake) && cycle < WatchdogCycles) begin
      @(posedge clk);
      if (lm_valid_a && lm_sent_a.step == LmTrainAck) begin
        seen_ack   = 1'b1;
        id_a       = lm_sent_a.id;
        first_id_b = lm_sent_a.echo;
      end
    end
    if (!seen_ack) fail("A never answered the first attempt of B");

    // Outage from A to B
    @(negedge clk);
    blackout_ab = 1'b1;
    if (hide_train) drop_lm_ba[LmTrain] = 1'b1;
    while (!(failures_b != 0 && state_b[0] == LinkAlign) && cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    // Training words of B's FAILED state, which carry the old attempt, can
    // still be in its transmit pipeline
    repeat (16) @(posedge clk);
    seen_second = 1'b0;
    while (!seen_second && cycle < WatchdogCycles) begin
      @(posedge clk);
      if (lm_valid_b) begin
        seen_second = 1'b1;
        second_id_b = lm_sent_b.id;
      end
    end
    repeat (40) @(posedge clk);
    if (failures_a != 0) fail("A failed during the outage, so the case was not reached");
    if (state_a[0] != LinkHandshake) fail("A left the handshake during the outage");
    if (second_id_b == first_id_b) fail("the new attempt of B reused the id of the first");
    @(negedge clk);
    blackout_ab = 1'b0;
    drop_lm_ab = '0;
    rejoin_start = cycle;

    // Both ends come up, each confirming the other's current attempt
    seen_confirm_a = 1'b0;
    seen_confirm_b = 1'b0;
    while (!(up_a[0] && up_b[0] && seen_confirm_a) && cycle < rejoin_start + RejoinCycles) begin
      @(posedge clk);
      if (state_a[0] != LinkHandshake) drop_lm_ba = '0;
      if (lm_valid_a && lm_sent_a.step == LmConfirm && !seen_confirm_a) begin
        seen_confirm_a = 1'b1;
        if (lm_sent_a.echo != second_id_b) begin
          fail($sformatf(
               "A confirmed attempt %0d of B, the current one is %0d", lm_sent_a.echo, second_id_b
               ));
        end
      end
      if (lm_valid_b && lm_sent_b.step == LmConfirm && !seen_confirm_b) begin
        seen_confirm_b = 1'b1;
        if (lm_sent_b.echo != id_a) begin
          fail($sformatf(
               "B confirmed attempt %0d of A, the current one is %0d", lm_sent_b.echo, id_a));
        end
      end
    end
    if (!(up_a[0] && up_b[0])) begin
      fail($sformatf(
           "not both up %0d cycles after the outage, failures %0d at A and %0d at B",
           RejoinCycles,
           failures_a,
           failures_b
           ));
    end
    $display("link_%s: attempts %0d and %0d of B, %0d of A, both up %0d cycles after the outage",
             scenario, first_id_b, second_id_b, id_a, cycle - rejoin_start);
  endtask

  task automatic check_rejoin();
    if (failure == "") drain();
    if (failures_a != 0 || failures_b != 1) begin
      fail($sformatf("failures %0d at A and %0d at B, none and one expected", failures_a, failures_b
           ));
    end
    if (retrains_a + retrains_b != 0) fail("a retrain was started");
  endtask

  damp_model damp_a = new("A");
  damp_model damp_b = new("B");
  string damp_error = "";

  // The FAIL detail of a counted failure carries the penalty after it
  function automatic void check_failure_penalty(string name, damp_model model,
                                                aln_lmgr_detail_t detail);
    if (int'(detail.failure.penalty) != model.level && damp_error == "") begin
      damp_error = $sformatf("%s: failure detail penalty %0d, model %0d", name,
                             detail.failure.penalty, model.level);
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (rst_a_n) begin
        damp_a.cycle_edge(regs_a, lmgr_events_a[0].link_failed && regs_a.link_enable[0],
                          lmgr_events_a[0].damp_suppressed, lmgr_events_a[0].damp_released,
                          damp_error);
        if (lmgr_events_a[0].link_failed && regs_a.link_enable[0]) begin
          check_failure_penalty("A", damp_a, lmgr_detail_a[0]);
        end
        if (damp_a.suppressed && state_a[0] inside {LinkAlign, LinkHandshake, LinkUp, LinkRetrain})
          fail("A trains while suppressed");
      end
      if (rst_b_n) begin
        damp_b.cycle_edge(regs_b, lmgr_events_b[0].link_failed && regs_b.link_enable[0],
                          lmgr_events_b[0].damp_suppressed, lmgr_events_b[0].damp_released,
                          damp_error);
        if (lmgr_events_b[0].link_failed && regs_b.link_enable[0]) begin
          check_failure_penalty("B", damp_b, lmgr_detail_b[0]);
        end
        if (damp_b.suppressed && state_b[0] inside {LinkAlign, LinkHandshake, LinkUp, LinkRetrain})
          fail("B trains while suppressed");
      end
    end
  end

  // The wire from A to B goes dark again and again until the penalty of B
  // reaches the suppress level. Both ends stay in DOWN until the penalty has
  // decayed below the reuse level and then come up and deliver everything.
  task automatic run_damp();
    int unsigned outages = 0;
    int unsigned suppressed_at;
    wait_written(100);
    while (suppressions_b == 0 && outages < 4 && cycle < WatchdogCycles) begin
      @(negedge clk);
      blackout_ab = 1'b1;
      while (state_b[0] != LinkFailed && cycle < WatchdogCycles) @(posedge clk);
      repeat (200) @(negedge clk);
      blackout_ab = 1'b0;
      outages++;
      while (!(up_a[0] && up_b[0]) && suppressions_b == 0 && cycle < WatchdogCycles) begin
        @(posedge clk);
      end
    end
    if (suppressions_b == 0) fail("B was never suppressed");
    suppressed_at = cycle;
    while (releases_b == 0 && cycle < WatchdogCycles) @(posedge clk);
    $display("link_damp: %0d outages, B suppressed for %0d cycles", outages, cycle - suppressed_at);
    if (cycle - suppressed_at < 4 * int'(regs_b.damp_decay_cycles)) begin
      fail("B was released too early");
    end
    drain();
    if (suppressions_a != releases_a || suppressions_b != releases_b) begin
      fail("a suppression was never released");
    end
    if (damp_error != "") fail(damp_error);
  endtask

  // B fails in a cycle chosen around the shared decay steps: one cycle
  // before a step, in the step and one cycle after it. Each failure's detail
  // and every suppression and release are checked against the penalty model.
  task automatic run_damp_step();
    int offsets[3] = '{-1, 0, 1};
    int unsigned period;
    int unsigned target;
    int unsigned on_step = 0;
    period = int'(regs_b.damp_decay_cycles);
    for (int round = 0; round < 3; round++) begin
      int unsigned failures_before;
      wait_up();
      repeat (200) @(negedge clk);
      target = (period - 1 + period + offsets[round]) % period;
      while (damp_b.count != target && cycle < WatchdogCycles) @(negedge clk);
      if (offsets[round] == 0 && damp_b.level >= 16) on_step++;
      failures_before = failures_b;
      force_fail_b = 1'b1;
      @(negedge clk);
      force_fail_b = 1'b0;
      while (failures_b == failures_before && cycle < WatchdogCycles) @(negedge clk);
      $display("link_damp_step: failure %0d of B at offset %0d, penalty %0d", round + 1,
               offsets[round], damp_b.level);
    end
    drain();
    if (failures_b != 3) fail($sformatf("B failed %0d times, 3 expected", failures_b));
    if (on_step == 0) fail("no failure met a decay step with a penalty to decay");
    if (suppressions_b == 0) fail("B was never suppressed");
    if (suppressions_a != releases_a || suppressions_b != releases_b) begin
      fail("a suppression was never released");
    end
    if (damp_error != "") fail(damp_error);
  endtask

  // B fails four times. LINK_ENABLE of B is cleared for one cycle, the cycle
  // its second failure is reported, and the cycle after its fourth, when the
  // penalty has just been added and the suppression would be decided. Either
  // clear must leave the penalty at 0 with no suppression, where the failure
  // alone would have suppressed B.
  task automatic run_damp_enable();
    int clear_after[4] = '{-1, 1, -1, 2};
    for (int round = 0; round < 4; round++) begin
      int unsigned failures_before;
      wait_up();
      repeat (200) @(negedge clk);
      failures_before = failures_b;
      force_fail_b = 1'b1;
      @(negedge clk);
      force_fail_b = 1'b0;
      if (clear_after[round] > 0) begin
        repeat (clear_after[round] - 1) @(negedge clk);
        regs_b.link_enable[0] = 1'b0;
        @(negedge clk);
        regs_b.link_enable[0] = 1'b1;
      end
      while (failures_b == failures_before && cycle < WatchdogCycles) @(negedge clk);
      $display("link_damp_enable: failure %0d of B, penalty %0d", round + 1, damp_b.level);
    end
    drain();
    if (failures_b != 4) fail($sformatf("B failed %0d times, 4 expected", failures_b));
    if (suppressions_b != 0) fail("B was suppressed although LINK_ENABLE was cleared");
    if (damp_error != "") fail(damp_error);
  endtask

  // Bad cells from A to B make B send error Naks. Three in one window of A
  // leave the link alone, four in one window make A retrain, and B joins.
  task automatic corrupt_cells(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      @(negedge clk);
      drive_a.corrupt_arm = 1'b1;
      repeat (150) @(negedge clk);
    end
  endtask

  task automatic wait_window_start();
    while ((cycle - up_since_a) % int'(regs_a.err_window) != 20 && cycle < WatchdogCycles) begin
      @(negedge clk);
    end
  endtask

  task automatic run_error_rate();
    wait_written(60);
    wait_window_start();
    corrupt_cells(3);
    repeat (int'(regs_a.err_window)) @(negedge clk);
    if (error_retrains_a != 0) fail("three errors in a window started a retrain");
    wait_window_start();
    corrupt_cells(4);
    repeat (500) @(negedge clk);
    if (error_retrains_a != 1) fail("four errors in a window did not start one retrain");
    if (peer_retrains_b != 1) fail("B did not join the retrain");
    drain();
    if (retrain_requests_a != 0) fail("A rolled REPLAY_NUM over");
    if (failures_a + failures_b != 0) fail("a link failed");
  endtask

  // The merge behind B stops for longer than the age limit of a cell in the
  // ring (8 x REPLAY_TIMEOUT). A fails the link without a retrain, rescues its
  // ring, and both ends come up fresh.
  task automatic run_hold();
    wait_written(150);
    stall_b = 1'b1;
    while (!rx_to_tx_a.peer_xoff && cycle < WatchdogCycles) @(posedge clk);
    while (failures_a == 0 && cycle < WatchdogCycles) @(posedge clk);
    stall_b = 1'b0;
    drain();
    if (hold_expiries_a != 1) fail("A did not fail on the age of its oldest cell");
    if (rescued_a == 0) fail("A rescued nothing");
    if (retrains_a + retrains_b != 0) fail("a retrain was started");
  endtask

  // The merge behind B stops for far longer than four replay timeouts. A
  // must hold new and replayed cells alike and neither replay by timer nor
  // retrain. B's receive FIFO covers the XOFF round trip, so nothing overruns
  // and no Nak is sent.
  task automatic run_xoff();
    int unsigned replays_before;
    int unsigned overrun_naks_before;
    wait_written(150);
    stall_b = 1'b1;
    while (!rx_to_tx_a.peer_xoff && cycle < WatchdogCycles) @(posedge clk);
    replays_before = replay_started_a;
    overrun_naks_before = nak_received_overrun_a;
    repeat (6 * int'(regs_a.replay_timeout)) @(negedge clk);
    if (!rx_to_tx_a.peer_xoff) fail("XOFF did not last while the merge was stopped");
    if (replay_started_a - replays_before > nak_received_overrun_a - overrun_naks_before) begin
      fail("A replayed on its timer while held off");
    end
    stall_b = 1'b0;
    drain();
    if (overruns_b != 0) fail($sformatf("%0d overruns at B under XOFF", overruns_b));
    if (nak_sent_b != 0) fail($sformatf("B sent %0d Naks on a clean link", nak_sent_b));
    if (retrains_a + retrains_b != 0) fail("a retrain was started");
    if (failures_a + failures_b != 0) fail("a link failed");
  endtask

  // Wait until every cell is settled and both rings are empty
  task automatic drain();
    while ((dir_ab.written < cells_per_direction || dir_ba.written < cells_per_direction ||
            dir_ab.outstanding() != 0 || dir_ba.outstanding() != 0 || !(up_a[0] && up_b[0]) ||
            tx_to_lmgr_a[0].acked_seq + 1'b1 != tx_to_lmgr_a[0].next_transmit_seq ||
            tx_to_lmgr_b[0].acked_seq + 1'b1 != tx_to_lmgr_b[0].next_transmit_seq) &&
           cycle < WatchdogCycles) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (cycle >= WatchdogCycles) begin
      dir_ab.dump(5);
      dir_ba.dump(5);
      if (dir_ab.failure != "") fail(dir_ab.failure);
      if (dir_ba.failure != "") fail(dir_ba.failure);
      fail($sformatf(
           "watchdog: %0d and %0d cells outstanding, rings %0d..%0d and %0d..%0d",
           dir_ab.outstanding(),
           dir_ba.outstanding(),
           tx_to_lmgr_a[0].acked_seq,
           tx_to_lmgr_a[0].next_transmit_seq,
           tx_to_lmgr_b[0].acked_seq,
           tx_to_lmgr_b[0].next_transmit_seq
           ));
    end
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "smoke";
    end
    regs_a = default_regs(CardA);
    regs_b = default_regs(CardB);
    // Every cell from A is bad in this case, which would reach the error
    // threshold of B long before the fourth replay of A
    if (scenario == "retrain") begin
      regs_b.err_threshold = 16'd0;
    end
    if (scenario == "damp") begin
      regs_a.damp_decay_cycles = 16'd128;
      regs_b.damp_decay_cycles = 16'd128;
    end
    // Suppression at 1,800, so a second failure within a step of the first
    // suppresses B, and no penalty at A, which fails with B every time
    if (scenario == "damp_enable") begin
      regs_b.damp_suppress = 16'd1800;
      regs_a.damp_penalty  = 16'd0;
    end
    if (scenario == "damp_step") begin
      regs_a.damp_decay_cycles = 16'd256;
      regs_b.damp_decay_cycles = 16'd256;
    end
    if (scenario == "error_rate") begin
      regs_a.err_window = 24'd4000;
      regs_a.err_threshold = 16'd4;
      regs_b.err_threshold = 16'd0;
      cells_per_direction = 3000;
    end
    if (scenario == "xoff" || scenario == "hold") begin
      cells_per_direction = 600;
    end
    if (scenario == "rejoin" || scenario == "rejoin_ack") begin
      drop_lm_ab = '1;
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;

    if (scenario == "rejoin" || scenario == "rejoin_ack") begin
      run_rejoin(scenario == "rejoin_ack");
    end
    wait_up();
    if (!(up_a[0] && up_b[0])) begin
      fail("links did not come up");
    end
    $display("link_%s: both ends up at cycle %0d", scenario, cycle);
    traffic_on = 1'b1;

    unique case (scenario)
      "smoke": run_smoke();
      "retrain": run_retrain();
      "kill": run_kill();
      "reset": run_reset();
      "wrap": run_wrap();
      "damp": run_damp();
      "damp_step": run_damp_step();
      "damp_enable": run_damp_enable();
      "error_rate": run_error_rate();
      "xoff": run_xoff();
      "hold": run_hold();
      "rejoin", "rejoin_ack": check_rejoin();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    // Common verdict
    // Only a reset cuts a cell on the wire short, a failing link finishes it
    if (cell_crc_errors_ba != 0 && scenario != "reset") begin
      fail("B sent a cell with a bad CRC-32");
    end
    if (ctrl_crc_errors_ab != 0 || ctrl_crc_errors_ba != 0) fail("control word with bad CRC-16");
    if (framing_errors_ab != 0 || framing_errors_ba != 0) fail("a transmitter broke framing");
    if (!(up_a[0] && up_b[0])) fail("link not up at the end");
    if (dir_ab.failure != "") fail(dir_ab.failure);
    if (dir_ba.failure != "") fail(dir_ba.failure);

    $display("link_%s: delivered %0d and %0d, rescued %0d and %0d, Naks %0d, replays %0d",
             scenario, dir_ab.delivered, dir_ba.delivered, dir_ab.rescued, dir_ba.rescued,
             nak_received_a, replay_started_a);
    $display("link_%s: failures %0d and %0d, retrains %0d and %0d, overruns at B %0d", scenario,
             failures_a, failures_b, retrains_a, retrains_b, overruns_b);
    if (failure == "") begin
      $display("PASS link_%s", scenario);
      $finish;
    end else begin
      $display("FAIL link_%s: %s", scenario, failure);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #(10 * (WatchdogCycles + 20000));
    $display("FAIL link_%s: hard watchdog", scenario);
    $fatal(1);
  end

endmodule
