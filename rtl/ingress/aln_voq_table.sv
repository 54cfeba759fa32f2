// VOQ table: lanes, refresh sweep and the decision banks
//
// Depth reports, credit entries and retirements each have a lane with a
// table of their own, so all three are taken every cycle. Four decision
// banks then each take one changed VOQ of their own a cycle and work out the
// balance, the need, the level, any return and readiness. Changes that reach
// a VOQ before it is picked are merged into one decision, and the refresh
// sweep goes to the bank of its VOQ.
module aln_voq_table
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Each unit reads only its own fields of the register set
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                                   regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        init_done_o,
    input  logic                                        report_valid_i,
    output logic                                        report_ready_o,
    input  aln_depth_report_t                           report_i,
    input  logic                                        credit_valid_i,
    output logic                                        credit_ready_o,
    input  aln_voq_op_t                                 credit_i,
    input  logic                                        retire_valid_i,
    output logic                                        retire_ready_o,
    input  aln_voq_op_t                                 retire_i,
    input  logic                                        charge_valid_i,
    output logic                                        charge_ready_o,
    input  aln_voq_op_t                                 charge_i,
    input  aln_epoch_t           [        NumCards-1:0] epoch_i,
    input  logic                                        rebase_valid_i,
    input  aln_card_index_t                             rebase_card_i,
    input  logic                 [VoqsPerCardCount-1:0] rebase_row_i,
    output aln_voq_index_t       [   DecisionBanks-1:0] pending_voq_o,
    input  logic                 [   DecisionBanks-1:0] pending_i,
    output logic                 [   DecisionBanks-1:0] ready_valid_o,
    output aln_voq_index_t       [   DecisionBanks-1:0] ready_voq_o,
    output logic                 [   DecisionBanks-1:0] ready_o,
    output logic                 [   DecisionBanks-1:0] nonempty_o,
    output logic                 [   DecisionBanks-1:0] pending_clear_o,
    output logic                                        close_valid_o,
    output aln_voq_close_t                              close_o,
    output logic                 [   DecisionBanks-1:0] state_valid_o,
    input  logic                 [   DecisionBanks-1:0] state_ready_i,
    output aln_voq_state_item_t  [   DecisionBanks-1:0] state_o,
    output logic                                        credit_stale_o,
    output aln_voq_index_t                              credit_stale_voq_o,
    output logic                                        credit_added_o,
    output aln_bytes_t                                  credit_added_bytes_o,
    output logic                                        returned_o,
    output aln_bytes_t                                  returned_bytes_o,
    input  logic                                        issue_read_i,
    input  aln_voq_index_t                              issue_voq_i,
    output aln_voq_issue_entry_t                        issue_entry_o
);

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
  assign report_ready_o = !init_busy_q;

  // Lanes

  logic [DecisionBanks-1:0] read_valid;
  aln_voq_local_t [DecisionBanks-1:0] read_voq;
  aln_voq_depth_t [DecisionBanks-1:0] ram_depth;
  aln_voq_credit_t [DecisionBanks-1:0] ram_credit;
  aln_voq_charge_t [DecisionBanks-1:0] ram_charge;
  logic [NumTableLanes-1:0] mark_valid;
  logic report_write;
  aln_voq_index_t report_write_voq;
  aln_voq_depth_t report_write_data;
  logic credit_write;
  aln_voq_index_t credit_write_voq;
  aln_voq_credit_t credit_written;
  logic charge_write;
  aln_voq_index_t charge_write_voq;
  aln_voq_charge_t charge_written;
  aln_voq_index_t [NumTableLanes-1:0] mark_voq;

  aln_voq_lanes u_lanes (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regs_i              (regs_i),
      .init_busy_i         (init_busy_q),
      .init_voq_i          (init_voq_q),
      .epoch_i             (epoch_i),
      .report_valid_i      (report_valid_i),
      .report_i            (report_i),
      .credit_valid_i      (credit_valid_i),
      .credit_ready_o      (credit_ready_o),
      .credit_i            (credit_i),
      .retire_valid_i      (retire_valid_i),
      .retire_ready_o      (retire_ready_o),
      .retire_i            (retire_i),
      .charge_valid_i      (charge_valid_i),
      .charge_ready_o      (charge_ready_o),
      .charge_i            (charge_i),
      .read_i              (read_valid),
      .read_voq_i          (read_voq),
      .read_depth_o        (ram_depth),
      .read_credit_o       (ram_credit),
      .read_charge_o       (ram_charge),
      .mark_valid_o        (mark_valid),
      .mark_voq_o          (mark_voq),
      .report_write_o      (report_write),
      .report_write_voq_o  (report_write_voq),
      .report_write_data_o (report_write_data),
      .credit_write_o      (credit_write),
      .credit_write_voq_o  (credit_write_voq),
      .credit_written_o    (credit_written),
      .charge_write_o      (charge_write),
      .charge_write_voq_o  (charge_write_voq),
      .charge_written_o    (charge_written),
      .close_valid_o       (close_valid_o),
      .close_o             (close_o),
      .credit_stale_o      (credit_stale_o),
      .credit_stale_voq_o  (credit_stale_voq_o),
      .credit_added_o      (credit_added_o),
      .credit_added_bytes_o(credit_added_bytes_o)
  );

  // Refresh sweep

  logic [15:0] refresh_timer_q;
  logic refresh_tick;
  logic refresh_pending_q;
  aln_voq_index_t refresh_count_q;
  aln_voq_index_t refresh_voq;
  aln_voq_bank_t refresh_bank;
  logic [DecisionBanks-1:0] refresh_taken_bank;
  logic refresh_taken;
  logic refresh_slot_q;
  logic refresh_soon;
  logic refresh_ahead;

  // The card is the fastest-changing part of the sweep, so every destination
  // gets an entry every NumCards steps and its session is kept alive.
  assign refresh_voq = {
    refresh_count_q[CardIndexBits-1:0], refresh_count_q[VoqIndexBits-1:CardIndexBits]
  };
  assign refresh_bank = voq_bank(refresh_voq);

  assign refresh_tick = regs_i.voq_refresh_step != '0
      && refresh_timer_q + 1'b1 >= regs_i.voq_refresh_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_timer_q   <= '0;
      refresh_pending_q <= 1'b0;
      refresh_count_q   <= '0;
      refresh_slot_q    <= 1'b0;
    end else if (!init_busy_q) begin
      refresh_slot_q <= !refresh_slot_q;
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

  assign refresh_taken = |refresh_taken_bank;

  // Sweep two cycles ahead
  // The picker's group turn and its pick are two cycles apart, and the sweep
  // keeps to one cycle parity while changes wait. So we pause the group turn
  // of the sweep's bank in a cycle of that parity when the sweep will be due
  // two cycles later, and the pick of the sweep's own cycle is not lost.
  assign refresh_soon = regs_i.voq_refresh_step != '0
      && 32'(refresh_timer_q) + 2 >= 32'(regs_i.voq_refresh_step);
  assign refresh_ahead = refresh_slot_q && ((refresh_pending_q && !refresh_taken) || refresh_soon);

  // Turns for announcements
  // An adoption or a resend request marks every non-empty VOQ of a card for
  // an announcement, and each announcement brings a grant back. The four
  // banks together would announce up to four VOQs a cycle, and the grants
  // of 63 cards adopted at once would then arrive faster than the credit
  // intake takes them, so credit cells would be dropped. We let one bank in
  // turn take a marked VOQ every second cycle, the rate of the credit
  // intake's spare half.
  localparam int unsigned TurnBits = DecisionBankBits + 1;

  logic [TurnBits-1:0] announce_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announce_turn_q <= '0;
    end else begin
      announce_turn_q <= announce_turn_q + 1'b1;
    end
  end

  // Decision banks

  logic [DecisionBanks-1:0][BankRowBits-1:0] rebase_rows;
  logic [DecisionBanks-1:0] returned_bank;
  aln_bytes_t [DecisionBanks-1:0] returned_bytes_bank;
  aln_voq_issue_entry_t [DecisionBanks-1:0] issue_entry_bank;
  aln_voq_bank_t issue_bank_q;

  // Each bank gets the positions of the card's row that fall in it
  aln_voq_local_t row_local;
  logic [CardVoqBits-1:0] row_offset;

  always_comb begin
    row_local  = '0;
    row_offset = '0;
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      for (int position = 0; position < BankRowBits; position++) begin
        row_local = aln_voq_local_t'(32'(rebase_card_i) * BankRowBits + position);
        row_offset = CardVoqBits'(voq_join(aln_voq_bank_t'(bank), row_local));
        rebase_rows[bank][position] = rebase_row_i[row_offset];
      end
    end
  end

  for (genvar bank = 0; bank < DecisionBanks; bank++) begin : g_bank
    aln_voq_decide #(
        .Bank(bank)
    ) u_decide (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .regs_i             (regs_i),
        .init_busy_i        (init_busy_q),
        .init_voq_i         (init_voq_q),
        .epoch_i            (epoch_i),
        .mark_valid_i       (mark_valid),
        .mark_voq_i         (mark_voq),
        .rebase_valid_i     (rebase_valid_i),
        .rebase_card_i      (rebase_card_i),
        .rebase_row_i       (rebase_rows[bank]),
        .force_open_i       (announce_turn_q == TurnBits'(2 * bank)),
        .refresh_due_i      (refresh_pending_q && refresh_bank == bank),
        .refresh_ahead_i    (refresh_ahead && refresh_bank == bank),
        .refresh_slot_i     (refresh_slot_q),
        .refresh_voq_i      (refresh_voq),
        .refresh_taken_o    (refresh_taken_bank[bank]),
        .read_o             (read_valid[bank]),
        .read_voq_o         (read_voq[bank]),
        .ram_depth_i        (ram_depth[bank]),
        .ram_credit_i       (ram_credit[bank]),
        .ram_charge_i       (ram_charge[bank]),
        .report_write_i     (report_write),
        .report_write_voq_i (report_write_voq),
        .report_write_data_i(report_write_data),
        .credit_write_i     (credit_write),
        .credit_write_voq_i (credit_write_voq),
        .credit_written_i   (credit_written),
        .charge_write_i     (charge_write),
        .charge_write_voq_i (charge_write_voq),
        .charge_written_i   (charge_written),
        .pending_voq_o      (pending_voq_o[bank]),
        .pending_i          (pending_i[bank]),
        .ready_valid_o      (ready_valid_o[bank]),
        .ready_voq_o        (ready_voq_o[bank]),
        .ready_o            (ready_o[bank]),
        .nonempty_o         (nonempty_o[bank]),
        .pending_clear_o    (pending_clear_o[bank]),
        .returned_o         (returned_bank[bank]),
        .returned_bytes_o   (returned_bytes_bank[bank]),
        .state_valid_o      (state_valid_o[bank]),
        .state_ready_i      (state_ready_i[bank]),
        .state_o            (state_o[bank]),
        .issue_read_i       (issue_read_i && voq_bank(issue_voq_i) == bank),
        .issue_voq_i        (voq_local(issue_voq_i)),
        .issue_entry_o      (issue_entry_bank[bank])
    );
  end

  // Dequeue copy read
  always_ff @(posedge clk_i) begin
    if (issue_read_i) begin
      issue_bank_q <= voq_bank(issue_voq_i);
    end
  end

  assign issue_entry_o = issue_entry_bank[issue_bank_q];

  // Returned bytes toward the block counter
  // Up to four banks return in one cycle, while the counter input takes one
  // increment of at most 2^24 - 1 a cycle. We register the sum and carry what
  // does not fit into the next cycles, so the counter lags by the owed bytes
  // and is exact once they drain.
  localparam int unsigned OwedBits = RunningBits;

  logic [OwedBits-1:0] returned_sum_q;
  logic [OwedBits-1:0] owed_q;
  logic [OwedBits-1:0] owed_total;
  logic [OwedBits-1:0] returned_sum;

  always_comb begin
    returned_sum = '0;
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      if (returned_bank[bank]) begin
        returned_sum = returned_sum + OwedBits'(returned_bytes_bank[bank]);
      end
    end
  end

  assign owed_total = owed_q + returned_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_sum_q <= '0;
      owed_q <= '0;
      returned_o <= 1'b0;
      returned_bytes_o <= '0;
    end else begin
      returned_sum_q <= returned_sum;
      returned_o <= owed_total != '0;
      if (owed_total[OwedBits-1:ByteCountBits] != '0) begin
        returned_bytes_o <= '1;
        owed_q <= owed_total - OwedBits'({ByteCountBits{1'b1}});
      end else begin
        returned_bytes_o <= owed_total[ByteCountBits-1:0];
        owed_q <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_sweep_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(refresh_taken_bank))
  else $error("aln_voq_table: sweep taken by two banks");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
