// Status side of the register block: the event inputs, the block counters,
// the error sources of the capture table and the read mux of every register
// that software cannot write. Event inputs are registered once and then feed
// the block counters here, the counter tables and the error capture. Reads
// are decoded from the APB address like the configuration registers and
// registered, so the two halves of the read data meet only at prdata.
module aln_csr_status
  import aln_pkg::*;
  import aln_csr_pkg::*;
#(
    parameter int unsigned CaptureIndexBits = 9
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic        pready_i,
    // Registers are decoded by word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] read_o,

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

    // Registered events toward the counter tables
    output logic [NumLinks-1:0][NumLinkCounters-1:0] link_events_o,
    output aln_ctx_index_t [1:0] cell_index_o,
    output logic [1:0][NumCtxCells-1:0] cell_events_o,
    output aln_ctx_index_t timeout_index_o,
    output logic [NumCtxTimeouts-1:0] timeout_events_o,
    output aln_ctx_index_t release_index_o,
    output logic [NumCtxReleases-1:0] release_events_o,

    // Error sources toward the capture table
    output logic [NumErrors-1:0] error_fire_o,
    output logic [NumErrors-1:0] error_multiple_o,
    output logic [NumErrors-1:0][CaptureIndexBits-1:0] error_index_o,
    output logic [NumErrors-1:0][ErrorKindBits-1:0] error_kinds_o,
    output logic [NumErrors-1:0][ErrorDetailBits-1:0] error_detail_o,

    // Capture table state
    input logic [NumErrors-1:0] error_status_i,
    input logic [NumErrors-1:0] error_pending_i,
    input logic [NumErrors-1:0] captured_i,
    input logic [NumErrors-1:0] overflow_i,
    input logic [NumErrors-1:0][CaptureIndexBits-1:0] capture_index_i,
    input logic [NumErrors-1:0][ErrorKindBits-1:0] capture_kinds_i,
    input logic [NumErrors-1:0][31:0] capture_time_i,
    input logic [NumErrors-1:0][ErrorDetailBits-1:0] capture_detail_i
);

  logic [NumRegs-1:0] hit;
  logic mapped;
  logic access_done;
  logic read_done;
  logic [31:0] read_q;
  logic [31:0] read_value;
  logic [BlockCountBits-33:0] high_candidate_q;
  logic [BlockCountBits-33:0] high_candidate;
  logic block_hit;
  logic [5:0] block_select;
  logic [NumErrors-1:0] error_fire;
  logic [NumErrors-1:0] error_multiple;
  logic [NumErrors-1:0][CaptureIndexBits-1:0] error_index;
  logic [NumErrors-1:0][ErrorKindBits-1:0] error_kinds;
  logic [NumErrors-1:0][ErrorDetailBits-1:0] error_detail;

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

  // Address decode
  // The configuration block decodes the same table, and this copy keeps only
  // the hits of our own registers after synthesis.
  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      hit[index] = paddr_i[11:2] == RegOffset[index][11:2];
    end
  end

  assign mapped = |hit;
  assign block_hit = mapped && paddr_i[11:9] == 3'b011;
  assign block_select = paddr_i[8:3];

  assign access_done = psel_i && penable_i && pready_i;
  assign read_done = access_done && !pwrite_i;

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

  assign link_events_o = link_events_q;
  assign cell_index_o = cell_index_q;
  assign cell_events_o = cell_events_q;
  assign timeout_index_o = timeout_index_q;
  assign timeout_events_o = timeout_events_q;
  assign release_index_o = release_index_q;
  assign release_events_o = release_events_q;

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

  assign error_fire_o = error_fire;
  assign error_multiple_o = error_multiple;
  assign error_index_o = error_index;
  assign error_kinds_o = error_kinds;
  assign error_detail_o = error_detail;

  // Read mux of the status, counter and capture registers
  // As in the configuration block, the value of every register is built
  // without the address and the one-hot hits only select it.
  logic [NumRegs-1:0][31:0] reg_value;

  always_comb begin
    reg_value = '0;
    reg_value[IntStatusIndex] = 32'(error_status_i);
    reg_value[IntPendingIndex] = 32'(error_pending_i);
    reg_value[CaptureValidIndex] = 32'(captured_i);
    reg_value[CaptureOverflowIndex] = 32'(overflow_i);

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
        8'd0, capture_kinds_i[error], 7'd0, capture_index_i[error]
      };
      reg_value[CaptureLinkCrcInfoIndex+2*error+1] = capture_time_i[error];
      reg_value[CaptureLinkCrcDetailIndex+error] = capture_detail_i[error];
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

  // Read data, registered like that of the configuration block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q           <= '0;
      high_candidate_q <= '0;
    end else begin
      read_q           <= (psel_i && !pwrite_i && !access_done) ? read_value : '0;
      high_candidate_q <= high_candidate;
    end
  end

  assign read_o = read_q;

endmodule
