// Error capture and interrupt status, one class per bit.
// The first error of a class is held with its source, kinds, detail word
// and the cycle count until software re-arms the class, and later ones only set the
// overflow flag. Raw status bits are sticky until written with one.
module aln_csr_errors #(
    parameter int unsigned Classes = 17,
    parameter int unsigned IndexBits = 9,
    parameter int unsigned KindBits = 8,
    parameter int unsigned DetailBits = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Classes-1:0]                 fire_i,
    input logic [Classes-1:0]                 multiple_i,
    input logic [Classes-1:0][ IndexBits-1:0] index_i,
    input logic [Classes-1:0][  KindBits-1:0] kinds_i,
    input logic [Classes-1:0][DetailBits-1:0] detail_i,
    input logic [Classes-1:0]                 status_clear_i,
    input logic [Classes-1:0]                 rearm_i,
    input logic [Classes-1:0]                 enable_i,

    output logic [Classes-1:0]                 status_o,
    output logic [Classes-1:0]                 pending_o,
    output logic [Classes-1:0]                 captured_o,
    output logic [Classes-1:0]                 overflow_o,
    output logic [Classes-1:0][ IndexBits-1:0] capture_index_o,
    output logic [Classes-1:0][  KindBits-1:0] capture_kinds_o,
    output logic [Classes-1:0][          31:0] capture_time_o,
    output logic [Classes-1:0][DetailBits-1:0] capture_detail_o,
    output logic                               irq_o
);

  logic [31:0] cycle_q;
  logic [Classes-1:0] armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // A re-arm and an error in one cycle capture that error
  assign armed = ~captured_o | rearm_i;

  // Capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_o       <= '0;
      overflow_o       <= '0;
      capture_index_o  <= '0;
      capture_kinds_o  <= '0;
      capture_time_o   <= '0;
      capture_detail_o <= '0;
    end else begin
      for (int error = 0; error < Classes; error++) begin
        if (fire_i[error] && armed[error]) begin
          captured_o[error]       <= 1'b1;
          overflow_o[error]       <= multiple_i[error];
          capture_index_o[error]  <= index_i[error];
          capture_kinds_o[error]  <= kinds_i[error];
          capture_time_o[error]   <= cycle_q;
          capture_detail_o[error] <= detail_i[error];
        end else if (fire_i[error]) begin
          overflow_o[error] <= 1'b1;
        end else if (rearm_i[error]) begin
          captured_o[error] <= 1'b0;
          overflow_o[error] <= 1'b0;
        end
      end
    end
  end

  // Interrupt status. An error in the cycle of the clear keeps its bit set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
      irq_o    <= 1'b0;
    end else begin
      status_o <= (status_o & ~status_clear_i) | fire_i;
      irq_o    <= |pending_o;
    end
  end

  assign pending_o = status_o & enable_i;

`ifndef SYNTHESIS
  overflow_only_with_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (overflow_o & ~captured_o) == '0)
  else $error("aln_csr_errors: overflow flag without a captured error");

  irq_follows_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(|pending_o))
  else $error("aln_csr_errors: irq_o does not follow the pending bits");

  multiple_needs_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (multiple_i & ~fire_i) == '0)
  else $error("aln_csr_errors: several sources reported without an error");
`endif

endmodule
