// Alnaslink-CF fabric adapter top level.
// Ingress packets are cut into cells and sprayed over the links, egress
// cells are put back in order per context and rebuilt into packets, and
// credit flows both ways in control cells. Every unit sits on one clock.
module aln_top
  import aln_pkg::*;
  import aln_csr_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Ingress stream from the TM
    input  logic                              s_axis_tvalid_i,
    output logic                              s_axis_tready_o,
    input  logic              [ BeatBits-1:0] s_axis_tdata_i,
    input  logic              [BeatBytes-1:0] s_axis_tkeep_i,
    input  logic                              s_axis_tlast_i,
    input  aln_ingress_user_t                 s_axis_tuser_i,

    // Egress stream toward the TM
    output logic                             m_axis_tvalid_o,
    input  logic                             m_axis_tready_i,
    output logic             [ BeatBits-1:0] m_axis_tdata_o,
    output logic             [BeatBytes-1:0] m_axis_tkeep_o,
    output logic                             m_axis_tlast_o,
    output aln_egress_user_t                 m_axis_tuser_o,

    // TM depth reports and dequeue commands
    input  logic              tm_report_valid_i,
    output logic              tm_report_ready_o,
    input  aln_depth_report_t tm_report_i,
    output logic              tm_dequeue_valid_o,
    input  logic              tm_dequeue_ready_i,
    output aln_dequeue_cmd_t  tm_dequeue_o,

    // Fabric links
    input  logic      [NumLinks-1:0] pcs_tx_strobe_i,
    output aln_word_t [NumLinks-1:0] pcs_tx_word_o,
    input  logic      [NumLinks-1:0] pcs_rx_valid_i,
    input  aln_word_t [NumLinks-1:0] pcs_rx_word_i,

    // Registers
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o
);

  aln_regs_t regs;
  logic init_done;
  logic seg_init_done;
  logic voq_init_done;
  logic rob_init_done;
  logic csched_init_done;

  // Ingress
  logic seg_restart_valid;
  aln_seg_restart_t seg_restart;
  aln_cell_req_t [1:0] seg_cells;
  logic seg_cells_ready;
  logic seg_report_valid;
  aln_seg_report_t seg_report;
  logic voq_state_valid;
  logic voq_state_ready;
  aln_cell_t voq_state_cell;
  aln_ring_write_t [SprayLanes-1:0] ring_write;
  aln_link_mask_t spray_drained;

  // Link layer
  aln_rx_to_tx_t [NumLinks-1:0] rx_to_tx;
  aln_tx_to_rx_t [NumLinks-1:0] tx_to_rx;
  aln_lmgr_to_tx_t [NumLinks-1:0] lmgr_to_tx;
  aln_tx_to_lmgr_t [NumLinks-1:0] tx_to_lmgr;
  aln_rx_to_lmgr_t [NumLinks-1:0] rx_to_lmgr;
  aln_lmgr_to_rx_t [NumLinks-1:0] lmgr_to_rx;
  aln_tx_status_t [NumLinks-1:0] tx_status;
  aln_link_mask_t link_up;
  aln_rx_cell_t [NumLinks-1:0] rx_cells;
  aln_link_mask_t rx_pop;
  logic rescue_valid;
  logic rescue_ready;
  aln_cell_t rescue_cell;
  aln_copy_tag_t rescue_tag;

  // Egress
  logic credit_in_valid;
  logic credit_in_ready;
  aln_cell_t credit_in_cell;
  logic voq_state_in_valid;
  logic voq_state_in_ready;
  aln_cell_t voq_state_in_cell;
  aln_reach_cell_t reach_cell;
  logic reach_ready;
  aln_link_mask_t [NumCards-1:0] dst_link_mask;
  aln_card_mask_t dst_reachable;
  aln_release_cell_t [1:0] release_cells;
  logic release_ready;
  aln_rob_window_t rob_window;
  aln_pool_release_t pool_release;
  aln_pool_release_t pool_drop;
  aln_rob_seen_t rob_seen;
  aln_seen_query_t seen_query;
  aln_bytes_t pool_held;
  aln_session_open_t session_open;
  logic credit_out_valid;
  logic credit_out_ready;
  aln_cell_t credit_out_cell;

  // Events toward the counters
  aln_voq_events_t voq_events;
  aln_seg_events_t seg_events;
  aln_spray_events_t spray_events;
  aln_ltx_events_t [NumLinks-1:0] ltx_events;
  aln_lrx_events_t [NumLinks-1:0] lrx_events;
  aln_lmgr_events_t [NumLinks-1:0] lmgr_events;
  aln_link_state_e [NumLinks-1:0] link_state;
  aln_rob_events_t rob_events;
  aln_rob_detail_t rob_detail;
  aln_spray_detail_t spray_detail;
  aln_voq_detail_t voq_detail;
  aln_ltx_detail_t [NumLinks-1:0] ltx_detail;
  aln_lrx_detail_t [NumLinks-1:0] lrx_detail;
  aln_lmgr_detail_t [NumLinks-1:0] lmgr_detail;
  aln_reasm_events_t reasm_events;
  aln_reasm_detail_t reasm_detail;
  aln_csched_events_t csched_events;
  aln_csched_detail_t csched_detail;
  logic csr_init_done;
  logic [NumLinks-1:0][NumLinkCounters-1:0] link_counts;
  logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorKindBits-1:0] link_errors;
  aln_ctx_index_t [1:0] ctx_cell_index;
  logic [1:0][NumCtxCells-1:0] ctx_cell_counts;
  aln_ctx_index_t ctx_timeout_index;
  logic [NumCtxTimeouts-1:0] ctx_timeout_counts;
  aln_ctx_index_t ctx_release_index;
  logic [NumCtxReleases-1:0] ctx_release_counts;
  logic [NumBlockCounters-1:0][BlockIncrementBits-1:0] block_counts;
  logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorDetailBits-1:0] link_details;
  logic [1:0][ErrorDetailBits-1:0] ctx_cell_details;
  logic [ErrorDetailBits-1:0] ctx_timeout_detail;
  logic [NumBlockErrors-1:0][ErrorDetailBits-1:0] block_details;
  logic [NumBlockErrors-1:0][ErrorKindBits-1:0] block_errors;

  // Initialization gate. No port takes a transfer before every sweep is done.
  logic init_done_q;
  logic seg_tvalid;
  logic seg_tready;
  logic voq_report_valid;
  logic voq_report_ready;
  aln_regs_t lmgr_regs;
  logic [NumLinks-1:0][NumLinkCounters-1:0] link_counts_gated;
  logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorKindBits-1:0] link_errors_gated;
  logic [1:0][NumCtxCells-1:0] ctx_cell_counts_gated;
  logic [NumCtxTimeouts-1:0] ctx_timeout_counts_gated;
  logic [NumCtxReleases-1:0] ctx_release_counts_gated;
  logic [NumBlockCounters-1:0][BlockIncrementBits-1:0] block_counts_gated;
  logic [NumBlockErrors-1:0][ErrorKindBits-1:0] block_errors_gated;

  assign init_done = seg_init_done & voq_init_done & rob_init_done & csched_init_done &
      csr_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  assign seg_tvalid        = s_axis_tvalid_i & init_done_q;
  assign s_axis_tready_o   = seg_tready & init_done_q;
  assign voq_report_valid  = tm_report_valid_i & init_done_q;
  assign tm_report_ready_o = voq_report_ready & init_done_q;

  // Links stay in DOWN as if disabled until initialization is done, so they
  // take no cell and answer no training word of the peer
  always_comb begin
    lmgr_regs = regs;
    lmgr_regs.link_enable = regs.link_enable & {NumLinks{init_done_q}};
  end

  // Counters and error capture see no event before initialization is done
  assign link_counts_gated        = init_done_q ? link_counts : '0;
  assign link_errors_gated        = init_done_q ? link_errors : '0;
  assign ctx_cell_counts_gated    = init_done_q ? ctx_cell_counts : '0;
  assign ctx_timeout_counts_gated = init_done_q ? ctx_timeout_counts : '0;
  assign ctx_release_counts_gated = init_done_q ? ctx_release_counts : '0;
  assign block_counts_gated       = init_done_q ? block_counts : '0;
  assign block_errors_gated       = init_done_q ? block_errors : '0;

  // Registers

  aln_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .regs_o     (regs),
      .irq_o      (irq_o),

      .link_events_i       (link_counts_gated),
      .link_errors_i       (link_errors_gated),
      .ctx_cell_index_i    (ctx_cell_index),
      .ctx_cell_events_i   (ctx_cell_counts_gated),
      .ctx_timeout_index_i (ctx_timeout_index),
      .ctx_timeout_events_i(ctx_timeout_counts_gated),
      .ctx_release_index_i (ctx_release_index),
      .ctx_release_events_i(ctx_release_counts_gated),
      .block_events_i      (block_counts_gated),
      .block_errors_i      (block_errors_gated),
      .link_details_i      (link_details),
      .ctx_cell_details_i  (ctx_cell_details),
      .ctx_timeout_detail_i(ctx_timeout_detail),
      .block_details_i     (block_details),
      .link_state_i        (link_state),
      .pool_held_i         (pool_held),
      .init_done_o         (csr_init_done)
  );

  // Counter events: link
  always_comb begin
    link_counts = '0;
    link_errors = '0;
    for (int link = 0; link < NumLinks; link++) begin
      link_counts[link][LinkCountCellsSent] = ltx_events[link].cell_sent;
      link_counts[link][LinkCountWordsSent] = ltx_events[link].word_sent;
      link_counts[link][LinkCountCellsReceived] = lrx_events[link].cell_received;
      link_counts[link][LinkCountWordsReceived] = lrx_events[link].word_received;
      link_counts[link][LinkCountCrc32Errors] = lrx_events[link].crc32_error;
      link_counts[link][LinkCountCrc16Errors] = lrx_events[link].crc16_error;
      link_counts[link][LinkCountFramingErrors] = lrx_events[link].framing_error;
      link_counts[link][LinkCountSequenceGaps] = lrx_events[link].sequence_gap;
      link_counts[link][LinkCountDuplicates] = lrx_events[link].duplicate;
      link_counts[link][LinkCountOverruns] = lrx_events[link].overrun;
      link_counts[link][LinkCountMalformed] = lrx_events[link].malformed;
      link_counts[link][LinkCountNullCells] = lrx_events[link].null_cell;
      link_counts[link][LinkCountNaksSentError]      =
          lrx_events[link].nak_sent & ~lrx_events[link].nak_sent_overrun;
      link_counts[link][LinkCountNaksSentOverrun] = lrx_events[link].nak_sent_overrun;
      link_counts[link][LinkCountNaksReceivedError]  =
          ltx_events[link].nak_received & ~ltx_events[link].nak_received_overrun;
      link_counts[link][LinkCountNaksReceivedOverrun] = ltx_events[link].nak_received_overrun;
      link_counts[link][LinkCountReplays] = ltx_events[link].replay_started;
      link_counts[link][LinkCountReplayRollovers] = ltx_events[link].replay_rollover;
      link_counts[link][LinkCountAcksOutOfRange] = ltx_events[link].ack_out_of_range;
      link_counts[link][LinkCountRingEccCorrected] = ltx_events[link].ecc_corrected;
      link_counts[link][LinkCountRingEccUncorrectable] = ltx_events[link].ecc_uncorrectable;
      link_counts[link][LinkCountLinkUps] = lmgr_events[link].link_up;
      link_counts[link][LinkCountFailures] = lmgr_events[link].link_failed;
      link_counts[link][LinkCountHoldExpired] = ltx_events[link].hold_expired;
      link_counts[link][LinkCountRetrainsRollover] = lmgr_events[link].retrain_rollover;
      link_counts[link][LinkCountRetrainsErrorRate] = lmgr_events[link].retrain_error_rate;
      link_counts[link][LinkCountRetrainsPeer] = lmgr_events[link].retrain_peer;
      link_counts[link][LinkCountAlignmentLosses] = lmgr_events[link].alignment_lost;
      link_counts[link][LinkCountDampSuppressed] = lmgr_events[link].damp_suppressed;
      link_counts[link][LinkCountDampReleased] = lmgr_events[link].damp_released;
      link_counts[link][LinkCountRescuedCells] = lmgr_events[link].rescued_cell;
      link_counts[link][LinkCountRescueEccDrops] = lmgr_events[link].rescue_ecc_drop;

      link_errors[link][LinkErrorLinkCrc] = ErrorKindBits'({
        lrx_events[link].crc16_error, lrx_events[link].crc32_error
      });
      link_errors[link][LinkErrorLinkFraming] = ErrorKindBits'({
        lmgr_events[link].alignment_lost,
        lrx_events[link].overrun,
        lrx_events[link].sequence_gap,
        lrx_events[link].framing_error
      });
      link_errors[link][LinkErrorLinkProtocol] = ErrorKindBits'({
        ltx_events[link].ack_out_of_range, lrx_events[link].duplicate
      });
      link_errors[link][LinkErrorLinkMalformed] = ErrorKindBits'({
        lrx_events[link].malformed_type,
        lrx_events[link].malformed_destination,
        lrx_events[link].malformed_length
      });
      link_errors[link][LinkErrorRingEccCorrected] = ErrorKindBits'(ltx_events[link].ecc_corrected);
      link_errors[link][LinkErrorRingEccUncorrectable] = ErrorKindBits'({
        lmgr_events[link].rescue_ecc_drop, ltx_events[link].ecc_uncorrectable
      });
      link_errors[link][LinkErrorLinkRetrain] = ErrorKindBits'({
        lmgr_events[link].retrain_peer,
        lmgr_events[link].retrain_error_rate,
        lmgr_events[link].retrain_rollover
      });
      link_errors[link][LinkErrorLinkFailed] = ErrorKindBits'({
        ltx_events[link].hold_expired, lmgr_events[link].link_failed
      });
      link_errors[link][LinkErrorLinkDamped] = ErrorKindBits'(lmgr_events[link].damp_suppressed);
    end
  end

  // Detail words
  // A class takes the detail of the lowest kind that fired on the link
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      aln_fail_detail_t hold_failure;
      hold_failure = '{
          penalty: '0,
          reserved: '0,
          state: {1'b0, link_state[link]},
          cause: FailHoldExpired
      };

      link_details[link] = '0;
      link_details[link][LinkErrorLinkCrc] = lrx_detail[link].receive;
      link_details[link][LinkErrorLinkFraming] =
          (lrx_events[link].framing_error || lrx_events[link].sequence_gap ||
           lrx_events[link].overrun) ? lrx_detail[link].receive :
          ErrorDetailBits'(lmgr_detail[link].align_state);
      link_details[link][LinkErrorLinkProtocol] =
          lrx_events[link].duplicate ? lrx_detail[link].receive : ltx_detail[link].ack;
      link_details[link][LinkErrorLinkMalformed] = lrx_detail[link].header;
      link_details[link][LinkErrorRingEccCorrected] = ltx_detail[link].ecc;
      link_details[link][LinkErrorRingEccUncorrectable] =
          ltx_events[link].ecc_uncorrectable ? ltx_detail[link].ecc : lmgr_detail[link].rescue_ecc;
      link_details[link][LinkErrorLinkRetrain] = lmgr_detail[link].retrain;
      link_details[link][LinkErrorLinkFailed] =
          lmgr_events[link].link_failed ? lmgr_detail[link].failure : hold_failure;
      link_details[link][LinkErrorLinkDamped] = lmgr_detail[link].damp;
    end
  end

  assign ctx_cell_details   = rob_detail.lane_drop;
  assign ctx_timeout_detail = rob_detail.timeout;

  always_comb begin
    block_details = '0;
    block_details[BlockErrorSprayDrop] = spray_detail;
    block_details[BlockErrorReasmError] = reasm_detail.released;
    block_details[BlockErrorControlDropped] = rob_detail.control;
    block_details[BlockErrorTmError] = voq_detail.tm;
    if (voq_events.credit_stale || voq_events.session_refused) begin
      block_details[BlockErrorCreditError] = voq_detail.credit;
    end else begin
      block_details[BlockErrorCreditError] = csched_detail.credit;
    end
    block_details[BlockErrorBufferEccCorrected] =
        rob_events.ecc_corrected[0] ? rob_detail.ecc[0] : rob_detail.ecc[1];
    if (rob_events.ecc_uncorrectable[0]) begin
      block_details[BlockErrorBufferEccUncorrectable] = rob_detail.ecc[0];
    end else if (rob_events.ecc_uncorrectable[1]) begin
      block_details[BlockErrorBufferEccUncorrectable] = rob_detail.ecc[1];
    end else begin
      block_details[BlockErrorBufferEccUncorrectable] = reasm_detail.released;
    end
  end

  // Counter events: rob
  always_comb begin
    ctx_cell_index  = rob_events.lane_ctx;
    ctx_cell_counts = '0;
    for (int lane = 0; lane < 2; lane++) begin
      case (rob_events.lane_event[lane])
        RobCellAccepted: ctx_cell_counts[lane][CtxCellAccepted] = 1'b1;
        RobCellDuplicate: ctx_cell_counts[lane][CtxCellDuplicates] = 1'b1;
        RobCellOutOfWindow: ctx_cell_counts[lane][CtxCellOutOfWindow] = 1'b1;
        RobCellWrongSession: ctx_cell_counts[lane][CtxCellWrongSession] = 1'b1;
        default: ;
      endcase
    end

    ctx_timeout_index                              = rob_events.timeout_ctx;
    ctx_timeout_counts                             = '0;
    ctx_timeout_counts[CtxTimeoutTimeouts]         = rob_events.timeout;
    ctx_timeout_counts[CtxTimeoutPacketsLost]      = rob_events.packet_lost;
    ctx_timeout_counts[CtxTimeoutDiscarded]        = rob_events.tail_discard;

    ctx_release_index                              = rob_events.released_ctx;
    ctx_release_counts                             = '0;
    ctx_release_counts[CtxReleasePacketsDelivered] = rob_events.packet_released;
  end

  // Counter events: block
  always_comb begin
    block_counts = '0;
    block_errors = '0;
    for (int link = 0; link < NumLinks; link++) begin
      block_counts[BlockCountRingEccCorrected] += BlockIncrementBits'(ltx_events[link].ecc_corrected);
      block_counts[BlockCountRingEccUncorrectable] +=
          BlockIncrementBits'(ltx_events[link].ecc_uncorrectable);
      block_counts[BlockCountRescueEccDrops] += BlockIncrementBits'(lmgr_events[link].rescue_ecc_drop);
      block_counts[BlockCountMalformedLength] += BlockIncrementBits'(lrx_events[link].malformed_length);
      block_counts[BlockCountMalformedDestination] +=
          BlockIncrementBits'(lrx_events[link].malformed_destination);
      block_counts[BlockCountMalformedType] += BlockIncrementBits'(lrx_events[link].malformed_type);
    end
    block_counts[BlockCountBufferEccCorrected] =
        BlockIncrementBits'($countones(rob_events.ecc_corrected));
    block_counts[BlockCountBufferEccUncorrectable] =
        BlockIncrementBits'($countones(rob_events.ecc_uncorrectable));
    block_counts[BlockCountSessionResets] = BlockIncrementBits'(rob_events.session_reset);
    block_counts[BlockCountControlDropped] = BlockIncrementBits'(rob_events.control_dropped);
    block_counts[BlockCountDequeueCommands] = BlockIncrementBits'(voq_events.dequeue_command);
    block_counts[BlockCountPacketsSegmented] = BlockIncrementBits'(seg_events.packet_segmented);
    block_counts[BlockCountPacketsDiscarded] = BlockIncrementBits'(seg_events.packet_discarded);
    block_counts[BlockCountCreditReceivedBytes] =
        voq_events.credit_entry ? BlockIncrementBits'(voq_events.credit_bytes) : '0;
    block_counts[BlockCountCreditReturnBytes] =
        voq_events.credit_returned ? BlockIncrementBits'(voq_events.returned_bytes) : '0;
    block_counts[BlockCountUnreachableDrops] = BlockIncrementBits'(spray_events.unreachable_drop);
    block_counts[BlockCountTurnedBack] = BlockIncrementBits'(spray_events.turned_back);
    block_counts[BlockCountTmCountMismatches] = BlockIncrementBits'(voq_events.tm_count_mismatch);
    block_counts[BlockCountTmNoCommands] = BlockIncrementBits'(voq_events.tm_no_command);
    block_counts[BlockCountCreditStale] = BlockIncrementBits'(voq_events.credit_stale);
    block_counts[BlockCountSessionsAdopted] = BlockIncrementBits'(voq_events.session_adopted);
    block_counts[BlockCountSessionsRefused] = BlockIncrementBits'(voq_events.session_refused);
    block_counts[BlockCountSessionsOpened] = BlockIncrementBits'(csched_events.session_opened);
    block_counts[BlockCountStaleState] = BlockIncrementBits'(csched_events.stale_state);
    block_counts[BlockCountStateWrongSession] = BlockIncrementBits'(csched_events.wrong_session);
    block_counts[BlockCountPoolFull] = BlockIncrementBits'(csched_events.pool_full);
    block_counts[BlockCountSourcesLost] = BlockIncrementBits'(csched_events.source_lost);
    block_counts[BlockCountCreditIssued] = BlockIncrementBits'(csched_events.credit_issued);
    block_counts[BlockCountCreditReturned] = BlockIncrementBits'(csched_events.credit_returned);
    block_counts[BlockCountAuditRepaired] = BlockIncrementBits'(csched_events.audit_repaired);
    block_counts[BlockCountStateDropped] = BlockIncrementBits'(csched_events.state_dropped);
    block_counts[BlockCountReasmMalformed] = BlockIncrementBits'(reasm_events.malformed);
    block_counts[BlockCountReasmErrorEnds] = BlockIncrementBits'(reasm_events.error_end);
    block_counts[BlockCountReasmEccDrops] = BlockIncrementBits'(reasm_events.ecc_drop);
    block_counts[BlockCountPacketsOut] = BlockIncrementBits'(reasm_events.packet_out);

    block_errors[BlockErrorSprayDrop] = ErrorKindBits'({
      spray_events.turned_back, spray_events.unreachable_drop
    });
    block_errors[BlockErrorTmError] = ErrorKindBits'({
      voq_events.tm_no_command, voq_events.tm_count_mismatch
    });
    block_errors[BlockErrorCreditError] = ErrorKindBits'({
      csched_events.state_dropped,
      csched_events.source_lost,
      csched_events.pool_full,
      csched_events.wrong_session,
      csched_events.stale_state,
      voq_events.session_refused,
      voq_events.credit_stale
    });
    block_errors[BlockErrorBufferEccCorrected] = ErrorKindBits'(|rob_events.ecc_corrected);
    block_errors[BlockErrorBufferEccUncorrectable] = ErrorKindBits'({
      reasm_events.ecc_drop, |rob_events.ecc_uncorrectable
    });
    block_errors[BlockErrorReasmError] = ErrorKindBits'({
      reasm_events.error_end, reasm_events.malformed
    });
    block_errors[BlockErrorControlDropped] = ErrorKindBits'(rob_events.control_dropped);
  end

  // Ingress path

  aln_voq_id_t seg_old_voq;
  logic seg_old;
  aln_seg #(
      .Cfg(Cfg)
  ) u_seg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs),
      .s_axis_tvalid_i(seg_tvalid),
      .s_axis_tready_o(seg_tready),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .restart_valid_i(seg_restart_valid),
      .restart_i      (seg_restart),
      .old_voq_o      (seg_old_voq),
      .old_i          (seg_old),
      .cells_o        (seg_cells),
      .cells_ready_i  (seg_cells_ready),
      .report_valid_o (seg_report_valid),
      .report_o       (seg_report),
      .init_done_o    (seg_init_done),
      .events_o       (seg_events)
  );

  aln_voq #(
      .Cfg(Cfg)
  ) u_voq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_i             (regs),
      .tm_report_valid_i  (voq_report_valid),
      .tm_report_ready_o  (voq_report_ready),
      .tm_report_i        (tm_report_i),
      .tm_dequeue_valid_o (tm_dequeue_valid_o),
      .tm_dequeue_ready_i (tm_dequeue_ready_i),
      .tm_dequeue_o       (tm_dequeue_o),
      .seg_report_valid_i (seg_report_valid),
      .seg_report_i       (seg_report),
      .seg_restart_valid_o(seg_restart_valid),
      .seg_restart_o      (seg_restart),
      .seg_old_voq_i      (seg_old_voq),
      .seg_old_o          (seg_old),
      .credit_cell_valid_i(credit_in_valid),
      .credit_cell_ready_o(credit_in_ready),
      .credit_cell_i      (credit_in_cell),
      .dst_reachable_i    (dst_reachable),
      .voq_state_valid_o  (voq_state_valid),
      .voq_state_ready_i  (voq_state_ready),
      .voq_state_cell_o   (voq_state_cell),
      .init_done_o        (voq_init_done),
      .events_o           (voq_events),
      .detail_o           (voq_detail)
  );

  aln_spray #(
      .Cfg(Cfg)
  ) u_spray (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs),
      .data_cells_i      (seg_cells),
      .data_cells_ready_o(seg_cells_ready),
      .voq_state_valid_i (voq_state_valid),
      .voq_state_ready_o (voq_state_ready),
      .voq_state_cell_i  (voq_state_cell),
      .credit_valid_i    (credit_out_valid),
      .credit_ready_o    (credit_out_ready),
      .credit_cell_i     (credit_out_cell),
      .rescue_valid_i    (rescue_valid),
      .rescue_ready_o    (rescue_ready),
      .rescue_cell_i     (rescue_cell),
      .rescue_tag_i      (rescue_tag),
      .dst_link_mask_i   (dst_link_mask),
      .link_up_i         (link_up),
      .tx_status_i       (tx_status),
      .ring_write_o      (ring_write),
      .drained_o         (spray_drained),
      .events_o          (spray_events),
      .detail_o          (spray_detail)
  );

  // Link layer


  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    aln_ltx #(
        .Cfg      (Cfg),
        .LinkIndex(link)
    ) u_ltx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .regs_i         (regs),
        .ring_write_i   (ring_write),
        .pcs_tx_strobe_i(pcs_tx_strobe_i[link]),
        .pcs_tx_word_o  (pcs_tx_word_o[link]),
        .rx_to_tx_i     (rx_to_tx[link]),
        .tx_to_rx_o     (tx_to_rx[link]),
        .lmgr_i         (lmgr_to_tx[link]),
        .lmgr_o         (tx_to_lmgr[link]),
        .status_o       (tx_status[link]),
        .events_o       (ltx_events[link]),
        .detail_o       (ltx_detail[link])
    );

    aln_lrx #(
        .Cfg      (Cfg),
        .LinkIndex(link)
    ) u_lrx (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .regs_i        (regs),
        .pcs_rx_valid_i(pcs_rx_valid_i[link]),
        .pcs_rx_word_i (pcs_rx_word_i[link]),
        .rx_to_tx_o    (rx_to_tx[link]),
        .tx_to_rx_i    (tx_to_rx[link]),
        .lmgr_o        (rx_to_lmgr[link]),
        .lmgr_i        (lmgr_to_rx[link]),
        .cell_o        (rx_cells[link]),
        .cell_pop_i    (rx_pop[link]),
        .events_o      (lrx_events[link]),
        .detail_o      (lrx_detail[link])
    );
  end

  aln_lmgr #(
      .Cfg(Cfg)
  ) u_lmgr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (lmgr_regs),
      .tx_i           (tx_to_lmgr),
      .tx_o           (lmgr_to_tx),
      .rx_i           (rx_to_lmgr),
      .rx_o           (lmgr_to_rx),
      .link_state_o   (link_state),
      .link_up_o      (link_up),
      .spray_drained_i(spray_drained),
      .rescue_valid_o (rescue_valid),
      .rescue_ready_i (rescue_ready),
      .rescue_cell_o  (rescue_cell),
      .rescue_tag_o   (rescue_tag),
      .events_o       (lmgr_events),
      .detail_o       (lmgr_detail)
  );

  // Egress path

  aln_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_i             (regs),
      .rx_cells_i         (rx_cells),
      .rx_pop_o           (rx_pop),
      .credit_cell_valid_o(credit_in_valid),
      .credit_cell_ready_i(credit_in_ready),
      .credit_cell_o      (credit_in_cell),
      .voq_state_valid_o  (voq_state_in_valid),
      .voq_state_ready_i  (voq_state_in_ready),
      .voq_state_cell_o   (voq_state_in_cell),
      .reach_cell_o       (reach_cell),
      .reach_ready_i      (reach_ready),
      .release_o          (release_cells),
      .release_ready_i    (release_ready),
      .window_o           (rob_window),
      .pool_release_o     (pool_release),
      .pool_drop_o        (pool_drop),
      .seen_query_i       (seen_query),
      .seen_o             (rob_seen),
      .session_open_i     (session_open),
      .init_done_o        (rob_init_done),
      .events_o           (rob_events),
      .detail_o           (rob_detail)
  );

  aln_reasm #(
      .Cfg(Cfg)
  ) u_reasm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs),
      .release_i      (release_cells),
      .release_ready_o(release_ready),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .events_o       (reasm_events),
      .detail_o       (reasm_detail)
  );

  aln_csched #(
      .Cfg(Cfg)
  ) u_csched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .regs_i           (regs),
      .voq_state_valid_i(voq_state_in_valid),
      .voq_state_ready_o(voq_state_in_ready),
      .voq_state_cell_i (voq_state_in_cell),
      .window_i         (rob_window),
      .pool_release_i   (pool_release),
      .pool_drop_i      (pool_drop),
      .seen_i           (rob_seen),
      .seen_query_o     (seen_query),
      .session_open_o   (session_open),
      .credit_valid_o   (credit_out_valid),
      .credit_ready_i   (credit_out_ready),
      .credit_cell_o    (credit_out_cell),
      .src_reachable_i  (dst_reachable),
      .init_done_o      (csched_init_done),
      .pool_held_o      (pool_held),
      .events_o         (csched_events),
      .detail_o         (csched_detail)
  );

  aln_reach #(
      .Cfg(Cfg)
  ) u_reach (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs),
      .reach_cell_i   (reach_cell),
      .reach_ready_o  (reach_ready),
      .link_up_i      (link_up),
      .dst_link_mask_o(dst_link_mask),
      .dst_reachable_o(dst_reachable)
  );

endmodule
