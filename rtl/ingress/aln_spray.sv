// Spray. Data cells from the segmenter take lanes 0 and 1, and rescued,
// turned-back and control cells take lane 2. Each cell waits in a decision
// slot that holds its best few links, recomputed every cycle from a registered
// link order and the cell's destination mask, and the last stage gives the
// lanes of one cycle distinct open links. A write whose link leaves UP in the
// cycle it goes out is turned back into a small queue that feeds lane 2. A
// copied cell carries the link it was copied from and keeps off that link for
// a while, unless its destination has no other.
module aln_spray
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_cell_req_t [1:0] data_cells_i,
    output logic data_cells_ready_o,
    input logic voq_state_valid_i,
    output logic voq_state_ready_o,
    input aln_cell_t voq_state_cell_i,
    input logic credit_valid_i,
    output logic credit_ready_o,
    input aln_cell_t credit_cell_i,
    input logic rescue_valid_i,
    output logic rescue_ready_o,
    input aln_cell_t rescue_cell_i,
    input aln_copy_tag_t rescue_tag_i,
    input aln_link_mask_t [NumCards-1:0] dst_link_mask_i,
    input aln_link_mask_t link_up_i,
    input aln_tx_status_t [NumLinks-1:0] tx_status_i,
    output aln_ring_write_t [SprayLanes-1:0] ring_write_o,
    output aln_link_mask_t drained_o,
    output aln_spray_events_t events_o,
    output aln_spray_detail_t detail_o
);

  localparam int unsigned Links = Cfg.num_links;
  localparam int unsigned Cards = Cfg.num_cards;
  localparam int unsigned Lanes = Cfg.spray_lanes;
  localparam int unsigned CardIndexWidth = (Cards > 1) ? $clog2(Cards) : 1;
  localparam int unsigned Choices = 3;
  localparam int unsigned Slots = 3;
  localparam int unsigned ControlSlot = 2;
  localparam int unsigned QueuedWidth = $bits(tx_status_i[0].queued_bytes);
  localparam int unsigned CellBytesWidth = $clog2(CellBytes + 1);

  // A copied cell avoids its own link until it has waited this long in the
  // decision slot or at the head of the turn-back queue. It is the reader's
  // give-up on a stalled copy, and it bounds how much longer a copied cell
  // can hold lane 2 than a cell without a tag would.
  localparam int unsigned CopyWaitLimit = 16;
  localparam int unsigned CopyWaitWidth = $clog2(CopyWaitLimit + 1);

  // Turn-back queue. Every cell in the output stage holds a slot here in
  // case its link goes down, so new cells enter the output stage only while
  // the queue has room for the whole stage.
  localparam int unsigned TurnDepth = 2 * Lanes;
  localparam int unsigned TurnCountWidth = $clog2(TurnDepth + 1);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);

  if (Links != NumLinks || Cards != NumCards || Lanes != SprayLanes || Lanes != 3) begin : g_config
    $error("aln_spray: configuration does not match the package sizes");
  end

  typedef logic [Links-1:0] link_mask_t;
  typedef logic [Choices-1:0][Links-1:0] choices_t;
  typedef logic [CellBytesWidth-1:0] cell_bytes_t;

  typedef logic [CopyWaitWidth-1:0] copy_wait_t;

  typedef struct packed {
    logic second;
    aln_cell_t [1:0] data;
  } pair_t;

  typedef struct packed {
    aln_copy_tag_t tag;
    aln_cell_t     data;
  } control_entry_t;

  function automatic link_mask_t mask_of(aln_word_t first_word,
                                         aln_link_mask_t [NumCards-1:0] masks);
    aln_card_t card;
    card = cell_header(first_word).dst_card;
    if (32'(card) < Cards) begin
      return masks[card[CardIndexWidth-1:0]];
    end
    return '0;
  endfunction

  // The mask without the copied-from link, while that leaves a link and the
  // cell has not waited out the limit
  function automatic link_mask_t copy_mask(link_mask_t mask, aln_copy_tag_t tag, logic waited);
    link_mask_t others;
    others = mask & ~(link_mask_t'(1) << tag.link);
    return (tag.valid && !waited && others != '0) ? others : mask;
  endfunction

  function automatic cell_bytes_t bytes_of(aln_word_t first_word);
    return cell_bytes_t'({cell_header(first_word).len_words, 4'b0000});
  endfunction

  // Reset and link status
  // We check the status one cycle after aln_ltx shows it and write one cycle
  // after that, so up to two of our writes to one link are not in it yet.
  // XOFF and the full of a copy are seen that late. A cell written meanwhile
  // waits in the ring, and a copy waits out such writes before it reads.

  logic alive_q;
  link_mask_t up_q;
  link_mask_t full_q;
  link_mask_t xoff_q;
  link_mask_t eligible;
  link_mask_t open_links;
  logic [Links-1:0][QueuedWidth-1:0] queued;

  // The destination masks come from the reachability table in another unit,
  // so a registered copy is read here. A table swap reaches the choice one
  // cycle later.
  aln_link_mask_t [NumCards-1:0] dst_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_mask_q <= '0;
    end else begin
      dst_mask_q <= dst_link_mask_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      up_q    <= '0;
      full_q  <= '1;
      xoff_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      up_q    <= link_up_i;
      for (int link = 0; link < Links; link++) begin
        full_q[link] <= tx_status_i[link].full;
        xoff_q[link] <= tx_status_i[link].xoff;
      end
    end
  end

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      queued[link] = tx_status_i[link].queued_bytes;
    end
  end

  // Room below the full limits
  // A ring is full with 256 bytes or more not yet sent, or with fewer than
  // four free slots. One large cell crosses the byte limit, so neither can
  // wait for the full flag. We add our own writes of the last cycle and of
  // this one to the registered bytes and cells, and register the room left
  // below each limit for the next cycle. There a lane takes a link only
  // while both rooms exceed the write leaving in that cycle, so no write
  // finds its link full. Sends and Acks are left out, which only keeps a
  // link closed for up to three cycles too long.

  localparam int unsigned UnsentLimit = CellBytes;
  localparam int unsigned ByteRoomWidth = $clog2(UnsentLimit + 1);
  localparam int unsigned ByteBoundWidth = QueuedWidth + 2;
  localparam int unsigned HeldWidth = $bits(tx_status_i[0].held_cells);
  localparam int unsigned HeldLimit = Cfg.ring_slots - 3;
  localparam int unsigned SlotRoomWidth = $clog2(HeldLimit + 1);
  localparam int unsigned HeldBoundWidth = HeldWidth + 2;

  typedef logic [ByteRoomWidth-1:0] byte_room_t;
  typedef logic [ByteBoundWidth-1:0] byte_bound_t;
  typedef logic [SlotRoomWidth-1:0] slot_room_t;
  typedef logic [HeldBoundWidth-1:0] held_bound_t;

  logic [Links-1:0][QueuedWidth-1:0] queued_q;
  logic [Links-1:0][HeldWidth-1:0] held_q;
  cell_bytes_t [Links-1:0] writing;
  cell_bytes_t [Links-1:0] written_q;
  link_mask_t writing_any;
  byte_bound_t [Links-1:0] unsent_bound;
  held_bound_t [Links-1:0] held_bound;
  byte_room_t [Links-1:0] byte_room_q;
  slot_room_t [Links-1:0] slot_room_q;
  link_mask_t room_left;
  link_mask_t room_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q    <= '0;
      held_q      <= '0;
      written_q   <= '0;
      byte_room_q <= '0;
      slot_room_q <= '0;
    end else begin
      for (int link = 0; link < Links; link++) begin
        queued_q[link]  <= queued[link];
        held_q[link]    <= tx_status_i[link].held_cells;
        written_q[link] <= writing[link];
        if (unsent_bound[link] >= byte_bound_t'(UnsentLimit)) begin
          byte_room_q[link] <= '0;
        end else begin
          byte_room_q[link] <= byte_room_t'(byte_bound_t'(UnsentLimit) - unsent_bound[link]);
        end
        if (held_bound[link] >= held_bound_t'(HeldLimit)) begin
          slot_room_q[link] <= '0;
        end else begin
          slot_room_q[link] <= slot_room_t'(held_bound_t'(HeldLimit) - held_bound[link]);
        end
      end
    end
  end

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      writing_any[link] = writing[link] != '0;
      unsent_bound[link] = byte_bound_t'(queued_q[link]) + byte_bound_t'(written_q[link]) +
          byte_bound_t'(writing[link]);
      held_bound[link] = held_bound_t'(held_q[link]) + held_bound_t'(written_q[link] != '0) +
          held_bound_t'(writing_any[link]);
      room_left[link] = byte_room_q[link] != '0 && slot_room_q[link] != '0;
      room_fits[link] = byte_room_t'(writing[link]) < byte_room_q[link] &&
          slot_room_t'(writing_any[link]) < slot_room_q[link];
    end
  end

  assign eligible   = up_q & ~full_q & ~xoff_q & room_left;
  assign open_links = eligible & room_fits;
  assign drained_o  = ~up_q;

  // Data input

  pair_t data_in;
  pair_t data_head;
  logic data_fifo_ready;
  logic data_head_valid;
  logic data_pop;
  logic [1:0] data_fifo_count;

  assign data_in = '{
          second: data_cells_i[1].valid,
          data: {data_cells_i[1].data, data_cells_i[0].data}
      };

  assign data_cells_ready_o = data_fifo_ready && alive_q;

  aln_fifo #(
      .data_t(pair_t),
      .Depth (2)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_cells_i[0].valid && alive_q),
      .in_ready_o (data_fifo_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_head_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_head),
      .count_o    (data_fifo_count)
  );

  // Rescue and control input
  // Rescued and copied cells go first, and VOQ-state and credit cells share
  // what is left round-robin. Only copied cells carry a tag.

  logic control_fifo_ready;
  logic control_accept;
  logic [1:0] control_grant;
  logic control_grant_valid;
  logic control_grant_index;
  control_entry_t control_in;
  control_entry_t control_head;
  logic control_head_valid;
  logic control_pop;
  logic [1:0] control_fifo_count;

  assign control_accept = control_fifo_ready && alive_q;

  aln_rr_arb #(
      .NumReq(2)
  ) u_control_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        ({credit_valid_i, voq_state_valid_i}),
      .advance_i    (control_accept && !rescue_valid_i),
      .grant_valid_o(control_grant_valid),
      .grant_o      (control_grant),
      .grant_index_o(control_grant_index)
  );

  assign rescue_ready_o = control_accept;
  assign voq_state_ready_o = control_accept && !rescue_valid_i && control_grant[0];
  assign credit_ready_o = control_accept && !rescue_valid_i && control_grant[1];

  always_comb begin
    control_in.tag = '0;
    if (rescue_valid_i) begin
      control_in.tag  = rescue_tag_i;
      control_in.data = rescue_cell_i;
    end else if (control_grant[0]) begin
      control_in.data = voq_state_cell_i;
    end else begin
      control_in.data = credit_cell_i;
    end
  end

  aln_fifo #(
      .data_t(control_entry_t),
      .Depth (2)
  ) u_control_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alive_q && (rescue_valid_i || control_grant_valid)),
      .in_ready_o (control_fifo_ready),
      .in_data_i  (control_in),
      .out_valid_o(control_head_valid),
      .out_ready_i(control_pop),
      .out_data_o (control_head),
      .count_o    (control_fifo_count)
  );

  // Link order

  logic [Lanes-1:0] out_valid_q;
  link_mask_t [Lanes-1:0] out_select_q;
  aln_cell_t [Lanes-1:0] out_cell_q;
  aln_copy_tag_t out_tag_q;
  logic [Lanes-1:0] write_valid;
  logic [Lanes-1:0][Links-1:0] write_select;
  logic [Lanes-1:0][CellBytesWidth-1:0] write_bytes;
  logic [Links-1:0][Links-1:0] link_order;

  aln_spray_rank #(
      .Links      (Links),
      .Lanes      (Lanes),
      .QueuedWidth(QueuedWidth)
  ) u_rank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queued_i      (queued),
      .write_valid_i (write_valid),
      .write_select_i(write_select),
      .write_bytes_i (write_bytes),
      .before_o      (link_order)
  );

  // Candidates
  // Each slot gets candidates for the cell that may enter it and, in
  // parallel, fresh candidates for the cell it already holds, so the choice
  // made one cycle later is never older than one cycle. The incoming cell's
  // mask is looked up here rather than when it was queued, because a cell
  // can wait in the input queue for a long time. A copied cell in the control
  // slot gets the mask without its own link, and the full mask once it has
  // waited out the limit.

  logic [Slots-1:0] slot_valid_q;
  aln_cell_t [Slots-1:0] slot_cell_q;
  link_mask_t [Slots-1:0] slot_mask_q;
  choices_t [Slots-1:0] slot_choice_q;
  aln_copy_tag_t control_tag_q;
  copy_wait_t control_wait_q;
  logic control_waited;
  aln_cell_t [Slots-1:0] incoming;
  link_mask_t [Slots-1:0] incoming_mask;
  link_mask_t [Slots-1:0] held_mask;
  logic [Slots-1:0] incoming_valid;
  choices_t [Slots-1:0] incoming_choice;
  choices_t [Slots-1:0] held_choice;

  assign incoming[0] = data_head.data[0];
  assign incoming[1] = data_head.data[1];
  assign incoming[ControlSlot] = control_head.data;
  assign incoming_valid[0] = data_head_valid;
  assign incoming_valid[1] = data_head_valid && data_head.second;
  assign incoming_valid[ControlSlot] = control_head_valid;
  assign control_waited = 32'(control_wait_q) == CopyWaitLimit;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_pick
    if (slot == ControlSlot) begin : g_copy
      assign incoming_mask[slot] = copy_mask(
          mask_of(incoming[slot][0], dst_mask_q), control_head.tag, 1'b0
      );
      assign held_mask[slot] = copy_mask(
          mask_of(slot_cell_q[slot][0], dst_mask_q), control_tag_q, control_waited
      );
    end else begin : g_data
      assign incoming_mask[slot] = mask_of(incoming[slot][0], dst_mask_q);
      assign held_mask[slot] = mask_of(slot_cell_q[slot][0], dst_mask_q);
    end

    aln_spray_pick #(
        .Links  (Links),
        .Choices(Choices)
    ) u_incoming_pick (
        .usable_i(incoming_mask[slot] & eligible),
        .before_i(link_order),
        .choice_o(incoming_choice[slot])
    );

    aln_spray_pick #(
        .Links  (Links),
        .Choices(Choices)
    ) u_held_pick (
        .usable_i(slot_mask_q[slot] & eligible),
        .before_i(link_order),
        .choice_o(held_choice[slot])
    );
  end

  // Turn-back queue state
  // The head's mask is looked up in the cycle after it became head and its
  // candidates one cycle later, so the head waits two cycles before it can go.
  // A copied cell keeps its tag here, and its wait restarts at the head.

  aln_cell_t turn_cell_q[TurnDepth];
  aln_copy_tag_t turn_tag_q[TurnDepth];
  logic [TurnCountWidth-1:0] turn_count_q;
  link_mask_t turn_mask_q;
  choices_t turn_choice_q;
  choices_t turn_choice;
  logic [1:0] turn_age_q;
  copy_wait_t turn_wait_q;
  logic turn_waited;
  link_mask_t turn_head_mask;
  logic turn_mask_known;
  logic turn_ready;

  aln_spray_pick #(
      .Links  (Links),
      .Choices(Choices)
  ) u_turn_pick (
      .usable_i(turn_mask_q & eligible),
      .before_i(link_order),
      .choice_o(turn_choice)
  );

  assign turn_mask_known = turn_count_q != '0 && turn_age_q != 2'd0;
  assign turn_ready = turn_count_q != '0 && turn_age_q == 2'd2;
  assign turn_waited = 32'(turn_wait_q) == CopyWaitLimit;
  assign turn_head_mask = copy_mask(
      mask_of(turn_cell_q[0][0], dst_mask_q), turn_tag_q[0], turn_waited
  );

  // Unreachable drops, one a cycle

  logic [Slots:0] unreachable;
  logic [Slots:0] drop;
  logic [Slots-1:0] slot_drop;
  logic turn_drop;

  always_comb begin
    unreachable[Slots] = turn_mask_known && turn_mask_q == '0;
    for (int slot = 0; slot < Slots; slot++) begin
      unreachable[slot] = slot_valid_q[slot] && slot_mask_q[slot] == '0;
    end
    drop = '0;
    if (unreachable[Slots]) begin
      drop[Slots] = 1'b1;
    end else if (unreachable[ControlSlot]) begin
      drop[ControlSlot] = 1'b1;
    end else if (unreachable[0]) begin
      drop[0] = 1'b1;
    end else if (unreachable[1]) begin
      drop[1] = 1'b1;
    end
  end

  assign slot_drop = drop[Slots-1:0];
  assign turn_drop = drop[Slots];

  // Final choice
  // Lane 2 goes first, taking the turn-back head when it has an open link.

  logic [TurnCountWidth:0] reserved;
  logic allow_new;
  logic turn_open;
  logic [Lanes-1:0] request;
  choices_t [Lanes-1:0] lane_choice;
  link_mask_t recent;
  logic [Lanes-1:0] order_grant;
  link_mask_t [Lanes-1:0] order_select;
  logic [Lanes-1:0] grant;
  link_mask_t [Lanes-1:0] select;
  logic [LaneCountWidth-1:0] out_count;

  always_comb begin
    out_count = '0;
    recent = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      out_count += LaneCountWidth'(out_valid_q[lane]);
      if (out_valid_q[lane]) begin
        recent |= out_select_q[lane];
      end
    end
  end

  assign reserved = (TurnCountWidth + 1)'(turn_count_q) + (TurnCountWidth + 1)'(out_count) +
      (TurnCountWidth + 1)'(Lanes);
  assign allow_new = reserved <= (TurnCountWidth + 1)'(TurnDepth);
  assign turn_open = turn_ready && turn_mask_q != '0 &&
      |((turn_choice_q[0] | turn_choice_q[1] | turn_choice_q[2]) & eligible);

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      request[slot] = slot_valid_q[slot] && !unreachable[slot] && allow_new;
      lane_choice[slot] = slot_choice_q[slot];
    end
    if (turn_open) begin
      request[ControlSlot] = 1'b1;
      lane_choice[ControlSlot] = turn_choice_q;
    end
  end

  aln_spray_choose #(
      .Links  (Links),
      .Lanes  (Lanes),
      .Choices(Choices)
  ) u_choose (
      .request_i({request[1], request[0], request[ControlSlot]}),
      .choice_i ({lane_choice[1], lane_choice[0], lane_choice[ControlSlot]}),
      .open_i   (open_links),
      .recent_i (recent),
      .grant_o  (order_grant),
      .select_o (order_select)
  );

  // The choice reads the registered link state. A link that leaves UP in
  // this cycle only cancels the lane that chose it, which tries again in the
  // next cycle, so the input does not run through the whole choice.
  logic [Lanes-1:0] order_up;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      order_up[lane] = order_grant[lane] && (order_select[lane] & link_up_i) != '0;
    end
  end

  assign grant[ControlSlot]  = order_up[0];
  assign grant[0]            = order_up[1];
  assign grant[1]            = order_up[2];
  assign select[ControlSlot] = order_select[0];
  assign select[0]           = order_select[1];
  assign select[1]           = order_select[2];

  // Slot movement

  logic turn_placed;
  logic turn_pop;
  logic [Slots-1:0] slot_placed;
  logic [Slots-1:0] slot_leave;
  logic [Slots-1:0] slot_load;

  assign turn_placed = turn_open && grant[ControlSlot];
  assign turn_pop = turn_placed || turn_drop;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_placed[slot] = grant[slot] && !(slot == ControlSlot && turn_open);
      slot_leave[slot]  = slot_valid_q[slot] && (slot_placed[slot] || slot_drop[slot]);
    end
  end

  assign data_pop = data_head_valid && (!slot_valid_q[0] || slot_leave[0]) &&
      (!slot_valid_q[1] || slot_leave[1]);
  assign control_pop = control_head_valid && (!slot_valid_q[ControlSlot] ||
      slot_leave[ControlSlot]);
  assign slot_load = {control_pop, data_pop, data_pop};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_mask_q   <= '0;
      slot_choice_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (slot_load[slot]) begin
          slot_valid_q[slot]  <= incoming_valid[slot];
          slot_mask_q[slot]   <= incoming_mask[slot];
          slot_choice_q[slot] <= incoming_choice[slot];
        end else begin
          slot_valid_q[slot]  <= slot_valid_q[slot] && !slot_leave[slot];
          slot_mask_q[slot]   <= held_mask[slot];
          slot_choice_q[slot] <= held_choice[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_load[slot]) begin
        slot_cell_q[slot] <= incoming[slot];
      end
    end
    if (slot_load[ControlSlot]) begin
      control_tag_q <= control_head.tag;
    end
  end

  // Cycles the control slot's cell has waited
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_wait_q <= '0;
    end else if (slot_load[ControlSlot] || !slot_valid_q[ControlSlot]) begin
      control_wait_q <= '0;
    end else if (!control_waited) begin
      control_wait_q <= control_wait_q + 1'b1;
    end
  end

  // Output stage
  // The link is checked once more as the write leaves. A link that dropped
  // out of UP in this cycle gets nothing, and the cell goes to the turn-back
  // queue.

  logic [Lanes-1:0] turned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= '0;
      out_select_q <= '0;
    end else begin
      out_valid_q  <= grant;
      out_select_q <= select;
    end
  end

  always_ff @(posedge clk_i) begin
    out_cell_q[0] <= slot_cell_q[0];
    out_cell_q[1] <= slot_cell_q[1];
    out_cell_q[ControlSlot] <= turn_open ? turn_cell_q[0] : slot_cell_q[ControlSlot];
    out_tag_q <= turn_open ? turn_tag_q[0] : control_tag_q;
  end

  // Lanes write distinct links, so the bytes of one link come from at most
  // one lane
  always_comb begin
    for (int link = 0; link < Links; link++) begin
      writing[link] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (out_valid_q[lane] && out_select_q[lane][link]) begin
          writing[link] |= write_bytes[lane];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      write_valid[lane]              = out_valid_q[lane] && |(out_select_q[lane] & link_up_i);
      turned[lane]                   = out_valid_q[lane] && !write_valid[lane];
      write_select[lane]             = write_valid[lane] ? out_select_q[lane] : '0;
      write_bytes[lane]              = bytes_of(out_cell_q[lane][0]);
      ring_write_o[lane].valid       = write_valid[lane];
      ring_write_o[lane].link_select = write_select[lane];
      ring_write_o[lane].data        = out_cell_q[lane];
    end
  end

  // Turn-back queue

  logic [TurnCountWidth-1:0] turn_count_next;
  logic turn_head_change;

  always_comb begin
    turn_count_next  = turn_count_q - TurnCountWidth'(turn_pop);
    turn_head_change = turn_pop || (turn_count_q == '0 && turned != '0);
    for (int lane = 0; lane < Lanes; lane++) begin
      turn_count_next += TurnCountWidth'(turned[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    int unsigned position;
    if (turn_pop) begin
      for (int entry = 0; entry < TurnDepth - 1; entry++) begin
        turn_cell_q[entry] <= turn_cell_q[entry+1];
        turn_tag_q[entry]  <= turn_tag_q[entry+1];
      end
    end
    position = 32'(turn_count_q) - 32'(turn_pop);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (turned[lane] && position < TurnDepth) begin
        turn_cell_q[position] <= out_cell_q[lane];
        turn_tag_q[position]  <= (lane == ControlSlot) ? out_tag_q : '0;
        position++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_count_q  <= '0;
      turn_age_q    <= '0;
      turn_wait_q   <= '0;
      turn_mask_q   <= '0;
      turn_choice_q <= '0;
    end else begin
      turn_count_q  <= turn_count_next;
      turn_mask_q   <= turn_head_mask;
      turn_choice_q <= turn_choice;
      if (turn_head_change || turn_count_next == '0) begin
        turn_age_q  <= '0;
        turn_wait_q <= '0;
      end else begin
        if (turn_age_q != 2'd2) begin
          turn_age_q <= turn_age_q + 1'b1;
        end
        if (!turn_waited) begin
          turn_wait_q <= turn_wait_q + 1'b1;
        end
      end
    end
  end

  // Events
  // Several cells can be turned back in one cycle, so the pulses are spread
  // over the following cycles.

  localparam int unsigned TurnedPendingWidth = 4;

  logic [TurnedPendingWidth-1:0] turned_pending_q;
  logic [TurnedPendingWidth-1:0] turned_pending_next;
  logic unreachable_event_q;

  always_comb begin
    turned_pending_next = turned_pending_q - TurnedPendingWidth'(turned_pending_q != '0);
    for (int lane = 0; lane < Lanes; lane++) begin
      turned_pending_next += TurnedPendingWidth'(turned[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turned_pending_q    <= '0;
      unreachable_event_q <= 1'b0;
    end else begin
      turned_pending_q    <= turned_pending_next;
      unreachable_event_q <= drop != '0;
    end
  end

  assign events_o.unreachable_drop = unreachable_event_q;
  assign events_o.turned_back = turned_pending_q != '0;

  // Detail of the last drop or turn-back
  // A drop and a turn-back in one cycle keep the drop's detail.
  aln_card_t drop_card;
  aln_card_t turned_card;
  logic [LinkIdBits-1:0] turned_link;
  logic turned_found;

  always_comb begin
    drop_card = cell_header(turn_cell_q[0][0]).dst_card;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (drop[slot]) begin
        drop_card = cell_header(slot_cell_q[slot][0]).dst_card;
      end
    end
    turned_card  = '0;
    turned_link  = '0;
    turned_found = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (turned[lane] && !turned_found) begin
        turned_found = 1'b1;
        turned_card  = cell_header(out_cell_q[lane][0]).dst_card;
        for (int link = 0; link < Links; link++) begin
          if (out_select_q[lane][link]) begin
            turned_link = LinkIdBits'(link);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detail_o <= '0;
    end else if (drop != '0) begin
      detail_o <= '{reserved_hi: '0, link: '0, reserved: '0, dst_card: drop_card};
    end else if (turned_found) begin
      detail_o <= '{reserved_hi: '0, link: turned_link, reserved: '0, dst_card: turned_card};
    end
  end

  // Unused
  logic unused_signals;
  assign unused_signals = ^{regs_i, data_fifo_count, control_fifo_count, control_grant_index};

`ifndef SYNTHESIS
  link_mask_t unsent_full;
  link_mask_t slots_full;

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      unsent_full[link] = 32'(tx_status_i[link].queued_bytes) >= UnsentLimit;
      slots_full[link]  = 32'(tx_status_i[link].held_cells) >= HeldLimit;
    end
  end

  // Copied cells on their own link
  // We rebuild the full mask and the wait that the lane 2 candidates of each
  // cycle were taken from, in step with the registered masks and candidates,
  // and judge every write of a copied cell to its own link by them. The mask
  // of the write's own cycle would race with a table swap.
  int unsigned check_slot_wait;
  int unsigned check_turn_wait;
  link_mask_t check_slot_mask_q;
  logic check_slot_late_q;
  link_mask_t check_slot_choice_mask_q;
  logic check_slot_choice_late_q;
  link_mask_t check_turn_mask_q;
  logic check_turn_late_q;
  link_mask_t check_turn_choice_mask_q;
  logic check_turn_choice_late_q;
  link_mask_t check_slot_own;
  link_mask_t check_turn_own;
  logic check_own_allowed;
  logic check_own_allowed_q;

  always_comb begin
    check_slot_own = link_mask_t'(1) << control_tag_q.link;
    check_turn_own = link_mask_t'(1) << turn_tag_q[0].link;
    if (turn_open) begin
      check_own_allowed = check_turn_choice_late_q ||
          (check_turn_choice_mask_q & ~check_turn_own) == '0;
    end else begin
      check_own_allowed = check_slot_choice_late_q ||
          (check_slot_choice_mask_q & ~check_slot_own) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_slot_wait <= 0;
      check_turn_wait <= 0;
      check_slot_mask_q <= '0;
      check_slot_late_q <= 1'b0;
      check_slot_choice_mask_q <= '0;
      check_slot_choice_late_q <= 1'b0;
      check_turn_mask_q <= '0;
      check_turn_late_q <= 1'b0;
      check_turn_choice_mask_q <= '0;
      check_turn_choice_late_q <= 1'b0;
      check_own_allowed_q <= 1'b0;
    end else begin
      if (slot_load[ControlSlot]) begin
        check_slot_wait <= 0;
        check_slot_mask_q <= mask_of(incoming[ControlSlot][0], dst_mask_q);
        check_slot_late_q <= 1'b0;
        check_slot_choice_mask_q <= mask_of(incoming[ControlSlot][0], dst_mask_q);
        check_slot_choice_late_q <= 1'b0;
      end else begin
        if (check_slot_wait < CopyWaitLimit) begin
          check_slot_wait <= check_slot_wait + 1;
        end
        check_slot_mask_q <= mask_of(slot_cell_q[ControlSlot][0], dst_mask_q);
        check_slot_late_q <= check_slot_wait >= CopyWaitLimit;
        check_slot_choice_mask_q <= check_slot_mask_q;
        check_slot_choice_late_q <= check_slot_late_q;
      end
      if (turn_head_change || turn_count_next == '0) begin
        check_turn_wait <= 0;
      end else if (check_turn_wait < CopyWaitLimit) begin
        check_turn_wait <= check_turn_wait + 1;
      end
      check_turn_mask_q <= mask_of(turn_cell_q[0][0], dst_mask_q);
      check_turn_late_q <= check_turn_wait >= CopyWaitLimit;
      check_turn_choice_mask_q <= check_turn_mask_q;
      check_turn_choice_late_q <= check_turn_late_q;
      check_own_allowed_q <= check_own_allowed;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  copy_off_own_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ring_write_o[ControlSlot].valid && out_tag_q.valid &&
      ring_write_o[ControlSlot].link_select[out_tag_q.link] |-> check_own_allowed_q)
  else $error("aln_spray: copied cell written to its own link %0d early", out_tag_q.link);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    write_one_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_write_o[lane].valid |-> $onehot(
        ring_write_o[lane].link_select
    ))
    else $error("aln_spray: lane %0d writes to other than one link", lane);

    write_only_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_write_o[lane].valid |-> (ring_write_o[lane].link_select & ~link_up_i) == '0)
    else $error("aln_spray: lane %0d writes to a link that is not up", lane);

    write_below_unsent_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_write_o[lane].valid |-> (ring_write_o[lane].link_select & unsent_full) == '0)
    else $error("aln_spray: lane %0d writes to a link holding 256 bytes not yet sent", lane);

    write_below_held_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_write_o[lane].valid |-> (ring_write_o[lane].link_select & slots_full) == '0)
    else $error("aln_spray: lane %0d writes to a ring with fewer than four free slots", lane);

    write_not_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ring_write_o[lane].valid |-> (ring_write_o[lane].link_select & drained_o) == '0)
    else $error("aln_spray: lane %0d writes to a drained link", lane);

    for (genvar other = lane + 1; other < Lanes; other++) begin : g_pair
      writes_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ring_write_o[lane].valid && ring_write_o[other].valid |->
          (ring_write_o[lane].link_select & ring_write_o[other].link_select) == '0)
      else $error("aln_spray: lanes %0d and %0d write the same link", lane, other);
    end
  end

  // The final choice compares candidates as single links
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_choice_check
    for (genvar choice = 0; choice < Choices; choice++) begin : g_choice
      candidate_one_link :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_choice[lane][choice]))
      else $error("aln_spray: candidate %0d of lane %0d names several links", choice, lane);
    end
  end

  turn_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(turn_count_q) + 32'(out_count) <= TurnDepth)
  else $error("aln_spray: turn-back queue could overflow");

  turned_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turned_pending_q != {TurnedPendingWidth{1'b1}})
  else $error("aln_spray: turned-back event count saturated");

  data_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_cells_i[1].valid |-> data_cells_i[0].valid)
  else $error("aln_spray: second data cell without the first");

  data_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_cells_i[0].valid && !data_cells_ready_o && alive_q |=> $stable(
      data_cells_i
  ))
  else $error("aln_spray: data cells changed before ready");

  rescue_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rescue_valid_i && !rescue_ready_o && alive_q |=> rescue_valid_i && $stable(
      rescue_cell_i
  ) && $stable(
      rescue_tag_i
  ))
  else $error("aln_spray: rescue cell changed before ready");

  copy_tag_names_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rescue_valid_i && rescue_tag_i.valid |-> 32'(rescue_tag_i.link) < Links)
  else $error("aln_spray: copied cell tagged with link %0d", rescue_tag_i.link);

  voq_state_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      voq_state_valid_i && !voq_state_ready_o && alive_q |=> voq_state_valid_i && $stable(
      voq_state_cell_i
  ))
  else $error("aln_spray: VOQ-state cell changed before ready");

  credit_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid_i && !credit_ready_o && alive_q |=> credit_valid_i && $stable(
      credit_cell_i
  ))
  else $error("aln_spray: credit cell changed before ready");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
