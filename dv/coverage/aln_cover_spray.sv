// Cover points of the spray: links leaving it with cells queued
module aln_cover_spray #(
    parameter int unsigned Links = 24,
    parameter int unsigned QueuedWidth = 16,
    parameter int unsigned Lanes = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Links-1:0] link_up,
    input logic [Links-1:0][QueuedWidth-1:0] queued,
    input logic [Lanes-1:0] turned
);

  logic [Links-1:0] link_up_q;
  logic [Links-1:0] left_queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= '0;
    end else begin
      link_up_q <= link_up;
    end
  end

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      left_queued[link] = link_up_q[link] && !link_up[link] && queued[link] != '0;
    end
  end

  corner_link_left_queued : cover property (@(posedge clk_i) disable iff (!rst_ni)
      left_queued != '0);

  // A write that met its link leaving UP goes back to lane 2
  cell_turned_back : cover property (@(posedge clk_i) disable iff (!rst_ni) turned != '0);

endmodule

bind aln_spray aln_cover_spray #(
    .Links      (Links),
    .QueuedWidth(QueuedWidth),
    .Lanes      (Lanes)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .link_up(link_up_i),
    .queued (queued),
    .turned (turned)
);
