// Alnaslink-CF fabric adapter top level.
// Ingress packets are cut into cells and sprayed over the links, egress
// cells are put back in order per context and rebuilt into packets, and
// credit flows both ways in control cells. Every unit sits on one clock.
module aln_top
  import aln_pkg::*;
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
  aln_session_open_t session_open;
  logic credit_out_valid;
  logic credit_out_ready;
  aln_cell_t credit_out_cell;

  // Event pulses and link states feed the counter and status registers,
  // which are not built yet, so nothing reads them here.
  /* verilator lint_off UNUSEDSIGNAL */
  aln_voq_events_t voq_events;
  aln_spray_events_t spray_events;
  aln_ltx_events_t [NumLinks-1:0] ltx_events;
  aln_lrx_events_t [NumLinks-1:0] lrx_events;
  aln_lmgr_events_t [NumLinks-1:0] lmgr_events;
  aln_link_state_e [NumLinks-1:0] link_state;
  aln_rob_events_t rob_events;
  aln_reasm_events_t reasm_events;
  aln_csched_events_t csched_events;
  /* verilator lint_on UNUSEDSIGNAL */

  // Initialization gate. No port takes a transfer before every sweep is done.
  logic init_done_q;
  logic seg_tvalid;
  logic seg_tready;
  logic voq_report_valid;
  logic voq_report_ready;

  assign init_done = seg_init_done & voq_init_done & rob_init_done & csched_init_done;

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
      .irq_o      (irq_o)
  );

  // Ingress path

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
      .cells_o        (seg_cells),
      .cells_ready_i  (seg_cells_ready),
      .report_valid_o (seg_report_valid),
      .report_o       (seg_report),
      .init_done_o    (seg_init_done)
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
      .credit_cell_valid_i(credit_in_valid),
      .credit_cell_ready_o(credit_in_ready),
      .credit_cell_i      (credit_in_cell),
      .dst_reachable_i    (dst_reachable),
      .voq_state_valid_o  (voq_state_valid),
      .voq_state_ready_i  (voq_state_ready),
      .voq_state_cell_o   (voq_state_cell),
      .init_done_o        (voq_init_done),
      .events_o           (voq_events)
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
      .dst_link_mask_i   (dst_link_mask),
      .link_up_i         (link_up),
      .tx_status_i       (tx_status),
      .ring_write_o      (ring_write),
      .drained_o         (spray_drained),
      .events_o          (spray_events)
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
        .events_o       (ltx_events[link])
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
        .events_o      (lrx_events[link])
    );
  end

  aln_lmgr #(
      .Cfg(Cfg)
  ) u_lmgr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs),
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
      .events_o       (lmgr_events)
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
      .session_open_i     (session_open),
      .init_done_o        (rob_init_done),
      .events_o           (rob_events)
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
      .events_o       (reasm_events)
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
      .session_open_o   (session_open),
      .credit_valid_o   (credit_out_valid),
      .credit_ready_i   (credit_out_ready),
      .credit_cell_o    (credit_out_cell),
      .src_reachable_i  (dst_reachable),
      .init_done_o      (csched_init_done),
      .events_o         (csched_events)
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
