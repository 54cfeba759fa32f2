// APB4 register block: configuration, counters, error capture, interrupts.
// Configuration registers sit in flops and complete without wait states.
// Block counters are flops read directly, while the per-link and
// per-context counters sit in RAM tables and are read through a snapshot
// window (CNT_SELECT, CNT_VALUE_LO/HI) whose reads wait for the snapshot.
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

  logic [NumRegs-1:0][31:0] value_q;
  logic [NumRegs-1:0] hit;
  logic mapped;
  logic ready_q;
  logic own_init_done;
  logic access;
  logic access_done;
  logic write_done;
  logic read_done;
  logic value_wait;
  logic value_read_q;
  logic pending_late_q;
  logic unmapped_q;
  logic [31:0] read_q;
  logic [BlockCountBits-33:0] high_candidate_q;
  logic [BlockCountBits-33:0] high_candidate;
  logic [31:0] byte_mask;
  logic arm_buffer_q;
  logic arm_ring_q;
  logic [31:0] read_value;

  logic block_hit;
  logic [5:0] block_select;

  // Registered event inputs
  logic [NumLinks-1:0][NumLinkCounters-1:0] link_events_q;
  logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorKindBits-1:0] link_errors_q;
  aln_ctx_index_t [1:0] cell_index_q;
  logic [1:0][NumCtxCells-1:0] cell_events_q;
  aln_ctx_index_t timeout_index_q;
  logic [NumCtxTimeouts-1:0] timeout_events_q;
  aln_ctx_index_t release_index_q;
  logic [NumCtxReleases-1:0] release_events_q;
  logic [NumBlockCounters-1:0][BlockIncrementBits-1:0] block_events_q;
  logic [NumBlockErrors-1:0][ErrorKindBits-1:0] block_errors_q;
  logic [NumLinks-1:0][NumLinkErrors-1:0][ErrorDetailBits-1:0] link_details_q;
  logic [1:0][ErrorDetailBits-1:0] cell_details_q;
  logic [ErrorDetailBits-1:0] timeout_detail_q;
  logic [NumBlockErrors-1:0][ErrorDetailBits-1:0] block_details_q;
  // Block counters and the high-half latch
  logic [NumBlockCounters-1:0][BlockCountBits-1:0] block_count_q;
  logic high_valid_q;
  logic [5:0] high_index_q;
  logic [BlockCountBits-33:0] high_latch_q;

  // Snapshot window
  logic select_table;
  logic [8:0] select_entry;
  logic [5:0] select_counter;
  logic select_written_q;
  logic snapshot_pending_q;
  logic link_pending_q;
  count_t snapshot_value_q;
  logic link_request;
  logic context_request;
  logic context_fetch_q;
  logic [5:0] context_counter_q;
  logic empty_request;
  logic link_done;
  count_t link_value;
  count_t context_value;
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
  logic [NumErrors-1:0] error_status;
  logic [NumErrors-1:0] error_pending;
  logic [NumErrors-1:0] captured;
  logic [NumErrors-1:0] overflow;
  logic [NumErrors-1:0][CaptureIndexBits-1:0] capture_index;
  logic [NumErrors-1:0][ErrorKindBits-1:0] capture_kinds;
  logic [NumErrors-1:0][31:0] capture_time;
  logic [NumErrors-1:0][ErrorDetailBits-1:0] capture_detail;
  // Initialization gate, registered so pready never follows a reset edge
  assign own_init_done = sweep_init_done & (&cell_init_done) & timeout_init_done &
      release_init_done;
  assign init_done_o = own_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= init_done_i & own_init_done;
    end
  end

  // Address decode
  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      hit[index] = paddr_i[11:2] == RegOffset[index][11:2];
    end
  end

  assign mapped = |hit;
  assign block_hit = mapped && paddr_i[11:9] == 3'b011;
  assign block_select = paddr_i[8:3];

  // A read of the snapshot value waits while the snapshot is being taken, and
  // one cycle longer because the read data is registered a cycle ahead.
  assign value_wait = value_read_q && (snapshot_pending_q || pending_late_q);
  assign access = psel_i && penable_i && ready_q;
  assign access_done = access && !value_wait;
  assign write_done = access_done && pwrite_i;
  assign read_done = access_done && !pwrite_i;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  // Configuration storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NumRegs; index++) begin
        value_q[index] <= (RegAccess[index] == AccessRw) ? RegReset[index] : '0;
      end
    end else begin
      for (int index = 0; index < NumRegs; index++) begin
        if (write_done && hit[index] && RegAccess[index] == AccessRw) begin
          value_q[index] <= (value_q[index] & ~byte_mask) | (pwdata_i & byte_mask & RegMask[index]);
        end
      end
    end
  end

  // Injection arm pulses, in step with the field values they use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_buffer_q <= 1'b0;
      arm_ring_q   <= 1'b0;
    end else begin
      arm_buffer_q <= write_done && hit[EccInjectArmIndex] && pstrb_i[0] && pwdata_i[0];
      arm_ring_q   <= write_done && hit[EccInjectArmIndex] && pstrb_i[0] && pwdata_i[1];
    end
  end

  // Write-one-to-clear bits
  assign status_clear = (write_done && hit[IntStatusIndex]) ? NumErrors'(pwdata_i & byte_mask) : '0;
  assign rearm = (write_done && hit[CaptureValidIndex]) ? NumErrors'(pwdata_i & byte_mask) : '0;

  // Event inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_events_q    <= '0;
      link_errors_q    <= '0;
      cell_index_q     <= '0;
      cell_events_q    <= '0;
      timeout_index_q  <= '0;
      timeout_events_q <= '0;
      release_index_q  <= '0;
      release_events_q <= '0;
      block_events_q   <= '0;
      block_errors_q   <= '0;
      link_details_q   <= '0;
      cell_details_q   <= '0;
      timeout_detail_q <= '0;
      block_details_q  <= '0;
    end else begin
      link_events_q    <= link_events_i;
      link_errors_q    <= link_errors_i;
      cell_index_q     <= ctx_cell_index_i;
      cell_events_q    <= ctx_cell_events_i;
      timeout_index_q  <= ctx_timeout_index_i;
      timeout_events_q <= ctx_timeout_events_i;
      release_index_q  <= ctx_release_index_i;
      release_events_q <= ctx_release_events_i;
      block_events_q   <= block_events_i;
      block_errors_q   <= block_errors_i;
      link_details_q   <= link_details_i;
      cell_details_q   <= ctx_cell_details_i;
      timeout_detail_q <= ctx_timeout_detail_i;
      block_details_q  <= block_details_i;
    end
  end

  // Block counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
    end else begin
      for (int counter = 0; counter < NumBlockCounters; counter++) begin
        block_count_q[counter] <= block_count_q[counter] + BlockCountBits'(block_events_q[counter]);
      end
    end
  end

  // Reading the low half latches the high half of the same counter, so a
  // low-then-high pair reads one value even if the counter moves between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
      high_index_q <= '0;
      high_latch_q <= '0;
    end else if (read_done && block_hit && !paddr_i[2]) begin
      high_valid_q <= 1'b1;
      high_index_q <= block_select;
      high_latch_q <= high_candidate_q;
    end
  end

  // Snapshot window. A link snapshot still on its way when another select
  // is written is ignored, so the window always shows the latest select.
  assign select_table = value_q[CntSelectIndex][24];
  assign select_entry = value_q[CntSelectIndex][16:8];
  assign select_counter = value_q[CntSelectIndex][5:0];
  assign link_request = select_written_q && !select_table &&
      32'(select_entry) < NumLinks && 32'(select_counter) < NumLinkCounters;
  assign context_request = select_written_q && select_table &&
      32'(select_entry) < NumContexts && 32'(select_counter) < NumCtxCounters;
  assign empty_request = select_written_q && !link_request && !context_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_written_q   <= 1'b0;
      snapshot_pending_q <= 1'b0;
      link_pending_q     <= 1'b0;
      snapshot_value_q   <= '0;
      context_fetch_q    <= 1'b0;
      context_counter_q  <= '0;
    end else begin
      select_written_q <= write_done && hit[CntSelectIndex];
      context_fetch_q  <= context_request;
      if (context_request) begin
        context_counter_q <= select_counter;
      end
      if (select_written_q) begin
        link_pending_q <= link_request;
      end else if (link_done) begin
        link_pending_q <= 1'b0;
      end

      if (write_done && hit[CntSelectIndex]) begin
        snapshot_pending_q <= 1'b1;
      end else if (empty_request) begin
        snapshot_pending_q <= 1'b0;
        snapshot_value_q   <= '0;
      end else if (link_done && link_pending_q && !select_written_q) begin
        snapshot_pending_q <= 1'b0;
        snapshot_value_q   <= link_value;
      end else if (context_fetch_q && !select_written_q) begin
        snapshot_pending_q <= 1'b0;
        snapshot_value_q   <= context_value;
      end
    end
  end

  // Per-link counters
  aln_csr_sweep #(
      .Entries  (NumLinks),
      .Counters (NumLinkCounters),
      .CountBits(CountBits)
  ) u_link_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .events_i          (link_events_q),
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
        .update_entry_i  (cell_index_q[lane]),
        .update_columns_i(cell_events_q[lane]),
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
      .update_entry_i  (timeout_index_q),
      .update_columns_i(timeout_events_q),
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
      .update_entry_i  (release_index_q),
      .update_columns_i(release_events_q),
      .read_valid_i    (context_request),
      .read_entry_i    (CtxIndexBits'(select_entry)),
      .read_row_o      (release_row),
      .init_done_o     (release_init_done)
  );

  // The two cell lanes count into separate tables, so a cell counter is
  // the sum of both.
  always_comb begin
    context_value = '0;
    for (int counter = 0; counter < NumCtxCounters; counter++) begin
      if (context_counter_q == 6'(counter)) begin
        case (CtxCounterGroup[counter])
          0:
          context_value = cell_row[0][CtxCounterColumn[counter]] +
              cell_row[1][CtxCounterColumn[counter]];
          1: context_value = timeout_row[CtxCounterColumn[counter]];
          default: context_value = release_row[CtxCounterColumn[counter]];
        endcase
      end
    end
  end

  // Error sources. Among links the lowest-numbered one is captured.
  always_comb begin
    error_fire     = '0;
    error_multiple = '0;
    error_index    = '0;
    error_kinds    = '0;
    error_detail   = '0;
    for (int error = 0; error < NumLinkErrors; error++) begin
      for (int link = NumLinks - 1; link >= 0; link--) begin
        if (|link_errors_q[link][error]) begin
          error_multiple[LinkErrorBit[error]] = error_fire[LinkErrorBit[error]];
          error_fire[LinkErrorBit[error]]     = 1'b1;
          error_index[LinkErrorBit[error]]    = CaptureIndexBits'(link);
          error_kinds[LinkErrorBit[error]]    = link_errors_q[link][error];
          error_detail[LinkErrorBit[error]]   = link_details_q[link][error];
        end
      end
    end

    for (int lane = 1; lane >= 0; lane--) begin
      if (|(cell_events_q[lane] & ~(NumCtxCells'(1) << CtxCellAccepted))) begin
        error_multiple[CtxErrorBit[CtxErrorContextDrop]] = error_fire[CtxErrorBit[CtxErrorContextDrop]];
        error_fire[CtxErrorBit[CtxErrorContextDrop]] = 1'b1;
        error_index[CtxErrorBit[CtxErrorContextDrop]] = CaptureIndexBits'(cell_index_q[lane]);
        error_kinds[CtxErrorBit[CtxErrorContextDrop]] = ErrorKindBits'(cell_events_q[lane]);
        error_detail[CtxErrorBit[CtxErrorContextDrop]] = cell_details_q[lane];
      end
    end

    error_fire[CtxErrorBit[CtxErrorContextTimeout]]   = |timeout_events_q;
    error_index[CtxErrorBit[CtxErrorContextTimeout]]  = CaptureIndexBits'(timeout_index_q);
    error_kinds[CtxErrorBit[CtxErrorContextTimeout]]  = ErrorKindBits'(timeout_events_q);
    error_detail[CtxErrorBit[CtxErrorContextTimeout]] = timeout_detail_q;
    for (int error = 0; error < NumBlockErrors; error++) begin
      error_fire[BlockErrorBit[error]]   = |block_errors_q[error];
      error_kinds[BlockErrorBit[error]]  = block_errors_q[error];
      error_detail[BlockErrorBit[error]] = block_details_q[error];
    end
  end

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
      .enable_i        (value_q[IntEnableIndex][NumErrors-1:0]),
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

  // Read mux
  // Every register's value is built without the address, and the address
  // only selects. The selection is an AND-OR over one-hot hits, so it
  // synthesizes as a balanced tree rather than a chain of priority muxes.
  logic [NumRegs-1:0][31:0] reg_value;

  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      reg_value[index] = (RegAccess[index] == AccessRw) ? value_q[index] & RegMask[index] : '0;
    end
    reg_value[IdIndex]              = IdReset;
    reg_value[StatusIndex]          = 32'(ready_q);
    reg_value[CntValueLoIndex]      = snapshot_value_q[31:0];
    reg_value[CntValueHiIndex]      = 32'(snapshot_value_q[CountBits-1:32]);
    reg_value[IntStatusIndex]       = 32'(error_status);
    reg_value[IntPendingIndex]      = 32'(error_pending);
    reg_value[CaptureValidIndex]    = 32'(captured);
    reg_value[CaptureOverflowIndex] = 32'(overflow);

    for (int link = 0; link < NumLinks; link++) begin
      reg_value[LinkState0Index+link/8][4*(link%8)+:4] = {1'b0, link_state_i[link]};
    end
    reg_value[PoolHeldIndex] = 32'(pool_held_i);

    for (int counter = 0; counter < NumBlockCounters; counter++) begin
      reg_value[BlockMalformedLengthLoIndex+2*counter] = block_count_q[counter][31:0];
      reg_value[BlockMalformedLengthLoIndex+2*counter+1] =
          (high_valid_q && high_index_q == 6'(counter)) ? 32'(high_latch_q) :
          32'(block_count_q[counter][BlockCountBits-1:32]);
    end

    for (int error = 0; error < NumErrors; error++) begin
      reg_value[CaptureLinkCrcInfoIndex+2*error] = {
        8'd0, capture_kinds[error], 7'd0, capture_index[error]
      };
      reg_value[CaptureLinkCrcInfoIndex+2*error+1] = capture_time[error];
      reg_value[CaptureLinkCrcDetailIndex+error] = capture_detail[error];
    end
  end

  for (genvar position = 0; position < 32; position++) begin : g_read_bit
    logic [NumRegs-1:0] column;

    always_comb begin
      for (int index = 0; index < NumRegs; index++) begin
        column[index] = hit[index] & reg_value[index][position];
      end
    end

    assign read_value[position] = |column;
  end

  always_comb begin
    high_candidate = '0;
    for (int counter = 0; counter < NumBlockCounters; counter++) begin
      high_candidate |= (block_select == 6'(counter)) ?
          block_count_q[counter][BlockCountBits-1:32] : '0;
    end
  end

  // Read data and the error response are registered from the decode of every
  // cycle of a transfer, so the access phase returns what the address showed
  // one cycle earlier and no port-to-port path is left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q           <= '0;
      unmapped_q       <= 1'b0;
      value_read_q     <= 1'b0;
      pending_late_q   <= 1'b0;
      high_candidate_q <= '0;
    end else begin
      read_q <= (psel_i && !pwrite_i && !access_done) ? read_value : '0;
      unmapped_q <= psel_i && !access_done && !mapped;
      value_read_q     <= psel_i && !pwrite_i && !access_done &&
          (hit[CntValueLoIndex] || hit[CntValueHiIndex]);
      pending_late_q <= snapshot_pending_q;
      high_candidate_q <= high_candidate;
    end
  end

  assign prdata_o  = read_q;
  assign pready_o  = ready_q && !value_wait;
  assign pslverr_o = unmapped_q;

  // Register values toward the units
  always_comb begin
    regs_o = '0;
    regs_o.card_id = aln_card_t'(value_q[CardIdIndex]);
    regs_o.link_enable = aln_link_mask_t'(value_q[LinkEnableIndex]);
    regs_o.ack_latency = value_q[AckLatencyIndex][15:0];
    regs_o.replay_timeout = value_q[ReplayTimeoutIndex][15:0];
    regs_o.align_interval = value_q[AlignIntervalIndex][15:0];
    regs_o.align_loss_cycles = value_q[AlignLossIndex][15:0];
    regs_o.flow_refresh = value_q[FlowRefreshIndex][15:0];
    regs_o.handshake_timeout = value_q[HandshakeTimeoutIndex][15:0];
    regs_o.credit_quantum_log2 = value_q[CreditQuantumIndex][3:0];
    regs_o.allowance_cap = aln_bytes_t'(value_q[AllowanceCapIndex]);
    regs_o.need_cap = aln_bytes_t'(value_q[NeedCapIndex]);
    regs_o.level_high_on = aln_bytes_t'(value_q[LevelHighOnIndex]);
    regs_o.level_high_off = aln_bytes_t'(value_q[LevelHighOffIndex]);
    regs_o.voq_state_pack_timer = value_q[VoqStatePackIndex][15:0];
    regs_o.voq_refresh_step = value_q[VoqRefreshStepIndex][15:0];
    regs_o.credit_pack_timer = value_q[CreditPackIndex][15:0];
    regs_o.credit_refresh = value_q[CreditRefreshIndex][15:0];
    regs_o.window_cells = value_q[WindowCellsIndex][8:0];
    regs_o.pool_bytes = value_q[PoolBytesIndex][23:0];
    regs_o.reorder_timeout = value_q[ReorderTimeoutIndex][23:0];
    regs_o.reach_age_timeout = value_q[ReachAgeIndex][23:0];
    regs_o.source_lost_timeout = value_q[SourceLostIndex][23:0];
    regs_o.port_rate = value_q[PortRateIndex][15:0];
    regs_o.root_rate = value_q[RootRateIndex][15:0];
    regs_o.damp_penalty = value_q[DampPenaltyIndex][15:0];
    regs_o.damp_suppress = value_q[DampSuppressIndex][15:0];
    regs_o.damp_reuse = value_q[DampReuseIndex][15:0];
    regs_o.damp_decay_cycles = value_q[DampDecayIndex][15:0];
    regs_o.damp_ceiling = value_q[DampCeilingIndex][15:0];
    regs_o.err_window = value_q[ErrWindowIndex][23:0];
    regs_o.err_threshold = value_q[ErrThresholdIndex][15:0];
    regs_o.audit_interval = value_q[AuditIntervalIndex][23:0];
    regs_o.ecc_inject = '{
        arm_buffer: arm_buffer_q,
        arm_ring: arm_ring_q,
        link: value_q[EccInjectIndex][28:24],
        double_bit: value_q[EccInjectIndex][20],
        word: value_q[EccInjectIndex][19:16],
        bit1: value_q[EccInjectIndex][15:8],
        bit0: value_q[EccInjectIndex][7:0]
    };

    // Per-port and per-source tables sit at consecutive indices
    for (int port = 0; port < NumPorts; port++) begin
      regs_o.class_strict[port] = value_q[ClassStrict0Index+port][NumClasses-1:0];
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        regs_o.class_weight[port][tclass] =
            value_q[ClassWeight0LoIndex+2*port+tclass/4][8*(tclass%4)+:8];
      end
    end
    for (int card = 0; card < NumCards; card++) begin
      regs_o.source_weight[card] = value_q[SourceWeight0Index+card/4][8*(card%4)+:8];
    end
  end

`ifndef SYNTHESIS
  // APB4 handshake rules
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("penable without psel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> penable_i)
  else $error("setup phase not followed by access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("APB access changed while waiting");
  assert property (@(posedge clk_i) pready_o |-> ready_q)
  else $error("pready before initialization finished");

  // Snapshot window and event inputs
  // A new select abandons the snapshot on its way, so it ends the wait too
  snapshot_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snapshot_pending_q && !select_written_q |->
      ##[0:NumLinks+4] (!snapshot_pending_q || select_written_q))
  else $error("counter snapshot did not complete");
`endif

endmodule
