// VOQ table and its read-modify-write pipeline
//
// Every change to a VOQ goes through one pipeline over the table RAM, one
// operation a cycle: depth reports, credit entries, command retirements,
// charges for stray packets, session rebases and the refresh sweep. We hold
// an operation back while another one on the same VOQ sits between read and
// write, so the only forwarding needed is for the write that lands in the
// cycle of the read. A second table keeps the fields the dequeue path reads
// and is written alongside the first.
module aln_voq_table
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                                  regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       init_done_o,
    input  logic                                       report_valid_i,
    output logic                                       report_ready_o,
    input  aln_depth_report_t                          report_i,
    input  logic                                       credit_valid_i,
    output logic                                       credit_ready_o,
    input  aln_voq_op_t                                credit_i,
    input  logic                                       retire_valid_i,
    output logic                                       retire_ready_o,
    input  aln_voq_op_t                                retire_i,
    input  logic                                       charge_valid_i,
    output logic                                       charge_ready_o,
    input  aln_voq_op_t                                charge_i,
    input  aln_epoch_t           [       NumCards-1:0] epoch_i,
    output aln_voq_index_t                             pending_voq_o,
    input  logic                                       pending_i,
    output logic                                       ready_valid_o,
    output aln_voq_index_t                             ready_voq_o,
    output logic                                       ready_o,
    output logic                                       nonempty_o,
    output logic                                       pending_clear_o,
    output logic                                       close_valid_o,
    output aln_voq_close_t                             close_o,
    output logic                                       state_valid_o,
    input  logic                                       state_ready_i,
    output aln_voq_state_item_t                        state_o,
    output logic                                       credit_stale_o,
    input  logic                                       issue_read_i,
    input  aln_voq_index_t                             issue_voq_i,
    output aln_voq_issue_entry_t                       issue_entry_o,
    output logic                 [TableBusyStages-1:0] busy_valid_o,
    output aln_voq_index_t       [TableBusyStages-1:0] busy_voq_o
);

  localparam int unsigned NumSources = 5;
  localparam int unsigned SourceCredit = 0;
  localparam int unsigned SourceRetire = 1;
  localparam int unsigned SourceCharge = 2;
  localparam int unsigned SourceReport = 3;
  localparam int unsigned SourceRefresh = 4;
  localparam int unsigned SourceIndexBits = $clog2(NumSources);
  localparam int unsigned StateFifoDepth = 8;
  localparam int unsigned StateCountBits = $clog2(StateFifoDepth + 1);
  localparam int unsigned ShiftBits = QuantaBits + 15;

  typedef struct packed {
    aln_voq_op_t    op;
    aln_voq_entry_t entry;
    aln_bytes_t     credit_bytes;
    aln_bytes_t     target;
    logic           high_on;
    logic           below_off;
    logic           pending;
    logic           stale;
  } decide_t;

  typedef struct packed {
    aln_voq_op_t    op;
    aln_voq_entry_t entry;
    aln_level_e     old_level;
    aln_bytes_t     old_need;
    logic           returned;
    logic           ready;
    logic           stale;
  } write_t;

  // Initialization sweep

  logic init_busy_q;
  aln_voq_index_t init_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_voq_q  <= '0;
    end else if (init_busy_q) begin
      init_voq_q <= init_voq_q + 1'b1;
      if (32'(init_voq_q) == NumVoqs - 1) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // Depth reports

  logic report_head_valid;
  logic report_head_ready;
  aln_depth_report_t report_head;
  logic report_fifo_ready;

  assign report_ready_o = report_fifo_ready && !init_busy_q;

  aln_fifo #(
      .data_t(aln_depth_report_t),
      .Depth (2)
  ) u_report_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (report_valid_i && !init_busy_q),
      .in_ready_o (report_fifo_ready),
      .in_data_i  (report_i),
      .out_valid_o(report_head_valid),
      .out_ready_i(report_head_ready),
      .out_data_o (report_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Refresh sweep

  logic [15:0] refresh_timer_q;
  logic refresh_tick;
  logic refresh_pending_q;
  aln_voq_index_t refresh_count_q;
  aln_voq_index_t refresh_voq;
  logic refresh_taken;

  // Sweep order
  // The card is the fastest-changing part of the sweep, so every destination
  // gets an entry every NumCards steps and its session is kept alive.
  assign refresh_voq = {
    refresh_count_q[CardIndexBits-1:0], refresh_count_q[VoqIndexBits-1:CardIndexBits]
  };

  assign refresh_tick = regs_i.voq_refresh_step != '0
      && refresh_timer_q + 1'b1 >= regs_i.voq_refresh_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_timer_q   <= '0;
      refresh_pending_q <= 1'b0;
      refresh_count_q   <= '0;
    end else if (!init_busy_q) begin
      if (refresh_tick || regs_i.voq_refresh_step == '0) begin
        refresh_timer_q <= '0;
      end else begin
        refresh_timer_q <= refresh_timer_q + 1'b1;
      end
      refresh_pending_q <= (refresh_pending_q && !refresh_taken) || refresh_tick;
      if (refresh_taken) begin
        refresh_count_q <= refresh_count_q + 1'b1;
      end
    end
  end

  // Stage A, pick an operation

  aln_voq_op_t [NumSources-1:0] source_op;
  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_blocked;
  logic [NumSources-1:0] request;
  logic [NumSources-1:0] grant;
  logic [SourceIndexBits-1:0] grant_index;
  logic grant_valid;
  logic admit;
  logic [StateCountBits-1:0] state_count;
  logic [2:0] in_flight;

  logic valid_b_q;
  logic valid_c_q;
  logic valid_d_q;
  logic valid_e_q;
  aln_voq_op_t op_b_q;
  aln_voq_op_t op_c_q;
  decide_t decide_q;
  write_t write_q;

  always_comb begin
    source_op[SourceCredit] = credit_i;
    source_op[SourceRetire] = retire_i;
    source_op[SourceCharge] = charge_i;
    source_op[SourceReport] = '{
        kind: OpReport,
        voq: voq_index(report_head.voq),
        epoch: '0,
        depth: report_head.depth,
        head_length: report_head.head_length,
        done: report_head.done,
        done_packets: report_head.done_packets,
        amount: report_head.done_bytes
    };
    source_op[SourceRefresh] = '0;
    source_op[SourceRefresh].kind = OpRefresh;
    source_op[SourceRefresh].voq = refresh_voq;
  end

  assign source_valid = {
    refresh_pending_q, report_head_valid, charge_valid_i, retire_valid_i, credit_valid_i
  };

  // Same-VOQ hazard
  // An operation waits while its VOQ is read but not yet written back. The
  // write stage itself is forwarded below.
  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      source_blocked[source] = (valid_b_q && op_b_q.voq == source_op[source].voq)
          || (valid_c_q && op_c_q.voq == source_op[source].voq)
          || (valid_d_q && decide_q.op.voq == source_op[source].voq);
    end
  end

  // Every operation in flight may queue one VOQ-state entry
  assign in_flight = 3'(valid_b_q) + 3'(valid_c_q) + 3'(valid_d_q) + 3'(valid_e_q);
  assign admit = !init_busy_q && (32'(state_count) + 32'(in_flight) + 1 <= StateFifoDepth);
  assign request = source_valid & ~source_blocked & {NumSources{admit}};

  aln_rr_arb #(
      .NumReq(NumSources)
  ) u_source_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request),
      .advance_i    (grant_valid),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign credit_ready_o = grant[SourceCredit];
  assign retire_ready_o = grant[SourceRetire];
  assign charge_ready_o = grant[SourceCharge];
  assign report_head_ready = grant[SourceReport];
  assign refresh_taken = grant[SourceRefresh];

  // Tables

  logic table_write;
  aln_voq_index_t table_write_voq;
  aln_voq_entry_t table_write_entry;
  aln_voq_entry_t table_read_entry;
  aln_voq_issue_entry_t issue_write_entry;
  aln_voq_entry_t written_entry;
  logic written_ready;

  aln_ram_1r1w #(
      .Depth (NumVoqs),
      .data_t(aln_voq_entry_t)
  ) u_table (
      .clk_i    (clk_i),
      .wr_en_i  (table_write),
      .wr_addr_i(table_write_voq),
      .wr_data_i(table_write_entry),
      .rd_en_i  (grant_valid),
      .rd_addr_i(source_op[grant_index].voq),
      .rd_data_o(table_read_entry)
  );

  aln_ram_1r1w #(
      .Depth (NumVoqs),
      .data_t(aln_voq_issue_entry_t)
  ) u_issue_table (
      .clk_i    (clk_i),
      .wr_en_i  (table_write),
      .wr_addr_i(table_write_voq),
      .wr_data_i(issue_write_entry),
      .rd_en_i  (issue_read_i),
      .rd_addr_i(issue_voq_i),
      .rd_data_o(issue_entry_o)
  );

  assign table_write = init_busy_q || valid_e_q;
  assign table_write_voq = init_busy_q ? init_voq_q : write_q.op.voq;
  assign table_write_entry = init_busy_q ? '0 : written_entry;
  assign issue_write_entry = init_busy_q ? '0 : '{
          epoch: written_entry.epoch,
          ready: written_ready,
          balance: written_entry.balance,
          head_length: written_entry.head_length
      };

  // Stage B, read in flight

  logic forward_b_q;
  aln_voq_entry_t forward_entry_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q   <= 1'b0;
      forward_b_q <= 1'b0;
    end else begin
      valid_b_q   <= grant_valid;
      forward_b_q <= valid_e_q && write_q.op.voq == source_op[grant_index].voq;
    end
  end

  always_ff @(posedge clk_i) begin
    op_b_q <= source_op[grant_index];
    forward_entry_b_q <= written_entry;
  end

  // Stage C, apply the operation

  aln_voq_entry_t entry_c_q;
  aln_voq_entry_t base;
  aln_voq_entry_t applied;
  aln_card_index_t card_c;
  aln_quanta_t credit_delta;
  logic credit_newer;
  logic [ShiftBits-1:0] credit_shifted;
  aln_bytes_t credit_bytes;
  logic [ByteCountBits:0] charge_difference;
  logic stale_command;
  aln_bytes_t capped_depth;
  aln_bytes_t target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c_q <= 1'b0;
    end else begin
      valid_c_q <= valid_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    op_c_q <= op_b_q;
    entry_c_q <= forward_b_q ? forward_entry_b_q : table_read_entry;
  end

  assign card_c = voq_card(op_c_q.voq);

  // Session rebase
  // A VOQ last written under an older epoch of its card belongs to a session
  // the destination has dropped, so its credit state starts again from zero.
  always_comb begin
    base = entry_c_q;
    if (entry_c_q.epoch != epoch_i[card_c]) begin
      base.epoch = epoch_i[card_c];
      base.balance = '0;
      base.received = '0;
      base.returned_bytes = '0;
      base.need_sent = '0;
      base.stamp = '0;
    end
  end

  // Credit entry
  assign credit_delta = op_c_q.amount - base.received;
  assign credit_newer = credit_delta != '0 && !credit_delta[QuantaBits-1];
  assign credit_shifted = ShiftBits'(credit_delta) << regs_i.credit_quantum_log2;
  assign credit_bytes = (credit_shifted[ShiftBits-1:ByteCountBits] != '0) ? '1 :
      credit_shifted[ByteCountBits-1:0];

  // Charge, floored at zero
  // A command issued before the card's last adoption was covered by a
  // balance that has since been dropped, so its retirement charges nothing.
  assign charge_difference = {1'b0, base.balance} - {1'b0, op_c_q.amount};
  assign stale_command = op_c_q.kind == OpRetire && op_c_q.epoch != epoch_i[card_c];

  always_comb begin
    applied = base;
    unique case (op_c_q.kind)
      OpReport: begin
        applied.depth = op_c_q.depth;
        applied.head_length = op_c_q.head_length;
      end
      OpCredit: begin
        if (credit_newer) begin
          applied.received = op_c_q.amount;
        end
      end
      OpRetire, OpCharge: begin
        if (!stale_command) begin
          applied.balance = charge_difference[ByteCountBits] ? '0 :
              charge_difference[ByteCountBits-1:0];
        end
      end
      default: ;
    endcase
  end

  // Need target, the head packet or the backlog up to the cap
  assign capped_depth = (applied.depth < regs_i.need_cap) ? applied.depth : regs_i.need_cap;
  assign target = (aln_bytes_t'(applied.head_length) > capped_depth) ?
      aln_bytes_t'(applied.head_length) : capped_depth;

  assign pending_voq_o = op_c_q.voq;

  // Stage D, credit, returns, need and level
  // The credit entry's bytes are added here rather than in stage C, where
  // they would follow the delta subtraction and the quantum shift.

  logic empty_d;
  logic retiring_d;
  logic [ByteCountBits:0] credit_sum_d;
  aln_bytes_t balance_d;
  logic return_d;
  logic ready_d;
  logic [ByteCountBits:0] need_difference;
  aln_bytes_t need_d;
  aln_level_e level_d;
  aln_voq_entry_t decided;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d_q <= 1'b0;
    end else begin
      valid_d_q <= valid_c_q;
    end
  end

  always_ff @(posedge clk_i) begin
    decide_q <= '{
        op: op_c_q,
        entry: applied,
        credit_bytes: (op_c_q.kind == OpCredit && credit_newer) ? credit_bytes : '0,
        target: target,
        high_on: applied.depth >= regs_i.level_high_on,
        below_off: applied.depth < regs_i.level_high_off,
        pending: pending_i,
        stale: op_c_q.kind == OpCredit && !credit_newer
    };
  end

  assign empty_d = decide_q.entry.depth == '0;
  assign retiring_d = decide_q.op.kind == OpRetire;
  assign credit_sum_d = {1'b0, decide_q.entry.balance} + {1'b0, decide_q.credit_bytes};
  assign balance_d = credit_sum_d[ByteCountBits] ? '1 : credit_sum_d[ByteCountBits-1:0];

  // Balance return
  // Nothing is returned while a command is out, because its retirement
  // still has to be charged against this balance.
  assign return_d = balance_d != '0 && (retiring_d || !decide_q.pending)
      && (empty_d || (retiring_d && balance_d < aln_bytes_t'(decide_q.entry.head_length)));
  assign ready_d = !empty_d && !return_d && aln_bytes_t'(decide_q.entry.head_length) <= balance_d;

  assign need_difference = {1'b0, decide_q.target} - {1'b0, balance_d};
  assign need_d = return_d ? decide_q.target :
      (need_difference[ByteCountBits] ? '0 : need_difference[ByteCountBits-1:0]);

  // Level with hysteresis
  always_comb begin
    if (empty_d) begin
      level_d = LevelEmpty;
    end else if (decide_q.entry.level == LevelHigh) begin
      level_d = decide_q.below_off ? LevelLow : LevelHigh;
    end else begin
      level_d = decide_q.high_on ? LevelHigh : LevelLow;
    end
  end

  always_comb begin
    decided = decide_q.entry;
    decided.balance = balance_d;
    decided.level = level_d;
    decided.need_sent = need_d;
    if (return_d) begin
      decided.balance = '0;
      decided.returned_bytes = decide_q.entry.returned_bytes + 32'(balance_d);
    end
  end

  // Stage E, write back and report

  logic announce_e;
  logic changed_e;
  logic [PortIndexBits-1:0] port_e;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_e_q <= 1'b0;
    end else begin
      valid_e_q <= valid_d_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= '{
        op: decide_q.op,
        entry: decided,
        old_level: decide_q.entry.level,
        old_need: decide_q.entry.need_sent,
        returned: return_d,
        ready: ready_d,
        stale: decide_q.stale
    };
  end

  // Entry triggers
  // A return also queues an entry so the destination frees its pool share
  // without waiting for the refresh sweep.
  assign announce_e = write_q.op.kind == OpRefresh
      || (write_q.op.kind == OpRebase && write_q.entry.level != LevelEmpty);
  assign changed_e = announce_e || write_q.returned || write_q.entry.level != write_q.old_level
      || write_q.entry.need_sent != write_q.old_need;

  always_comb begin
    written_entry = write_q.entry;
    written_entry.stamp = write_q.entry.stamp + aln_stamp_t'(changed_e);
  end

  assign written_ready = write_q.ready;

  assign port_e = write_q.op.voq[ClassBits+:PortIndexBits];

  logic state_push;
  logic state_push_ready;
  aln_voq_state_item_t state_item;

  assign state_push = valid_e_q && changed_e;
  assign state_item = '{
          card: voq_card(write_q.op.voq),
          epoch: write_q.entry.epoch,
          entry: '{
              returned_bytes: write_q.entry.returned_bytes,
              reserved_b11: '0,
              received: write_q.entry.received,
              reserved_b7: '0,
              need: write_q.entry.need_sent,
              stamp: written_entry.stamp,
              reserved_b1: '0,
              level: write_q.entry.level,
              reserved_b0: 1'b0,
              tclass: voq_class(write_q.op.voq),
              port: aln_port_t'(port_e)
          }
      };

  aln_fifo #(
      .data_t(aln_voq_state_item_t),
      .Depth (StateFifoDepth)
  ) u_state_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (state_push),
      .in_ready_o (state_push_ready),
      .in_data_i  (state_item),
      .out_valid_o(state_valid_o),
      .out_ready_i(state_ready_i),
      .out_data_o (state_o),
      .count_o    (state_count)
  );

  assign ready_valid_o = valid_e_q;
  assign ready_voq_o = write_q.op.voq;
  assign ready_o = write_q.ready;
  assign nonempty_o = write_q.entry.depth != '0;
  assign pending_clear_o = valid_e_q && write_q.op.kind == OpRetire;
  assign close_valid_o = valid_e_q && write_q.op.kind == OpReport && write_q.op.done;
  assign close_o = '{
          voq: write_q.op.voq,
          packets: write_q.op.done_packets,
          bytes: write_q.op.amount
      };
  assign credit_stale_o = valid_e_q && write_q.stale;

  assign busy_valid_o = {valid_e_q, valid_d_q, valid_c_q, valid_b_q};
  assign busy_voq_o = {write_q.op.voq, decide_q.op.voq, op_c_q.voq, op_b_q.voq};

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  state_entry_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_push |-> state_push_ready)
  else $error("aln_voq_table: VOQ-state entry queue overflow");

  one_operation_per_voq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid |-> !(valid_b_q && op_b_q.voq == source_op[grant_index].voq)
      && !(valid_c_q && op_c_q.voq == source_op[grant_index].voq)
      && !(valid_d_q && decide_q.op.voq == source_op[grant_index].voq))
  else $error("aln_voq_table: two operations on one VOQ between read and write");

  retire_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_d_q && decide_q.op.kind == OpRetire |-> decide_q.pending)
  else $error("aln_voq_table: retirement of a VOQ without a command outstanding");

  no_operation_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> !grant_valid)
  else $error("aln_voq_table: operation admitted during initialization");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
