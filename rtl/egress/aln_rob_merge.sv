// Egress merge from the link cell buffers.
// Each cycle we pick up to two data cells for the context banks and one
// control cell, from a registered copy of the heads' routing fields and of the
// unit's bank blocks and lane room, and pop the picked heads one cycle later.
// The first data lane takes the oldest data head it may take, from an age
// table over the link heads, which bounds every head by the number of links.
// The second lane takes a cell of another bank, links with a second cell
// first, or the next cell of the same context when its sequence parity
// differs, which the bank applies together. Control cells go into one queue
// per route and are dropped when it is full, so no head ever waits for a
// consumer.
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
    output rob_lane_t [1:0] lanes_o,

    // Control cells
    output logic credit_cell_valid_o,
    input logic credit_cell_ready_i,
    output aln_cell_t credit_cell_o,
    output logic voq_state_valid_o,
    input logic voq_state_ready_i,
    output aln_cell_t voq_state_cell_o,
    output aln_reach_cell_t reach_cell_o,
    input logic reach_ready_i,
    output logic control_dropped_o,
    output aln_control_detail_t control_detail_o
);

  // Route queues. The credit queue holds a burst of one cell from every peer.
  // The scheduler keeps such a queue behind the VOQ-state route, and
  // reachability cells come at most one per link.
  localparam int unsigned CreditQueueDepth = 64;
  localparam int unsigned VoqStateQueueDepth = 4;
  localparam int unsigned ReachQueueDepth = 32;

  // A reachability cell is four words, of which the consumer reads two
  localparam int unsigned ReachWords = 2;

  typedef enum logic [1:0] {
    RouteCredit   = 2'd0,
    RouteVoqState = 2'd1,
    RouteReach    = 2'd2,
    RouteDiscard  = 2'd3
  } route_e;

  typedef logic [LinkIndexBits-1:0] link_index_t;

  typedef struct packed {
    logic [LinkIdBits-1:0] link;
    aln_word_t [ReachWords-1:0] words;
  } reach_entry_t;

  // Head registers
  // The routing fields of every head, and which pairs of heads may share a
  // cycle, are registered before the picks, so a pick sees a head one cycle
  // after it appears. A popped link changes its head one cycle after the pop,
  // so its copy here is stale for two cycles after the pick and the link is
  // kept out of the picks for those two cycles.
  logic [RowBanks-1:0] head_bank_hot[NumLinks];
  aln_link_mask_t head_data_q;
  aln_link_mask_t head_control_q;
  aln_link_mask_t urgent_q;
  route_e [NumLinks-1:0] route_q;
  logic [RowBanks-1:0] bank_hot_q[NumLinks];
  rob_bank_t [NumLinks-1:0] head_bank_q;
  aln_link_mask_t pair_ok[NumLinks];
  aln_link_mask_t pair_ok_q[NumLinks];
  aln_link_mask_t popping_q;
  aln_link_mask_t popped_q;

  rob_bank_t [NumLinks-1:0] head_bank;
  aln_ctx_index_t [NumLinks-1:0] head_ctx;
  aln_link_mask_t head_parity;
  aln_link_mask_t head_data;
  aln_link_mask_t head_control;
  route_e [NumLinks-1:0] route;

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      // Only the routing fields of the header are read here
      /* verilator lint_off UNUSEDSIGNAL */
      aln_cell_hdr_t header;
      /* verilator lint_on UNUSEDSIGNAL */
      aln_ctx_id_t   ctx;
      header = aln_cell_hdr_t'(rx_cells_i[link].data[0][HeaderBits-1:0]);
      ctx = '{card: header.src_card, tclass: header.tclass};
      head_ctx[link] = ctx_index(ctx);
      head_bank[link] = bank_of(head_ctx[link]);
      head_bank_hot[link] = RowBanks'(1) << head_bank[link];
      head_parity[link] = header.ctx_seq[0];
      unique case (header.unit)
        UnitCredit: route[link] = RouteCredit;
        UnitVoqState: route[link] = RouteVoqState;
        UnitReach: route[link] = RouteReach;
        default: route[link] = RouteDiscard;
      endcase
      head_data[link] = rx_cells_i[link].valid && header.unit == UnitData;
      head_control[link] = rx_cells_i[link].valid && header.unit != UnitData;
    end
  end

  // Second-lane pairs, row by first link, column by second link
  always_comb begin
    for (int first = 0; first < NumLinks; first++) begin
      for (int second = 0; second < NumLinks; second++) begin
        pair_ok[first][second] = head_bank[second] != head_bank[first] ||
            (head_ctx[second] == head_ctx[first] && head_parity[second] != head_parity[first]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_data_q    <= '0;
      head_control_q <= '0;
      urgent_q       <= '0;
      route_q        <= '{default: RouteDiscard};
      head_bank_q    <= '0;
      for (int link = 0; link < NumLinks; link++) begin
        bank_hot_q[link] <= '0;
        pair_ok_q[link]  <= '0;
      end
    end else begin
      head_data_q    <= head_data;
      head_control_q <= head_control;
      route_q        <= route;
      head_bank_q    <= head_bank;
      for (int link = 0; link < NumLinks; link++) begin
        urgent_q[link]   <= rx_cells_i[link].second;
        bank_hot_q[link] <= head_bank_hot[link];
        pair_ok_q[link]  <= pair_ok[link];
      end
    end
  end

  // Admission registers
  // The bank blocks and the lane room are registered here, so no pick starts
  // at a port. The dispatcher and the buffer account for the extra cycle.
  logic enable_q;
  logic [RowBanks-1:0] bank_block_q;
  logic [1:0] lane_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      bank_block_q <= '0;
      lane_open_q  <= '0;
    end else begin
      enable_q     <= enable_i;
      bank_block_q <= bank_block_i;
      lane_open_q  <= lane_open_i;
    end
  end

  // Head classification
  aln_link_mask_t data_head;
  aln_link_mask_t control_head;
  aln_link_mask_t urgent;
  aln_link_mask_t bank_blocked;

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      bank_blocked[link] = (bank_hot_q[link] & bank_block_q) != '0;
    end
  end

  assign data_head = {NumLinks{enable_q}} & head_data_q & ~popping_q & ~popped_q;
  assign control_head = {NumLinks{enable_q}} & head_control_q & ~popping_q & ~popped_q;
  assign urgent = urgent_q;

  // Head ages
  // Row i of the table marks the heads younger than link i's. A data head
  // offered for the first time is younger than every head already there, and
  // two new heads of one cycle go in link order.
  aln_link_mask_t fresh;
  aln_link_mask_t older_q[NumLinks];

  assign fresh = head_data & (~head_data_q | popped_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < NumLinks; row++) begin
        for (int column = 0; column < NumLinks; column++) begin
          older_q[row][column] <= row < column;
        end
      end
    end else begin
      for (int row = 0; row < NumLinks; row++) begin
        for (int column = 0; column < NumLinks; column++) begin
          if (row == column) begin
            older_q[row][column] <= 1'b0;
          end else if (fresh[row] && fresh[column]) begin
            older_q[row][column] <= row < column;
          end else if (fresh[row]) begin
            older_q[row][column] <= 1'b0;
          end else if (fresh[column]) begin
            older_q[row][column] <= 1'b1;
          end
        end
      end
    end
  end

  // Data picks
  aln_link_mask_t data_request;
  aln_link_mask_t first_request;
  aln_link_mask_t second_request;
  logic first_valid;
  aln_link_mask_t first_grant;
  logic second_valid;
  aln_link_mask_t second_grant;
  link_index_t second_index;

  assign data_request  = data_head & ~bank_blocked;

  assign first_request = data_request & {NumLinks{lane_open_q[0]}};

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      logic overtaken;
      overtaken = 1'b0;
      for (int other = 0; other < NumLinks; other++) begin
        overtaken |= first_request[other] && older_q[other][link];
      end
      first_grant[link] = first_request[link] && !overtaken;
    end
  end

  assign first_valid = first_grant != '0;

  always_comb begin
    for (int second = 0; second < NumLinks; second++) begin
      logic pairs;
      pairs = 1'b0;
      for (int first = 0; first < NumLinks; first++) begin
        pairs |= first_grant[first] && pair_ok_q[first][second];
      end
      second_request[second] = data_request[second] && lane_open_q[1] && !first_grant[second] &&
          (!first_valid || pairs);
    end
  end

  aln_rr_arb #(
      .NumReq(NumLinks)
  ) u_second_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (((second_request & urgent) != '0) ? second_request & urgent : second_request),
      .advance_i    (1'b1),
      .grant_valid_o(second_valid),
      .grant_o      (second_grant),
      .grant_index_o(second_index)
  );

  // Control pick
  logic control_valid;
  aln_link_mask_t control_grant;
  link_index_t control_index;
  route_e control_route;

  aln_rr_arb #(
      .NumReq(NumLinks)
  ) u_control_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (((control_head & urgent) != '0) ? control_head & urgent : control_head),
      .advance_i    (1'b1),
      .grant_valid_o(control_valid),
      .grant_o      (control_grant),
      .grant_index_o(control_index)
  );

  always_comb begin
    control_route = RouteDiscard;
    for (int link = 0; link < NumLinks; link++) begin
      if (control_grant[link]) begin
        control_route = route_q[link];
      end
    end
  end

  // Pick registers
  logic [1:0] lane_pick_q;
  aln_link_mask_t [1:0] lane_select_q;
  logic control_pick_q;
  aln_link_mask_t control_select_q;
  link_index_t control_index_q;
  route_e control_route_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_pick_q      <= '0;
      lane_select_q    <= '0;
      control_pick_q   <= 1'b0;
      control_select_q <= '0;
      control_index_q  <= '0;
      control_route_q  <= RouteDiscard;
      popping_q        <= '0;
      popped_q         <= '0;
    end else begin
      lane_pick_q      <= {second_valid, first_valid};
      lane_select_q    <= {second_grant, first_grant};
      control_pick_q   <= control_valid;
      control_select_q <= control_grant;
      control_index_q  <= control_index;
      control_route_q  <= control_route;
      popping_q        <= first_grant | second_grant | control_grant;
      popped_q         <= popping_q;
    end
  end

  logic unused_index;
  assign unused_index = ^second_index;

  assign rx_pop_o = popping_q;

  // Head mux
  // A picked head stays in place until its pop, so its registered bank is
  // still the one shown here.
  aln_cell_t [1:0] lane_data;
  rob_bank_t [1:0] lane_bank;
  aln_cell_t control_data;

  always_comb begin
    lane_data = '0;
    lane_bank = '0;
    control_data = '0;
    for (int link = 0; link < NumLinks; link++) begin
      lane_bank[0] |= lane_select_q[0][link] ? head_bank_q[link] : '0;
      lane_bank[1] |= lane_select_q[1][link] ? head_bank_q[link] : '0;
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
        lanes_o[lane].bank  <= lane_bank[lane];
        if (lane_pick_q[lane]) begin
          lanes_o[lane].data <= lane_data[lane];
        end
      end
    end
  end

  // Route queues
  localparam int unsigned CreditCountBits = $clog2(CreditQueueDepth + 1);
  localparam int unsigned VoqStateCountBits = $clog2(VoqStateQueueDepth + 1);
  localparam int unsigned ReachCountBits = $clog2(ReachQueueDepth + 1);

  logic [CreditCountBits-1:0] credit_count;
  logic [VoqStateCountBits-1:0] voq_state_count;
  logic [ReachCountBits-1:0] reach_count;
  logic credit_room;
  logic voq_state_room;
  logic reach_room;
  logic credit_push;
  logic voq_state_push;
  logic reach_push;
  reach_entry_t reach_in;
  reach_entry_t reach_out;

  assign credit_room = credit_count < CreditCountBits'(CreditQueueDepth);
  assign voq_state_room = voq_state_count < VoqStateCountBits'(VoqStateQueueDepth);
  assign reach_room = reach_count < ReachCountBits'(ReachQueueDepth);

  assign credit_push = control_pick_q && control_route_q == RouteCredit && credit_room;
  assign voq_state_push = control_pick_q && control_route_q == RouteVoqState && voq_state_room;
  assign reach_push = control_pick_q && control_route_q == RouteReach && reach_room;

  assign reach_in = '{link: LinkIdBits'(control_index_q), words: control_data[ReachWords-1:0]};

  aln_rob_queue #(
      .data_t(aln_cell_t),
      .Depth (CreditQueueDepth)
  ) u_credit_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (credit_push),
      .push_data_i(control_data),
      .out_valid_o(credit_cell_valid_o),
      .out_data_o (credit_cell_o),
      .pop_i      (credit_cell_ready_i),
      .count_o    (credit_count)
  );

  aln_rob_queue #(
      .data_t(aln_cell_t),
      .Depth (VoqStateQueueDepth)
  ) u_voq_state_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (voq_state_push),
      .push_data_i(control_data),
      .out_valid_o(voq_state_valid_o),
      .out_data_o (voq_state_cell_o),
      .pop_i      (voq_state_ready_i),
      .count_o    (voq_state_count)
  );

  aln_rob_queue #(
      .data_t(reach_entry_t),
      .Depth (ReachQueueDepth)
  ) u_reach_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (reach_push),
      .push_data_i(reach_in),
      .out_valid_o(reach_cell_o.valid),
      .out_data_o (reach_out),
      .pop_i      (reach_ready_i),
      .count_o    (reach_count)
  );

  always_comb begin
    reach_cell_o.link = reach_out.link;
    reach_cell_o.data = '0;
    reach_cell_o.data[ReachWords-1:0] = reach_out.words;
  end

  // Drops
  // Only the type and source of the dropped header are kept
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t control_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign control_header = aln_cell_hdr_t'(control_data[0][HeaderBits-1:0]);

  // Unknown types were already counted by the link as malformed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_dropped_o <= 1'b0;
      control_detail_o  <= '0;
    end else begin
      control_dropped_o <= control_pick_q && control_route_q != RouteDiscard &&
          !(credit_push || voq_state_push || reach_push);
      if (control_pick_q) begin
        control_detail_o <= '{
            reserved_hi: '0,
            src_card: control_header.src_card,
            reserved: '0,
            link: LinkIdBits'(control_index_q),
            unit: control_header.unit
        };
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  // Only the context fields of the header are compared
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t [1:0] lane_header;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_header[lane] = aln_cell_hdr_t'(lanes_o[lane].data[0][HeaderBits-1:0]);
    end
  end

  lanes_share_bank_only_as_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lanes_o[0].valid && lanes_o[1].valid && lanes_o[0].bank == lanes_o[1].bank |->
      lane_header[0].src_card == lane_header[1].src_card &&
      lane_header[0].tclass == lane_header[1].tclass &&
      lane_header[0].ctx_seq[0] != lane_header[1].ctx_seq[0])
  else $error("aln_rob_merge: both lanes picked for one bank, not as a pair of one context");

  no_double_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (first_grant & second_grant) == '0 && ((first_grant | second_grant) & control_grant) == '0)
  else $error("aln_rob_merge: one head picked twice");

  first_lane_takes_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_request != '0 |-> $onehot(
      first_grant
  ))
  else $error("aln_rob_merge: first lane found no single oldest head");

  // A control head without the second bit has no cell behind it and no
  // bound of its own: while links with the second bit bring more than one
  // control cell a cycle it waits, and the control lane takes a cell in every
  // such cycle.
  control_lane_never_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_head != '0 |-> control_valid)
  else $error("aln_rob_merge: control heads offered and the control lane took none");

  // Data heads, each behind at most one older head per other link, and the
  // head's bank busy in at most every second cycle
  localparam int unsigned DataBound = 2 * NumLinks + 1;

  logic [NumLinks-1:0][$clog2(DataBound+2)-1:0] data_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        if (!enable_q || !lane_open_q[0] || !head_data[link] || rx_pop_o[link]) begin
          data_wait_q[link] <= '0;
        end else if (32'(data_wait_q[link]) <= DataBound) begin
          data_wait_q[link] <= data_wait_q[link] + 1'b1;
        end
      end
    end
  end

  // Control heads with the second bit, taken round-robin on the third lane
  localparam int unsigned ControlBound = NumLinks + 1;

  logic [NumLinks-1:0][$clog2(ControlBound+2)-1:0] control_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_wait_q <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        if (!enable_q || !head_control[link] || !rx_cells_i[link].second || rx_pop_o[link]) begin
          control_wait_q[link] <= '0;
        end else if (32'(control_wait_q[link]) <= ControlBound) begin
          control_wait_q[link] <= control_wait_q[link] + 1'b1;
        end
      end
    end
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_pop_check
    control_head_taken_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(control_wait_q[link]) <= ControlBound)
    else
      $error(
          "aln_rob_merge: control head of link %0d with the second bit waited past %0d cycles",
          link,
          ControlBound
      );

    data_head_taken_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(data_wait_q[link]) <= DataBound)
    else $error("aln_rob_merge: data head of link %0d waited past %0d cycles", link, DataBound);

    popped_head_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_pop_o[link] |-> rx_cells_i[link].valid)
    else $error("aln_rob_merge: pop of an empty buffer on link %0d", link);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
