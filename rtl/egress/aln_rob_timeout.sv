// Reorder timeout sweep.
// Each context keeps the cycle its timer last restarted in a stamp RAM per
// bank. The sweep visits one context a cycle, compares its age in the cycle
// after the stamp read and judges it in the next, and a context that holds
// cells without a whole packet at E for the timeout gets a probe. Only one
// probe or timeout is in flight at a time, and a restart of that context
// disarms it.
module aln_rob_timeout
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [23:0] timeout_i,

    // Timer restarts from the owners
    input logic [RowBanks-1:0] restart_i,
    input rob_entry_t [RowBanks-1:0] restart_entry_i,

    // Owner flags
    input logic [RowBanks-1:0][BankContexts-1:0] listed_i,
    input logic [RowBanks-1:0][BankContexts-1:0] nonempty_i,

    // Probe toward the dispatcher
    output logic probe_valid_o,
    input logic probe_ready_i,
    output rob_bank_t probe_bank_o,
    output rob_entry_t probe_entry_o,
    output logic armed_o,
    input logic [RowBanks-1:0] timeout_done_i
);

  rob_time_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Stamp RAMs
  aln_ctx_index_t sweep_q;
  rob_bank_t sweep_bank;
  rob_entry_t sweep_entry;
  logic advance;
  rob_time_t [RowBanks-1:0] stamp;

  assign sweep_bank  = bank_of(sweep_q);
  assign sweep_entry = entry_of(sweep_q);

  for (genvar bank = 0; bank < RowBanks; bank++) begin : g_stamp
    aln_ram_1r1w #(
        .Depth (BankContexts),
        .data_t(rob_time_t)
    ) u_stamp_ram (
        .clk_i    (clk_i),
        .wr_en_i  (restart_i[bank]),
        .wr_addr_i(restart_entry_i[bank]),
        .wr_data_i(now_q),
        .rd_en_i  (advance && sweep_bank == rob_bank_t'(bank)),
        .rd_addr_i(sweep_entry),
        .rd_data_o(stamp[bank])
    );
  end

  // Visit stage
  // The stamp read last cycle is compared with the timeout here, and the
  // judge stage below decides on the registered result.
  logic visit_q;
  rob_bank_t visit_bank_q;
  rob_entry_t visit_entry_q;
  logic touched_q;
  logic touched_now;
  rob_time_t elapsed;
  logic late;

  assign touched_now = restart_i[visit_bank_q] && restart_entry_i[visit_bank_q] == visit_entry_q;
  assign elapsed = now_q - stamp[visit_bank_q];
  assign late = elapsed >= rob_time_t'(timeout_i);

  // Judge stage
  logic judge_q;
  rob_bank_t judge_bank_q;
  rob_entry_t judge_entry_q;
  logic late_q;
  logic judge_touched_q;
  logic judge_touched_now;
  logic expired;
  logic fire;
  logic busy_q;
  logic armed_q;
  rob_bank_t armed_bank_q;
  rob_entry_t armed_entry_q;

  assign judge_touched_now = restart_i[judge_bank_q] &&
      restart_entry_i[judge_bank_q] == judge_entry_q;
  assign expired = judge_q && late_q && !judge_touched_q && !judge_touched_now &&
      nonempty_i[judge_bank_q][judge_entry_q] && !listed_i[judge_bank_q][judge_entry_q];
  assign fire = expired && !busy_q;

  // An expired context holds the sweep until its probe goes out
  assign advance = enable_i && (!expired || (fire && probe_ready_i));

  assign probe_valid_o = fire;
  assign probe_bank_o = judge_bank_q;
  assign probe_entry_o = judge_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q         <= '0;
      visit_q         <= 1'b0;
      visit_bank_q    <= '0;
      visit_entry_q   <= '0;
      touched_q       <= 1'b0;
      judge_q         <= 1'b0;
      judge_bank_q    <= '0;
      judge_entry_q   <= '0;
      late_q          <= 1'b0;
      judge_touched_q <= 1'b0;
    end else if (advance) begin
      sweep_q         <= sweep_q + 1'b1;
      visit_q         <= 1'b1;
      visit_bank_q    <= sweep_bank;
      visit_entry_q   <= sweep_entry;
      touched_q       <= restart_i[sweep_bank] && restart_entry_i[sweep_bank] == sweep_entry;
      judge_q         <= visit_q;
      judge_bank_q    <= visit_bank_q;
      judge_entry_q   <= visit_entry_q;
      late_q          <= late;
      judge_touched_q <= touched_q || touched_now;
    end else begin
      touched_q       <= touched_q || touched_now;
      judge_touched_q <= judge_touched_q || judge_touched_now;
    end
  end

  // The probe in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      armed_q       <= 1'b0;
      armed_bank_q  <= '0;
      armed_entry_q <= '0;
    end else begin
      if (fire && probe_ready_i) begin
        busy_q        <= 1'b1;
        armed_q       <= 1'b1;
        armed_bank_q  <= judge_bank_q;
        armed_entry_q <= judge_entry_q;
      end else begin
        if (timeout_done_i != '0) begin
          busy_q <= 1'b0;
        end
        if (restart_i[armed_bank_q] && restart_entry_i[armed_bank_q] == armed_entry_q) begin
          armed_q <= 1'b0;
        end
      end
    end
  end

  assign armed_o = armed_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_resolution :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(timeout_done_i))
  else $error("aln_rob_timeout: two probes resolved in one cycle");

  // A context restarted after its stamp was read is never probed on that read
  probe_not_touched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_o |-> !judge_touched_q && !judge_touched_now)
  else $error("aln_rob_timeout: probe of a context restarted since its stamp read");

  resolution_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_done_i != '0 |-> busy_q)
  else $error("aln_rob_timeout: probe resolved with none in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
