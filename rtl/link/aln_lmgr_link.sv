// Link state machine of one fabric link.
// A link comes up from DOWN through ALIGN (wait for the first alignment word)
// and HANDSHAKE (three-way exchange of link-management words) to UP. Any
// failure goes to FAILED, where the ring is handed to the rescue engine, and
// then back to DOWN for a fresh bring-up.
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

    input  logic            lm_sent_i,
    input  logic            retrain_request_i,
    output aln_lmgr_to_tx_t tx_o,
    input  logic            align_seen_i,
    input  logic            lm_valid_i,
    // The handshake reads only the step of a received word
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_lm_body_t    lm_body_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  aln_link_seq_t   next_rcv_seq_i,
    output aln_lmgr_to_rx_t rx_o,

    output aln_link_state_e state_o,
    output logic            up_o,

    // Rescue engine
    output logic rescue_request_o,
    input  logic rescue_done_i,

    output logic link_up_event_o,
    output logic link_failed_event_o,
    output logic alignment_lost_event_o
);

  // Handshake progress: which link-management word we send
  typedef enum logic [1:0] {
    SendTrain,
    SendTrainAck,
    SendConfirm
  } phase_e;

  aln_link_state_e state_q;
  aln_link_state_e state_d;
  phase_e phase_q;
  phase_e phase_d;
  logic confirm_due_q;
  logic confirm_due_d;
  logic [15:0] align_timer_q;
  logic [15:0] handshake_timer_q;

  logic heard_train;
  logic heard_train_ack;
  logic heard_confirm;
  logic locked_state;
  logic alignment_lost;
  logic handshake_expired;
  logic fail;

  // Received link-management word
  assign heard_train = lm_valid_i && lm_body_i.step == LmTrain;
  assign heard_train_ack = lm_valid_i && lm_body_i.step == LmTrainAck;
  assign heard_confirm = lm_valid_i && lm_body_i.step == LmConfirm;

  // Alignment watch and handshake timeout
  assign locked_state = state_q == LinkHandshake || state_q == LinkUp;
  assign alignment_lost = locked_state && align_timer_q >= align_loss_cycles_i;
  assign handshake_expired = state_q == LinkHandshake && handshake_timer_q >= handshake_timeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_timer_q     <= '0;
      handshake_timer_q <= '0;
    end else begin
      if (align_seen_i || !locked_state) begin
        align_timer_q <= '0;
      end else if (align_timer_q != '1) begin
        align_timer_q <= align_timer_q + 1'b1;
      end
      if (state_q != LinkHandshake) begin
        handshake_timer_q <= '0;
      end else if (handshake_timer_q != '1) begin
        handshake_timer_q <= handshake_timer_q + 1'b1;
      end
    end
  end

  // State machine
  // A training word while UP means the peer started over. A fresh peer lost
  // its sequence state, so the link fails. Retraining with a peer that kept
  // its state is not built yet and fails the link as well.
  assign fail = !enable_i || alignment_lost || handshake_expired ||
      (state_q == LinkUp && (heard_train || retrain_request_i));

  always_comb begin
    state_d = state_q;
    phase_d = phase_q;
    confirm_due_d = confirm_due_q;
    unique case (state_q)
      LinkDown: begin
        if (enable_i) begin
          state_d = LinkAlign;
          phase_d = SendTrain;
        end
      end
      LinkAlign: begin
        if (!enable_i) begin
          state_d = LinkFailed;
        end else if (align_seen_i) begin
          state_d = LinkHandshake;
        end
      end
      LinkHandshake: begin
        if (fail) begin
          state_d = LinkFailed;
        end else begin
          unique case (phase_q)
            SendTrain: begin
              if (heard_train || heard_train_ack) begin
                phase_d = SendTrainAck;
              end
            end
            SendTrainAck: begin
              if (heard_train_ack || heard_confirm) begin
                phase_d = SendConfirm;
              end
            end
            default: begin
              if (lm_sent_i) begin
                state_d = LinkUp;
                confirm_due_d = 1'b0;
              end
            end
          endcase
        end
      end
      LinkUp: begin
        if (fail) begin
          state_d = LinkFailed;
        end else if (heard_train_ack) begin
          confirm_due_d = 1'b1;
        end else if (lm_sent_i) begin
          confirm_due_d = 1'b0;
        end
      end
      default: begin
        if (rescue_done_i) begin
          state_d = LinkDown;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LinkDown;
      phase_q       <= SendTrain;
      confirm_due_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      phase_q       <= phase_d;
      confirm_due_q <= confirm_due_d;
    end
  end

  // Transmitter and receiver control
  // Sequence state is held at its fresh values until the peer has shown it
  // is training with us, so cells from an earlier life of the peer are
  // dropped without a Nak.
  logic training;
  logic sequence_held;

  assign training = state_q == LinkAlign || state_q == LinkHandshake;
  assign sequence_held = state_q == LinkDown || state_q == LinkAlign ||
      (state_q == LinkHandshake && phase_q == SendTrain);

  always_comb begin
    aln_ctrl_word_t word;
    aln_lm_body_t   body;
    body = '0;
    body.step = (state_q == LinkUp || phase_q == SendConfirm) ? LmConfirm :
        (phase_q == SendTrainAck) ? LmTrainAck : LmTrain;
    body.fresh = state_q != LinkRetrain;
    body.card = card_id_i;
    body.link_id = LinkIdBits'(LinkIndex);
    body.next_rcv_seq = next_rcv_seq_i;
    word = '0;
    word.unit = UnitLinkMgmt;
    word.body = body;

    tx_o = '0;
    tx_o.mode = (state_q == LinkUp) ? TxModeUp : training ? TxModeTraining : TxModeIdle;
    tx_o.lm_pending = training || (state_q == LinkUp && confirm_due_q);
    tx_o.lm_word = aln_word_t'(word);
    tx_o.reset_sequence = sequence_held;
    tx_o.replay_request = 1'b0;

    rx_o.reset_sequence = sequence_held;
    rx_o.enable = enable_i && (training || state_q == LinkUp);
  end

  assign state_o = state_q;
  assign up_o = state_q == LinkUp;
  assign rescue_request_o = state_q == LinkFailed;

  assign link_up_event_o = state_d == LinkUp && state_q != LinkUp;
  assign link_failed_event_o = state_d == LinkFailed && state_q != LinkFailed;
  assign alignment_lost_event_o = alignment_lost;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  retrain_state_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != LinkRetrain)
  else $error("aln_lmgr_link: RETRAIN entered on link %0d", LinkIndex);

  up_only_through_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_d == LinkUp && state_q != LinkUp |-> state_q == LinkHandshake)
  else $error("aln_lmgr_link: link %0d came up without a handshake", LinkIndex);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
