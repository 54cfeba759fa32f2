// Report, credit and charge lanes of the VOQ table
//
// Each lane owns one table and takes one operation every cycle. Reports are
// absolute and are written without a read. The credit and charge lanes read,
// modify and write their table over three stages and forward their own two
// newest writes, so back-to-back operations on one VOQ need no wait. Every
// operation marks its VOQ in its decision bank, which reads its own bank of
// the second copies. A row of an older epoch reads as zero counts, and a
// sweep in free lane cycles rewrites such rows so that a 4-bit epoch never
// comes round to a stale row.
module aln_voq_lanes
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                             regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  init_busy_i,
    input  aln_voq_index_t                        init_voq_i,
    input  aln_epoch_t        [     NumCards-1:0] epoch_i,
    input  logic                                  report_valid_i,
    input  aln_depth_report_t                     report_i,
    input  logic                                  credit_valid_i,
    output logic                                  credit_ready_o,
    input  aln_voq_op_t                           credit_i,
    input  logic                                  retire_valid_i,
    output logic                                  retire_ready_o,
    input  aln_voq_op_t                           retire_i,
    input  logic                                  charge_valid_i,
    output logic                                  charge_ready_o,
    input  aln_voq_op_t                           charge_i,
    input  logic              [DecisionBanks-1:0] read_i,
    input  aln_voq_local_t    [DecisionBanks-1:0] read_voq_i,
    output aln_voq_depth_t    [DecisionBanks-1:0] read_depth_o,
    output aln_voq_credit_t   [DecisionBanks-1:0] read_credit_o,
    output aln_voq_charge_t   [DecisionBanks-1:0] read_charge_o,
    output logic              [NumTableLanes-1:0] mark_valid_o,
    output aln_voq_index_t    [NumTableLanes-1:0] mark_voq_o,
    output logic                                  report_write_o,
    output aln_voq_index_t                        report_write_voq_o,
    output aln_voq_depth_t                        report_write_data_o,
    output logic                                  credit_write_o,
    output aln_voq_index_t                        credit_write_voq_o,
    output aln_voq_credit_t                       credit_written_o,
    output logic                                  charge_write_o,
    output aln_voq_index_t                        charge_write_voq_o,
    output aln_voq_charge_t                       charge_written_o,
    output logic                                  close_valid_o,
    output aln_voq_close_t                        close_o,
    output logic                                  credit_stale_o,
    output aln_voq_index_t                        credit_stale_voq_o,
    output logic                                  credit_added_o,
    output aln_bytes_t                            credit_added_bytes_o
);

  localparam int unsigned ShiftBits = QuantaBits + 15;

  typedef struct packed {
    logic         retired;
    aln_running_t charged;
  } charge_count_t;

  // Report lane

  logic report_valid_q;
  aln_depth_report_t report_q;
  aln_voq_index_t report_voq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= report_valid_i && !init_busy_i;
    end
  end

  always_ff @(posedge clk_i) begin
    report_q <= report_i;
  end

  assign report_voq = voq_index(report_q.voq);

  // Decision copies, one bank per decision pipeline
  for (genvar bank = 0; bank < DecisionBanks; bank++) begin : g_depth_bank
    aln_ram_1r1w #(
        .Depth (VoqsPerBank),
        .data_t(aln_voq_depth_t)
    ) u_depth_table (
        .clk_i    (clk_i),
        .wr_en_i  (init_busy_i || (report_valid_q && voq_bank(report_voq) == bank)),
        .wr_addr_i(init_busy_i ? voq_local(init_voq_i) : voq_local(report_voq)),
        .wr_data_i(init_busy_i ? '0 : '{depth: report_q.depth, head_length: report_q.head_length}),
        .rd_en_i  (read_i[bank]),
        .rd_addr_i(read_voq_i[bank]),
        .rd_data_o(read_depth_o[bank])
    );
  end

  assign close_valid_o = report_valid_q && report_q.done;
  assign close_o = '{
          voq: report_voq,
          packets: report_q.done_packets,
          bytes: report_q.done_bytes
      };

  // Credit lane, stage 0: read

  logic credit_take;
  logic credit_valid_1_q;
  logic credit_valid_2_q;
  // The operation struct is shared, and a lane reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  aln_voq_op_t credit_op_1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_voq_index_t credit_voq_2_q;
  aln_voq_op_e credit_kind_2_q;
  aln_voq_credit_t credit_read;
  logic credit_write;
  aln_voq_credit_t credit_written;
  logic credit_valid_w1_q;
  logic credit_valid_w2_q;
  aln_voq_index_t credit_voq_w1_q;
  aln_voq_index_t credit_voq_w2_q;
  aln_voq_credit_t credit_w1_q;
  aln_running_t credit_bytes_w2_q;

  // Epoch sweep
  // Each lane touches one row of the sweep in a cycle without an operation
  // of its own. A touch rewrites a row of an older epoch with zero counts and
  // leaves a current row as it is.
  aln_voq_index_t credit_sweep_q;
  aln_voq_index_t charge_sweep_q;
  logic credit_touch;
  logic charge_touch;
  aln_voq_op_t credit_op;

  assign credit_ready_o = !init_busy_i;
  assign credit_take = !init_busy_i;
  assign credit_touch = !credit_valid_i;

  always_comb begin
    credit_op = credit_i;
    if (credit_touch) begin
      credit_op = '0;
      credit_op.kind = OpRebase;
      credit_op.voq = credit_sweep_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_sweep_q <= '0;
      charge_sweep_q <= '0;
    end else if (!init_busy_i) begin
      if (credit_touch) begin
        credit_sweep_q <= credit_sweep_q + 1'b1;
      end
      if (charge_touch) begin
        charge_sweep_q <= charge_sweep_q + 1'b1;
      end
    end
  end

  aln_ram_1r1w #(
      .Depth (NumVoqs),
      .data_t(aln_voq_credit_t)
  ) u_credit_table (
      .clk_i    (clk_i),
      .wr_en_i  (init_busy_i || credit_write),
      .wr_addr_i(init_busy_i ? init_voq_i : credit_voq_2_q),
      .wr_data_i(init_busy_i ? '0 : credit_written),
      .rd_en_i  (credit_take),
      .rd_addr_i(credit_op.voq),
      .rd_data_o(credit_read)
  );

  for (genvar bank = 0; bank < DecisionBanks; bank++) begin : g_credit_bank
    aln_ram_1r1w #(
        .Depth (VoqsPerBank),
        .data_t(aln_voq_credit_t)
    ) u_credit_copy (
        .clk_i    (clk_i),
        .wr_en_i  (init_busy_i || (credit_write && voq_bank(credit_voq_2_q) == bank)),
        .wr_addr_i(init_busy_i ? voq_local(init_voq_i) : voq_local(credit_voq_2_q)),
        .wr_data_i(init_busy_i ? '0 : credit_written),
        .rd_en_i  (read_i[bank]),
        .rd_addr_i(read_voq_i[bank]),
        .rd_data_o(read_credit_o[bank])
    );
  end

  // Credit lane, stage 1: epoch and received count
  // The two operations ahead of this one have not reached the RAM word we
  // read, so their received counts are forwarded from the pipeline.

  aln_epoch_t credit_epoch_base_1;
  aln_quanta_t credit_received_base_1;
  aln_card_index_t credit_card_1;
  logic credit_reset_1;
  aln_quanta_t credit_received_1;
  aln_quanta_t credit_delta_1;
  logic credit_newer_1;

  logic credit_reset_2_q;
  logic credit_newer_2_q;
  aln_quanta_t credit_delta_2_q;
  aln_voq_credit_t credit_entry_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_1_q <= 1'b0;
      credit_valid_2_q <= 1'b0;
    end else begin
      credit_valid_1_q <= credit_take;
      credit_valid_2_q <= credit_valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    credit_op_1_q   <= credit_op;
    credit_voq_2_q  <= credit_op_1_q.voq;
    credit_kind_2_q <= credit_op_1_q.kind;
  end

  always_comb begin
    if (credit_valid_2_q && credit_voq_2_q == credit_op_1_q.voq) begin
      credit_epoch_base_1 = credit_entry_2_q.epoch;
      credit_received_base_1 = credit_entry_2_q.received;
    end else if (credit_valid_w1_q && credit_voq_w1_q == credit_op_1_q.voq) begin
      credit_epoch_base_1 = credit_w1_q.epoch;
      credit_received_base_1 = credit_w1_q.received;
    end else begin
      credit_epoch_base_1 = credit_read.epoch;
      credit_received_base_1 = credit_read.received;
    end
  end

  assign credit_card_1 = voq_card(credit_op_1_q.voq);
  assign credit_reset_1 = credit_epoch_base_1 != epoch_i[credit_card_1];
  assign credit_received_1 = credit_reset_1 ? '0 : credit_received_base_1;
  assign credit_delta_1 = aln_quanta_t'(credit_op_1_q.amount) - credit_received_1;
  assign credit_newer_1 = credit_op_1_q.kind == OpCredit && credit_delta_1 != '0
      && !credit_delta_1[QuantaBits-1];

  always_ff @(posedge clk_i) begin
    credit_reset_2_q <= credit_reset_1;
    credit_newer_2_q <= credit_newer_1;
    credit_delta_2_q <= credit_delta_1;
    credit_entry_2_q <= '{
        epoch: epoch_i[credit_card_1],
        received: credit_newer_1 ? aln_quanta_t'(credit_op_1_q.amount) : credit_received_1,
        credit_bytes: '0
    };
  end

  // Credit lane, stage 2: bytes and write

  aln_running_t credit_bytes_base_2;
  aln_running_t credit_bytes_read_2_q;

  always_ff @(posedge clk_i) begin
    credit_bytes_read_2_q <= credit_read.credit_bytes;
  end
  logic [ShiftBits-1:0] credit_shifted_2;
  aln_bytes_t credit_added_2;

  always_comb begin
    if (credit_reset_2_q) begin
      credit_bytes_base_2 = '0;
    end else if (credit_valid_w1_q && credit_voq_w1_q == credit_voq_2_q) begin
      credit_bytes_base_2 = credit_w1_q.credit_bytes;
    end else if (credit_valid_w2_q && credit_voq_w2_q == credit_voq_2_q) begin
      credit_bytes_base_2 = credit_bytes_w2_q;
    end else begin
      credit_bytes_base_2 = credit_bytes_read_2_q;
    end
  end

  // A delta that does not fit the balance is held at the largest one
  assign credit_shifted_2 = ShiftBits'(credit_delta_2_q) << regs_i.credit_quantum_log2;
  assign credit_added_2 = !credit_newer_2_q ? '0 :
      (credit_shifted_2[ShiftBits-1:ByteCountBits] != '0) ? '1 :
      credit_shifted_2[ByteCountBits-1:0];

  assign credit_write = credit_valid_2_q;

  always_comb begin
    credit_written = credit_entry_2_q;
    credit_written.credit_bytes = credit_bytes_base_2 + RunningBits'(credit_added_2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_w1_q <= 1'b0;
      credit_valid_w2_q <= 1'b0;
    end else begin
      credit_valid_w1_q <= credit_write;
      credit_valid_w2_q <= credit_valid_w1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    credit_voq_w1_q <= credit_voq_2_q;
    credit_w1_q <= credit_written;
    credit_voq_w2_q <= credit_voq_w1_q;
    credit_bytes_w2_q <= credit_w1_q.credit_bytes;
  end

  assign credit_stale_o = credit_valid_2_q && credit_kind_2_q == OpCredit && !credit_newer_2_q;
  assign credit_stale_voq_o = credit_voq_2_q;
  assign credit_added_o = credit_valid_2_q && credit_newer_2_q;
  assign credit_added_bytes_o = credit_added_2;

  // Charge lane, stage 0: retirements first, then stray packets and partial
  // charges, then the sweep

  logic charge_take;
  aln_voq_op_t charge_op;
  logic charge_valid_1_q;
  logic charge_valid_2_q;
  // The operation struct is shared, and a lane reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  aln_voq_op_t charge_op_1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  aln_voq_index_t charge_voq_2_q;
  aln_voq_op_e charge_kind_2_q;
  aln_bytes_t charge_amount_2_q;
  aln_voq_charge_t charge_read;
  logic charge_write;
  aln_voq_charge_t charge_written;
  logic charge_valid_w1_q;
  logic charge_valid_w2_q;
  aln_voq_index_t charge_voq_w1_q;
  aln_voq_index_t charge_voq_w2_q;
  aln_voq_charge_t charge_w1_q;
  charge_count_t count_w2_q;

  // Partial charges can fill every cycle the retirements leave, so the epoch
  // sweep is owed a turn every eight cycles and goes ahead of them until it
  // gets one. Stray-packet charges are never held.
  logic [2:0] sweep_period_q;
  logic sweep_owed_q;
  logic partial_held;

  assign partial_held = sweep_owed_q && charge_valid_i && charge_i.kind == OpPartial;
  assign retire_ready_o = !init_busy_i;
  assign charge_ready_o = !init_busy_i && !retire_valid_i && !partial_held;
  assign charge_take = !init_busy_i;
  assign charge_touch = !retire_valid_i && (!charge_valid_i || partial_held);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_period_q <= '0;
      sweep_owed_q   <= 1'b0;
    end else if (!init_busy_i) begin
      sweep_period_q <= sweep_period_q + 1'b1;
      sweep_owed_q   <= (sweep_owed_q && !charge_touch) || sweep_period_q == '1;
    end
  end

  always_comb begin
    if (retire_valid_i) begin
      charge_op = retire_i;
    end else if (charge_valid_i && !partial_held) begin
      charge_op = charge_i;
    end else begin
      charge_op = '0;
      charge_op.kind = OpRebase;
      charge_op.voq = charge_sweep_q;
    end
  end

  aln_ram_1r1w #(
      .Depth (NumVoqs),
      .data_t(aln_voq_charge_t)
  ) u_charge_table (
      .clk_i    (clk_i),
      .wr_en_i  (init_busy_i || charge_write),
      .wr_addr_i(init_busy_i ? init_voq_i : charge_voq_2_q),
      .wr_data_i(init_busy_i ? '0 : charge_written),
      .rd_en_i  (charge_take),
      .rd_addr_i(charge_op.voq),
      .rd_data_o(charge_read)
  );

  for (genvar bank = 0; bank < DecisionBanks; bank++) begin : g_charge_bank
    aln_ram_1r1w #(
        .Depth (VoqsPerBank),
        .data_t(aln_voq_charge_t)
    ) u_charge_copy (
        .clk_i    (clk_i),
        .wr_en_i  (init_busy_i || (charge_write && voq_bank(charge_voq_2_q) == bank)),
        .wr_addr_i(init_busy_i ? voq_local(init_voq_i) : voq_local(charge_voq_2_q)),
        .wr_data_i(init_busy_i ? '0 : charge_written),
        .rd_en_i  (read_i[bank]),
        .rd_addr_i(read_voq_i[bank]),
        .rd_data_o(read_charge_o[bank])
    );
  end

  // Charge lane, stage 1: epoch
  // A command issued before the card's last adoption was covered by a balance
  // that has since been dropped, so its retirement charges nothing.

  aln_epoch_t charge_epoch_base_1;
  aln_card_index_t charge_card_1;
  logic charge_reset_1;
  logic charge_counts_1;
  logic charge_reset_2_q;
  logic charge_counts_2_q;
  aln_epoch_t charge_epoch_2_q;
  charge_count_t count_read_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_1_q <= 1'b0;
      charge_valid_2_q <= 1'b0;
    end else begin
      charge_valid_1_q <= charge_take;
      charge_valid_2_q <= charge_valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    charge_op_1_q <= charge_op;
    charge_voq_2_q <= charge_op_1_q.voq;
    charge_kind_2_q <= charge_op_1_q.kind;
    charge_amount_2_q <= charge_op_1_q.amount;
  end

  always_comb begin
    if (charge_valid_2_q && charge_voq_2_q == charge_op_1_q.voq) begin
      charge_epoch_base_1 = charge_epoch_2_q;
    end else if (charge_valid_w1_q && charge_voq_w1_q == charge_op_1_q.voq) begin
      charge_epoch_base_1 = charge_w1_q.epoch;
    end else begin
      charge_epoch_base_1 = charge_read.epoch;
    end
  end

  assign charge_card_1 = voq_card(charge_op_1_q.voq);
  assign charge_reset_1 = charge_epoch_base_1 != epoch_i[charge_card_1];
  assign charge_counts_1 = charge_op_1_q.kind == OpCharge
      || ((charge_op_1_q.kind == OpRetire || charge_op_1_q.kind == OpPartial)
          && charge_op_1_q.epoch == epoch_i[charge_card_1]);

  always_ff @(posedge clk_i) begin
    charge_reset_2_q  <= charge_reset_1;
    charge_counts_2_q <= charge_counts_1;
    charge_epoch_2_q  <= epoch_i[charge_card_1];
    count_read_2_q    <= '{retired: charge_read.retired, charged: charge_read.charged};
  end

  // Charge lane, stage 2: bytes and write
  // A new epoch restarts the charged bytes but keeps the retired bit.

  charge_count_t count_base_2;

  always_comb begin
    if (charge_valid_w1_q && charge_voq_w1_q == charge_voq_2_q) begin
      count_base_2 = '{retired: charge_w1_q.retired, charged: charge_w1_q.charged};
    end else if (charge_valid_w2_q && charge_voq_w2_q == charge_voq_2_q) begin
      count_base_2 = count_w2_q;
    end else begin
      count_base_2 = count_read_2_q;
    end
    if (charge_reset_2_q) begin
      count_base_2.charged = '0;
    end
  end

  assign charge_write = charge_valid_2_q;
  assign charge_written = '{
          epoch: charge_epoch_2_q,
          retired: count_base_2.retired ^ (charge_kind_2_q == OpRetire),
          charged:
          count_base_2.charged
          + (
          charge_counts_2_q ? RunningBits'(charge_amount_2_q) : '0
          )
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_w1_q <= 1'b0;
      charge_valid_w2_q <= 1'b0;
    end else begin
      charge_valid_w1_q <= charge_write;
      charge_valid_w2_q <= charge_valid_w1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    charge_voq_w1_q <= charge_voq_2_q;
    charge_w1_q <= charge_written;
    charge_voq_w2_q <= charge_voq_w1_q;
    count_w2_q <= '{retired: charge_w1_q.retired, charged: charge_w1_q.charged};
  end

  // Marks for the decision pipeline, in the cycle of each write. A touch
  // changes nothing the decision pipeline can see, so it marks nothing.
  assign mark_valid_o = {
    charge_write && charge_kind_2_q != OpRebase,
    credit_write && credit_kind_2_q != OpRebase,
    report_valid_q
  };
  assign mark_voq_o = {charge_voq_2_q, credit_voq_2_q, report_voq};

  // Writes of this cycle, which a read in the same cycle misses
  // The credit and charge words are given a cycle late from their own
  // registers, because the sums behind them leave no time for the table to
  // capture them in the cycle of the write.
  assign report_write_o = report_valid_q;
  assign report_write_voq_o = report_voq;
  assign report_write_data_o = '{depth: report_q.depth, head_length: report_q.head_length};
  assign credit_write_o = credit_write;
  assign credit_write_voq_o = credit_voq_2_q;
  assign credit_written_o = credit_w1_q;
  assign charge_write_o = charge_write;
  assign charge_write_voq_o = charge_voq_2_q;
  assign charge_written_o = charge_w1_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  credit_lane_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid_i |-> credit_i.kind == OpCredit)
  else $error("aln_voq_lanes: operation %0d on the credit lane", credit_i.kind);

  retire_lane_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_valid_i |-> retire_i.kind == OpRetire)
  else $error("aln_voq_lanes: operation %0d on the retirement input", retire_i.kind);

  charge_lane_ops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      charge_valid_i |-> charge_i.kind == OpCharge || charge_i.kind == OpPartial)
  else $error("aln_voq_lanes: operation %0d on the charge input", charge_i.kind);

  nothing_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_busy_i |-> !credit_take && !charge_take && !report_valid_q)
  else $error("aln_voq_lanes: operation taken during initialization");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
