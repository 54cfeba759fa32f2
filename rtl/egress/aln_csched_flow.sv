// Grant path of the flow table. Picks from the selection block enter at most
// every second cycle, and the audit takes the other cycles. Each operation
// reads its flow's demand and issued count, works out the need in quanta
// against what is already in flight, and the decide stage issues the grant
// when the pool and the source's credit queue have room, or re-sends the
// count of a flow the audit found behind twice. An entry written to the flow
// after our read marks the operation dirty: it grants nothing and leaves the
// flow eligible, so a later pick decides on fresh state.
module aln_csched_flow
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the quantum, the pool size and the audit interval are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done_i,
    input logic pick_valid_i,
    output logic pick_ready_o,
    input flow_t pick_flow_i,
    input aln_bytes_t room_i,
    input logic [Sources-1:0] queue_room_i,
    // The session number and answer flag are for the other blocks
    /* verilator lint_off UNUSEDSIGNAL */
    input session_step_t session_step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input demand_write_t [EntryLanes-1:0] demand_write_i,
    input bit_update_t [EntryLanes-1:0] entry_update_i,
    output flow_t read_flow_o,
    input logic demand_valid_i,
    input logic issued_valid_i,
    output issued_write_t issued_write_o,
    output logic [Sources-1:0] enable_o,
    output bit_update_t bit_update_o,
    output grant_t grant_o,
    output credit_push_t push_o,
    output claim_t claim_o,
    output logic pool_full_o,
    output aln_credit_detail_t pool_full_detail_o,
    output logic audit_repaired_o
);

  localparam int unsigned FlowBits = $clog2(Flows);
  localparam int unsigned QuantaWideBits = QuantaBits + 1;
  localparam int unsigned ClaimSumBits = GrantBytesBits + 1;
  localparam int unsigned IntervalBits = $bits(regs_i.audit_interval);

  typedef logic [QuantaWideBits-1:0] quanta_wide_t;

  // A stage whose source changes session on the way is marked killed
  // rather than dropped, so that every pick still reports at its decide
  typedef struct packed {
    logic valid;
    logic audit;
    flow_t flow;
    logic killed;
    logic dirty;
  } stage_t;

  stage_t f1_q;
  stage_t f2_q;
  stage_t f3_q;
  stage_t f4_q;
  issued_write_t write_q;

  logic clear;
  source_t clear_source;

  assign clear = session_step_i.valid &&
      (session_step_i.kind == OpOpen || session_step_i.kind == OpLost);
  assign clear_source = session_step_i.source;

  function automatic logic in_flight(flow_t flow, logic valid1, flow_t flow1, logic valid2,
                                     flow_t flow2, logic valid3, flow_t flow3);
    return (valid1 && flow1 == flow) || (valid2 && flow2 == flow) || (valid3 && flow3 == flow);
  endfunction

  // Only the lane of the flow's source can write it
  function automatic logic entry_hits(demand_write_t [EntryLanes-1:0] writes, flow_t flow);
    return writes[lane_of(flow)].valid && writes[lane_of(flow)].flow == flow;
  endfunction

  function automatic stage_t advance_stage(stage_t stage, logic clear_now, source_t source,
                                           demand_write_t [EntryLanes-1:0] writes);
    stage_t next;
    next = stage;
    next.killed = stage.killed || (clear_now && stage.flow.source == source);
    next.dirty = stage.dirty || entry_hits(writes, stage.flow);
    return next;
  endfunction

  // Audit sweep
  // One flow every AUDIT_INTERVAL / 8,192 cycles, at least one a cycle, so
  // every flow is visited about once per interval. Flows of sources without
  // a synchronized session are stepped over without a slot.
  logic [Sources-1:0] enable_q;
  flow_t audit_flow_q;
  logic [IntervalBits-1:0] audit_wait_q;
  logic [IntervalBits-1:0] audit_step;
  logic audit_due;
  logic audit_skip;
  logic take_audit;

  assign audit_step = regs_i.audit_interval >> FlowBits;
  assign audit_due  = init_done_i && audit_wait_q == '0;
  assign audit_skip = audit_due && !enable_q[audit_flow_q.source];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      audit_flow_q <= '0;
      audit_wait_q <= '0;
    end else if (take_audit || audit_skip) begin
      audit_flow_q <= audit_flow_q + 1'b1;
      audit_wait_q <= (audit_step > IntervalBits'(1)) ? audit_step - 1'b1 : '0;
    end else if (audit_wait_q != '0) begin
      audit_wait_q <= audit_wait_q - 1'b1;
    end
  end

  // Entry and hazard check
  // Picks never enter in two cycles in a row, so the decide stage sees the
  // pool room already charged with the grant before.
  logic  pick_last_q;
  logic  take_pick;
  flow_t take_flow;

  assign take_pick = init_done_i && pick_valid_i && !pick_last_q && !in_flight(
      pick_flow_i, f1_q.valid, f1_q.flow, f2_q.valid, f2_q.flow, f3_q.valid, f3_q.flow
  );
  assign take_audit = audit_due && !audit_skip && !take_pick && !in_flight(
      audit_flow_q, f1_q.valid, f1_q.flow, f2_q.valid, f2_q.flow, f3_q.valid, f3_q.flow
  );
  assign pick_ready_o = take_pick;
  assign take_flow = take_pick ? pick_flow_i : audit_flow_q;
  assign read_flow_o = take_flow;

  // Valid bits of the flow come with the read, cleared by the session step
  // of this cycle already
  logic demand_valid_f1_q;
  logic issued_valid_f1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_last_q <= 1'b0;
      f1_q <= '0;
      demand_valid_f1_q <= 1'b0;
      issued_valid_f1_q <= 1'b0;
    end else begin
      pick_last_q <= take_pick;
      f1_q.valid <= take_pick || take_audit;
      f1_q.audit <= !take_pick;
      f1_q.flow <= take_flow;
      f1_q.killed <= 1'b0;
      f1_q.dirty <= entry_hits(demand_write_i, take_flow);
      demand_valid_f1_q <= demand_valid_i;
      issued_valid_f1_q <= issued_valid_i;
    end
  end

  // Tables
  demand_entry_t demand_read;
  issued_entry_t issued_read;
  logic decide_write;
  issued_entry_t decide_data;

  // The demand table is banked like the entry lanes that write it
  demand_entry_t [EntryLanes-1:0] demand_bank_read;

  for (genvar lane = 0; lane < EntryLanes; lane++) begin : g_demand
    aln_ram_1r1w #(
        .Depth (LaneFlows),
        .data_t(demand_entry_t)
    ) u_demand (
        .clk_i    (clk_i),
        .wr_en_i  (demand_write_i[lane].valid),
        .wr_addr_i(bank_address(demand_write_i[lane].flow)),
        .wr_data_i(demand_write_i[lane].data),
        .rd_en_i  ((take_pick || take_audit) && lane_of(take_flow) == lane_t'(lane)),
        .rd_addr_i(bank_address(take_flow)),
        .rd_data_o(demand_bank_read[lane])
    );
  end

  assign demand_read = demand_bank_read[lane_of(f1_q.flow)];

  aln_ram_1r1w #(
      .Depth (Flows),
      .data_t(issued_entry_t)
  ) u_issued (
      .clk_i    (clk_i),
      .wr_en_i  (issued_write_o.valid),
      .wr_addr_i(issued_write_o.flow),
      .wr_data_i(issued_write_o.data),
      .rd_en_i  (take_pick || take_audit),
      .rd_addr_i(take_flow),
      .rd_data_o(issued_read)
  );

  // Read stage with forwarding of our own write that met the read
  demand_entry_t demand_f2_q;
  issued_entry_t issued_f2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_q <= '0;
      demand_f2_q <= '0;
      issued_f2_q <= '0;
      write_q <= '0;
    end else begin
      f2_q <= advance_stage(f1_q, clear, clear_source, demand_write_i);
      demand_f2_q <= demand_valid_f1_q ? demand_read : '0;
      if (write_q.valid && write_q.flow == f1_q.flow) begin
        issued_f2_q <= write_q.data;
      end else begin
        issued_f2_q <= issued_valid_f1_q ? issued_read : '0;
      end
      write_q <= issued_write_o;
    end
  end

  // Need in quanta and quanta in flight
  logic [3:0] quantum_log2;
  quanta_wide_t quantum_mask;

  assign quantum_log2 = regs_i.credit_quantum_log2;
  assign quantum_mask = (quanta_wide_t'(1) << quantum_log2) - 1'b1;

  aln_level_e level_f3_q;
  issued_entry_t issued_f3_q;
  quanta_wide_t need_quanta_f3_q;
  aln_quanta_t in_flight_f3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_q <= '0;
      level_f3_q <= LevelEmpty;
      issued_f3_q <= '0;
      need_quanta_f3_q <= '0;
      in_flight_f3_q <= '0;
    end else begin
      f3_q <= advance_stage(f2_q, clear, clear_source, demand_write_i);
      level_f3_q <= demand_f2_q.level;
      issued_f3_q <= issued_f2_q;
      need_quanta_f3_q <= (quanta_wide_t'(demand_f2_q.need) + quantum_mask) >> quantum_log2;
      in_flight_f3_q <= issued_f2_q.issued - demand_f2_q.received;
    end
  end

  // Grant size stage
  logic [ClaimSumBits-1:0] claim_bytes_q;
  logic eligible;
  quanta_wide_t grant_quanta;
  grant_bytes_t grant_bytes;
  aln_quanta_t issued_plus;
  logic [ClaimSumBits-1:0] bytes_with_claim;

  assign eligible = level_f3_q != LevelEmpty && need_quanta_f3_q > quanta_wide_t'(in_flight_f3_q);
  assign grant_quanta = need_quanta_f3_q - quanta_wide_t'(in_flight_f3_q);

  // The grant is at most the need rounded up to a quantum, so no bit is lost
  // above the grant byte width.
  assign grant_bytes = grant_bytes_t'(grant_quanta) << quantum_log2;
  assign issued_plus = issued_f3_q.issued + aln_quanta_t'(grant_quanta);
  assign bytes_with_claim = ClaimSumBits'(grant_bytes) + claim_bytes_q;

  issued_entry_t issued_f4_q;
  logic eligible_f4_q;
  logic behind_f4_q;
  grant_bytes_t grant_bytes_f4_q;
  aln_quanta_t issued_plus_f4_q;
  logic [ClaimSumBits-1:0] bytes_with_claim_f4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_q <= '0;
      issued_f4_q <= '0;
      eligible_f4_q <= 1'b0;
      behind_f4_q <= 1'b0;
      grant_bytes_f4_q <= '0;
      issued_plus_f4_q <= '0;
      bytes_with_claim_f4_q <= '0;
    end else begin
      f4_q <= advance_stage(f3_q, clear, clear_source, demand_write_i);
      issued_f4_q <= issued_f3_q;
      eligible_f4_q <= eligible;
      behind_f4_q <= in_flight_f3_q != '0;
      grant_bytes_f4_q <= grant_bytes;
      issued_plus_f4_q <= issued_plus;
      bytes_with_claim_f4_q <= bytes_with_claim;
    end
  end

  // Decide stage
  // A flow refused for pool room claims the room it needs, and other flows
  // are granted only with room left over beyond that claim, so large grants
  // are not starved by small ones. A claim that can never fit is not made.
  logic claim_valid_q;
  flow_t claim_flow_q;
  logic claim_valid_next;
  flow_t claim_flow_next;
  logic [ClaimSumBits-1:0] claim_bytes_next;
  bit_update_t claim_entry;

  source_t source;
  logic active;
  logic clean;
  logic source_enabled;
  logic fits;
  logic claim_other;
  logic claim_fits;
  logic can_claim;
  logic grant;
  logic grant_considered;
  logic resend;
  logic dirty_now;

  assign source = f4_q.flow.source;
  assign active = f4_q.valid && !f4_q.killed && !(clear && source == clear_source);
  assign dirty_now = f4_q.dirty || entry_hits(demand_write_i, f4_q.flow);
  assign clean = active && !dirty_now;
  assign source_enabled = enable_q[source];
  assign grant_considered = clean && !f4_q.audit && eligible_f4_q && source_enabled;
  assign fits = grant_bytes_f4_q <= grant_bytes_t'(room_i);
  assign claim_other = claim_valid_q && claim_flow_q != f4_q.flow;
  assign claim_fits = !claim_other || bytes_with_claim_f4_q <= ClaimSumBits'(room_i);
  assign can_claim = grant_bytes_f4_q <= grant_bytes_t'(regs_i.pool_bytes);
  assign grant = grant_considered && fits && claim_fits && queue_room_i[source];

  // A flow behind at two visits in a row without a grant between them has
  // lost its count on the way, so the unchanged count goes out again
  assign resend = clean && f4_q.audit && source_enabled && issued_f4_q.audit_mark &&
      behind_f4_q && queue_room_i[source];

  always_comb begin
    decide_write = 1'b0;
    decide_data  = issued_f4_q;
    if (clean && !f4_q.audit) begin
      decide_write = grant;
      decide_data.issued = issued_plus_f4_q;
      decide_data.audit_mark = 1'b0;
    end else if (clean && source_enabled) begin
      decide_write = issued_f4_q.audit_mark != behind_f4_q;
      decide_data.audit_mark = behind_f4_q;
    end
  end

  always_comb begin
    issued_write_o = '0;
    issued_write_o.valid = decide_write;
    issued_write_o.flow = f4_q.flow;
    issued_write_o.data = decide_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      claim_valid_q <= 1'b0;
      claim_flow_q <= '0;
      claim_bytes_q <= '0;
    end else begin
      if (session_step_i.valid) begin
        if (clear) begin
          enable_q[clear_source] <= 1'b0;
        end else if (session_step_i.kind == OpSync) begin
          enable_q[session_step_i.source] <= 1'b1;
        end
      end

      claim_valid_q <= claim_valid_next;
      claim_flow_q  <= claim_flow_next;
      claim_bytes_q <= claim_bytes_next;
    end
  end

  // Claim update
  // The next state goes to the selection as well, so that the claimant's
  // port is steered to from the first cycle it is free again.
  assign claim_entry = entry_update_i[lane_of(claim_flow_q)];

  always_comb begin
    claim_valid_next = claim_valid_q;
    claim_flow_next  = claim_flow_q;
    claim_bytes_next = claim_bytes_q;
    if (clear && claim_flow_q.source == clear_source) begin
      claim_valid_next = 1'b0;
    end else if (claim_valid_q && claim_bytes_q > ClaimSumBits'(regs_i.pool_bytes)) begin
      // A pool made smaller than the claim would never let it fit
      claim_valid_next = 1'b0;
    end else if (claim_entry.valid && !claim_entry.eligible && claim_entry.flow == claim_flow_q)
    begin
      claim_valid_next = 1'b0;
    end else if (clean && !f4_q.audit) begin
      if (claim_valid_q && claim_flow_q == f4_q.flow) begin
        if (grant || !eligible_f4_q || !can_claim) begin
          claim_valid_next = 1'b0;
        end else if (!fits) begin
          claim_bytes_next = ClaimSumBits'(grant_bytes_f4_q);
        end
      end else if (!claim_valid_q && grant_considered && !fits && can_claim) begin
        claim_valid_next = 1'b1;
        claim_flow_next  = f4_q.flow;
        claim_bytes_next = ClaimSumBits'(grant_bytes_f4_q);
      end
    end
  end

  assign enable_o = enable_q;

  // The selection offers the claimant ahead of every other flow, because its
  // choice alone may never come back to it while others are refused for the
  // claim and no virtual time moves
  assign claim_o.valid = claim_valid_next;
  assign claim_o.flow = claim_flow_next;

  // Decide stage outputs
  always_comb begin
    bit_update_o = '0;
    bit_update_o.flow = f4_q.flow;
    grant_o = '0;
    grant_o.flow = f4_q.flow;
    grant_o.bytes = grant_bytes_f4_q;
    push_o = '0;
    push_o.source = source;
    push_o.entry.port = aln_port_t'(f4_q.flow.row[RowBits-1:ClassBits]);
    push_o.entry.tclass = f4_q.flow.row[ClassBits-1:0];
    push_o.entry.granted = grant ? issued_plus_f4_q : issued_f4_q.issued;

    if (f4_q.valid && !f4_q.audit) begin
      bit_update_o.valid = 1'b1;
      bit_update_o.eligible = active && (dirty_now || (eligible_f4_q && !grant));
      grant_o.valid = grant;
      push_o.valid = grant;
    end else if (resend) begin
      push_o.valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_full_o <= 1'b0;
      pool_full_detail_o <= '0;
      audit_repaired_o <= 1'b0;
    end else begin
      pool_full_o <= grant_considered && !(fits && claim_fits);
      pool_full_detail_o <= flow_detail(f4_q.flow, '0);
      audit_repaired_o <= resend;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  no_grants_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o.valid |=> !grant_o.valid)
  else $error("aln_csched_flow: grants decided in two cycles in a row");

  grant_within_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> grant_o.bytes <= grant_bytes_t'(room_i))
  else $error("aln_csched_flow: grant beyond pool room");

  grant_needs_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_o.valid |-> queue_room_i[push_o.source])
  else $error("aln_csched_flow: credit entry pushed into a full queue");

  no_same_flow_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_q.valid |-> !in_flight(
      f1_q.flow, f2_q.valid, f2_q.flow, f3_q.valid, f3_q.flow, f4_q.valid, f4_q.flow
  ))
  else $error("aln_csched_flow: two operations on one flow inside the pipeline");

  grant_only_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> enable_q[grant_o.flow.source])
  else $error("aln_csched_flow: grant to a source without a synced session");

  one_report_per_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f4_q.valid && !f4_q.audit |-> bit_update_o.valid)
  else $error("aln_csched_flow: pick left without a report");

  no_dirty_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o.valid |-> !dirty_now)
  else $error("aln_csched_flow: grant decided on a stale need");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
