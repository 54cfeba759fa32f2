// Cover points of the spray: links leaving it with cells queued, and copied
// cells kept off their own link
module aln_cover_spray #(
    parameter int unsigned Links = 24,
    parameter int unsigned QueuedWidth = 16,
    parameter int unsigned Lanes = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Links-1:0] link_up,
    input logic [Links-1:0][QueuedWidth-1:0] queued,
    input logic [Lanes-1:0] turned,
    input logic slot_copy,
    input logic slot_waited,
    input logic out_copy,
    input logic turn_head_copy,
    input logic turn_waited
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

  // Copied cells that waited out the limit, and one turned back
  copy_waited_in_slot : cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_copy && slot_waited);

  copy_turned_back : cover property (@(posedge clk_i) disable iff (!rst_ni)
      turned[Lanes-1] && out_copy);

  copy_waited_at_turn_head : cover property (@(posedge clk_i) disable iff (!rst_ni)
      turn_head_copy && turn_waited);

endmodule

bind aln_spray_control aln_cover_spray #(
    .Links      (Links),
    .QueuedWidth(QueuedWidth),
    .Lanes      (Lanes)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .link_up       (link_up_i),
    .queued        (queued),
    .turned        (turned),
    .slot_copy     (slot_valid_q[ControlSlot] && control_tag_q.valid),
    .slot_waited   (control_waited),
    .out_copy      (out_tag_q.valid),
    .turn_head_copy(turn_count != '0 && turn_head_tag.valid),
    .turn_waited   (u_turn.waited)
);
