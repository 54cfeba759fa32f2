// Spray turn-back queue. A write whose link left UP comes back here in lane
// order and goes out again on lane 2. The head's mask is looked up in the
// cycle after it became head and its candidates one cycle later, so the head
// waits two cycles before it can go. We hold the headers and copy tags, and
// the cell store writes its entries from the same selects.
module aln_spray_turn
  import aln_pkg::*;
  import aln_spray_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Choices = 3,
    localparam int unsigned Lanes = SprayLanes,
    localparam int unsigned TurnDepth = SprayTurnDepth,
    localparam int unsigned CountWidth = $clog2(TurnDepth + 1)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic              [     Lanes-1:0]            turned_i,
    input  aln_spray_header_t [     Lanes-1:0]            lane_header_i,
    input  aln_copy_tag_t                                 lane_tag_i,
    input  logic                                          pop_i,
    input  aln_link_mask_t    [  NumCards-1:0]            dst_mask_i,
    input  logic              [     Links-1:0]            eligible_i,
    input  logic              [     Links-1:0][Links-1:0] order_i,
    output logic              [CountWidth-1:0]            count_o,
    output aln_spray_header_t                             head_header_o,
    output aln_copy_tag_t                                 head_tag_o,
    output logic              [     Links-1:0]            mask_o,
    output logic              [   Choices-1:0][Links-1:0] choice_o,
    output logic                                          mask_known_o,
    output logic                                          ready_o,
    output logic                                          restart_o,
    output logic              [ TurnDepth-1:0][Lanes-1:0] write_o
);

  localparam int unsigned ControlSlot = SprayControlSlot;

  typedef logic [Links-1:0] link_mask_t;
  typedef logic [Choices-1:0][Links-1:0] choices_t;
  typedef logic [SprayCopyWaitBits-1:0] copy_wait_t;

  aln_spray_header_t header_q[TurnDepth];
  aln_copy_tag_t tag_q[TurnDepth];
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next;
  link_mask_t mask_q;
  choices_t choice_q;
  choices_t choice;
  logic [1:0] age_q;
  copy_wait_t wait_q;
  logic waited;
  link_mask_t head_mask;
  logic head_change;
  logic [TurnDepth-1:0][Lanes-1:0] write;

  // Head candidates
  // A copied cell keeps its tag here, and its wait restarts at the head.

  aln_spray_pick #(
      .Links  (Links),
      .Choices(Choices)
  ) u_pick (
      .usable_i(mask_q & eligible_i),
      .before_i(order_i),
      .choice_o(choice)
  );

  assign mask_known_o = count_q != '0 && age_q != 2'd0;
  assign ready_o = count_q != '0 && age_q == 2'd2;
  assign waited = 32'(wait_q) == SprayCopyWaitLimit;
  assign head_mask = spray_copy_mask(
      spray_mask(header_q[0].dst_card, dst_mask_i), tag_q[0], waited
  );

  assign count_o = count_q;
  assign head_header_o = header_q[0];
  assign head_tag_o = tag_q[0];
  assign mask_o = mask_q;
  assign choice_o = choice_q;

  // Entries

  always_comb begin
    count_next  = count_q - CountWidth'(pop_i);
    head_change = pop_i || (count_q == '0 && turned_i != '0);
    for (int lane = 0; lane < Lanes; lane++) begin
      count_next += CountWidth'(turned_i[lane]);
    end
  end

  assign restart_o = head_change || count_next == '0;

  // Turned-back cells join the tail in lane order
  always_comb begin
    int unsigned position;
    write = '0;
    position = 32'(count_q) - 32'(pop_i);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (turned_i[lane] && position < TurnDepth) begin
        write[position][lane] = 1'b1;
        position++;
      end
    end
  end

  assign write_o = write;

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      for (int entry = 0; entry < TurnDepth - 1; entry++) begin
        header_q[entry] <= header_q[entry+1];
        tag_q[entry]    <= tag_q[entry+1];
      end
    end
    for (int entry = 0; entry < TurnDepth; entry++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (write[entry][lane]) begin
          header_q[entry] <= lane_header_i[lane];
          tag_q[entry]    <= (lane == ControlSlot) ? lane_tag_i : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      age_q    <= '0;
      wait_q   <= '0;
      mask_q   <= '0;
      choice_q <= '0;
    end else begin
      count_q  <= count_next;
      mask_q   <= head_mask;
      choice_q <= choice;
      if (restart_o) begin
        age_q  <= '0;
        wait_q <= '0;
      end else begin
        if (age_q != 2'd2) begin
          age_q <= age_q + 1'b1;
        end
        if (!waited) begin
          wait_q <= wait_q + 1'b1;
        end
      end
    end
  end

endmodule
