// Read-modify-write pipeline over the flow table. Session operations and
// grant picks enter one a cycle, read their flow, work out the need in
// quanta against what is already in flight, and the decide stage applies
// the entry, issues the grant when the pool and the source's credit queue
// have room, or performs the session step. An operation waits at the entry
// while an earlier one to the same flow has not yet written back, except
// for the write of the cycle it reads in, which is forwarded.
module aln_csched_flow
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the quantum and the pool size are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic init_done_o,
    input logic op_valid_i,
    output logic op_ready_o,
    input op_t op_i,
    input logic pick_valid_i,
    output logic pick_ready_o,
    input flow_t pick_flow_i,
    input aln_bytes_t room_i,
    input logic [Sources-1:0] queue_room_i,
    output logic [Sources-1:0] enable_o,
    output bit_update_t bit_update_o,
    output source_event_t column_clear_o,
    output grant_t grant_o,
    output aln_pool_release_t returned_o,
    output source_event_t share_clear_o,
    output credit_push_t push_o,
    output pack_control_t pack_control_o,
    output aln_session_open_t session_open_o,
    output logic stale_state_o,
    output logic pool_full_o,
    output logic session_opened_o,
    output logic source_lost_o
);

  localparam int unsigned Flows = Sources * RowsPerSource;
  localparam int unsigned QuantaWideBits = QuantaBits + 1;
  localparam int unsigned ClaimSumBits = GrantBytesBits + 1;

  typedef logic [QuantaWideBits-1:0] quanta_wide_t;

  typedef struct packed {
    logic valid;
    op_t  op;
  } stage_t;

  typedef struct packed {
    logic        valid;
    flow_t flow;
    flow_entry_t data;
  } write_t;

  function automatic logic is_table_op(op_kind_e kind);
    return kind == OpEntry || kind == OpGrant || kind == OpClear;
  endfunction

  stage_t f1_q;
  stage_t f2_q;
  stage_t f3_q;
  stage_t f4_q;
  write_t write_q;

  // Table clear after reset
  logic   init_done_q;
  flow_t  init_flow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_flow_q <= '0;
    end else if (!init_done_q) begin
      init_flow_q <= init_flow_q + 1'b1;
      if (init_flow_q == flow_t'(Flows - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Entry and hazard check
  // Grants never enter in two cycles in a row, so the decide stage sees the
  // pool room already charged with the grant before.
  logic prefer_pick_q;
  logic pick_last_q;
  logic session_clear;
  logic pick_clear;
  logic take_session;
  logic take_pick;

  function automatic logic in_flight(flow_t flow, stage_t s1, stage_t s2, stage_t s3);
    return (s1.valid && is_table_op(s1.op.kind) && s1.op.flow == flow) ||
        (s2.valid && is_table_op(s2.op.kind) && s2.op.flow == flow) ||
        (s3.valid && is_table_op(s3.op.kind) && s3.op.flow == flow);
  endfunction

  assign session_clear = op_valid_i && !(is_table_op(
      op_i.kind
  ) && in_flight(
      op_i.flow, f1_q, f2_q, f3_q
  ));
  assign pick_clear = pick_valid_i && !pick_last_q && !in_flight(pick_flow_i, f1_q, f2_q, f3_q);
  assign take_pick = init_done_q && pick_clear && (prefer_pick_q || !session_clear);
  assign take_session = init_done_q && session_clear && !take_pick;
  assign op_ready_o = take_session;
  assign pick_ready_o = take_pick;

  op_t pick_op;
  always_comb begin
    pick_op = '0;
    pick_op.kind = OpGrant;
    pick_op.flow = pick_flow_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_pick_q <= 1'b0;
      pick_last_q   <= 1'b0;
      f1_q          <= '0;
    end else begin
      pick_last_q <= take_pick;
      if (take_pick) begin
        prefer_pick_q <= 1'b0;
      end else if (take_session) begin
        prefer_pick_q <= 1'b1;
      end
      f1_q.valid <= take_pick || take_session;
      f1_q.op    <= take_pick ? pick_op : op_i;
    end
  end

  // Flow table
  logic table_write;
  flow_t table_write_flow;
  flow_entry_t table_write_data;
  flow_entry_t table_read_data;
  logic decide_write;
  flow_entry_t decide_data;

  assign table_write = !init_done_q || decide_write;
  assign table_write_flow = init_done_q ? f4_q.op.flow : init_flow_q;
  assign table_write_data = init_done_q ? decide_data : '0;

  aln_ram_1r1w #(
      .Depth (Flows),
      .data_t(flow_entry_t)
  ) u_table (
      .clk_i    (clk_i),
      .wr_en_i  (table_write),
      .wr_addr_i(table_write_flow),
      .wr_data_i(table_write_data),
      .rd_en_i  ((take_pick || (take_session && is_table_op(op_i.kind)))),
      .rd_addr_i(take_pick ? pick_flow_i : op_i.flow),
      .rd_data_o(table_read_data)
  );

  // Read stage with forwarding of the write that met the read
  flow_entry_t entry_f2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_q <= '0;
      entry_f2_q <= '0;
      write_q <= '0;
    end else begin
      f2_q <= f1_q;
      if (write_q.valid && write_q.flow == f1_q.op.flow) begin
        entry_f2_q <= write_q.data;
      end else begin
        entry_f2_q <= table_read_data;
      end
      write_q.valid <= init_done_q && decide_write;
      write_q.flow  <= f4_q.op.flow;
      write_q.data  <= decide_data;
    end
  end

  // Apply stage: stamp check, need in quanta, quanta in flight
  logic [3:0] quantum_log2;
  quanta_wide_t quantum_mask;
  aln_stamp_t stamp_delta;
  logic newer;
  flow_entry_t applied;
  flow_entry_t evaluated;
  quanta_wide_t need_quanta;
  aln_quanta_t in_flight_quanta;
  logic [ReturnedBits-1:0] returned_delta;

  assign quantum_log2 = regs_i.credit_quantum_log2;
  assign quantum_mask = (quanta_wide_t'(1) << quantum_log2) - 1'b1;
  assign stamp_delta = f2_q.op.stamp - entry_f2_q.stamp;
  assign newer = f2_q.op.kind == OpEntry &&
      (!entry_f2_q.stamp_valid || (stamp_delta != '0 && !stamp_delta[StampBits-1]));

  always_comb begin
    applied = entry_f2_q;
    applied.level = f2_q.op.level;
    applied.need = f2_q.op.need;
    applied.stamp = f2_q.op.stamp;
    applied.stamp_valid = 1'b1;
    applied.received = f2_q.op.received;
    applied.returned = f2_q.op.returned;
    evaluated = newer ? applied : entry_f2_q;
  end

  // Both candidates are worked out in parallel with the stamp check
  quanta_wide_t need_quanta_applied;
  quanta_wide_t need_quanta_kept;
  aln_quanta_t  in_flight_applied;
  aln_quanta_t  in_flight_kept;

  assign need_quanta_applied = (quanta_wide_t'(f2_q.op.need) + quantum_mask) >> quantum_log2;
  assign need_quanta_kept = (quanta_wide_t'(entry_f2_q.need) + quantum_mask) >> quantum_log2;
  assign in_flight_applied = entry_f2_q.issued - f2_q.op.received;
  assign in_flight_kept = entry_f2_q.issued - entry_f2_q.received;
  assign need_quanta = newer ? need_quanta_applied : need_quanta_kept;
  assign in_flight_quanta = newer ? in_flight_applied : in_flight_kept;
  assign returned_delta = f2_q.op.returned - entry_f2_q.returned;

  flow_entry_t entry_f3_q;
  logic newer_f3_q;
  quanta_wide_t need_quanta_f3_q;
  aln_quanta_t in_flight_f3_q;
  logic [ReturnedBits-1:0] returned_delta_f3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_q <= '0;
      entry_f3_q <= '0;
      newer_f3_q <= 1'b0;
      need_quanta_f3_q <= '0;
      in_flight_f3_q <= '0;
      returned_delta_f3_q <= '0;
    end else begin
      f3_q <= f2_q;
      entry_f3_q <= evaluated;
      newer_f3_q <= newer;
      need_quanta_f3_q <= need_quanta;
      in_flight_f3_q <= in_flight_quanta;
      returned_delta_f3_q <= returned_delta;
    end
  end

  // Grant size stage
  logic [ClaimSumBits-1:0] claim_bytes_q;
  logic eligible;
  quanta_wide_t grant_quanta;
  grant_bytes_t grant_bytes;
  aln_quanta_t issued_plus;
  logic [ClaimSumBits-1:0] bytes_with_claim;

  assign eligible = entry_f3_q.level != LevelEmpty &&
      need_quanta_f3_q > quanta_wide_t'(in_flight_f3_q);
  assign grant_quanta = need_quanta_f3_q - quanta_wide_t'(in_flight_f3_q);

  // The grant is at most the need rounded up to a quantum, so no bit is lost
  // above the grant byte width.
  assign grant_bytes = grant_bytes_t'(grant_quanta) << quantum_log2;
  assign issued_plus = entry_f3_q.issued + aln_quanta_t'(grant_quanta);
  assign bytes_with_claim = ClaimSumBits'(grant_bytes) + claim_bytes_q;

  flow_entry_t entry_f4_q;
  logic newer_f4_q;
  logic eligible_f4_q;
  grant_bytes_t grant_bytes_f4_q;
  aln_quanta_t issued_plus_f4_q;
  logic [ClaimSumBits-1:0] bytes_with_claim_f4_q;
  logic [ReturnedBits-1:0] returned_delta_f4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_q <= '0;
      entry_f4_q <= '0;
      newer_f4_q <= 1'b0;
      eligible_f4_q <= 1'b0;
      grant_bytes_f4_q <= '0;
      issued_plus_f4_q <= '0;
      bytes_with_claim_f4_q <= '0;
      returned_delta_f4_q <= '0;
    end else begin
      f4_q <= f3_q;
      entry_f4_q <= entry_f3_q;
      newer_f4_q <= newer_f3_q;
      eligible_f4_q <= eligible;
      grant_bytes_f4_q <= grant_bytes;
      issued_plus_f4_q <= issued_plus;
      bytes_with_claim_f4_q <= bytes_with_claim;
      returned_delta_f4_q <= returned_delta_f3_q;
    end
  end

  // Decide stage
  // A flow refused for pool room claims the room it needs, and other flows
  // are granted only with room left over beyond that claim, so large grants
  // are not starved by small ones. A claim that can never fit is not made.
  logic [Sources-1:0] enable_q;
  logic claim_valid_q;
  flow_t claim_flow_q;

  source_t source;
  op_kind_e kind;
  logic active;
  logic source_enabled;
  logic fits;
  logic claim_other;
  logic claim_fits;
  logic can_claim;
  logic grant;
  logic grant_considered;

  assign active = f4_q.valid;
  assign kind = f4_q.op.kind;
  assign source = f4_q.op.flow.source;
  assign source_enabled = enable_q[source];
  assign grant_considered = active && kind == OpGrant && eligible_f4_q && source_enabled;
  assign fits = grant_bytes_f4_q <= grant_bytes_t'(room_i);
  assign claim_other = claim_valid_q && claim_flow_q != f4_q.op.flow;
  assign claim_fits = !claim_other || bytes_with_claim_f4_q <= ClaimSumBits'(room_i);
  assign can_claim = grant_bytes_f4_q <= grant_bytes_t'(regs_i.pool_bytes);
  assign grant = grant_considered && fits && claim_fits && queue_room_i[source];

  always_comb begin
    decide_write = 1'b0;
    decide_data  = entry_f4_q;
    if (active) begin
      unique case (kind)
        OpEntry: decide_write = newer_f4_q;
        OpGrant: begin
          decide_write = grant;
          decide_data.issued = issued_plus_f4_q;
        end
        OpClear: begin
          decide_write = 1'b1;
          decide_data  = '0;
        end
        default: decide_write = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      claim_valid_q <= 1'b0;
      claim_flow_q <= '0;
      claim_bytes_q <= '0;
    end else if (active) begin
      unique case (kind)
        OpOpen, OpLost: begin
          enable_q[source] <= 1'b0;
          if (claim_flow_q.source == source) claim_valid_q <= 1'b0;
        end
        OpSync:  enable_q[source] <= 1'b1;
        OpEntry, OpClear: begin
          if (claim_flow_q == f4_q.op.flow && (kind == OpClear || (newer_f4_q && !eligible_f4_q)))
            claim_valid_q <= 1'b0;
        end
        OpGrant: begin
          if (claim_valid_q && claim_flow_q == f4_q.op.flow) begin
            if (grant || !eligible_f4_q || !can_claim) begin
              claim_valid_q <= 1'b0;
            end else if (!fits) begin
              claim_bytes_q <= ClaimSumBits'(grant_bytes_f4_q);
            end
          end else if (!claim_valid_q && grant_considered && !fits && can_claim) begin
            claim_valid_q <= 1'b1;
            claim_flow_q  <= f4_q.op.flow;
            claim_bytes_q <= ClaimSumBits'(grant_bytes_f4_q);
          end
        end
        default: ;
      endcase
    end
  end

  assign enable_o = enable_q;

  // Decide stage outputs
  localparam logic [ReturnedBits-1:0] MaxRelease = ReturnedBits'({ByteCountBits{1'b1}});

  always_comb begin
    bit_update_o = '0;
    bit_update_o.flow = f4_q.op.flow;
    column_clear_o = '0;
    column_clear_o.source = source;
    grant_o = '0;
    grant_o.flow = f4_q.op.flow;
    grant_o.bytes = grant_bytes_f4_q;
    returned_o = '0;
    returned_o.src_card = aln_card_t'(source);
    share_clear_o = '0;
    share_clear_o.source = source;
    push_o = '0;
    push_o.source = source;
    push_o.entry.port = aln_port_t'(f4_q.op.flow.row[RowBits-1:ClassBits]);
    push_o.entry.tclass = f4_q.op.flow.row[ClassBits-1:0];
    push_o.entry.granted = issued_plus_f4_q;
    pack_control_o = '0;
    pack_control_o.source = source;
    pack_control_o.session = f4_q.op.session;
    pack_control_o.answer = f4_q.op.answer;

    if (active) begin
      unique case (kind)
        OpEntry: begin
          bit_update_o.valid = newer_f4_q;
          bit_update_o.eligible = eligible_f4_q;
          if (newer_f4_q && returned_delta_f4_q != '0 && !returned_delta_f4_q[ReturnedBits-1]) begin
            returned_o.valid = 1'b1;
            returned_o.bytes = aln_bytes_t'((returned_delta_f4_q > MaxRelease) ?
                                            MaxRelease : returned_delta_f4_q);
          end
        end
        OpGrant: begin
          bit_update_o.valid = 1'b1;
          bit_update_o.eligible = eligible_f4_q && !grant;
          grant_o.valid = grant;
          push_o.valid = grant;
        end
        OpClear: begin
          bit_update_o.valid = 1'b1;
          bit_update_o.eligible = 1'b0;
        end
        OpOpen: begin
          column_clear_o.valid = 1'b1;
          share_clear_o.valid  = 1'b1;
          pack_control_o.valid = 1'b1;
          pack_control_o.kind  = PackOpen;
        end
        OpLost: begin
          column_clear_o.valid = 1'b1;
          share_clear_o.valid  = 1'b1;
          pack_control_o.valid = 1'b1;
          pack_control_o.kind  = PackLost;
        end
        OpAnnounce: begin
          pack_control_o.valid = 1'b1;
          pack_control_o.kind  = PackAnnounce;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_open_o <= '0;
      stale_state_o <= 1'b0;
      pool_full_o <= 1'b0;
      session_opened_o <= 1'b0;
      source_lost_o <= 1'b0;
    end else begin
      session_open_o.valid <= active && (kind == OpOpen || kind == OpLost);
      session_open_o.src_card <= aln_card_t'(source);
      session_open_o.session <= f4_q.op.session;
      stale_state_o <= active && kind == OpEntry && !newer_f4_q;
      pool_full_o <= grant_considered && !(fits && claim_fits);
      session_opened_o <= active && kind == OpOpen;
      source_lost_o <= active && kind == OpLost;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) f1_q.valid && is_table_op(
      f1_q.op.kind
  ) |-> !in_flight(
      f1_q.op.flow, f2_q, f3_q, f4_q
  ))
  else $error("aln_csched_flow: two operations on one flow inside the pipeline");

  grant_only_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o.valid |-> enable_q[grant_o.flow.source])
  else $error("aln_csched_flow: grant to a source without a synced session");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
