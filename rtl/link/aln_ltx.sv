// Link transmitter: replay ring, sequence numbering, Ack/Nak handling and
// transmit priority of one fabric link.
// A cell from the spray is stamped with NEXT_TRANSMIT_SEQ and written whole
// into the ring, then leaves one word per PCS strobe with its CRC-32 appended.
// It stays in the ring until the peer acknowledges it, and Naks and replay
// timeouts send it again from the ring.
module aln_ltx
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    parameter int unsigned LinkIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // Each unit reads only its own fields of the register struct
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input aln_ring_write_t [SprayLanes-1:0] ring_write_i,
    input logic pcs_tx_strobe_i,
    output aln_word_t pcs_tx_word_o,
    input aln_rx_to_tx_t rx_to_tx_i,
    output aln_tx_to_rx_t tx_to_rx_o,
    input aln_lmgr_to_tx_t lmgr_i,
    output aln_tx_to_lmgr_t lmgr_o,
    output aln_tx_status_t status_o,
    output aln_ltx_events_t events_o,
    output aln_ltx_detail_t detail_o
);

  localparam int unsigned Slots = Cfg.ring_slots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned WordIndexBits = $clog2(CellWords);
  localparam logic [15:0] UnsentLimit = 16'(CellWords * WordBits / 8);


  logic [SprayLanes-1:0] lane_hits;
  logic spray_write;
  aln_cell_t spray_cell;
  aln_cell_t stamped_cell;
  aln_cell_hdr_t stamped_header;

  logic ring_write;
  logic [SlotBits-1:0] ring_write_slot;
  aln_cell_t ring_write_cell;

  logic read_en;
  logic [SlotBits-1:0] read_slot;
  logic [WordIndexBits-1:0] read_word;
  aln_word_t read_data;
  logic read_single_err;
  logic read_double_err;
  logic [EccBits-1:0] read_syndrome;
  logic rescue_single_err;
  logic rescue_double_err;
  logic [WordIndexBits-1:0] rescue_error_word;
  logic [EccBits-1:0] rescue_syndrome;
  logic rescue_valid_q;
  logic [SlotBits-1:0] rescue_slot_q;
  logic [LenWordsBits-1:0] rescue_len;
  logic rescue_corrected_q;
  logic replay_started_q;
  logic replay_rollover_q;
  logic [SlotBits-1:0] rescue_ecc_slot_q;
  logic [WordIndexBits-1:0] rescue_ecc_word_q;
  logic [EccBits-1:0] rescue_ecc_syndrome_q;

  aln_link_seq_t nts;
  aln_link_seq_t ackd;
  aln_link_seq_t send_seq;
  logic [LenWordsBits-1:0] send_len;
  logic replay_ready;
  logic new_ready;
  logic replay_align;
  logic start;
  logic full;
  logic [15:0] queued_bytes;
  logic ack_out_of_range;
  logic nak_received;
  logic replay_started;
  logic retrain_event;

  logic busy;
  logic [SlotBits-1:0] busy_slot;
  logic rewrite_request;
  aln_link_seq_t rewrite_request_seq;
  logic [LenWordsBits-1:0] rewrite_request_len;
  logic rewrite_pending_q;
  aln_link_seq_t rewrite_seq_q;
  logic [LenWordsBits-1:0] rewrite_len_q;
  logic rewrite_owned;
  logic rewrite_now;
  aln_cell_t null_cell;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  logic [SlotBits-1:0] ecc_slot;
  logic [WordIndexBits-1:0] ecc_word;
  logic [EccBits-1:0] ecc_syndrome;
  logic data_lane_write;
  logic inject_armed_q;
  aln_ecc_word_t inject_mask;
  aln_ecc_word_t inject_mask_q;
  logic [7:0] inject_bit0_q;
  logic [7:0] inject_bit1_q;
  logic inject_double_q;
  logic inject_now;
  logic cell_sent;
  logic word_sent;
  logic hold_expired;
  logic cell_hold;

  // Spray lanes
  // At most one lane selects this link in a cycle, so the lanes are ORed.
  always_comb begin
    spray_cell = '0;
    for (int lane = 0; lane < SprayLanes; lane++) begin
      lane_hits[lane] = ring_write_i[lane].valid && ring_write_i[lane].link_select[LinkIndex];
      if (lane_hits[lane]) begin
        spray_cell = spray_cell | ring_write_i[lane].data;
      end
    end
  end

  assign spray_write = |lane_hits;
  assign data_lane_write = |lane_hits[SprayLanes-2:0];

  // Sequence stamp
  always_comb begin
    stamped_cell = spray_cell;
    stamped_header = aln_cell_hdr_t'(spray_cell[0][HeaderBits-1:0]);
    stamped_header.link_seq = nts;
    stamped_cell[0][HeaderBits-1:0] = stamped_header;
  end

  // Null cell for a slot with an uncorrectable word
  always_comb begin
    aln_cell_hdr_t header;
    header = '0;
    header.unit = UnitNull;
    header.len_words = rewrite_len_q;
    header.link_seq = rewrite_seq_q;
    header.src_card = regs_i.card_id;
    null_cell = '0;
    null_cell[0][HeaderBits-1:0] = header;
  end

  // The rewrite waits for a cycle without a spray write and while the slot
  // is not being read, so no cell leaves half old and half null. It is
  // dropped once the cell is acknowledged, because the slot may be reused.
  assign rewrite_owned = rewrite_seq_q - ackd - 1'b1 < nts - ackd - 1'b1;
  assign rewrite_now = rewrite_pending_q && rewrite_owned && !spray_write &&
      !(busy && busy_slot == rewrite_seq_q[SlotBits-1:0]) && !lmgr_i.reset_sequence;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_pending_q <= 1'b0;
      rewrite_seq_q     <= '0;
      rewrite_len_q     <= LenWordsBits'(MinCellWords);
    end else if (lmgr_i.reset_sequence) begin
      rewrite_pending_q <= 1'b0;
    end else if (rewrite_pending_q) begin
      rewrite_pending_q <= !(rewrite_now || !rewrite_owned);
    end else if (rewrite_request) begin
      rewrite_pending_q <= 1'b1;
      rewrite_seq_q     <= rewrite_request_seq;
      rewrite_len_q     <= rewrite_request_len;
    end
  end

  // Error injection
  // The mask is decoded from the register fields two cycles ahead of the
  // RAM write, one cycle ahead of the spray write that takes it, because the
  // fields stay fixed while an injection is armed. Only new data cells from
  // the two data lanes take it, never control, rescued or null cells.
  always_comb begin
    for (int position = 0; position < EccWordBits; position++) begin
      inject_mask[position] = 32'(inject_bit0_q) == position ||
          (inject_double_q && 32'(inject_bit1_q) == position);
    end
  end

  assign inject_now = inject_armed_q && data_lane_write && !lmgr_i.reset_sequence &&
      spray_cell[0][7:0] == UnitData;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q  <= 1'b0;
      inject_mask_q   <= '0;
      inject_bit0_q   <= '0;
      inject_bit1_q   <= '0;
      inject_double_q <= 1'b0;
    end else begin
      inject_bit0_q   <= regs_i.ecc_inject.bit0;
      inject_bit1_q   <= regs_i.ecc_inject.bit1;
      inject_double_q <= regs_i.ecc_inject.double_bit;
      inject_mask_q   <= inject_mask;
      if (regs_i.ecc_inject.arm_ring) begin
        inject_armed_q <= 32'(regs_i.ecc_inject.link) == LinkIndex;
      end else if (inject_now) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  // Ring
  assign ring_write = (spray_write && !lmgr_i.reset_sequence) || rewrite_now;
  assign ring_write_slot = spray_write ? nts[SlotBits-1:0] : rewrite_seq_q[SlotBits-1:0];
  assign ring_write_cell = spray_write ? stamped_cell : null_cell;

  // Ring write stage
  // The write reaches the word RAMs through a register, because the lane hit
  // of the spray write and the stamped cell fan out to every word RAM. The
  // sequence counters, the lengths and the stamps still move in the cycle of
  // the spray write, so a cell can start while its slot is still in this
  // register. The ring forwards the register to a transmit read of that slot
  // (see aln_ltx_ring), so every transmit read returns what it returned with
  // the write unregistered. Rescue and copy reads are not forwarded: they
  // never read a slot whose write is still here (rescue_after_write).
  logic ring_write_q;
  logic [SlotBits-1:0] ring_write_slot_q;
  aln_cell_t ring_write_cell_q;
  logic flip_q;
  logic [WordIndexBits-1:0] flip_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_write_q      <= 1'b0;
      ring_write_slot_q <= '0;
      flip_q            <= 1'b0;
    end else begin
      ring_write_q      <= ring_write;
      ring_write_slot_q <= ring_write_slot;
      flip_q            <= inject_now;
    end
  end

  // The slot, the cell and the flipped word are taken in every cycle, so the
  // write enable drives no flop enables; they count only with ring_write_q
  // and flip_q.
  always_ff @(posedge clk_i) begin
    ring_write_cell_q <= ring_write_cell;
    flip_word_q       <= regs_i.ecc_inject.word;
  end

  aln_ltx_ring #(
      .Slots(Slots)
  ) u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_en_i         (ring_write_q),
      .write_slot_i       (ring_write_slot_q),
      .write_cell_i       (ring_write_cell_q),
      .flip_en_i          (flip_q),
      .flip_word_i        (flip_word_q),
      .flip_mask_i        (inject_mask_q),
      .read_en_i          (read_en),
      .read_slot_i        (read_slot),
      .read_word_i        (read_word),
      .read_data_o        (read_data),
      .read_single_err_o  (read_single_err),
      .read_double_err_o  (read_double_err),
      .read_syndrome_o    (read_syndrome),
      .rescue_en_i        (lmgr_i.rescue_read),
      .rescue_slot_i      (lmgr_i.rescue_seq[SlotBits-1:0]),
      .rescue_len_i       (rescue_len),
      .rescue_cell_o      (lmgr_o.rescue_cell),
      .rescue_single_err_o(rescue_single_err),
      .rescue_double_err_o(rescue_double_err),
      .rescue_error_word_o(rescue_error_word),
      .rescue_syndrome_o  (rescue_syndrome)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescue_valid_q <= 1'b0;
      rescue_slot_q  <= '0;
    end else begin
      rescue_valid_q <= lmgr_i.rescue_read;
      if (lmgr_i.rescue_read) begin
        rescue_slot_q <= lmgr_i.rescue_seq[SlotBits-1:0];
      end
    end
  end

  // Rescue ECC report
  // The failing word of a rescued cell comes out of a find-first over all 16
  // decoders, so it is registered and reported a cycle after the cell. The
  // link manager reports its ECC drops in that cycle as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescue_corrected_q    <= 1'b0;
      rescue_ecc_slot_q     <= '0;
      rescue_ecc_word_q     <= '0;
      rescue_ecc_syndrome_q <= '0;
    end else begin
      rescue_corrected_q <= rescue_valid_q && rescue_single_err;
      if (rescue_valid_q) begin
        rescue_ecc_slot_q     <= rescue_slot_q;
        rescue_ecc_word_q     <= rescue_error_word;
        rescue_ecc_syndrome_q <= rescue_syndrome;
      end
    end
  end

  // Sequence and replay state
  aln_ltx_retry #(
      .Slots(Slots)
  ) u_retry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .replay_timeout_i   (regs_i.replay_timeout),
      .reset_sequence_i   (lmgr_i.reset_sequence),
      .running_i          (lmgr_i.mode == TxModeUp),
      .peer_xoff_i        (rx_to_tx_i.peer_xoff),
      .write_i            (spray_write),
      .write_len_i        (stamped_header.len_words),
      .start_i            (start),
      .send_seq_o         (send_seq),
      .send_len_o         (send_len),
      .replay_ready_o     (replay_ready),
      .new_ready_o        (new_ready),
      .replay_align_o     (replay_align),
      .peer_ack_i         (rx_to_tx_i.peer_ack),
      .peer_nak_i         (rx_to_tx_i.peer_nak),
      .replay_request_i   (lmgr_i.replay_request),
      .retrain_request_o  (lmgr_o.retrain_request),
      .acked_seq_o        (ackd),
      .next_transmit_seq_o(nts),
      .rescue_seq_i       (lmgr_i.rescue_seq),
      .rescue_len_o       (rescue_len),
      .full_o             (full),
      .queued_bytes_o     (queued_bytes),
      .ack_out_of_range_o (ack_out_of_range),
      .nak_received_o     (nak_received),
      .replay_started_o   (replay_started),
      .retrain_event_o    (retrain_event)
  );

  // Age of the oldest cell
  aln_ltx_age #(
      .Slots(Slots)
  ) u_age (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .replay_timeout_i(regs_i.replay_timeout),
      .reset_sequence_i(lmgr_i.reset_sequence),
      .write_i         (spray_write && !lmgr_i.reset_sequence),
      .write_slot_i    (nts[SlotBits-1:0]),
      .head_slot_i     (SlotBits'(ackd + 1'b1)),
      .outstanding_i   (nts != ackd + 1'b1),
      .expired_o       (lmgr_o.fail_request),
      .expired_event_o (hold_expired)
  );

  // Copy mark and hold limit
  aln_ltx_hold #(
      .Slots(Slots)
  ) u_hold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .replay_timeout_i   (regs_i.replay_timeout),
      .ack_latency_i      (regs_i.ack_latency),
      .reset_sequence_i   (lmgr_i.reset_sequence),
      .up_i               (lmgr_i.mode == TxModeUp),
      .write_i            (spray_write && !lmgr_i.reset_sequence),
      .acked_seq_i        (ackd),
      .next_transmit_seq_i(nts),
      .copy_hold_i        (lmgr_i.copy_hold),
      .copy_done_i        (lmgr_i.copy_done),
      .copy_end_i         (lmgr_i.rescue_seq),
      .first_uncopied_o   (lmgr_o.first_uncopied),
      .hold_o             (lmgr_o.hold)
  );

  // A copy holds cells as XOFF does, so no cell is read while the copy is
  assign cell_hold = rx_to_tx_i.peer_xoff || lmgr_i.copy_hold;

  // Word sequencer
  aln_ltx_tx #(
      .Slots(Slots)
  ) u_tx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mode_i             (lmgr_i.mode),
      .align_interval_i   (regs_i.align_interval),
      .strobe_i           (pcs_tx_strobe_i),
      .word_o             (pcs_tx_word_o),
      .nak_pending_i      (rx_to_tx_i.nak_pending),
      .ack_pending_i      (rx_to_tx_i.ack_pending),
      .ack_nak_seq_i      (rx_to_tx_i.ack_nak_seq),
      .nak_overrun_i      (rx_to_tx_i.nak_overrun),
      .flow_pending_i     (rx_to_tx_i.flow_pending),
      .flow_xoff_i        (rx_to_tx_i.flow_xoff),
      .nak_sent_o         (tx_to_rx_o.nak_sent),
      .ack_sent_o         (tx_to_rx_o.ack_sent),
      .flow_sent_o        (tx_to_rx_o.flow_sent),
      .lm_pending_i       (lmgr_i.lm_pending),
      .lm_word_i          (lmgr_i.lm_word),
      .lm_sent_o          (lmgr_o.lm_sent),
      .replay_ready_i     (replay_ready),
      .new_ready_i        (new_ready),
      .cell_hold_i        (cell_hold),
      .replay_align_i     (replay_align),
      .send_seq_i         (send_seq),
      .send_len_i         (send_len),
      .start_o            (start),
      .read_en_o          (read_en),
      .read_slot_o        (read_slot),
      .read_word_o        (read_word),
      .read_data_i        (read_data),
      .read_single_err_i  (read_single_err),
      .read_double_err_i  (read_double_err),
      .read_syndrome_i    (read_syndrome),
      .busy_o             (busy),
      .busy_slot_o        (busy_slot),
      .rewrite_o          (rewrite_request),
      .rewrite_seq_o      (rewrite_request_seq),
      .rewrite_len_o      (rewrite_request_len),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ecc_slot_o         (ecc_slot),
      .ecc_word_o         (ecc_word),
      .ecc_syndrome_o     (ecc_syndrome),
      .cell_sent_o        (cell_sent),
      .word_sent_o        (word_sent)
  );

  // Link manager view
  assign lmgr_o.acked_seq = ackd;
  assign lmgr_o.next_transmit_seq = nts;
  assign lmgr_o.cell_busy = busy;
  assign lmgr_o.rescue_valid = rescue_valid_q;
  assign lmgr_o.rescue_ecc_error = rescue_valid_q && rescue_double_err;
  assign lmgr_o.rescue_ecc_slot = 12'(rescue_ecc_slot_q);
  assign lmgr_o.rescue_ecc_word = rescue_ecc_word_q;
  assign lmgr_o.rescue_ecc_syndrome = rescue_ecc_syndrome_q;
  assign lmgr_o.error_nak = nak_received && !rx_to_tx_i.peer_nak_overrun;

  // Replay counts
  // A replay or rollover is decided from the peer's Ack or Nak in the cycle it
  // arrives, so the two counter pulses are registered and follow a cycle
  // later. Neither has an error class or a detail word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_started_q  <= 1'b0;
      replay_rollover_q <= 1'b0;
    end else begin
      replay_started_q  <= replay_started;
      replay_rollover_q <= retrain_event;
    end
  end

  // Spray view
  // The ring also shows full with a full cell of bytes or more not yet sent,
  // so a cell never queues long enough behind others to reach the hold limit
  // on a clean link. A copy shows it full as well, so the spray stops
  // choosing the link while the link stays UP and keeps its reachability.
  assign status_o.full = full || queued_bytes >= UnsentLimit || lmgr_i.copy_hold;
  assign status_o.xoff = rx_to_tx_i.peer_xoff;
  assign status_o.queued_bytes = queued_bytes;
  assign status_o.held_cells = RingCountBits'(nts - ackd - 1'b1);

  always_comb begin
    events_o = '0;
    events_o.ack_out_of_range = ack_out_of_range;
    events_o.nak_received = nak_received;
    events_o.nak_received_overrun = nak_received && rx_to_tx_i.peer_nak_overrun;
    events_o.replay_started = replay_started_q;
    events_o.replay_rollover = replay_rollover_q;
    events_o.ecc_corrected = ecc_corrected || rescue_corrected_q;
    events_o.ecc_uncorrectable = ecc_uncorrectable;
    events_o.cell_sent = cell_sent;
    events_o.word_sent = word_sent;
    events_o.hold_expired = hold_expired;
  end

  // Error details
  // Rescue and transmit reads share the read port and both report two cycles
  // after their read, so the two ECC sources are never valid together.
  always_comb begin
    detail_o = '0;
    detail_o.ack.unit = rx_to_tx_i.peer_nak.valid ? UnitNak : UnitAck;
    detail_o.ack.local_seq = ackd;
    detail_o.ack.carried = rx_to_tx_i.peer_nak.valid ? rx_to_tx_i.peer_nak.seq :
        rx_to_tx_i.peer_ack.seq;
    if (ecc_corrected || ecc_uncorrectable) begin
      detail_o.ecc.address  = 12'(ecc_slot);
      detail_o.ecc.word     = ecc_word;
      detail_o.ecc.syndrome = ecc_syndrome;
    end else begin
      detail_o.ecc.address  = 12'(rescue_ecc_slot_q);
      detail_o.ecc.word     = rescue_ecc_word_q;
      detail_o.ecc.syndrome = rescue_ecc_syndrome_q;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_lane_per_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_hits))
  else $error("aln_ltx: two spray lanes selected link %0d in one cycle", LinkIndex);

  written_cell_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spray_write |-> stamped_header.len_words >= LenWordsBits'(MinCellWords) &&
      stamped_header.len_words <= LenWordsBits'(CellWords))
  else
    $error("aln_ltx: cell of %0d words written to link %0d", stamped_header.len_words, LinkIndex);

  one_ecc_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rescue_corrected_q && (ecc_corrected || ecc_uncorrectable)))
  else $error("aln_ltx: rescue and transmit ECC reports of link %0d met", LinkIndex);

  no_rescue_while_sending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lmgr_i.rescue_read |-> !busy &&
      (lmgr_i.mode inside {TxModeIdle, TxModeFailed} || lmgr_i.copy_hold))
  else $error("aln_ltx: rescue read of link %0d while a cell is read", LinkIndex);

  no_cell_during_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lmgr_i.copy_hold |-> !start)
  else $error("aln_ltx: cell started on link %0d during a copy", LinkIndex);

  // A rescue or copy read takes the RAM words, so the write of its slot, a
  // spray write or a null-cell rewrite, must have left the write register
  rescue_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lmgr_i.rescue_read |-> !(ring_write_q && ring_write_slot_q == lmgr_i.rescue_seq[SlotBits-1:0]))
  else $error("aln_ltx: rescue read of link %0d met the write of its slot", LinkIndex);

  no_write_during_copy_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lmgr_i.rescue_read |-> !spray_write)
  else $error("aln_ltx: spray write to link %0d while its ring is read out", LinkIndex);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
