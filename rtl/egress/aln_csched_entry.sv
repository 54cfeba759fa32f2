// Entry path of the flow table, in one lane per group of sources. Each lane
// applies one VOQ-state entry of its own sources every cycle and never
// stalls. Session steps of the lanes take turns, one a cycle in all: a step
// clears every flow of its source at once through two valid bits per flow
// held in flops, and drops the source's operations still in flight in every
// path. EntryLanes never share a source, so none of them forwards to another.
module aln_csched_entry
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the quantum is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic init_done_o,
    input logic step_valid_i,
    input op_t step_i,
    input logic [EntryLanes-1:0] op_valid_i,
    input op_t [EntryLanes-1:0] op_i,
    input issued_write_t issued_write_i,
    input flow_t pick_read_flow_i,
    output logic pick_demand_valid_o,
    output logic pick_issued_valid_o,
    output session_step_t session_step_o,
    output demand_write_t [EntryLanes-1:0] demand_write_o,
    output bit_update_t [EntryLanes-1:0] entry_update_o,
    output aln_pool_release_t [EntryLanes-1:0] returned_o,
    output grant_t [EntryLanes-1:0] refund_o,
    output grant_t tag_refund_o,
    output source_event_t column_clear_o,
    output source_event_t share_clear_o,
    output pack_control_t pack_control_o,
    output aln_session_open_t session_open_o,
    output logic [EntryLanes-1:0] stale_state_o,
    output aln_credit_detail_t [EntryLanes-1:0] stale_detail_o,
    output logic [EntryLanes-1:0] credit_returned_o,
    output logic session_opened_o,
    output logic source_lost_o,
    output aln_credit_detail_t source_lost_detail_o
);

  typedef logic [RowsPerSource-1:0] row_bits_t;

  // Start-up
  // The tables need no clearing sweep, because every flow starts with its
  // valid bits clear. The input is held off for one cycle after reset.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Intake
  // Session steps are never beside entries, because the window in front
  // hands a step on alone.
  logic [EntryLanes-1:0] take_entry;
  logic step_taken;
  // Only the kind, source, session and answer of a step are read
  /* verilator lint_off UNUSEDSIGNAL */
  op_t step_op;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take_entry = init_done_q ? op_valid_i : '0;
  assign step_taken = init_done_q && step_valid_i;
  assign step_op = step_i;

  logic clear;
  source_t clear_source;

  always_comb begin
    session_step_o = '0;
    session_step_o.valid = step_taken;
    session_step_o.kind = step_op.kind;
    session_step_o.source = step_op.flow.source;
    session_step_o.session = step_op.session;
    session_step_o.answer = step_op.answer;
  end

  assign clear = step_taken && (step_op.kind == OpOpen || step_op.kind == OpLost);
  assign clear_source = step_op.flow.source;

  // Valid bits
  // Sets come first and a clear of the same source in the same cycle wins,
  // because the write it would cover belongs to the old session. A source's
  // bits are only ever set by its own lane.
  row_bits_t [Sources-1:0] stamp_valid_q;
  row_bits_t [Sources-1:0] issued_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_valid_q  <= '0;
      issued_valid_q <= '0;
    end else begin
      for (int lane = 0; lane < EntryLanes; lane++) begin
        if (demand_write_o[lane].valid) begin
          stamp_valid_q[demand_write_o[lane].flow.source][demand_write_o[lane].flow.row] <= 1'b1;
        end
      end
      if (issued_write_i.valid) begin
        issued_valid_q[issued_write_i.flow.source][issued_write_i.flow.row] <= 1'b1;
      end
      if (clear) begin
        stamp_valid_q[clear_source]  <= '0;
        issued_valid_q[clear_source] <= '0;
      end
    end
  end

  assign pick_demand_valid_o = stamp_valid_q[pick_read_flow_i.source][pick_read_flow_i.row] &&
      !(clear && pick_read_flow_i.source == clear_source);
  assign pick_issued_valid_o = issued_valid_q[pick_read_flow_i.source][pick_read_flow_i.row] &&
      !(clear && pick_read_flow_i.source == clear_source);

  // EntryLanes
  grant_t [EntryLanes-1:0] refund;

  for (genvar lane = 0; lane < EntryLanes; lane++) begin : g_lane
    aln_csched_lane #(
        .Lane(lane)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .quantum_log2_i   (regs_i.credit_quantum_log2),
        .take_i           (take_entry[lane]),
        .op_i             (op_i[lane]),
        .stamp_valid_i    (stamp_valid_q[op_i[lane].flow.source][op_i[lane].flow.row]),
        .issued_valid_i   (issued_valid_q[op_i[lane].flow.source][op_i[lane].flow.row]),
        .issued_write_i   (issued_write_i),
        .clear_i          (clear),
        .clear_source_i   (clear_source),
        .demand_write_o   (demand_write_o[lane]),
        .entry_update_o   (entry_update_o[lane]),
        .returned_o       (returned_o[lane]),
        .refund_o         (refund[lane]),
        .stale_o          (stale_state_o[lane]),
        .stale_detail_o   (stale_detail_o[lane]),
        .credit_returned_o(credit_returned_o[lane])
    );
  end

  assign refund_o = refund;

  // Tag refunds
  // The tag update lane takes one refund a cycle, while a cell of sparse
  // VOQs can make every entry lane refund in every cycle. Each lane keeps
  // its refunds in a queue of 16, the queues are served in rotation, and a
  // refund that finds its queue full only misses the tags. The buckets and
  // the pool get every refund at once.
  localparam int unsigned TagQueueDepth = 16;

  typedef struct packed {
    flow_t flow;
    grant_bytes_t bytes;
  } tag_refund_t;

  logic [EntryLanes-1:0] tag_waiting;
  logic [EntryLanes-1:0] tag_pop;
  tag_refund_t [EntryLanes-1:0] tag_head;
  logic tag_found;
  logic [EntryLanes-1:0] tag_grant;
  lane_t tag_lane;

  for (genvar lane = 0; lane < EntryLanes; lane++) begin : g_tag_queue
    // The queue's ready and occupancy are not needed, a refund that finds
    // it full is dropped for the tags only
    /* verilator lint_off UNUSEDSIGNAL */
    logic in_ready;
    logic [$clog2(TagQueueDepth+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    aln_fifo #(
        .data_t(tag_refund_t),
        .Depth (TagQueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (refund[lane].valid),
        .in_ready_o (in_ready),
        .in_data_i  ('{flow : refund[lane].flow, bytes: refund[lane].bytes}),
        .out_valid_o(tag_waiting[lane]),
        .out_ready_i(tag_pop[lane]),
        .out_data_o (tag_head[lane]),
        .count_o    (count)
    );
  end

  aln_rr_arb #(
      .NumReq(EntryLanes)
  ) u_tag_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tag_waiting),
      .advance_i    (tag_found),
      .grant_valid_o(tag_found),
      .grant_o      (tag_grant),
      .grant_index_o(tag_lane)
  );

  assign tag_pop = tag_found ? tag_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_refund_o <= '0;
    end else begin
      tag_refund_o.valid <= tag_found;
      tag_refund_o.flow  <= tag_head[tag_lane].flow;
      tag_refund_o.bytes <= tag_head[tag_lane].bytes;
    end
  end

  // Session step outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_clear_o <= '0;
      share_clear_o <= '0;
      pack_control_o <= '0;
      session_open_o <= '0;
      session_opened_o <= 1'b0;
      source_lost_o <= 1'b0;
      source_lost_detail_o <= '0;
    end else begin
      column_clear_o.valid <= clear;
      column_clear_o.source <= clear_source;
      share_clear_o.valid <= clear;
      share_clear_o.source <= clear_source;
      pack_control_o.valid <= session_step_o.valid;
      pack_control_o.source <= session_step_o.source;
      pack_control_o.session <= session_step_o.session;
      pack_control_o.answer <= session_step_o.answer;
      unique case (step_op.kind)
        OpOpen:  pack_control_o.kind <= PackOpen;
        OpLost:  pack_control_o.kind <= PackLost;
        OpSync:  pack_control_o.kind <= PackSync;
        default: pack_control_o.kind <= PackAnnounce;
      endcase
      session_open_o.valid <= clear;
      session_open_o.src_card <= aln_card_t'(clear_source);
      session_open_o.session <= step_op.session;
      session_opened_o <= session_step_o.valid && step_op.kind == OpOpen;
      source_lost_o <= session_step_o.valid && step_op.kind == OpLost;
      source_lost_detail_o <= cell_detail(aln_card_t'(step_op.flow.source), '0);
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  step_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |-> op_valid_i == '0)
  else $error("aln_csched_entry: entry beside a session step");

  cleared_flow_reads_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear |=> stamp_valid_q[$past(
      clear_source
  )] == '0 && issued_valid_q[$past(
      clear_source
  )] == '0)
  else $error("aln_csched_entry: flows of a new session not cleared");

  for (genvar lane = 0; lane < EntryLanes; lane++) begin : g_lane_checks
    lane_owns_flow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i[lane] |-> lane_of(
        op_i[lane].flow
    ) == lane_t'(lane))
    else $error("aln_csched_entry: entry in the lane of another flow");
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
