// Cover points of the reorder timeout sweep: the late cell meets its timeout
module aln_cover_rob_timeout #(
    parameter int unsigned TimerBits = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input logic visit_open,
    input logic [TimerBits-1:0] elapsed,
    input logic [23:0] timeout,
    input logic touched_now,
    input logic armed,
    input logic armed_restart,
    input logic fire_taken
);

  logic expired_unless_touched;

  assign expired_unless_touched = visit_open && elapsed >= TimerBits'(timeout);

  // A cell of the context is accepted in the cycle its timeout is decided,
  // either at the sweep's visit or while the probe is in flight
  corner_timeout_late_cell : cover property (@(posedge clk_i) disable iff (!rst_ni)
      (expired_unless_touched && touched_now) || (armed && armed_restart && !fire_taken));

endmodule

bind aln_rob_timeout aln_cover_rob_timeout #(
    .TimerBits($bits(elapsed))
) u_cover (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .visit_open            (visit_q && !touched_q && nonempty_i[visit_bank_q][visit_entry_q] &&
        !listed_i[visit_bank_q][visit_entry_q]),
    .elapsed               (elapsed),
    .timeout               (timeout_i),
    .touched_now           (touched_now),
    .armed                 (armed_q),
    .armed_restart         (restart_i[armed_bank_q] && restart_entry_i[armed_bank_q] == armed_entry_q),
    .fire_taken            (fire && probe_ready_i)
);
