// Egress merge from the link cell buffers.
// Each cycle we pick up to two data cells for the context banks and one
// control cell, round-robin over the links, from registered heads. The picks
// are registered, the heads popped and muxed out one cycle later, and a link
// popped in this cycle is not picked again until its next head shows. The two
// data picks always go to different context banks, so never to one context.
module aln_rob_merge
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input aln_rx_cell_t [NumLinks-1:0] rx_cells_i,
    output aln_link_mask_t rx_pop_o,

    // Admission of data cells
    input logic [RowBanks-1:0] bank_block_i,
    input logic [1:0] lane_open_i,
    input logic [NumCards-1:0] hold_i,
    output rob_lane_t [1:0] lanes_o,

    // Control cells
    output logic credit_cell_valid_o,
    input logic credit_cell_ready_i,
    output aln_cell_t credit_cell_o,
    output logic voq_state_valid_o,
    input logic voq_state_ready_i,
    output aln_cell_t voq_state_cell_o,
    output aln_reach_cell_t reach_cell_o,
    input logic reach_ready_i
);

  typedef enum logic [1:0] {
    RouteCredit   = 2'd0,
    RouteVoqState = 2'd1,
    RouteReach    = 2'd2,
    RouteDiscard  = 2'd3
  } route_e;

  typedef logic [LinkIndexBits-1:0] link_index_t;

  // Head classification
  aln_link_mask_t data_head;
  aln_link_mask_t control_head;
  aln_link_mask_t held;
  route_e [NumLinks-1:0] route;
  rob_bank_t [NumLinks-1:0] head_bank;
  aln_link_mask_t popping_q;

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      // Only the routing fields of the header are read here
      /* verilator lint_off UNUSEDSIGNAL */
      aln_cell_hdr_t header;
      /* verilator lint_on UNUSEDSIGNAL */
      aln_ctx_id_t   ctx;
      header = aln_cell_hdr_t'(rx_cells_i[link].data[0][HeaderBits-1:0]);
      ctx = '{card: header.src_card, tclass: header.tclass};
      head_bank[link] = bank_of(ctx_index(ctx));
      held[link] = hold_i[header.src_card[CardIndexBits-1:0]] && (32'(header.src_card) < NumCards);
      unique case (header.unit)
        UnitCredit: route[link] = RouteCredit;
        UnitVoqState: route[link] = RouteVoqState;
        UnitReach: route[link] = RouteReach;
        default: route[link] = RouteDiscard;
      endcase
      data_head[link] = enable_i && rx_cells_i[link].valid && !popping_q[link] &&
          header.unit == UnitData;
      control_head[link] = enable_i && rx_cells_i[link].valid && !popping_q[link] &&
          header.unit != UnitData;
    end
  end

  // Data picks
  aln_link_mask_t data_request;
  aln_link_mask_t second_request;
  logic first_valid;
  aln_link_mask_t first_grant;
  link_index_t first_index;
  logic second_valid;
  aln_link_mask_t second_grant;
  link_index_t second_index;
  rob_bank_t first_bank;
  rob_bank_t second_bank;

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      data_request[link] = data_head[link] && !held[link] && !bank_block_i[head_bank[link]];
    end
  end

  aln_rr_arb #(
      .NumReq(NumLinks)
  ) u_first_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (data_request & {NumLinks{lane_open_i[0]}}),
      .advance_i    (1'b1),
      .grant_valid_o(first_valid),
      .grant_o      (first_grant),
      .grant_index_o(first_index)
  );

  always_comb begin
    first_bank = '0;
    for (int link = 0; link < NumLinks; link++) begin
      first_bank |= first_grant[link] ? head_bank[link] : '0;
    end
    for (int link = 0; link < NumLinks; link++) begin
      second_request[link] = data_request[link] && lane_open_i[1] && !first_grant[link] &&
          !(first_valid && head_bank[link] == first_bank);
    end
  end

  aln_rr_arb #(
      .NumReq(NumLinks)
  ) u_second_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (second_request),
      .advance_i    (1'b1),
      .grant_valid_o(second_valid),
      .grant_o      (second_grant),
      .grant_index_o(second_index)
  );

  // Control pick
  // A route takes a new cell only when its output register is empty and no
  // cell for it is on the way, which allows one cell per route every two cycles.
  logic credit_busy;
  logic voq_state_busy;
  logic reach_busy;
  logic control_pick_q;
  route_e control_route_q;
  aln_link_mask_t control_request;
  logic control_valid;
  aln_link_mask_t control_grant;
  link_index_t control_index;
  route_e control_route;

  assign credit_busy = credit_cell_valid_o || (control_pick_q && control_route_q == RouteCredit);
  assign voq_state_busy = voq_state_valid_o || (control_pick_q && control_route_q == RouteVoqState);
  assign reach_busy = reach_cell_o.valid || (control_pick_q && control_route_q == RouteReach);

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      unique case (route[link])
        RouteCredit: control_request[link] = control_head[link] && !credit_busy;
        RouteVoqState: control_request[link] = control_head[link] && !voq_state_busy;
        RouteReach: control_request[link] = control_head[link] && !reach_busy;
        default: control_request[link] = control_head[link];
      endcase
    end
  end

  aln_rr_arb #(
      .NumReq(NumLinks)
  ) u_control_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (control_request),
      .advance_i    (1'b1),
      .grant_valid_o(control_valid),
      .grant_o      (control_grant),
      .grant_index_o(control_index)
  );

  always_comb begin
    second_bank = '0;
    for (int link = 0; link < NumLinks; link++) begin
      second_bank |= second_grant[link] ? head_bank[link] : '0;
    end
  end

  always_comb begin
    control_route = RouteCredit;
    for (int link = 0; link < NumLinks; link++) begin
      if (control_grant[link]) begin
        control_route = route[link];
      end
    end
  end

  // Pick registers
  logic [1:0] lane_pick_q;
  aln_link_mask_t [1:0] lane_select_q;
  rob_bank_t [1:0] lane_bank_q;
  aln_link_mask_t control_select_q;
  link_index_t control_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_pick_q      <= '0;
      lane_select_q    <= '0;
      lane_bank_q      <= '0;
      control_pick_q   <= 1'b0;
      control_select_q <= '0;
      control_index_q  <= '0;
      control_route_q  <= RouteCredit;
      popping_q        <= '0;
    end else begin
      lane_pick_q      <= {second_valid, first_valid};
      lane_select_q    <= {second_grant, first_grant};
      lane_bank_q      <= {second_bank, first_bank};
      control_pick_q   <= control_valid;
      control_select_q <= control_grant;
      control_index_q  <= control_index;
      control_route_q  <= control_route;
      popping_q        <= first_grant | second_grant | control_grant;
    end
  end

  logic unused_indices;
  assign unused_indices = ^{second_index, first_index};

  assign rx_pop_o = popping_q;

  // Head mux
  aln_cell_t [1:0] lane_data;
  aln_cell_t control_data;

  always_comb begin
    lane_data = '0;
    control_data = '0;
    for (int link = 0; link < NumLinks; link++) begin
      lane_data[0] |= lane_select_q[0][link] ? rx_cells_i[link].data : '0;
      lane_data[1] |= lane_select_q[1][link] ? rx_cells_i[link].data : '0;
      control_data |= control_select_q[link] ? rx_cells_i[link].data : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_o <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        lanes_o[lane].valid <= lane_pick_q[lane];
        lanes_o[lane].bank  <= lane_bank_q[lane];
        if (lane_pick_q[lane]) begin
          lanes_o[lane].data <= lane_data[lane];
        end
      end
    end
  end

  // Control outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_cell_valid_o <= 1'b0;
      credit_cell_o       <= '0;
      voq_state_valid_o   <= 1'b0;
      voq_state_cell_o    <= '0;
      reach_cell_o        <= '0;
    end else begin
      if (credit_cell_valid_o && credit_cell_ready_i) begin
        credit_cell_valid_o <= 1'b0;
      end
      if (voq_state_valid_o && voq_state_ready_i) begin
        voq_state_valid_o <= 1'b0;
      end
      if (reach_cell_o.valid && reach_ready_i) begin
        reach_cell_o.valid <= 1'b0;
      end
      if (control_pick_q) begin
        unique case (control_route_q)
          RouteCredit: begin
            credit_cell_valid_o <= 1'b1;
            credit_cell_o <= control_data;
          end
          RouteVoqState: begin
            voq_state_valid_o <= 1'b1;
            voq_state_cell_o  <= control_data;
          end
          RouteReach: begin
            reach_cell_o.valid <= 1'b1;
            reach_cell_o.link  <= LinkIdBits'(control_index_q);
            reach_cell_o.data  <= control_data;
          end
          default: ;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  lanes_to_different_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_o[0].valid && lanes_o[1].valid |-> lanes_o[0].bank != lanes_o[1].bank)
  else $error("aln_rob_merge: both lanes picked for one context bank");

  no_double_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (first_grant & second_grant) == '0 && ((first_grant | second_grant) & control_grant) == '0)
  else $error("aln_rob_merge: one head picked twice");

  for (genvar link = 0; link < NumLinks; link++) begin : g_pop_check
    popped_head_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_pop_o[link] |-> rx_cells_i[link].valid)
    else $error("aln_rob_merge: pop of an empty buffer on link %0d", link);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
