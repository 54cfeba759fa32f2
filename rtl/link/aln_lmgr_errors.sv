// Error-rate watch of one link: errors counted in fixed windows while UP.
// A crossing of the threshold retrains the link, but a crossing within one
// window of the last retrain (whatever started it) or of the last failure for
// the error rate fails it, because retraining did not help. For one window
// after any failure the link is on probation, and a held cell then retrains
// it.
module aln_lmgr_errors (
    input logic clk_i,
    input logic rst_ni,
    input logic [23:0] window_i,
    input logic [15:0] threshold_i,

    input logic up_i,
    input logic retrain_started_i,
    input logic failed_i,
    input logic bad_word_i,
    input logic error_nak_i,

    output logic retrain_o,
    output logic fail_o,
    output logic probation_o
);

  logic [23:0] age_q;
  logic [15:0] count_q;
  logic retrain_q;
  logic recent_q;
  logic [23:0] since_q;
  logic probation_q;
  logic [23:0] probation_age_q;

  logic active;
  logic window_end;
  logic [16:0] count_sum;
  logic [15:0] count_next;

  assign active = up_i && window_i != '0 && threshold_i != '0;
  assign window_end = age_q >= window_i - 1'b1;

  // Count saturates, it only has to reach the threshold
  assign count_sum = {1'b0, count_q} + 17'(bad_word_i) + 17'(error_nak_i);
  assign count_next = count_sum[16] ? '1 : count_sum[15:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q     <= '0;
      count_q   <= '0;
      retrain_q <= 1'b0;
    end else if (!active) begin
      age_q     <= '0;
      count_q   <= '0;
      retrain_q <= 1'b0;
    end else begin
      retrain_q <= count_next >= threshold_i && !retrain_q;
      if (window_end) begin
        age_q   <= '0;
        count_q <= '0;
      end else begin
        age_q   <= age_q + 1'b1;
        count_q <= count_next;
      end
    end
  end

  // Time since the last retrain or error-rate failure, kept across a fresh
  // bring-up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= 1'b0;
      since_q  <= '0;
    end else if (window_i == '0 || threshold_i == '0) begin
      recent_q <= 1'b0;
      since_q  <= '0;
    end else if (retrain_started_i || fail_o) begin
      recent_q <= 1'b1;
      since_q  <= '0;
    end else if (recent_q) begin
      recent_q <= since_q < window_i - 1'b1;
      since_q  <= since_q + 1'b1;
    end
  end

  // Time since the last failure of any cause, kept across a fresh bring-up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probation_q     <= 1'b0;
      probation_age_q <= '0;
    end else if (window_i == '0 || threshold_i == '0) begin
      probation_q     <= 1'b0;
      probation_age_q <= '0;
    end else if (failed_i) begin
      probation_q     <= 1'b1;
      probation_age_q <= '0;
    end else if (probation_q) begin
      probation_q     <= probation_age_q < window_i - 1'b1;
      probation_age_q <= probation_age_q + 1'b1;
    end
  end

  assign probation_o = probation_q;
  assign retrain_o = retrain_q && up_i && !recent_q;
  assign fail_o = retrain_q && up_i && recent_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  quiet_outside_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active |=> count_q == '0 && !retrain_q)
  else $error("aln_lmgr_errors: errors kept while the check is off");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
