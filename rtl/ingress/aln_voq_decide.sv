// Decision pipeline of one VOQ bank
//
// The bank picks one changed VOQ of its own a cycle from its dirty bitmap,
// or takes the refresh sweep when the sweep's VOQ is one of its own. It reads
// its banks of the lane copies and its own state row, and works out the
// balance, the need, the level, any return and readiness over three stages.
// Changes that reach a VOQ before it is picked merge into one decision, and
// a VOQ is never picked while it is still in the pipeline.
module aln_voq_decide
  import aln_pkg::*;
  import aln_voq_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                                regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     init_busy_i,
    input  aln_voq_index_t                           init_voq_i,
    input  aln_epoch_t           [     NumCards-1:0] epoch_i,
    input  logic                 [NumTableLanes-1:0] mark_valid_i,
    input  aln_voq_index_t       [NumTableLanes-1:0] mark_voq_i,
    input  logic                                     rebase_valid_i,
    input  aln_card_index_t                          rebase_card_i,
    input  logic                 [  BankRowBits-1:0] rebase_row_i,
    input  logic                                     force_open_i,
    input  logic                                     refresh_due_i,
    input  logic                                     refresh_ahead_i,
    input  logic                                     refresh_slot_i,
    input  aln_voq_index_t                           refresh_voq_i,
    output logic                                     refresh_taken_o,
    output logic                                     read_o,
    output aln_voq_local_t                           read_voq_o,
    input  aln_voq_depth_t                           ram_depth_i,
    input  aln_voq_credit_t                          ram_credit_i,
    input  aln_voq_charge_t                          ram_charge_i,
    input  logic                                     report_write_i,
    input  aln_voq_index_t                           report_write_voq_i,
    input  aln_voq_depth_t                           report_write_data_i,
    input  logic                                     credit_write_i,
    input  aln_voq_index_t                           credit_write_voq_i,
    input  aln_voq_credit_t                          credit_written_i,
    input  logic                                     charge_write_i,
    input  aln_voq_index_t                           charge_write_voq_i,
    input  aln_voq_charge_t                          charge_written_i,
    output aln_voq_index_t                           pending_voq_o,
    input  logic                                     pending_i,
    output logic                                     ready_valid_o,
    output aln_voq_index_t                           ready_voq_o,
    output logic                                     ready_o,
    output logic                                     nonempty_o,
    output logic                                     pending_clear_o,
    output logic                                     returned_o,
    output aln_bytes_t                               returned_bytes_o,
    output logic                                     state_valid_o,
    input  logic                                     state_ready_i,
    output aln_voq_state_item_t                      state_o,
    input  logic                                     issue_read_i,
    input  aln_voq_local_t                           issue_voq_i,
    output aln_voq_issue_entry_t                     issue_entry_o
);

  localparam int unsigned StateFifoDepth = 8;
  localparam int unsigned StateCountBits = $clog2(StateFifoDepth + 1);

  function automatic aln_voq_index_t global_voq(aln_voq_local_t local_voq);
    return voq_join(aln_voq_bank_t'(Bank), local_voq);
  endfunction

  // Marks of this bank

  logic [NumTableLanes-1:0] mark_valid;
  aln_voq_local_t [NumTableLanes-1:0] mark_local;

  always_comb begin
    for (int lane = 0; lane < NumTableLanes; lane++) begin
      mark_valid[lane] = mark_valid_i[lane] && voq_bank(mark_voq_i[lane]) == aln_voq_bank_t'(Bank);
      mark_local[lane] = voq_local(mark_voq_i[lane]);
    end
  end

  // Stage P, pick a changed VOQ, or the sweep in its cycle

  logic valid_1_q;
  logic valid_2_q;
  logic valid_3_q;
  aln_voq_index_t voq_1_q;
  aln_voq_index_t voq_2_q;
  aln_voq_index_t voq_3_q;
  logic hold;
  logic [StateCountBits-1:0] state_count;
  logic [2:0] in_flight;
  logic refresh_busy;
  logic refresh_taken;
  logic changes_waiting;
  logic pick_valid;
  logic pick_force;
  aln_voq_local_t pick_local;
  aln_voq_index_t pick_voq;
  logic read_valid;
  aln_voq_index_t read_voq;

  // Every decision in flight may queue one VOQ-state entry
  assign in_flight = 3'(valid_1_q) + 3'(valid_2_q) + 3'(valid_3_q);
  assign hold = init_busy_i || (32'(state_count) + 32'(in_flight) + 1 > StateFifoDepth);

  aln_voq_dirty u_dirty (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mark_valid_i   (mark_valid),
      .mark_voq_i     (mark_local),
      .rebase_valid_i (rebase_valid_i),
      .rebase_card_i  (rebase_card_i),
      .rebase_row_i   (rebase_row_i),
      .hold_i         (hold),
      .pause_i        (refresh_ahead_i),
      .skip_i         (refresh_taken),
      .keep_i         (1'b0),
      .force_open_i   (force_open_i),
      .exclude_valid_i({valid_3_q, valid_2_q, valid_1_q}),
      .exclude_voq_i  ({voq_local(voq_3_q), voq_local(voq_2_q), voq_local(voq_1_q)}),
      .pick_valid_o   (pick_valid),
      .pick_voq_o     (pick_local),
      .pick_force_o   (pick_force),
      .waiting_o      (changes_waiting)
  );

  assign pick_voq = global_voq(pick_local);

  // The sweep never takes a VOQ that is inside the pipeline, and the pick of
  // the sweep's cycle is skipped, so the sweep and a pick never share a VOQ
  // in flight. While changed VOQs wait the sweep keeps to one cycle parity.
  assign refresh_busy = (valid_1_q && voq_1_q == refresh_voq_i)
      || (valid_2_q && voq_2_q == refresh_voq_i) || (valid_3_q && voq_3_q == refresh_voq_i);
  assign refresh_taken = refresh_due_i && !hold && !refresh_busy
      && (!changes_waiting || refresh_slot_i);
  assign refresh_taken_o = refresh_taken;

  assign read_valid = pick_valid || refresh_taken;
  assign read_voq = refresh_taken ? refresh_voq_i : pick_voq;
  assign read_o = read_valid;
  assign read_voq_o = voq_local(read_voq);

  // Lane writes in the cycle of the read
  // The RAM returns the old word for an address written in the same cycle,
  // so those writes are used instead. The lanes hold the credit and charge
  // words of such a write for one cycle in their own registers.
  logic depth_forward_1_q;
  logic credit_forward_1_q;
  logic charge_forward_1_q;
  aln_voq_depth_t depth_forwarded_q;

  always_ff @(posedge clk_i) begin
    depth_forward_1_q  <= report_write_i && report_write_voq_i == read_voq;
    credit_forward_1_q <= credit_write_i && credit_write_voq_i == read_voq;
    charge_forward_1_q <= charge_write_i && charge_write_voq_i == read_voq;
    depth_forwarded_q  <= report_write_data_i;
  end

  aln_voq_state_t state_read;
  logic state_write;
  aln_voq_state_t state_written;
  aln_voq_issue_entry_t issue_written;

  aln_ram_1r1w #(
      .Depth (VoqsPerBank),
      .data_t(aln_voq_state_t)
  ) u_state_table (
      .clk_i    (clk_i),
      .wr_en_i  (init_busy_i || state_write),
      .wr_addr_i(init_busy_i ? voq_local(init_voq_i) : voq_local(voq_3_q)),
      .wr_data_i(init_busy_i ? '0 : state_written),
      .rd_en_i  (read_valid),
      .rd_addr_i(voq_local(read_voq)),
      .rd_data_o(state_read)
  );

  aln_ram_1r1w #(
      .Depth (VoqsPerBank),
      .data_t(aln_voq_issue_entry_t)
  ) u_issue_table (
      .clk_i    (clk_i),
      .wr_en_i  (init_busy_i || state_write),
      .wr_addr_i(init_busy_i ? voq_local(init_voq_i) : voq_local(voq_3_q)),
      .wr_data_i(init_busy_i ? '0 : issue_written),
      .rd_en_i  (issue_read_i),
      .rd_addr_i(issue_voq_i),
      .rd_data_o(issue_entry_o)
  );

  // Stage 1, gather the tables

  logic refresh_1_q;
  logic force_1_q;
  aln_voq_depth_t read_depth;
  aln_voq_credit_t read_credit;
  aln_voq_charge_t read_charge;
  aln_card_index_t card_1;
  aln_epoch_t epoch_1;
  logic credit_current_1;
  logic charge_current_1;
  logic rebase_1;
  aln_voq_state_t base_1;
  aln_running_t credit_1;
  aln_running_t charged_1;
  aln_bytes_t capped_depth_1;
  aln_bytes_t target_1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= read_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    voq_1_q     <= read_voq;
    refresh_1_q <= refresh_taken;
    force_1_q   <= !refresh_taken && pick_force;
  end

  assign read_depth = depth_forward_1_q ? depth_forwarded_q : ram_depth_i;
  assign read_credit = credit_forward_1_q ? credit_written_i : ram_credit_i;
  assign read_charge = charge_forward_1_q ? charge_written_i : ram_charge_i;
  assign card_1 = voq_card(voq_1_q);
  assign epoch_1 = epoch_i[card_1];
  assign credit_current_1 = read_credit.epoch == epoch_1;
  assign charge_current_1 = read_charge.epoch == epoch_1;
  assign rebase_1 = state_read.epoch != epoch_1;
  assign credit_1 = credit_current_1 ? read_credit.credit_bytes : '0;
  assign charged_1 = charge_current_1 ? read_charge.charged : '0;
  assign pending_voq_o = voq_1_q;

  // Session rebase
  // A row last written under an older epoch belongs to a session the
  // destination has dropped, so its counts start again from zero. The
  // retired bit seen is kept, as the charge row keeps its retired bit.
  always_comb begin
    base_1 = state_read;
    if (rebase_1) begin
      base_1.epoch = epoch_1;
      base_1.returned_bytes = '0;
      base_1.written_off = '0;
      base_1.need_sent = '0;
      base_1.received_sent = '0;
      base_1.stamp = '0;
    end
  end

  // Need target, the head packet or the backlog up to the cap
  assign capped_depth_1 = (read_depth.depth < regs_i.need_cap) ? read_depth.depth : regs_i.need_cap;
  assign target_1 = (aln_bytes_t'(read_depth.head_length) > capped_depth_1) ?
      aln_bytes_t'(read_depth.head_length) : capped_depth_1;

  typedef struct packed {
    logic           refresh;
    logic           forced;
    logic           rebase;
    logic           pending;
    logic           retired;
    aln_voq_state_t entry;
    aln_voq_depth_t depth;
    aln_quanta_t    received;
    aln_running_t   gross;
    aln_running_t   adjust;
    aln_bytes_t     target;
    logic           high_on;
    logic           below_off;
  } gather_t;

  gather_t gather_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    voq_2_q <= voq_1_q;
    gather_q <= '{
        refresh: refresh_1_q,
        forced: force_1_q,
        rebase: rebase_1,
        pending: pending_i,
        retired: read_charge.retired,
        entry: base_1,
        depth: read_depth,
        received: credit_current_1 ? read_credit.received : '0,
        gross: credit_1 - charged_1,
        adjust: base_1.written_off - base_1.returned_bytes,
        target: target_1,
        high_on: read_depth.depth >= regs_i.level_high_on,
        below_off: read_depth.depth < regs_i.level_high_off
    };
  end

  // Stage 2, balance, return, need and level

  aln_running_t balance_raw_2;
  logic deficit_2;
  aln_bytes_t balance_2;
  logic empty_2;
  logic retiring_2;
  logic return_2;
  logic ready_2;
  logic [ByteCountBits:0] need_difference_2;
  aln_bytes_t need_2;
  aln_level_e level_2;

  assign balance_raw_2 = gather_q.gross + gather_q.adjust;

  // A charge beyond the balance comes only from a TM error. The deficit is
  // written off, so the balance reads zero rather than negative.
  assign deficit_2 = balance_raw_2[RunningBits-1];
  assign balance_2 = deficit_2 ? '0 : (balance_raw_2[RunningBits-2:ByteCountBits] != '0) ? '1 :
      balance_raw_2[ByteCountBits-1:0];
  assign empty_2 = gather_q.depth.depth == '0;

  // Balance return
  // Nothing is returned while a command is out, because its retirement
  // still has to be charged against this balance.
  // A balance below the head packet is returned only after a retirement,
  // because between commands it may be credit still being gathered. The
  // command stays pending until this decision is written, so no command can
  // be sized on the dequeue copy from before the retirement.
  assign retiring_2 = gather_q.retired != gather_q.entry.retired_seen;
  assign return_2 = balance_2 != '0 && (!gather_q.pending || retiring_2)
      && (empty_2 || (retiring_2 && balance_2 < aln_bytes_t'(gather_q.depth.head_length)));
  assign ready_2 = !empty_2 && !return_2 && aln_bytes_t'(gather_q.depth.head_length) <= balance_2;

  assign need_difference_2 = {1'b0, gather_q.target} - {1'b0, balance_2};
  assign need_2 = return_2 ? gather_q.target :
      (need_difference_2[ByteCountBits] ? '0 : need_difference_2[ByteCountBits-1:0]);

  // Level with hysteresis
  always_comb begin
    if (empty_2) begin
      level_2 = LevelEmpty;
    end else if (gather_q.entry.level == LevelHigh) begin
      level_2 = gather_q.below_off ? LevelLow : LevelHigh;
    end else begin
      level_2 = gather_q.high_on ? LevelHigh : LevelLow;
    end
  end

  typedef struct packed {
    logic           refresh;
    logic           forced;
    logic           rebase;
    logic           ready;
    logic           returned;
    logic           retiring;
    logic           deficit;
    aln_running_t   shortfall;
    aln_bytes_t     balance;
    aln_voq_state_t old;
    logic           retired;
    aln_level_e     level;
    aln_bytes_t     need;
    aln_quanta_t    received;
    aln_pkt_len_t   head_length;
  } decided_t;

  decided_t decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_3_q <= 1'b0;
    end else begin
      valid_3_q <= valid_2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    voq_3_q <= voq_2_q;
    decided_q <= '{
        refresh: gather_q.refresh,
        forced: gather_q.forced,
        rebase: gather_q.rebase,
        ready: ready_2,
        returned: return_2,
        retiring: retiring_2,
        deficit: deficit_2,
        shortfall: -balance_raw_2,
        balance: balance_2,
        old: gather_q.entry,
        retired: gather_q.retired,
        level: level_2,
        need: need_2,
        received: gather_q.received,
        head_length: gather_q.depth.head_length
    };
  end

  // Stage 3, write back and report

  logic announce_3;
  logic changed_3;
  logic [PortIndexBits-1:0] port_3;

  // Need in quanta
  // The destination grants whole quanta, so a need that moves inside one
  // quantum count changes no grant and queues no entry.
  logic [ByteCountBits:0] need_round_3;
  logic [ByteCountBits:0] sent_round_3;
  aln_bytes_t quantum_mask_3;
  aln_bytes_t need_quanta_3;
  aln_bytes_t sent_quanta_3;

  assign quantum_mask_3 = ~({ByteCountBits{1'b1}} << regs_i.credit_quantum_log2);
  assign need_round_3 = {1'b0, decided_q.need} + {1'b0, quantum_mask_3};
  assign sent_round_3 = {1'b0, decided_q.old.need_sent} + {1'b0, quantum_mask_3};
  assign need_quanta_3 = ByteCountBits'(need_round_3 >> regs_i.credit_quantum_log2);
  assign sent_quanta_3 = ByteCountBits'(sent_round_3 >> regs_i.credit_quantum_log2);

  // Entry triggers
  // A return also queues an entry so the destination frees its pool share
  // without waiting for the refresh sweep. New credit queues one too, even
  // when the need stays in the same quantum count, because the destination
  // counts a grant as in flight until it sees it echoed in received.
  assign announce_3 = decided_q.refresh
      || ((decided_q.rebase || decided_q.forced) && decided_q.level != LevelEmpty);
  assign changed_3 = announce_3 || decided_q.returned || decided_q.level != decided_q.old.level
      || need_quanta_3 != sent_quanta_3 || decided_q.received != decided_q.old.received_sent;

  assign state_write = valid_3_q;

  always_comb begin
    state_written = decided_q.old;
    state_written.level = decided_q.level;
    state_written.need_sent = decided_q.need;
    state_written.received_sent = decided_q.received;
    state_written.retired_seen = decided_q.retired;
    state_written.stamp = decided_q.old.stamp + aln_stamp_t'(changed_3);
    if (decided_q.returned) begin
      state_written.returned_bytes = decided_q.old.returned_bytes + RunningBits'(decided_q.balance);
    end
    if (decided_q.deficit) begin
      state_written.written_off = decided_q.old.written_off + decided_q.shortfall;
    end
  end

  assign issue_written = '{
          epoch: decided_q.old.epoch,
          ready: decided_q.ready,
          balance: decided_q.returned ? '0 : decided_q.balance,
          head_length: decided_q.head_length
      };

  assign port_3 = voq_3_q[ClassBits+:PortIndexBits];

  logic state_push;
  logic state_push_ready;
  aln_voq_state_item_t state_item;

  assign state_push = state_write && changed_3;
  assign state_item = '{
          card: voq_card(voq_3_q),
          epoch: decided_q.old.epoch,
          entry: '{
              returned_bytes: state_written.returned_bytes,
              reserved_b11: '0,
              received: decided_q.received,
              reserved_b7: '0,
              need: decided_q.need,
              stamp: state_written.stamp,
              reserved_b1: '0,
              level: decided_q.level,
              reserved_b0: 1'b0,
              tclass: voq_class(voq_3_q),
              port: aln_port_t'(port_3)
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

  assign ready_valid_o = state_write;
  assign ready_voq_o = voq_3_q;
  assign ready_o = decided_q.ready;
  assign nonempty_o = decided_q.level != LevelEmpty;
  assign returned_o = state_write && decided_q.returned;
  assign pending_clear_o = state_write && decided_q.retiring;
  assign returned_bytes_o = decided_q.balance;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  state_entry_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_push |-> state_push_ready)
  else $error("aln_voq_decide: VOQ-state entry queue overflow in bank %0d", Bank);

  one_decision_per_voq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid |-> !(valid_1_q && voq_1_q == read_voq) && !(valid_2_q && voq_2_q == read_voq)
      && !(valid_3_q && voq_3_q == read_voq))
  else $error("aln_voq_decide: two decisions on one VOQ at once in bank %0d", Bank);

  own_bank_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> voq_bank(
      read_voq
  ) == aln_voq_bank_t'(Bank))
  else $error("aln_voq_decide: VOQ %0d decided in bank %0d", read_voq, Bank);

  no_decision_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_i |-> !read_valid)
  else $error("aln_voq_decide: decision taken during initialization");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
