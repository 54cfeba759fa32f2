// Round-robin arbiter with a thermometer mask
//
// Requests at or above the pointer win first, and when none is there the
// lowest request wins. The pointer moves just past the granted requester only
// when advance_i reports that the grant was taken, so a refused grant is
// offered again. Grant is combinational from req_i.
module aln_rr_arb #(
    parameter int unsigned NumReq = 4,
    localparam int unsigned IndexWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    NumReq-1:0] req_i,
    input  logic                  advance_i,
    output logic                  grant_valid_o,
    output logic [    NumReq-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic masked_valid;
  logic [IndexWidth-1:0] masked_index;
  logic [NumReq-1:0] masked_grant;
  logic [IndexWidth-1:0] plain_index;
  logic [NumReq-1:0] plain_grant;
  logic [NumReq-1:0] grant_and_above;
  logic [NumReq-1:0] next_mask;

  assign masked_req = req_i & mask_q;

  aln_ffs #(
      .Width(NumReq)
  ) u_masked_ffs (
      .vec_i   (masked_req),
      .valid_o (masked_valid),
      .index_o (masked_index),
      .onehot_o(masked_grant)
  );

  aln_ffs #(
      .Width(NumReq)
  ) u_plain_ffs (
      .vec_i   (req_i),
      .valid_o (grant_valid_o),
      .index_o (plain_index),
      .onehot_o(plain_grant)
  );

  assign grant_o       = masked_valid ? masked_grant : plain_grant;
  assign grant_index_o = masked_valid ? masked_index : plain_index;

  // Pointer as a mask of the requesters above the grant
  always_comb begin
    grant_and_above = grant_o;
    for (int span = 1; span < NumReq; span *= 2) begin
      grant_and_above |= grant_and_above << span;
    end
  end

  if (NumReq > 1) begin : g_wide
    assign next_mask = {grant_and_above[NumReq-2:0], 1'b0};
  end else begin : g_single
    assign next_mask = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      mask_q <= next_mask;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("aln_rr_arb: grant not one-hot");

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0)
  else $error("aln_rr_arb: grant without request");

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) == grant_valid_o)
  else $error("aln_rr_arb: request left without grant");

  grant_index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> grant_o[grant_index_o])
  else $error("aln_rr_arb: grant index disagrees with one-hot grant");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
