// Registers at the edge of the credit scheduler. The configuration is copied
// into a register where it enters, and the events and the detail word of the
// submodules are registered on their way out. Entry lanes can report the same
// kind of event together, so stale entries and returned credit are counted
// and given out one pulse a cycle.
module aln_csched_report
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    output aln_regs_t regs_o,

    // Events of the submodules
    input logic session_opened_i,
    input logic [EntryLanes-1:0] stale_state_i,
    input aln_credit_detail_t [EntryLanes-1:0] stale_detail_i,
    input logic wrong_session_i,
    input aln_credit_detail_t wrong_session_detail_i,
    input logic pool_full_i,
    input aln_credit_detail_t pool_full_detail_i,
    input logic source_lost_i,
    input aln_credit_detail_t source_lost_detail_i,
    input logic credit_issued_i,
    input logic [EntryLanes-1:0] credit_returned_i,
    input logic audit_repaired_i,
    input logic state_dropped_i,
    input aln_credit_detail_t state_dropped_detail_i,

    output aln_csched_events_t events_o,
    output aln_csched_detail_t detail_o
);

  // Register copy
  // The configuration is registered once where it enters, so that no path
  // of the scheduler starts at the unit's input ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_o <= '0;
    end else begin
      regs_o <= regs_i;
    end
  end

  // Events
  localparam int unsigned PendingBits = 10;

  typedef logic [PendingBits-1:0] pending_t;

  function automatic pending_t spread(pending_t pending, logic [EntryLanes-1:0] events);
    pending_t next;
    next = pending;
    if (pending <= pending_t'((1 << PendingBits) - 1 - EntryLanes)) begin
      for (int lane = 0; lane < EntryLanes; lane++) begin
        next = next + pending_t'(events[lane]);
      end
    end
    if (next != '0) next = next - 1'b1;
    return next;
  endfunction

  pending_t stale_pending_q;
  pending_t returned_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_pending_q <= '0;
      returned_pending_q <= '0;
      events_o <= '0;
    end else begin
      stale_pending_q <= spread(stale_pending_q, stale_state_i);
      returned_pending_q <= spread(returned_pending_q, credit_returned_i);
      events_o.session_opened <= session_opened_i;
      events_o.stale_state <= stale_pending_q != '0 || stale_state_i != '0;
      events_o.wrong_session <= wrong_session_i;
      events_o.pool_full <= pool_full_i;
      events_o.source_lost <= source_lost_i;
      events_o.credit_issued <= credit_issued_i;
      events_o.credit_returned <= returned_pending_q != '0 || credit_returned_i != '0;
      events_o.audit_repaired <= audit_repaired_i;
      events_o.state_dropped <= state_dropped_i;
    end
  end

  // Detail word
  // The word is that of the lowest kind firing, and of the lowest lane for a
  // stale entry. A stale pulse given out later from the count repeats the
  // last stale word, since only the first error of a class is captured.
  aln_credit_detail_t stale_first;
  aln_credit_detail_t stale_last_q;

  always_comb begin
    stale_first = '0;
    for (int lane = EntryLanes - 1; lane >= 0; lane--) begin
      if (stale_state_i[lane]) stale_first = stale_detail_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_last_q <= '0;
      detail_o <= '0;
    end else begin
      if (stale_state_i != '0) stale_last_q <= stale_first;
      if (stale_state_i != '0) detail_o.credit <= stale_first;
      else if (stale_pending_q != '0) detail_o.credit <= stale_last_q;
      else if (wrong_session_i) detail_o.credit <= wrong_session_detail_i;
      else if (pool_full_i) detail_o.credit <= pool_full_detail_i;
      else if (source_lost_i) detail_o.credit <= source_lost_detail_i;
      else if (state_dropped_i) detail_o.credit <= state_dropped_detail_i;
      else detail_o.credit <= '0;
    end
  end

endmodule
