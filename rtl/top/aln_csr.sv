// APB4 register block: configuration, counters, error capture, interrupts.
// Configuration registers sit in flops and complete without wait states.
// Block counters are flops read directly, while the per-link and
// per-context counters sit in RAM tables and are read through a snapshot
// window (CNT_SELECT, CNT_VALUE_LO/HI) whose reads wait for the snapshot.
// The logic sits in submodules of a size that can be laid out one by one.
module aln_csr
  import aln_pkg::*;
  import aln_csr_pkg::*;
#(
    // Sizes come from the package constants of the selected build
    /* verilator lint_off UNUSEDPARAM */
    parameter aln_cfg_t Cfg = AlnCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             init_done_i,
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic      [11:0] paddr_i,
    input  logic      [31:0] pwdata_i,
    input  logic      [ 3:0] pstrb_i,
    // Every access is allowed, so the protection attributes are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,
    output aln_regs_t        regs_o,
    output logic             irq_o,

    // Counter events
    input logic [NumLinks-1:0][NumLinkCounters-1:0] link_events_i,
    input logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorKindBits-1:0] link_errors_i,
    input aln_ctx_index_t [1:0] ctx_cell_index_i,
    input logic [1:0][NumCtxCells-1:0] ctx_cell_events_i,
    input aln_ctx_index_t ctx_timeout_index_i,
    input logic [NumCtxTimeouts-1:0] ctx_timeout_events_i,
    input aln_ctx_index_t ctx_release_index_i,
    input logic [NumCtxReleases-1:0] ctx_release_events_i,
    input logic [NumBlockCounters-1:0][BlockIncrementBits-1:0] block_events_i,
    input logic [NumBlockErrors-1:0][ErrorKindBits-1:0] block_errors_i,
    input logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorDetailBits-1:0] link_details_i,
    input logic [1:0][ErrorDetailBits-1:0] ctx_cell_details_i,
    input logic [ErrorDetailBits-1:0] ctx_timeout_detail_i,
    input logic [NumBlockErrors-1:0][ErrorDetailBits-1:0] block_details_i,
    input aln_link_state_e [NumLinks-1:0] link_state_i,
    input aln_bytes_t pool_held_i,

    output logic init_done_o
);

  localparam int unsigned CaptureIndexBits = 9;
  localparam int unsigned LinkEntryBits = (NumLinks > 1) ? $clog2(NumLinks) : 1;
  localparam int unsigned LinkCounterBits = (NumLinkCounters > 1) ? $clog2(NumLinkCounters) : 1;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [NumCtxCells-1:0][CountBits-1:0] cell_row_t;
  typedef logic [NumCtxTimeouts-1:0][CountBits-1:0] timeout_row_t;
  typedef logic [NumCtxReleases-1:0][CountBits-1:0] release_row_t;

  logic [31:0] status_read;

  // Registered events
  logic [NumLinks-1:0][NumLinkCounters-1:0] link_events;
  aln_ctx_index_t [1:0] cell_index;
  logic [1:0][NumCtxCells-1:0] cell_events;
  aln_ctx_index_t timeout_index;
  logic [NumCtxTimeouts-1:0] timeout_events;
  aln_ctx_index_t release_index;
  logic [NumCtxReleases-1:0] release_events;

  // Snapshot window
  // The tables take only the low bits of the select fields that they need
  /* verilator lint_off UNUSEDSIGNAL */
  logic [8:0] select_entry;
  logic [5:0] select_counter;
  /* verilator lint_on UNUSEDSIGNAL */
  logic link_request;
  logic context_request;
  logic link_done;
  count_t link_value;
  cell_row_t [1:0] cell_row;
  timeout_row_t timeout_row;
  release_row_t release_row;
  logic [1:0] cell_init_done;
  logic timeout_init_done;
  logic release_init_done;
  logic sweep_init_done;

  // Errors
  logic [NumErrors-1:0] error_fire;
  logic [NumErrors-1:0] error_multiple;
  logic [NumErrors-1:0][CaptureIndexBits-1:0] error_index;
  logic [NumErrors-1:0][ErrorKindBits-1:0] error_kinds;
  logic [NumErrors-1:0][ErrorDetailBits-1:0] error_detail;
  logic [NumErrors-1:0] status_clear;
  logic [NumErrors-1:0] rearm;
  logic [NumErrors-1:0] error_enable;
  logic [NumErrors-1:0] error_status;
  logic [NumErrors-1:0] error_pending;
  logic [NumErrors-1:0] captured;
  logic [NumErrors-1:0] overflow;
  logic [NumErrors-1:0][CaptureIndexBits-1:0] capture_index;
  logic [NumErrors-1:0][ErrorKindBits-1:0] capture_kinds;
  logic [NumErrors-1:0][31:0] capture_time;
  logic [NumErrors-1:0][ErrorDetailBits-1:0] capture_detail;

  // APB front end and configuration registers
  aln_csr_registers u_registers (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .regs_o             (regs_o),
      .status_read_i      (status_read),
      .sweep_init_done_i  (sweep_init_done),
      .cell_init_done_i   (cell_init_done),
      .timeout_init_done_i(timeout_init_done),
      .release_init_done_i(release_init_done),
      .init_done_o        (init_done_o),
      .link_request_o     (link_request),
      .context_request_o  (context_request),
      .select_entry_o     (select_entry),
      .select_counter_o   (select_counter),
      .link_done_i        (link_done),
      .link_value_i       (link_value),
      .cell_row_i         (cell_row),
      .timeout_row_i      (timeout_row),
      .release_row_i      (release_row),
      .status_clear_o     (status_clear),
      .rearm_o            (rearm),
      .enable_o           (error_enable)
  );

  // Event inputs, block counters and status reads
  aln_csr_status #(
      .CaptureIndexBits(CaptureIndexBits)
  ) u_status (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .pready_i            (pready_o),
      .paddr_i             (paddr_i),
      .read_o              (status_read),
      .link_events_i       (link_events_i),
      .link_errors_i       (link_errors_i),
      .ctx_cell_index_i    (ctx_cell_index_i),
      .ctx_cell_events_i   (ctx_cell_events_i),
      .ctx_timeout_index_i (ctx_timeout_index_i),
      .ctx_timeout_events_i(ctx_timeout_events_i),
      .ctx_release_index_i (ctx_release_index_i),
      .ctx_release_events_i(ctx_release_events_i),
      .block_events_i      (block_events_i),
      .block_errors_i      (block_errors_i),
      .link_details_i      (link_details_i),
      .ctx_cell_details_i  (ctx_cell_details_i),
      .ctx_timeout_detail_i(ctx_timeout_detail_i),
      .block_details_i     (block_details_i),
      .link_state_i        (link_state_i),
      .pool_held_i         (pool_held_i),
      .link_events_o       (link_events),
      .cell_index_o        (cell_index),
      .cell_events_o       (cell_events),
      .timeout_index_o     (timeout_index),
      .timeout_events_o    (timeout_events),
      .release_index_o     (release_index),
      .release_events_o    (release_events),
      .error_fire_o        (error_fire),
      .error_multiple_o    (error_multiple),
      .error_index_o       (error_index),
      .error_kinds_o       (error_kinds),
      .error_detail_o      (error_detail),
      .error_status_i      (error_status),
      .error_pending_i     (error_pending),
      .captured_i          (captured),
      .overflow_i          (overflow),
      .capture_index_i     (capture_index),
      .capture_kinds_i     (capture_kinds),
      .capture_time_i      (capture_time),
      .capture_detail_i    (capture_detail)
  );

  // Per-link counters
  aln_csr_sweep #(
      .Entries  (NumLinks),
      .Counters (NumLinkCounters),
      .CountBits(CountBits)
  ) u_link_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .events_i          (link_events),
      .snapshot_valid_i  (link_request),
      .snapshot_entry_i  (LinkEntryBits'(select_entry)),
      .snapshot_counter_i(LinkCounterBits'(select_counter)),
      .snapshot_done_o   (link_done),
      .snapshot_value_o  (link_value),
      .init_done_o       (sweep_init_done)
  );

  // Per-context counters, one table per update source
  for (genvar lane = 0; lane < 2; lane++) begin : g_cell_lane
    aln_csr_lane #(
        .Entries  (NumContexts),
        .Columns  (NumCtxCells),
        .CountBits(CountBits)
    ) u_cells (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .update_entry_i  (cell_index[lane]),
        .update_columns_i(cell_events[lane]),
        .read_valid_i    (context_request),
        .read_entry_i    (CtxIndexBits'(select_entry)),
        .read_row_o      (cell_row[lane]),
        .init_done_o     (cell_init_done[lane])
    );
  end

  aln_csr_lane #(
      .Entries  (NumContexts),
      .Columns  (NumCtxTimeouts),
      .CountBits(CountBits)
  ) u_timeouts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .update_entry_i  (timeout_index),
      .update_columns_i(timeout_events),
      .read_valid_i    (context_request),
      .read_entry_i    (CtxIndexBits'(select_entry)),
      .read_row_o      (timeout_row),
      .init_done_o     (timeout_init_done)
  );

  aln_csr_lane #(
      .Entries  (NumContexts),
      .Columns  (NumCtxReleases),
      .CountBits(CountBits)
  ) u_releases (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .update_entry_i  (release_index),
      .update_columns_i(release_events),
      .read_valid_i    (context_request),
      .read_entry_i    (CtxIndexBits'(select_entry)),
      .read_row_o      (release_row),
      .init_done_o     (release_init_done)
  );

  // Error capture and interrupt
  aln_csr_errors #(
      .Classes(NumErrors),
      .IndexBits(CaptureIndexBits),
      .KindBits(ErrorKindBits),
      .DetailBits(ErrorDetailBits)
  ) u_errors (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fire_i          (error_fire),
      .multiple_i      (error_multiple),
      .index_i         (error_index),
      .kinds_i         (error_kinds),
      .detail_i        (error_detail),
      .status_clear_i  (status_clear),
      .rearm_i         (rearm),
      .enable_i        (error_enable),
      .status_o        (error_status),
      .pending_o       (error_pending),
      .captured_o      (captured),
      .overflow_o      (overflow),
      .capture_index_o (capture_index),
      .capture_kinds_o (capture_kinds),
      .capture_time_o  (capture_time),
      .capture_detail_o(capture_detail),
      .irq_o           (irq_o)
  );

endmodule
