// Dequeue selection over the eligibility bitmap
//
// A VOQ is eligible when the table marks it ready, no command of it is
// outstanding, its context window is open and its destination card can be
// used. We keep a summary bit per group of 64 VOQs, pick a group round-robin
// and then a VOQ from the group's own pointer, over three registered stages.
// The bitmap can be a few cycles old by then, so every candidate is checked
// again before its command goes out.
module aln_voq_sched
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic            [   DecisionBanks-1:0] ready_valid_i,
    input  aln_voq_index_t  [   DecisionBanks-1:0] ready_voq_i,
    input  logic            [   DecisionBanks-1:0] ready_i,
    input  logic            [   DecisionBanks-1:0] nonempty_i,
    input  aln_card_index_t                        row_card_i,
    output logic            [VoqsPerCardCount-1:0] nonempty_row_o,
    input  logic                                   pending_set_i,
    input  aln_voq_index_t                         pending_set_voq_i,
    input  logic            [   DecisionBanks-1:0] pending_clear_i,
    input  aln_voq_index_t  [   DecisionBanks-1:0] pending_clear_voq_i,
    input  aln_voq_index_t  [   DecisionBanks-1:0] table_pending_voq_i,
    output logic            [   DecisionBanks-1:0] table_pending_o,
    input  aln_voq_index_t                         issue_pending_voq_i,
    output logic                                   issue_pending_o,
    input  aln_voq_index_t                         early_voq_i,
    output logic                                   early_pending_o,
    input  logic                                   old_set_i,
    input  aln_card_index_t                        old_card_i,
    input  aln_voq_index_t                         old_voq_i,
    output logic                                   old_o,
    input  logic            [     NumContexts-1:0] context_open_i,
    input  logic            [        NumCards-1:0] card_open_i,
    input  logic                                   hold_i,
    output logic                                   candidate_valid_o,
    output aln_voq_index_t                         candidate_voq_o
);

  localparam int unsigned GroupBits = 6;
  localparam int unsigned GroupSize = 2 ** GroupBits;
  localparam int unsigned NumGroups = NumVoqs / GroupSize;
  localparam int unsigned GroupIndexBits = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned VoqsPerCard = VoqsPerCardCount;

  typedef logic [GroupIndexBits-1:0] group_index_t;
  typedef logic [GroupBits-1:0] member_index_t;

  logic [NumVoqs-1:0] ready_q;
  logic [NumVoqs-1:0] nonempty_q;
  logic [NumVoqs-1:0] pending_q;
  logic [NumVoqs-1:0] old_q;
  logic [NumVoqs-1:0] eligible;

  // Bitmaps
  // Each decision bank writes VOQs of its own, so the writes of one cycle
  // never meet on a bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      nonempty_q <= '0;
      pending_q <= '0;
    end else begin
      for (int bank = 0; bank < DecisionBanks; bank++) begin
        if (ready_valid_i[bank]) begin
          ready_q[ready_voq_i[bank]] <= ready_i[bank];
          nonempty_q[ready_voq_i[bank]] <= nonempty_i[bank];
        end
      end
      if (pending_set_i) begin
        pending_q[pending_set_voq_i] <= 1'b1;
      end
      for (int bank = 0; bank < DecisionBanks; bank++) begin
        if (pending_clear_i[bank]) begin
          pending_q[pending_clear_voq_i[bank]] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      table_pending_o[bank] = pending_q[table_pending_voq_i[bank]];
    end
  end

  assign issue_pending_o = pending_q[issue_pending_voq_i];
  assign early_pending_o = pending_q[early_voq_i];
  assign nonempty_row_o  = nonempty_q[32'(row_card_i)*VoqsPerCard+:VoqsPerCard];

  // Commands from before an adoption
  // At an adoption every VOQ of the card with a command outstanding is marked
  // old, the command committed in that same cycle included, because it was
  // sized under the old epoch. The mark goes when the command retires.
  logic [NumVoqs-1:0] pending_now;

  always_comb begin
    pending_now = pending_q;
    for (int bank = 0; bank < DecisionBanks; bank++) begin
      if (pending_clear_i[bank]) begin
        pending_now[pending_clear_voq_i[bank]] = 1'b0;
      end
    end
    if (pending_set_i) begin
      pending_now[pending_set_voq_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q <= '0;
    end else begin
      for (int bank = 0; bank < DecisionBanks; bank++) begin
        if (pending_clear_i[bank]) begin
          old_q[pending_clear_voq_i[bank]] <= 1'b0;
        end
      end
      if (old_set_i) begin
        old_q[32'(old_card_i)*VoqsPerCard+:VoqsPerCard] <=
            pending_now[32'(old_card_i)*VoqsPerCard+:VoqsPerCard];
      end
    end
  end

  assign old_o = old_q[old_voq_i];

  // Contexts and cards usable, spread over the VOQ numbering
  logic [NumVoqs-1:0] usable;

  for (genvar card = 0; card < NumCards; card++) begin : g_card
    assign usable[card*VoqsPerCard+:VoqsPerCard] =
        {NumPorts{context_open_i[card*NumClasses+:NumClasses]}} & {VoqsPerCard{card_open_i[card]}};
  end

  assign eligible = ready_q & ~pending_q & usable;

  // Stage 1, group summaries

  logic [NumGroups-1:0] summary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else begin
      for (int group = 0; group < NumGroups; group++) begin
        summary_q[group] <= |eligible[group*GroupSize+:GroupSize];
      end
    end
  end

  // Stage 2, round-robin over groups

  logic group_grant_valid;
  group_index_t group_grant_index;
  logic group_valid_q;
  group_index_t group_q;

  aln_rr_arb #(
      .NumReq(NumGroups)
  ) u_group_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (summary_q & {NumGroups{!hold_i}}),
      .advance_i    (group_grant_valid),
      .grant_valid_o(group_grant_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index is used
      .grant_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index_o(group_grant_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_q       <= '0;
    end else begin
      group_valid_q <= group_grant_valid;
      group_q       <= group_grant_index;
    end
  end

  // Stage 3, read the group row

  logic row_valid_q;
  group_index_t row_group_q;
  logic [GroupSize-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_group_q <= '0;
      row_q       <= '0;
    end else begin
      row_valid_q <= group_valid_q;
      row_group_q <= group_q;
      row_q       <= eligible[32'(group_q)*GroupSize+:GroupSize];
    end
  end

  // Stage 4, round-robin inside the group

  member_index_t pointer_q[NumGroups];
  member_index_t pointer;
  logic [GroupSize-1:0] upper_row;
  logic upper_valid;
  member_index_t upper_index;
  logic any_valid;
  member_index_t any_index;
  member_index_t pick;

  assign pointer   = pointer_q[row_group_q];
  assign upper_row = row_q & ({GroupSize{1'b1}} << pointer);

  aln_ffs #(
      .Width(GroupSize)
  ) u_upper_ffs (
      .vec_i   (upper_row),
      .valid_o (upper_valid),
      .index_o (upper_index),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aln_ffs #(
      .Width(GroupSize)
  ) u_any_ffs (
      .vec_i   (row_q),
      .valid_o (any_valid),
      .index_o (any_index),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pick = upper_valid ? upper_index : any_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int group = 0; group < NumGroups; group++) begin
        pointer_q[group] <= '0;
      end
      candidate_valid_o <= 1'b0;
      candidate_voq_o   <= '0;
    end else begin
      candidate_valid_o <= row_valid_q && any_valid;
      candidate_voq_o   <= aln_voq_index_t'((32'(row_group_q) << GroupBits) | 32'(pick));
      if (row_valid_q && any_valid) begin
        pointer_q[row_group_q] <= pick + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    whole_groups :
    assert (NumVoqs % GroupSize == 0 && NumGroups >= 1)
    else $fatal(1, "aln_voq_sched: %0d VOQs do not fill groups of %0d", NumVoqs, GroupSize);
  end

  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  for (genvar bank = 0; bank < DecisionBanks; bank++) begin : g_bank_checks
    set_and_clear_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_set_i && pending_clear_i[bank] |-> pending_set_voq_i != pending_clear_voq_i[bank])
    else $error("aln_voq_sched: command set and cleared on one VOQ in one cycle");

    clear_only_when_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_clear_i[bank] |-> pending_q[pending_clear_voq_i[bank]])
    else $error("aln_voq_sched: VOQ %0d retired without a command", pending_clear_voq_i[bank]);

    updates_in_own_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ready_valid_i[bank] |-> voq_bank(
        ready_voq_i[bank]
    ) == aln_voq_bank_t'(bank))
    else $error("aln_voq_sched: bank %0d updated VOQ %0d", bank, ready_voq_i[bank]);
  end

  set_only_when_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_set_i |-> !pending_q[pending_set_voq_i])
  else $error("aln_voq_sched: second command for VOQ %0d", pending_set_voq_i);

  old_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (old_q & ~pending_q) == '0)
  else $error("aln_voq_sched: VOQ marked old without a command");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
