// aln_rr_arb grants one requester and never passes over a waiting one twice
module fv_rr_arb (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [4:0] req_i,
    input logic       advance_i,
    input logic [2:0] watched_i
);

  localparam int unsigned NumReq = 5;

  logic grant_valid;
  logic [NumReq-1:0] grant;
  logic [2:0] grant_index;

  aln_rr_arb #(
      .NumReq(NumReq)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (advance_i),
      .grant_valid_o(grant_valid),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  // Reset in the first cycle, one requester watched for the whole run
  logic started = 1'b0;
  logic [2:0] watched = '0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (!started) begin
      watched <= watched_i;
    end
  end
  always_comb begin
    assume (watched_i < 3'(NumReq));
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Grants taken by others while the watched requester waits
  logic [3:0] passed;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed <= '0;
    end else if (!req_i[watched] || (advance_i && grant[watched])) begin
      passed <= '0;
    end else if (advance_i && grant_valid) begin
      passed <= passed + 4'd1;
    end
  end

  // Checks
  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req_i) == '0);
      assert (grant_valid == (req_i != '0));
      if (grant_valid) begin
        assert (grant[grant_index]);
      end
      assert (passed < 4'(NumReq));
    end
  end

endmodule
