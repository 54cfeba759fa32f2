// Sender retry rules, cycle by cycle against a reference model
// The testbench reads only the outputs it compares
/* verilator lint_off UNUSEDSIGNAL */
module tb_link_retry;
  import aln_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned Slots = 64;
  localparam int unsigned SeedRetry = 32'h5EED_7E01;
  localparam logic [15:0] ReplayTimeout = 16'd40;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned random_state = SeedRetry;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Stimulus
  logic reset_sequence = 1'b0;
  logic running = 1'b1;
  logic peer_xoff = 1'b0;
  logic write = 1'b0;
  logic [LenWordsBits-1:0] write_len = 5'd4;
  logic start = 1'b0;
  aln_seq_msg_t peer_ack = '0;
  aln_seq_msg_t peer_nak = '0;
  logic replay_request = 1'b0;

  // Design outputs
  aln_link_seq_t send_seq;
  logic [LenWordsBits-1:0] send_len;
  logic replay_ready;
  logic new_ready;
  logic replay_align;
  logic retrain_request;
  aln_link_seq_t acked_seq;
  aln_link_seq_t next_transmit_seq;
  logic [LenWordsBits-1:0] rescue_len;
  logic full;
  logic [15:0] queued_bytes;
  logic ack_out_of_range;
  logic nak_received;
  logic replay_started;
  logic retrain_event;

  aln_ltx_retry #(
      .Slots(Slots)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .replay_timeout_i   (ReplayTimeout),
      .reset_sequence_i   (reset_sequence),
      .running_i          (running),
      .peer_xoff_i        (peer_xoff),
      .write_i            (write),
      .write_len_i        (write_len),
      .start_i            (start),
      .send_seq_o         (send_seq),
      .send_len_o         (send_len),
      .replay_ready_o     (replay_ready),
      .new_ready_o        (new_ready),
      .replay_align_o     (replay_align),
      .peer_ack_i         (peer_ack),
      .peer_nak_i         (peer_nak),
      .replay_request_i   (replay_request),
      .retrain_request_o  (retrain_request),
      .acked_seq_o        (acked_seq),
      .next_transmit_seq_o(next_transmit_seq),
      .rescue_seq_i       ('0),
      .rescue_len_o       (rescue_len),
      .full_o             (full),
      .queued_bytes_o     (queued_bytes),
      .ack_out_of_range_o (ack_out_of_range),
      .nak_received_o     (nak_received),
      .replay_started_o   (replay_started),
      .retrain_event_o    (retrain_event)
  );

  // Reference model, written from the sender rules of the specification
  // Sequences are kept as plain counters and compared modulo 4096.
  int unsigned m_nts;
  int unsigned m_ackd;
  int unsigned m_sent;
  int unsigned m_ptr;
  int unsigned m_replay_num;
  logic m_hold;
  logic m_timer_run;
  int unsigned m_timer;
  int unsigned m_queued;
  int unsigned m_lengths[Slots];
  logic m_replay_started;
  logic m_rollover;
  logic m_out_of_range;

  function automatic void model_reset();
    m_nts = 4096;
    m_ackd = 4095;
    m_sent = 4096;
    m_ptr = 4096;
    m_replay_num = 0;
    m_hold = 1'b0;
    m_timer_run = 1'b0;
    m_timer = 0;
    m_queued = 0;
  endfunction

  // Position of a received sequence relative to ACKD_SEQ, in 0 .. 4095
  function automatic int unsigned ahead_of_ackd(aln_link_seq_t seq);
    return (int'(seq) - int'(m_ackd % 4096) + 4096) % 4096;
  endfunction

  function automatic void model_cycle();
    int unsigned sent_before;
    logic progress;
    logic expired;
    logic replay;
    m_replay_started = 1'b0;
    m_rollover = 1'b0;
    m_out_of_range = 1'b0;
    if (reset_sequence) begin
      model_reset();
      return;
    end
    sent_before = m_sent;

    // A cell leaves
    if (start) begin
      if (m_ptr == m_sent) begin
        m_queued -= 16 * m_lengths[m_ptr%Slots];
        m_sent++;
      end
      m_ptr++;
    end

    // A cell is written
    if (write) begin
      m_lengths[m_nts%Slots] = int'(write_len);
      m_queued += 16 * int'(write_len);
      m_nts++;
    end

    // Ack or Nak, inside ACKD_SEQ .. highest sent as it was before this cycle
    progress = 1'b0;
    replay   = 1'b0;
    if (peer_ack.valid || peer_nak.valid) begin
      int unsigned ahead;
      ahead = ahead_of_ackd(peer_nak.valid ? peer_nak.seq : peer_ack.seq);
      if (ahead > sent_before - m_ackd - 1) begin
        m_out_of_range = 1'b1;
      end else begin
        if (ahead != 0) begin
          progress = 1'b1;
          m_ackd += ahead;
          m_replay_num = 0;
          if (m_ptr <= m_ackd) m_ptr = m_ackd + 1;
        end
        if (peer_nak.valid && sent_before > m_ackd + 1) replay = 1'b1;
      end
    end

    // Timer expiry loses against an Ack that makes progress
    expired = running && !peer_xoff && m_timer_run && m_timer >= int'(ReplayTimeout) && !progress;
    if (expired) replay = 1'b1;

    // Replay, rollover, or the replay after a retrain
    if (replay_request) begin
      m_ptr = m_ackd + 1;
      m_hold = 1'b0;
      m_replay_started = 1'b1;
    end else if (replay && !m_hold) begin
      if (m_replay_num == 3) begin
        m_replay_num = 0;
        m_hold = 1'b1;
        m_rollover = 1'b1;
      end else begin
        m_replay_num++;
        m_ptr = m_ackd + 1;
        m_replay_started = 1'b1;
      end
    end

    // REPLAY_TIMER
    if (m_hold || replay_request) begin
      m_timer_run = 1'b0;
      m_timer = 0;
    end else if (m_replay_started || progress) begin
      m_timer_run = m_sent > m_ackd + 1;
      m_timer = 0;
    end else if (start && !m_timer_run) begin
      m_timer_run = 1'b1;
      m_timer = 0;
    end else if (m_timer_run && running && !peer_xoff) begin
      m_timer++;
    end
  endfunction

  // Stimulus at the falling edge, checks at the rising edge
  string failure = "";
  int unsigned replays = 0;
  int unsigned rollovers = 0;
  int unsigned out_of_range = 0;
  int unsigned progress_naks_at_three = 0;
  int unsigned naks_at_request = 0;

  function automatic void check(string what, int unsigned got, int unsigned want);
    if (got != want && failure == "") begin
      $display("model: nts %0d ackd %0d sent %0d ptr %0d num %0d hold %0d timer %0d/%0d",
               m_nts % 4096, m_ackd % 4096, m_sent % 4096, m_ptr % 4096, m_replay_num, m_hold,
               m_timer_run, m_timer);
      $display("inputs: start %0d write %0d ack %0d/%0d nak %0d/%0d request %0d running %0d",
               start, write, peer_ack.valid, peer_ack.seq, peer_nak.valid, peer_nak.seq,
               replay_request, running);
      $display("design: timer %0d/%0d num %0d", u_dut.timer_run_q, u_dut.timer_q,
               u_dut.replay_num_q);
      failure = $sformatf("cycle %0d: %s is %0d, model says %0d", cycle, what, got, want);
    end
  endfunction

  task automatic drive();
    int unsigned choice;
    int unsigned outstanding;
    reset_sequence = next_random() % 5000 == 0;
    running = next_random() % 50 != 0;
    // XOFF comes in stretches of a few hundred cycles
    if (next_random() % (peer_xoff ? 300 : 3000) == 0) peer_xoff = !peer_xoff;
    outstanding = m_nts - m_ackd - 1;
    write = outstanding < Slots && next_random() % 3 == 0;
    write_len = 5'(4 + next_random() % 13);
    start = running && !m_hold && !peer_xoff && (m_ptr != m_sent || (m_ptr != m_nts)) && next_random() % 4 == 0;
    peer_ack = '0;
    peer_nak = '0;
    // Every other stretch of 3000 cycles the peer hardly answers, so the
    // timer replays pile up into rollovers
    choice = next_random() % ((cycle / 3000) % 2 == 1 ? 2000 : 100);
    if (choice < 12) begin
      // Mostly inside the sent range, sometimes just outside it
      aln_link_seq_t seq;
      seq = aln_link_seq_t'(m_ackd + next_random() % (m_sent - m_ackd + 2));
      if (next_random() % 10 == 0) seq = aln_link_seq_t'(m_ackd + 2000);
      if (choice < 3) begin
        peer_nak.valid = 1'b1;
        peer_nak.seq   = seq;
      end else begin
        peer_ack.valid = 1'b1;
        peer_ack.seq   = seq;
      end
    end
    // Retrains that did not come from a rollover end with a replay request
    // too, and some of them meet a Nak at REPLAY_NUM 3
    if (m_hold) begin
      replay_request = next_random() % 30 == 0;
    end else begin
      replay_request = next_random() % 500 == 0 ||
          (peer_nak.valid && m_replay_num == 3 && next_random() % 4 == 0);
    end
  endtask

  initial begin
    model_reset();
    for (int slot = 0; slot < Slots; slot++) m_lengths[slot] = MinCellWords;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < Cycles && failure == "") begin
      @(negedge clk);
      cycle++;
      drive();
      if (peer_nak.valid && m_replay_num == 3 && ahead_of_ackd(
              peer_nak.seq
          ) != 0 && ahead_of_ackd(
              peer_nak.seq
          ) <= m_sent - m_ackd - 1) begin
        progress_naks_at_three++;
      end
      if (replay_request && peer_nak.valid && m_replay_num == 3) naks_at_request++;
      // Same-cycle outputs
      #1;
      check("replay start", int'(replay_align), int'(m_replay_started_next()));
      @(posedge clk);
      model_cycle();
      replays += int'(m_replay_started);
      rollovers += int'(m_rollover);
      out_of_range += int'(m_out_of_range);
      #1;
      check("send sequence", int'(send_seq), m_ptr % 4096);
      check("ACKD_SEQ", int'(acked_seq), m_ackd % 4096);
      check("NEXT_TRANSMIT_SEQ", int'(next_transmit_seq), m_nts % 4096);
      check("retrain request", int'(retrain_request), int'(m_hold));
      check("queued bytes", int'(queued_bytes), m_queued);
      check("full", int'(full), int'(Slots - (m_nts - m_ackd - 1) < 4));
      check("replay ready", int'(replay_ready), int'(!m_hold && m_ptr != m_sent));
      check("new ready", int'(new_ready), int'(!m_hold && m_ptr == m_sent && m_sent != m_nts));
      if (replay_ready || new_ready) check("send length", int'(send_len), m_lengths[m_ptr%Slots]);
    end

    if (failure == "" && (replays < 100 || rollovers < 10 || out_of_range < 10 ||
                          progress_naks_at_three == 0 || naks_at_request == 0)) begin
      failure = $sformatf(
          "too few corner cases: %0d replays, %0d rollovers, %0d out of range, %0d Naks at a request",
          replays,
          rollovers,
          out_of_range,
          naks_at_request
      );
    end
    $display(
        "link_retry: %0d cycles, %0d replays, %0d rollovers, %0d answers out of range, %0d Naks at a replay request",
        cycle, replays, rollovers, out_of_range, naks_at_request);
    if (failure == "") begin
      $display("PASS link_retry");
      $finish;
    end else begin
      $display("FAIL link_retry: %s", failure);
      $fatal(1);
    end
  end

  // Replay start is a same-cycle output, so the model is run on a copy
  function automatic logic m_replay_started_next();
    int unsigned save_nts = m_nts;
    int unsigned save_ackd = m_ackd;
    int unsigned save_sent = m_sent;
    int unsigned save_ptr = m_ptr;
    int unsigned save_replay_num = m_replay_num;
    logic save_hold = m_hold;
    logic save_timer_run = m_timer_run;
    int unsigned save_timer = m_timer;
    int unsigned save_queued = m_queued;
    int unsigned save_lengths[Slots] = m_lengths;
    logic result;
    model_cycle();
    result = m_replay_started;
    m_nts = save_nts;
    m_ackd = save_ackd;
    m_sent = save_sent;
    m_ptr = save_ptr;
    m_replay_num = save_replay_num;
    m_hold = save_hold;
    m_timer_run = save_timer_run;
    m_timer = save_timer;
    m_queued = save_queued;
    m_lengths = save_lengths;
    return result;
  endfunction

  initial begin
    #(10 * (Cycles + 1000));
    $display("FAIL link_retry: hard watchdog");
    $fatal(1);
  end

endmodule
