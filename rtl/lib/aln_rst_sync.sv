// Reset synchronizer, asynchronous assertion and synchronous release
module aln_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

`ifndef SYNTHESIS
  // Lint reads this sampling of the reset as a synchronous use, which it is not
  /* verilator lint_off SYNCASYNCNET */
  held_while_asserted :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("aln_rst_sync: reset released while the input is asserted");
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    two_stages_or_more :
    assert (Stages >= 2)
    else $fatal(1, "aln_rst_sync: needs at least two stages");
  end
`endif

endmodule
