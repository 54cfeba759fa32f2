// VOQs of one decision bank waiting for a decision
//
// Every lane write sets the VOQ's bit, and the bank's decision pipeline takes
// one bit a cycle. A summary bit per group of up to 64 VOQs feeds a
// round-robin over the groups, the chosen group's row is registered, and a
// rotating find-first picks the VOQ. Bits of VOQs still inside the decision
// pipeline are masked, so one VOQ is never decided twice at once.
module aln_voq_dirty
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic            [  NumTableLanes-1:0] mark_valid_i,
    input  aln_voq_local_t  [  NumTableLanes-1:0] mark_voq_i,
    input  logic                                  rebase_valid_i,
    input  aln_card_index_t                       rebase_card_i,
    input  logic            [    BankRowBits-1:0] rebase_row_i,
    input  logic                                  hold_i,
    input  logic                                  pause_i,
    input  logic                                  skip_i,
    input  logic                                  keep_i,
    input  logic                                  force_open_i,
    input  logic            [TableBusyStages-2:0] exclude_valid_i,
    input  aln_voq_local_t  [TableBusyStages-2:0] exclude_voq_i,
    output logic                                  pick_valid_o,
    output aln_voq_local_t                        pick_voq_o,
    output logic                                  pick_force_o,
    output logic                                  waiting_o
);

  localparam int unsigned GroupBits = (LocalVoqBits < 6) ? LocalVoqBits : 6;
  localparam int unsigned GroupSize = 2 ** GroupBits;
  localparam int unsigned NumGroups = VoqsPerBank / GroupSize;
  localparam int unsigned RowIndexBits = $clog2(BankRowBits);
  localparam int unsigned GroupIndexBits = (NumGroups > 1) ? $clog2(NumGroups) : 1;

  typedef logic [GroupIndexBits-1:0] group_index_t;
  typedef logic [GroupBits-1:0] member_index_t;

  function automatic group_index_t group_of(aln_voq_local_t voq);
    return group_index_t'(32'(voq) >> GroupBits);
  endfunction

  function automatic aln_card_index_t card_of(aln_voq_local_t voq);
    return aln_card_index_t'(32'(voq) >> RowIndexBits);
  endfunction

  logic [VoqsPerBank-1:0] dirty_q;
  logic [VoqsPerBank-1:0] force_q;
  logic pick;
  aln_voq_local_t pick_voq;
  logic [BankRowBits-1:0] rebase_row;

  // Rebase row
  // A decision in flight at an adoption carries the old epoch, so its entry
  // will be dropped, and its VOQ may not show in the non-empty row yet. We
  // mark such VOQs of the card as well, so they are announced again.
  always_comb begin
    rebase_row = rebase_row_i;
    for (int stage = 0; stage < TableBusyStages - 1; stage++) begin
      if (exclude_valid_i[stage] && card_of(exclude_voq_i[stage]) == rebase_card_i) begin
        rebase_row[exclude_voq_i[stage][RowIndexBits-1:0]] = 1'b1;
      end
    end
  end

  // Bitmap
  // A mark in the cycle of a pick wins, because the decision that was just
  // picked read the tables before that write. An adoption or a resend request
  // marks the card's non-empty VOQs, so they are announced at once. The lane
  // marks come after that row write, because a row built from the old bits
  // would drop a mark of the same cycle, such as the first report of an
  // empty VOQ, until the refresh sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '0;
    end else begin
      if (pick) begin
        dirty_q[pick_voq] <= 1'b0;
      end
      if (rebase_valid_i) begin
        dirty_q[32'(rebase_card_i)*BankRowBits+:BankRowBits] <=
            dirty_q[32'(rebase_card_i)*BankRowBits+:BankRowBits] | rebase_row;
      end
      for (int lane = 0; lane < NumTableLanes; lane++) begin
        if (mark_valid_i[lane]) begin
          dirty_q[mark_voq_i[lane]] <= 1'b1;
        end
      end
    end
  end

  // Forced entries
  // A VOQ marked by an adoption or a resend request announces itself even if
  // nothing changed. A picked decision that will be dropped keeps its mark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q <= '0;
    end else begin
      if (pick && !keep_i) begin
        force_q[pick_voq] <= 1'b0;
      end
      if (rebase_valid_i) begin
        force_q[32'(rebase_card_i)*BankRowBits+:BankRowBits] <=
            force_q[32'(rebase_card_i)*BankRowBits+:BankRowBits] | rebase_row;
      end
    end
  end

  // Stage 1, group summaries

  logic [NumGroups-1:0] summary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else begin
      for (int group = 0; group < NumGroups; group++) begin
        summary_q[group] <= |dirty_q[group*GroupSize+:GroupSize];
      end
    end
  end

  // Stage 2, round-robin over the groups

  logic group_grant_valid;
  group_index_t group_grant_index;
  logic group_valid_q;
  group_index_t group_q;

  aln_rr_arb #(
      .NumReq(NumGroups)
  ) u_group_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (summary_q & {NumGroups{!hold_i && !pause_i}}),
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

  // Stage 3, the group row
  // The forced bits of the row are registered with it, so the pick does not
  // read the whole force bitmap. An adoption row written in this cycle is
  // merged in, because the pick in the next cycle must see it. A bit cleared
  // by this cycle's pick still shows, but that VOQ is masked as in flight.

  logic row_valid_q;
  group_index_t row_group_q;
  logic [GroupSize-1:0] row_q;
  logic [GroupSize-1:0] force_row;
  logic [GroupSize-1:0] force_row_q;

  always_comb begin
    for (int member = 0; member < GroupSize; member++) begin
      automatic aln_voq_local_t voq = aln_voq_local_t'((32'(group_q) << GroupBits) | member);
      force_row[member] = force_q[voq] ||
          (rebase_valid_i && card_of(voq) == rebase_card_i && rebase_row[voq[RowIndexBits-1:0]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_group_q <= '0;
      row_q       <= '0;
      force_row_q <= '0;
    end else begin
      row_valid_q <= group_valid_q;
      row_group_q <= group_q;
      row_q       <= dirty_q[32'(group_q)*GroupSize+:GroupSize];
      force_row_q <= force_row;
    end
  end

  // Stage 4, pick
  // The row is a cycle old, so the VOQ picked last cycle may still show. It
  // is inside the decision pipeline by now and masked with the others.

  member_index_t pointer_q[NumGroups];
  member_index_t pointer;
  logic [GroupSize-1:0] busy_row;
  logic [GroupSize-1:0] open_row;
  logic [GroupSize-1:0] upper_row;
  logic upper_valid;
  member_index_t upper_index;
  logic any_valid;
  member_index_t any_index;
  member_index_t member;

  always_comb begin
    busy_row = '0;
    for (int stage = 0; stage < TableBusyStages - 1; stage++) begin
      if (exclude_valid_i[stage] && group_of(exclude_voq_i[stage]) == row_group_q) begin
        busy_row[member_index_t'(exclude_voq_i[stage])] = 1'b1;
      end
    end
  end

  assign open_row  = row_q & ~busy_row & ~(force_row_q &{GroupSize{!force_open_i}});
  assign pointer   = pointer_q[row_group_q];
  assign upper_row = open_row & ({GroupSize{1'b1}} << pointer);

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
      .vec_i   (open_row),
      .valid_o (any_valid),
      .index_o (any_index),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign member = upper_valid ? upper_index : any_index;
  // A pick that meets a sweep decision is skipped. The table pauses the
  // group turns two cycles ahead of its sweep decisions, so this is rare.
  assign pick = row_valid_q && any_valid && !hold_i && !skip_i;
  assign pick_voq = aln_voq_local_t'((32'(row_group_q) << GroupBits) | 32'(member));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int group = 0; group < NumGroups; group++) begin
        pointer_q[group] <= '0;
      end
    end else if (pick) begin
      pointer_q[row_group_q] <= member + 1'b1;
    end
  end

  assign waiting_o    = |summary_q;
  assign pick_valid_o = pick;
  assign pick_voq_o   = pick_voq;
  assign pick_force_o = force_row_q[member];

`ifndef SYNTHESIS
  initial begin
    whole_groups :
    assert (VoqsPerBank % GroupSize == 0 && NumGroups >= 1 && BankRowBits >= 2)
    else $fatal(1, "aln_voq_dirty: %0d VOQs do not fill groups of %0d", VoqsPerBank, GroupSize);
  end

  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  pick_is_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> dirty_q[pick_voq])
  else $error("aln_voq_dirty: VOQ %0d picked without a change", pick_voq);

  force_row_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> pick_force_o == force_q[pick_voq])
  else $error("aln_voq_dirty: forced bit of VOQ %0d differs from the bitmap", pick_voq);

  pick_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick |-> !(|(exclude_valid_i & {
      exclude_voq_i[2] == pick_voq, exclude_voq_i[1] == pick_voq, exclude_voq_i[0] == pick_voq
  })))
  else $error("aln_voq_dirty: VOQ %0d picked while it is being decided", pick_voq);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
