// Link state machine of one fabric link.
// A link comes up from DOWN through ALIGN (wait for the first alignment word)
// and HANDSHAKE (exchange of link-management words) to UP, with fresh
// sequence state. A retrain repeats the handshake with ring and sequences
// kept and then replays. Any failure goes to FAILED, where the ring is handed
// to the rescue engine, and then back to DOWN for a fresh bring-up. Every
// retrain, and a cell held past the hold limit in UP, also has the engine
// copy the uncopied cells while the ring keeps them.
module aln_lmgr_link
  import aln_pkg::*;
#(
    parameter int unsigned LinkIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_card_t card_id_i,
    input logic enable_i,
    input logic [15:0] align_loss_cycles_i,
    input logic [15:0] handshake_timeout_i,
    input logic suppressed_i,
    input logic error_retrain_i,
    input logic error_fail_i,

    input  logic            lm_sent_i,
    input  logic            retrain_request_i,
    input  logic            fail_request_i,
    input  logic            hold_i,
    input  logic            probation_i,
    input  logic            cell_busy_i,
    input  aln_link_seq_t   acked_seq_i,
    input  aln_link_seq_t   next_transmit_seq_i,
    output aln_lmgr_to_tx_t tx_o,
    input  logic            word_seen_i,
    input  logic            align_seen_i,
    input  logic            lm_valid_i,
    // Only the body of a received link-management word is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_word_t       lm_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  aln_link_seq_t   next_rcv_seq_i,
    output aln_lmgr_to_rx_t rx_o,

    output aln_link_state_e state_o,
    output logic            up_o,

    // Rescue engine
    output logic rescue_request_o,
    input  logic rescue_done_i,

    // Events leave a cycle after the decision, with the state it was taken in
    output logic link_up_event_o,
    output logic link_failed_event_o,
    output aln_fail_cause_e fail_cause_o,
    output aln_link_state_e prior_state_o,
    output logic retrain_event_o,
    output logic retrain_rollover_event_o,
    output logic retrain_error_rate_event_o,
    output logic retrain_peer_event_o,
    output logic alignment_lost_event_o,

    // Decisions of this cycle for the error-rate watch
    output logic retrain_start_o,
    output logic counted_failure_o
);

  typedef logic [7:0] train_id_t;

  // A failed link waits this long before its ring is rescued, so the cell it
  // was sending can finish, because rescue and transmit share the ring read
  // port.
  localparam int unsigned FailDrainCycles = 32;
  localparam int unsigned DrainBits = $clog2(FailDrainCycles + 1);

  // A lit link never leaves its receive valid low for 32 cycles in a row, so
  // twice that without any word means the far end has gone dark. We fail on
  // it long before the alignment watch would.
  localparam int unsigned DarkLimit = 64;
  localparam int unsigned DarkBits = $clog2(DarkLimit + 1);

  aln_link_state_e state_q;
  aln_link_state_e state_d;
  logic [DrainBits-1:0] drain_count_q;
  logic copy_pending_q;
  logic copy_done;
  logic reading;
  train_id_t id_q;
  train_id_t peer_id_q;
  logic heard_q;
  logic quiet_q;
  logic confirm_due_q;
  logic confirm_first_q;
  logic [15:0] align_timer_q;
  logic [DarkBits-1:0] dark_timer_q;
  logic [15:0] handshake_timer_q;

  // Received word
  // Only the step, the fresh flag, the ids and NEXT_RCV_SEQ steer the link,
  // card and link id are for observation.
  /* verilator lint_off UNUSEDSIGNAL */
  aln_lm_body_t peer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic training;
  logic fresh;
  logic heard_train;
  logic heard_train_ack;
  logic heard_confirm;
  logic nrs_in_range;
  logic peer_consistent;
  logic up_training_word;
  logic answers_us;
  logic from_peer_attempt;
  logic word_fails;
  logic word_completes;
  logic alignment_lost;
  logic handshake_expired;
  logic go_up;
  logic peer_retrain;
  logic retrain_event;
  logic start_retrain;
  logic fail;
  logic replay_request;
  logic rollover_request;
  logic hold_retrain;
  logic rollover_cause;
  aln_fail_cause_e fail_cause;

  logic link_up_event_q;
  logic link_failed_event_q;
  logic retrain_event_q;
  logic rollover_event_q;
  logic error_rate_event_q;
  logic peer_event_q;
  logic alignment_lost_q;
  aln_fail_cause_e fail_cause_q;
  aln_link_state_e prior_state_q;

  assign peer = aln_lm_body_t'(lm_word_i[CtrlBodyBits+7:8]);
  assign training = state_q == LinkHandshake || state_q == LinkRetrain;
  assign fresh = state_q != LinkRetrain;
  assign heard_train = lm_valid_i && peer.step == LmTrain;
  assign heard_train_ack = lm_valid_i && peer.step == LmTrainAck;
  assign heard_confirm = lm_valid_i && peer.step == LmConfirm;
  assign answers_us = peer.echo == id_q;
  assign from_peer_attempt = heard_q && peer.id == peer_id_q;

  // Consistency of a training word
  // Both ends must agree on fresh. After a retrain the NEXT_RCV_SEQ of the
  // peer must lie in our range ACKD_SEQ + 1 to NEXT_TRANSMIT_SEQ, or the two
  // ends no longer agree on which cells were received.
  assign nrs_in_range = peer.next_rcv_seq - acked_seq_i - 1'b1 <=
      next_transmit_seq_i - acked_seq_i - 1'b1;
  assign peer_consistent = peer.fresh == fresh && (peer.fresh || nrs_in_range);

  // A training word in UP, other than a repeat of the peer's LmTrainAck,
  // means the peer starts over. With fresh clear it retrains and we join,
  // with fresh set it lost its state and the link fails.
  assign up_training_word = state_q == LinkUp && (heard_train || heard_train_ack) &&
      !(heard_train_ack && from_peer_attempt && answers_us);
  assign peer_retrain = up_training_word && !peer.fresh && nrs_in_range;
  // A held cell retrains a link on probation after a failure, because the
  // link is likely still in the disturbance that failed it. Elsewhere a held
  // cell only copies.
  assign hold_retrain = state_q == LinkUp && hold_i && probation_i && !copy_pending_q;
  assign start_retrain = state_q == LinkUp &&
      (rollover_request || hold_retrain || error_retrain_i || peer_retrain);

  // Replay after a retrain
  // The request goes out in the first cycle in UP. The transmitter still
  // holds its retrain request in that cycle, because our replay request is
  // what clears it, so we ignore it there instead of retraining again. An Ack
  // or Nak of that cycle joins the replay, so no new rollover can start there.
  assign replay_request = state_q == LinkUp && prior_state_q == LinkRetrain;
  assign rollover_request = retrain_request_i && !replay_request;
  assign word_fails = (training && (heard_train || heard_train_ack) && !peer_consistent) ||
      (up_training_word && (peer.fresh || !nrs_in_range));
  assign word_completes = training && ((heard_train_ack && peer_consistent && answers_us) ||
      (heard_confirm && from_peer_attempt && answers_us));

  // Alignment and dark watch, handshake timeout
  assign alignment_lost = (training || state_q == LinkUp) &&
      (align_timer_q >= align_loss_cycles_i || 32'(dark_timer_q) >= DarkLimit);
  assign handshake_expired = training && handshake_timer_q >= handshake_timeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_timer_q     <= '0;
      dark_timer_q      <= '0;
      handshake_timer_q <= '0;
    end else begin
      if (word_seen_i || !(training || state_q == LinkUp)) begin
        dark_timer_q <= '0;
      end else if (32'(dark_timer_q) < DarkLimit) begin
        dark_timer_q <= dark_timer_q + 1'b1;
      end
      if (align_seen_i || !(training || state_q == LinkUp)) begin
        align_timer_q <= '0;
      end else if (align_timer_q != '1) begin
        align_timer_q <= align_timer_q + 1'b1;
      end
      if (!training || state_d != state_q) begin
        handshake_timer_q <= '0;
      end else if (handshake_timer_q != '1) begin
        handshake_timer_q <= handshake_timer_q + 1'b1;
      end
    end
  end

  // State machine
  assign fail = !enable_i || alignment_lost || handshake_expired || word_fails ||
      ((training || state_q == LinkUp) && fail_request_i) || (state_q == LinkUp && error_fail_i);
  assign go_up = word_completes && !fail;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LinkDown: begin
        if (enable_i && !suppressed_i) begin
          state_d = LinkAlign;
        end
      end
      LinkAlign: begin
        if (!enable_i) begin
          state_d = LinkFailed;
        end else if (align_seen_i) begin
          state_d = LinkHandshake;
        end
      end
      LinkHandshake, LinkRetrain: begin
        if (fail) begin
          state_d = LinkFailed;
        end else if (go_up) begin
          state_d = LinkUp;
        end
      end
      LinkUp: begin
        if (fail) begin
          state_d = LinkFailed;
        end else if (start_retrain) begin
          state_d = LinkRetrain;
        end
      end
      default: begin
        if (rescue_done_i) begin
          state_d = LinkDown;
        end
      end
    endcase
  end

  // Handshake bookkeeping
  // A new attempt (bring-up or retrain) takes a new id and forgets the peer.
  // A retrain that we join on the peer's training word takes that word as
  // heard at once. Every consistent LmTrain or LmTrainAck heard while training
  // replaces the remembered peer attempt, in step 2 and on the LmTrainAck that
  // takes us UP too, because the peer may have given up the attempt we
  // remember. Confirming a dead attempt would fail us on the peer's next
  // LmTrainAck and leave the two ends taking turns for ever.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= LinkDown;
      id_q            <= '0;
      peer_id_q       <= '0;
      heard_q         <= 1'b0;
      confirm_due_q   <= 1'b0;
      confirm_first_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == LinkDown && state_d == LinkAlign) ||
          (state_d == LinkRetrain && state_q != LinkRetrain)) begin
        id_q            <= id_q + 1'b1;
        heard_q         <= 1'b0;
        confirm_due_q   <= 1'b0;
        confirm_first_q <= 1'b0;
      end
      if (training && (heard_train || heard_train_ack) && peer_consistent) begin
        heard_q   <= 1'b1;
        peer_id_q <= peer.id;
      end
      if (start_retrain && (heard_train || heard_train_ack) && !fail) begin
        heard_q   <= 1'b1;
        peer_id_q <= peer.id;
      end
      if (go_up) begin
        confirm_due_q   <= 1'b1;
        confirm_first_q <= 1'b1;
      end else if (state_q == LinkUp && heard_train_ack && from_peer_attempt && answers_us) begin
        confirm_due_q <= 1'b1;
      end else if (state_q == LinkUp && lm_sent_i) begin
        confirm_due_q   <= 1'b0;
        confirm_first_q <= 1'b0;
      end
    end
  end

  // Transmitter and receiver control
  // After the handshake the link is UP, but only alignment and
  // link-management words go until our LmConfirm has left, so the peer sees
  // it ahead of our first cell.
  always_comb begin
    aln_ctrl_word_t word;
    aln_lm_body_t   body;
    body = '0;
    body.step = (state_q == LinkUp) ? LmConfirm : (heard_q && state_q != LinkFailed) ? LmTrainAck :
        LmTrain;
    body.fresh = fresh;
    body.card = card_id_i;
    body.link_id = LinkIdBits'(LinkIndex);
    body.next_rcv_seq = next_rcv_seq_i;
    body.id = id_q;
    body.echo = (state_q == LinkUp || (heard_q && state_q != LinkFailed)) ? peer_id_q : '0;
    word = '0;
    word.unit = UnitLinkMgmt;
    word.body = body;

    tx_o = '0;
    // A failed link sends fresh training words at once, so the far end fails
    // on the first of them instead of waiting for its own alignment loss. It
    // stays quiet when a fresh word of the peer failed it, because the peer
    // has then failed already.
    tx_o.mode = (state_q == LinkUp && !confirm_first_q) ? TxModeUp :
        (state_q == LinkAlign || training || state_q == LinkUp) ? TxModeTraining :
        (state_q == LinkFailed && !quiet_q) ? TxModeFailed : TxModeIdle;
    tx_o.lm_pending = state_q == LinkAlign || training || (state_q == LinkFailed && !quiet_q) ||
        (state_q == LinkUp && confirm_due_q);
    tx_o.lm_word = aln_word_t'(word);
    tx_o.reset_sequence = state_q == LinkDown;
    tx_o.replay_request = replay_request;
    tx_o.copy_hold = copy_pending_q;
    tx_o.copy_done = copy_done;

    rx_o.reset_sequence = state_q == LinkDown;
    rx_o.enable = enable_i && state_q == LinkUp;
  end

  assign state_o = state_q;
  assign up_o = state_q == LinkUp;

  // Copies and rescue
  // A copy starts on every entry to RETRAIN and on a held cell in UP. The
  // engine reads for a copy and for a rescue alike. A link that fails during
  // its copy keeps the request up, so the copy under way serves as its
  // rescue, because the link has taken no write since the copy began. The
  // wait ends only once no cell is being read from the ring, and no cell
  // starts after that while the link copies or is FAILED.
  assign reading = state_q == LinkFailed || copy_pending_q;
  assign rescue_request_o = reading && 32'(drain_count_q) == FailDrainCycles;
  assign copy_done = rescue_done_i && state_q != LinkFailed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pending_q <= 1'b0;
    end else if (state_d == LinkFailed || state_q == LinkFailed || copy_done) begin
      copy_pending_q <= 1'b0;
    end else if (retrain_event || (state_q == LinkUp && hold_i)) begin
      copy_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_count_q <= '0;
    end else if (!reading) begin
      drain_count_q <= '0;
    end else if (32'(drain_count_q) + 1 < FailDrainCycles ||
                 (32'(drain_count_q) + 1 == FailDrainCycles && !cell_busy_i)) begin
      drain_count_q <= drain_count_q + 1'b1;
    end
  end

  // Failure cause, one per failure
  always_comb begin
    fail_cause = FailNone;
    if (!enable_i) begin
      fail_cause = FailDisabled;
    end else if (alignment_lost) begin
      fail_cause = FailAlignment;
    end else if (handshake_expired) begin
      fail_cause = (state_q == LinkRetrain) ? FailRetrainTimeout : FailHandshakeTimeout;
    end else if (word_fails) begin
      fail_cause = (state_q == LinkUp) ? FailTrainingInUp : FailInconsistent;
    end else if (fail_request_i) begin
      fail_cause = FailHoldExpired;
    end else if (error_fail_i) begin
      fail_cause = FailErrorRate;
    end
  end

  assign retrain_event = state_d == LinkRetrain && state_q != LinkRetrain;
  assign retrain_start_o = retrain_event;
  assign counted_failure_o = state_d == LinkFailed && state_q != LinkFailed && enable_i;

  // Events
  // They are registered, because the decision behind them starts at the
  // received word and the transmitter's sequences, and would otherwise run on
  // into the register block in the same cycle.
  assign rollover_cause = rollover_request || hold_retrain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_event_q     <= 1'b0;
      link_failed_event_q <= 1'b0;
      retrain_event_q     <= 1'b0;
      rollover_event_q    <= 1'b0;
      error_rate_event_q  <= 1'b0;
      peer_event_q        <= 1'b0;
      alignment_lost_q    <= 1'b0;
      fail_cause_q        <= FailNone;
      prior_state_q       <= LinkDown;
      quiet_q             <= 1'b0;
    end else begin
      if (state_d == LinkFailed && state_q != LinkFailed) begin
        quiet_q <= fail_cause inside {FailTrainingInUp, FailInconsistent} && peer.fresh;
      end
      link_up_event_q     <= state_d == LinkUp && state_q != LinkUp;
      link_failed_event_q <= state_d == LinkFailed && state_q != LinkFailed;
      retrain_event_q     <= retrain_event;
      rollover_event_q    <= start_retrain && !fail && rollover_cause;
      error_rate_event_q  <= start_retrain && !fail && !rollover_cause && error_retrain_i;
      peer_event_q        <= start_retrain && !fail && !rollover_cause && !error_retrain_i;
      alignment_lost_q    <= alignment_lost;
      fail_cause_q        <= fail_cause;
      prior_state_q       <= state_q;
    end
  end

  assign link_up_event_o = link_up_event_q;
  assign link_failed_event_o = link_failed_event_q;
  assign fail_cause_o = fail_cause_q;
  assign prior_state_o = prior_state_q;
  assign retrain_event_o = retrain_event_q;
  assign retrain_rollover_event_o = rollover_event_q;
  assign retrain_error_rate_event_o = error_rate_event_q;
  assign retrain_peer_event_o = peer_event_q;
  assign alignment_lost_event_o = alignment_lost_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  up_only_through_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_d == LinkUp && state_q != LinkUp |-> training)
  else $error("aln_lmgr_link: link %0d came up without a handshake", LinkIndex);

  fresh_only_from_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_o.reset_sequence |-> state_q == LinkDown && tx_o.mode == TxModeIdle)
  else $error("aln_lmgr_link: sequence reset outside DOWN on link %0d", LinkIndex);

  suppressed_stays_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LinkDown && suppressed_i |=> state_q == LinkDown)
  else $error("aln_lmgr_link: suppressed link %0d left DOWN", LinkIndex);

  failure_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_failed_event_o |-> fail_cause_o != FailNone)
  else $error("aln_lmgr_link: link %0d failed without a cause", LinkIndex);

  one_retrain_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retrain_event_o == (retrain_rollover_event_o || retrain_error_rate_event_o ||
      retrain_peer_event_o) && $onehot0(
      {retrain_rollover_event_o, retrain_error_rate_event_o, retrain_peer_event_o}
  ))
  else $error("aln_lmgr_link: retrain of link %0d without exactly one cause", LinkIndex);

  events_in_new_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!link_up_event_o || state_q == LinkUp) && (!link_failed_event_o || state_q == LinkFailed) &&
      (!retrain_event_o || state_q == LinkRetrain))
  else $error("aln_lmgr_link: event of link %0d out of step with its state", LinkIndex);

  copy_at_every_retrain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retrain_event && !copy_done |=> copy_pending_q)
  else $error("aln_lmgr_link: link %0d entered RETRAIN without a copy", LinkIndex);

  copy_only_when_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_pending_q |-> state_q == LinkUp || state_q == LinkRetrain)
  else $error("aln_lmgr_link: copy pending on link %0d outside UP and RETRAIN", LinkIndex);

  up_remembers_answering_attempt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_up && heard_train_ack |=> $past(
      peer.id
  ) == peer_id_q)
  else $error("aln_lmgr_link: link %0d came up remembering a stale peer attempt", LinkIndex);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
