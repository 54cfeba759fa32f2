// Link manager: one state machine per link with its error-rate watch and
// flap damping, and the rescue engine that hands the unacknowledged cells of
// failed links, and copies of the cells of held or retraining ones, back to
// the spray.
module aln_lmgr
  import aln_pkg::*;
#(
    // Sizes come from the package, which follows the selected build
    /* verilator lint_off UNUSEDPARAM */
    parameter aln_cfg_t Cfg = AlnCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,
    // Each unit reads only its own fields of the register struct
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input aln_tx_to_lmgr_t [NumLinks-1:0] tx_i,
    output aln_lmgr_to_tx_t [NumLinks-1:0] tx_o,
    // Framing errors are counted at the receiver and do not steer the link
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_rx_to_lmgr_t [NumLinks-1:0] rx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output aln_lmgr_to_rx_t [NumLinks-1:0] rx_o,
    output aln_link_state_e [NumLinks-1:0] link_state_o,
    output aln_link_mask_t link_up_o,
    input aln_link_mask_t spray_drained_i,
    output logic rescue_valid_o,
    input logic rescue_ready_i,
    output aln_cell_t rescue_cell_o,
    output aln_copy_tag_t rescue_tag_o,
    output aln_lmgr_events_t [NumLinks-1:0] events_o,
    output aln_lmgr_detail_t [NumLinks-1:0] detail_o
);

  aln_link_mask_t rescue_request;
  aln_link_mask_t copy_request;
  aln_link_mask_t rescue_read;
  aln_link_seq_t rescue_seq;
  aln_link_mask_t rescue_done;
  aln_link_mask_t rescued;
  aln_link_mask_t ecc_drop;
  aln_link_seq_t [NumLinks-1:0] first_uncopied;
  aln_link_seq_t [NumLinks-1:0] next_transmit_seq;
  aln_lmgr_to_tx_t [NumLinks-1:0] link_tx;
  logic [15:0] decay_count_q;
  logic decay_step;

  // Decay steps, shared by every link
  assign decay_step = regs_i.damp_decay_cycles != '0 &&
      decay_count_q >= regs_i.damp_decay_cycles - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decay_count_q <= '0;
    end else if (decay_step || regs_i.damp_decay_cycles == '0) begin
      decay_count_q <= '0;
    end else begin
      decay_count_q <= decay_count_q + 1'b1;
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    logic request;
    logic drained_q;
    logic suppressed;
    logic error_retrain;
    logic error_fail;
    logic retrain_start;
    logic counted_failure;
    logic probation;
    logic penalty_failure;
    aln_fail_cause_e fail_cause;
    aln_link_state_e prior_state;
    logic [15:0] penalty;
    logic [15:0] penalty_after;
    aln_retrain_detail_t retrain_detail_q;

    aln_lmgr_link #(
        .LinkIndex(link)
    ) u_link (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_ni),
        .card_id_i                 (regs_i.card_id),
        .enable_i                  (regs_i.link_enable[link]),
        .align_loss_cycles_i       (regs_i.align_loss_cycles),
        .handshake_timeout_i       (regs_i.handshake_timeout),
        .suppressed_i              (suppressed),
        .error_retrain_i           (error_retrain),
        .error_fail_i              (error_fail),
        .lm_sent_i                 (tx_i[link].lm_sent),
        .retrain_request_i         (tx_i[link].retrain_request),
        .fail_request_i            (tx_i[link].fail_request),
        .hold_i                    (tx_i[link].hold),
        .probation_i               (probation),
        .cell_busy_i               (tx_i[link].cell_busy),
        .acked_seq_i               (tx_i[link].acked_seq),
        .next_transmit_seq_i       (tx_i[link].next_transmit_seq),
        .tx_o                      (link_tx[link]),
        .word_seen_i               (rx_i[link].word_seen),
        .align_seen_i              (rx_i[link].align_seen),
        .lm_valid_i                (rx_i[link].lm_valid),
        .lm_word_i                 (rx_i[link].lm_word),
        .next_rcv_seq_i            (rx_i[link].next_rcv_seq),
        .rx_o                      (rx_o[link]),
        .state_o                   (link_state_o[link]),
        .up_o                      (link_up_o[link]),
        .rescue_request_o          (request),
        .rescue_done_i             (rescue_done[link]),
        .link_up_event_o           (events_o[link].link_up),
        .link_failed_event_o       (events_o[link].link_failed),
        .fail_cause_o              (fail_cause),
        .prior_state_o             (prior_state),
        .retrain_event_o           (events_o[link].retrain),
        .retrain_rollover_event_o  (events_o[link].retrain_rollover),
        .retrain_error_rate_event_o(events_o[link].retrain_error_rate),
        .retrain_peer_event_o      (events_o[link].retrain_peer),
        .alignment_lost_event_o    (events_o[link].alignment_lost),
        .retrain_start_o           (retrain_start),
        .counted_failure_o         (counted_failure)
    );

    aln_lmgr_errors u_errors (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .window_i         (regs_i.err_window),
        .threshold_i      (regs_i.err_threshold),
        .up_i             (link_up_o[link]),
        .retrain_started_i(retrain_start),
        .failed_i         (counted_failure),
        .bad_word_i       (rx_i[link].bad_word),
        .error_nak_i      (tx_i[link].error_nak),
        .retrain_o        (error_retrain),
        .fail_o           (error_fail),
        .probation_o      (probation)
    );

    aln_lmgr_damp u_damp (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .enable_i          (regs_i.link_enable[link]),
        .penalty_i         (regs_i.damp_penalty),
        .suppress_i        (regs_i.damp_suppress),
        .reuse_i           (regs_i.damp_reuse),
        .ceiling_i         (regs_i.damp_ceiling),
        .decay_step_i      (decay_step),
        .failure_i         (penalty_failure),
        .suppressed_o      (suppressed),
        .penalty_o         (penalty),
        .penalty_after_o   (penalty_after),
        .suppressed_event_o(events_o[link].damp_suppressed),
        .released_event_o  (events_o[link].damp_released)
    );

    // A failure for a cleared LINK_ENABLE bit adds no penalty
    assign penalty_failure = events_o[link].link_failed && fail_cause != FailDisabled;

    // The snapshot waits until no spray write can still reach the ring. A
    // link copying in UP stays in the spray's view but shows full, and its
    // 32-cycle wait outlasts every write the spray had already decided. Once
    // met, the condition holds until the request ends, because a link that
    // fails or retrains during its copy leaves UP a cycle before the spray
    // reports it drained.
    assign rescue_request[link] = request &&
        (drained_q || spray_drained_i[link] || link_up_o[link]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drained_q <= 1'b0;
      end else begin
        drained_q <= rescue_request[link];
      end
    end
    assign first_uncopied[link] = tx_i[link].first_uncopied;
    assign copy_request[link] = link_state_o[link] != LinkFailed;
    assign next_transmit_seq[link] = tx_i[link].next_transmit_seq;

    always_comb begin
      tx_o[link] = link_tx[link];
      tx_o[link].rescue_read = rescue_read[link];
      tx_o[link].rescue_seq = rescue_seq;
    end

    // Sequences at the start of a retrain, reported with its event
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retrain_detail_q <= '0;
      end else begin
        retrain_detail_q.next_transmit_seq <= tx_i[link].next_transmit_seq;
        retrain_detail_q.acked_seq         <= tx_i[link].acked_seq;
      end
    end

    // Error details, each valid with its event
    always_comb begin
      detail_o[link] = '0;
      detail_o[link].align_state = {1'b0, prior_state};
      detail_o[link].retrain = retrain_detail_q;
      detail_o[link].failure.penalty = penalty_after;
      detail_o[link].failure.state = {1'b0, prior_state};
      detail_o[link].failure.cause = fail_cause;
      detail_o[link].damp.penalty = penalty;
      detail_o[link].rescue_ecc.address = tx_i[link].rescue_ecc_slot;
      detail_o[link].rescue_ecc.word = tx_i[link].rescue_ecc_word;
      detail_o[link].rescue_ecc.syndrome = tx_i[link].rescue_ecc_syndrome;
    end

    assign events_o[link].rescued_cell = rescued[link];
    assign events_o[link].rescue_ecc_drop = ecc_drop[link];
  end

  aln_lmgr_rescue u_rescue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .request_i          (rescue_request),
      .copy_i             (copy_request),
      .first_seq_i        (first_uncopied),
      .next_transmit_seq_i(next_transmit_seq),
      .tx_i               (tx_i),
      .read_o             (rescue_read),
      .read_seq_o         (rescue_seq),
      .done_o             (rescue_done),
      .rescue_valid_o     (rescue_valid_o),
      .rescue_ready_i     (rescue_ready_i),
      .rescue_cell_o      (rescue_cell_o),
      .rescue_tag_o       (rescue_tag_o),
      .rescued_o          (rescued),
      .ecc_drop_o         (ecc_drop)
  );

endmodule
