// Flap damping of one link.
// Every counted failure adds a penalty up to a ceiling in the cycle of its
// event, and each shared decay step takes a sixteenth of it away, rounded up.
// A failure that leaves the penalty at or above the suppress level keeps the
// link in DOWN until the penalty has decayed below the reuse level.
module aln_lmgr_damp (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [15:0] penalty_i,
    input logic [15:0] suppress_i,
    input logic [15:0] reuse_i,
    input logic [15:0] ceiling_i,

    input logic decay_step_i,
    input logic failure_i,

    output logic suppressed_o,
    output logic [15:0] penalty_o,
    output logic [15:0] penalty_after_o,
    output logic suppressed_event_o,
    output logic released_event_o
);

  logic [15:0] level_q;
  logic step_pending_q;
  logic added_q;
  logic suppressed_q;
  logic [15:0] penalty_after_q;

  logic step;
  logic [11:0] sixteenth;
  logic [15:0] decayed;
  logic [16:0] raised;
  logic [15:0] capped;
  logic [15:0] level_d;
  logic [16:0] raised_decayed;
  logic [15:0] capped_decayed;
  logic suppress;
  logic release_now;

  // Decay and penalty
  // A failure and a decay step never update the level in the same cycle, to
  // keep each update to one add and one compare. The failure goes first and
  // the step waits a cycle. Failures are at least a rescue apart, so a step
  // is never held for more than one cycle.
  assign step = (decay_step_i || step_pending_q) && !failure_i;
  assign sixteenth = level_q[15:4] + 12'(level_q[3:0] != '0);
  assign decayed = level_q - 16'(sixteenth);
  assign raised = {1'b0, level_q} + {1'b0, penalty_i};
  assign capped = (raised > {1'b0, ceiling_i}) ? ceiling_i : raised[15:0];
  assign level_d = failure_i ? capped : step ? decayed : level_q;

  // Penalty after a failure reported in the next cycle
  // The failure detail leaves with the event, so the sum is formed a cycle
  // ahead, once from the level and once from the decayed level. The decay
  // step only picks one of them, because it comes from a compare on a
  // register input and has no time left for an add. Failures are never in
  // consecutive cycles, so the next level holds no failure of its own.
  assign raised_decayed = {1'b0, decayed} + {1'b0, penalty_i};
  assign capped_decayed = (raised_decayed > {1'b0, ceiling_i}) ? ceiling_i : raised_decayed[15:0];

  // Suppression
  assign suppress = added_q && !suppressed_q && level_q >= suppress_i && penalty_i != '0;
  assign release_now = suppressed_q && level_q < reuse_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q         <= '0;
      step_pending_q  <= 1'b0;
      added_q         <= 1'b0;
      suppressed_q    <= 1'b0;
      penalty_after_q <= '0;
    end else if (!enable_i) begin
      level_q         <= '0;
      step_pending_q  <= 1'b0;
      added_q         <= 1'b0;
      suppressed_q    <= 1'b0;
      penalty_after_q <= '0;
    end else begin
      step_pending_q  <= decay_step_i && failure_i;
      added_q         <= failure_i;
      level_q         <= level_d;
      penalty_after_q <= step ? capped_decayed : capped;
      if (suppress) begin
        suppressed_q <= 1'b1;
      end else if (release_now) begin
        suppressed_q <= 1'b0;
      end
    end
  end

  assign suppressed_o = suppressed_q;
  assign penalty_o = level_q;
  assign penalty_after_o = penalty_after_q;
  assign suppressed_event_o = suppress && enable_i;
  assign released_event_o = release_now && enable_i;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  failures_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failure_i |=> !failure_i)
  else $error("aln_lmgr_damp: failures in consecutive cycles");

  detail_matches_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) failure_i && $stable(
      penalty_i
  ) && $stable(
      ceiling_i
  ) |-> penalty_after_q == capped)
  else $error("aln_lmgr_damp: failure detail %0d, penalty %0d", penalty_after_q, capped);

  level_under_ceiling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) added_q |-> level_q <= $past(ceiling_i))
  else $error("aln_lmgr_damp: penalty above the ceiling");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
