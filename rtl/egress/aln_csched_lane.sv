// One lane of the entry path, over the flows of the sources it owns. It
// reads the flow's stamp and issued copy, applies a VOQ-state entry whose
// stamp is newer, and reports eligibility and the growth of returned bytes.
// It takes one entry every cycle and never stalls. The grant path's writes
// are not forwarded, instead an entry that saw one after its read reports
// the flow eligible, and the selection block's next pick sorts it out.
module aln_csched_lane
  import aln_pkg::*;
  import aln_csched_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] quantum_log2_i,
    input logic take_i,
    input op_t op_i,
    input logic stamp_valid_i,
    input logic issued_valid_i,
    input issued_write_t issued_write_i,
    input logic clear_i,
    input source_t clear_source_i,
    output demand_write_t demand_write_o,
    output bit_update_t entry_update_o,
    output aln_pool_release_t returned_o,
    output grant_t refund_o,
    output logic stale_o,
    output aln_credit_detail_t stale_detail_o,
    output logic credit_returned_o
);

  localparam int unsigned QuantaWideBits = QuantaBits + 1;
  localparam logic [ReturnedBits-1:0] MaxRelease = ReturnedBits'({ByteCountBits{1'b1}});

  typedef logic [QuantaWideBits-1:0] quanta_wide_t;

  typedef struct packed {
    logic         valid;
    flow_t flow;
    stamp_entry_t data;
  } stamp_write_t;

  function automatic logic killed(logic valid, source_t flow_source, logic clear_now,
                                  source_t source);
    return valid && clear_now && flow_source == source;
  endfunction

  logic issued_mine;
  logic issued_hit_e0;
  logic issued_hit_e1;
  logic issued_hit_e2;
  stamp_write_t stamp_write;

  assign issued_mine = issued_write_i.valid && lane_of(issued_write_i.flow) == lane_t'(Lane);

  // Tables
  stamp_entry_t  stamp_read;
  // The audit mark is of no use to the entry path
  /* verilator lint_off UNUSEDSIGNAL */
  issued_entry_t issued_read;
  /* verilator lint_on UNUSEDSIGNAL */

  aln_ram_1r1w #(
      .Depth (LaneFlows),
      .data_t(stamp_entry_t)
  ) u_stamp (
      .clk_i    (clk_i),
      .wr_en_i  (stamp_write.valid),
      .wr_addr_i(bank_address(stamp_write.flow)),
      .wr_data_i(stamp_write.data),
      .rd_en_i  (take_i),
      .rd_addr_i(bank_address(op_i.flow)),
      .rd_data_o(stamp_read)
  );

  // This lane's part of the second copy of the issued table
  aln_ram_1r1w #(
      .Depth (LaneFlows),
      .data_t(issued_entry_t)
  ) u_issued (
      .clk_i    (clk_i),
      .wr_en_i  (issued_mine),
      .wr_addr_i(bank_address(issued_write_i.flow)),
      .wr_data_i(issued_write_i.data),
      .rd_en_i  (take_i),
      .rd_addr_i(bank_address(op_i.flow)),
      .rd_data_o(issued_read)
  );

  // Stage 1: read
  typedef struct packed {
    logic valid;
    op_t  op;
    logic stamp_valid;
    logic issued_valid;
    logic dirty;
  } read_stage_t;

  read_stage_t e1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_q <= '0;
    end else begin
      e1_q.valid <= take_i;
      e1_q.op <= op_i;
      e1_q.stamp_valid <= stamp_valid_i;
      e1_q.issued_valid <= issued_valid_i;
      e1_q.dirty <= issued_hit_e0;
    end
  end

  // Stage 2: old state, need and credit in flight
  // The write of the entry one ahead and the one two ahead are forwarded at
  // stage 3, and which one applies is found here.
  typedef struct packed {
    logic         valid;
    op_t          op;
    logic         stamp_valid;
    stamp_entry_t stamp;
    logic         from_last;
    logic         from_older;
    quanta_wide_t need_quanta;
    aln_quanta_t  in_flight;
    logic         dirty;
  } apply_stage_t;

  typedef struct packed {
    logic         valid;
    stamp_entry_t data;
  } older_write_t;

  apply_stage_t e2_q;
  stamp_write_t last_write_q;
  older_write_t older_write_q;
  quanta_wide_t quantum_mask;
  aln_quanta_t  issued_now;

  assign quantum_mask = (quanta_wide_t'(1) << quantum_log2_i) - 1'b1;
  assign issued_now   = e1_q.issued_valid ? issued_read.issued : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_q <= '0;
    end else begin
      e2_q.valid <= e1_q.valid && !killed(e1_q.valid, e1_q.op.flow.source, clear_i, clear_source_i);
      e2_q.op <= e1_q.op;
      e2_q.stamp_valid <= e1_q.stamp_valid;
      e2_q.stamp <= e1_q.stamp_valid ? stamp_read : '0;
      e2_q.from_last <= e2_q.valid && e2_q.op.flow == e1_q.op.flow;
      e2_q.from_older <= last_write_q.valid && last_write_q.flow == e1_q.op.flow;
      e2_q.need_quanta <= (quanta_wide_t'(e1_q.op.need) + quantum_mask) >> quantum_log2_i;
      e2_q.in_flight <= issued_now - e1_q.op.received;
      e2_q.dirty <= e1_q.dirty || issued_hit_e1;
    end
  end

  // Grant path writes that meet an entry between its read and its report
  assign issued_hit_e0 = issued_mine && issued_write_i.flow == op_i.flow;
  assign issued_hit_e1 = issued_mine && issued_write_i.flow == e1_q.op.flow;
  assign issued_hit_e2 = issued_mine && issued_write_i.flow == e2_q.op.flow;

  // Stage 3: stamp check and write
  logic active;
  logic old_valid;
  stamp_entry_t old;
  aln_stamp_t stamp_delta;
  logic newer;
  logic [ReturnedBits-1:0] returned_delta;
  logic eligible;

  assign active = e2_q.valid && !killed(e2_q.valid, e2_q.op.flow.source, clear_i, clear_source_i);

  always_comb begin
    old_valid = e2_q.stamp_valid;
    old = e2_q.stamp;
    if (e2_q.from_last && last_write_q.valid) begin
      old_valid = 1'b1;
      old = last_write_q.data;
    end else if (e2_q.from_older && older_write_q.valid) begin
      old_valid = 1'b1;
      old = older_write_q.data;
    end
  end

  assign stamp_delta = e2_q.op.stamp - old.stamp;
  assign newer = !old_valid || (stamp_delta != '0 && !stamp_delta[StampBits-1]);
  assign returned_delta = e2_q.op.returned - old.returned;
  assign eligible = e2_q.op.level != LevelEmpty &&
      e2_q.need_quanta > quanta_wide_t'(e2_q.in_flight);

  always_comb begin
    stamp_write = '0;
    stamp_write.valid = active && newer;
    stamp_write.flow = e2_q.op.flow;
    stamp_write.data.stamp = e2_q.op.stamp;
    stamp_write.data.returned = e2_q.op.returned;
    demand_write_o = '0;
    demand_write_o.valid = stamp_write.valid;
    demand_write_o.flow = e2_q.op.flow;
    demand_write_o.data.level = e2_q.op.level;
    demand_write_o.data.need = e2_q.op.need;
    demand_write_o.data.received = e2_q.op.received;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q  <= '0;
      older_write_q <= '0;
    end else begin
      last_write_q <= stamp_write;
      older_write_q.valid <= last_write_q.valid;
      older_write_q.data <= last_write_q.data;
      if (killed(last_write_q.valid, last_write_q.flow.source, clear_i, clear_source_i))
        older_write_q.valid <= 1'b0;
    end
  end

  // Stage 4: reports
  typedef struct packed {
    logic                    valid;
    flow_t flow;
    aln_session_t            session;
    logic                    newer;
    logic                    eligible;
    logic [ReturnedBits-1:0] returned_delta;
  } report_stage_t;

  report_stage_t e3_q;
  logic report;
  logic release_bytes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_q <= '0;
    end else begin
      e3_q.valid <= active;
      e3_q.flow <= e2_q.op.flow;
      e3_q.session <= e2_q.op.session;
      e3_q.newer <= newer;
      e3_q.eligible <= eligible || e2_q.dirty || issued_hit_e2;
      e3_q.returned_delta <= returned_delta;
    end
  end

  assign report = e3_q.valid && !killed(e3_q.valid, e3_q.flow.source, clear_i, clear_source_i);
  assign release_bytes = report && e3_q.newer && e3_q.returned_delta != '0 &&
      !e3_q.returned_delta[ReturnedBits-1];

  always_comb begin
    entry_update_o = '0;
    entry_update_o.valid = report && e3_q.newer;
    entry_update_o.flow = e3_q.flow;
    entry_update_o.eligible = e3_q.eligible;
    returned_o = '0;
    returned_o.valid = release_bytes;
    returned_o.src_card = aln_card_t'(e3_q.flow.source);
    returned_o.bytes = aln_bytes_t'((e3_q.returned_delta > MaxRelease) ?
                                    MaxRelease : e3_q.returned_delta);
    refund_o = '0;
    refund_o.valid = release_bytes;
    refund_o.flow = e3_q.flow;
    refund_o.bytes = grant_bytes_t'(returned_o.bytes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_o <= 1'b0;
      stale_detail_o <= '0;
      credit_returned_o <= 1'b0;
    end else begin
      stale_o <= report && !e3_q.newer;
      stale_detail_o <= flow_detail(e3_q.flow, e3_q.session);
      credit_returned_o <= release_bytes;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  own_flows_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> lane_of(
      op_i.flow
  ) == lane_t'(Lane))
  else $error("aln_csched_lane: entry of another lane's source");

  newer_write_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stamp_write.valid |-> active && newer)
  else $error("aln_csched_lane: stamp table written without a newer entry");

  no_report_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |-> !(stamp_write.valid && stamp_write.flow.source == clear_source_i))
  else $error("aln_csched_lane: old-session entry written after its clear");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
