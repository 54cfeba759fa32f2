// Spray control. Each cell waits in a decision slot that holds its best few
// links, recomputed every cycle from a registered link order and the cell's
// destination mask, and the last stage gives the lanes of one cycle distinct
// open links. A write whose link leaves UP in the cycle it goes out is turned
// back into a small queue that feeds lane 2. We work on the headers of the
// cells only, and the cell store moves the cells along by our loads and
// selects.
module aln_spray_control
  import aln_pkg::*;
  import aln_spray_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    localparam int unsigned Lanes = Cfg.spray_lanes
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic              [               1:0]            data_valid_i,
    input  aln_spray_header_t [               1:0]            data_header_i,
    output logic                                              data_cells_ready_o,
    input  logic                                              voq_state_valid_i,
    output logic                                              voq_state_ready_o,
    input  aln_spray_header_t                                 voq_state_header_i,
    input  logic                                              credit_valid_i,
    output logic                                              credit_ready_o,
    input  aln_spray_header_t                                 credit_header_i,
    input  logic                                              rescue_valid_i,
    output logic                                              rescue_ready_o,
    input  aln_spray_header_t                                 rescue_header_i,
    input  aln_copy_tag_t                                     rescue_tag_i,
    input  aln_link_mask_t    [      NumCards-1:0]            dst_link_mask_i,
    input  aln_link_mask_t                                    link_up_i,
    input  aln_tx_status_t    [      NumLinks-1:0]            tx_status_i,
    output logic              [         Lanes-1:0]            write_valid_o,
    output aln_link_mask_t    [         Lanes-1:0]            write_select_o,
    output aln_link_mask_t                                    drained_o,
    output aln_spray_events_t                                 events_o,
    output aln_spray_detail_t                                 detail_o,
    output logic                                              data_push_o,
    output logic                                              data_pop_o,
    output logic                                              control_push_o,
    output logic                                              control_pop_o,
    output logic                                              take_rescue_o,
    output logic                                              take_voq_state_o,
    output logic              [    SpraySlots-1:0]            slot_load_o,
    output logic                                              turn_open_o,
    output logic                                              turn_shift_o,
    output logic              [SprayTurnDepth-1:0][Lanes-1:0] turn_write_o
);

  localparam int unsigned Links = Cfg.num_links;
  localparam int unsigned Cards = Cfg.num_cards;
  localparam int unsigned Choices = 3;
  localparam int unsigned Slots = SpraySlots;
  localparam int unsigned ControlSlot = SprayControlSlot;
  localparam int unsigned QueuedWidth = $bits(tx_status_i[0].queued_bytes);
  localparam int unsigned CellBytesWidth = $clog2(CellBytes + 1);

  // Turn-back queue. New cells enter the output stage only while the queue
  // has room for the whole stage.
  localparam int unsigned TurnDepth = SprayTurnDepth;
  localparam int unsigned TurnCountWidth = $clog2(TurnDepth + 1);
  localparam int unsigned LaneCountWidth = $clog2(Lanes + 1);

  if (Links != NumLinks || Cards != NumCards || Lanes != SprayLanes || Lanes != 3) begin : g_config
    $error("aln_spray: configuration does not match the package sizes");
  end

  typedef logic [Links-1:0] link_mask_t;
  typedef logic [Choices-1:0][Links-1:0] choices_t;
  typedef logic [CellBytesWidth-1:0] cell_bytes_t;

  typedef logic [SprayCopyWaitBits-1:0] copy_wait_t;

  function automatic cell_bytes_t bytes_of(logic [LenWordsBits-1:0] len_words);
    return cell_bytes_t'({len_words, 4'b0000});
  endfunction

  // Link state and room

  link_mask_t eligible;
  link_mask_t open_links;
  logic [Links-1:0][QueuedWidth-1:0] queued;
  logic [Lanes-1:0] out_valid_q;
  link_mask_t [Lanes-1:0] out_select_q;
  logic [Lanes-1:0] write_valid;
  logic [Lanes-1:0][Links-1:0] write_select;
  logic [Lanes-1:0][CellBytesWidth-1:0] write_bytes;

  aln_spray_room #(
      .Cfg(Cfg)
  ) u_room (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_up_i     (link_up_i),
      .tx_status_i   (tx_status_i),
      .lane_valid_i  (out_valid_q),
      .lane_select_i (out_select_q),
      .lane_bytes_i  (write_bytes),
      .write_valid_i (write_valid),
      .write_select_i(write_select),
      .eligible_o    (eligible),
      .open_o        (open_links),
      .drained_o     (drained_o)
  );

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      queued[link] = tx_status_i[link].queued_bytes;
    end
  end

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

  // Intake

  logic data_head_valid;
  logic data_head_second;
  aln_spray_header_t [1:0] data_head;
  logic control_head_valid;
  aln_spray_header_t control_head;
  aln_copy_tag_t control_head_tag;
  logic data_pop;
  logic control_pop;

  aln_spray_intake u_intake (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .data_valid_i        (data_valid_i),
      .data_header_i       (data_header_i),
      .data_ready_o        (data_cells_ready_o),
      .voq_state_valid_i   (voq_state_valid_i),
      .voq_state_ready_o   (voq_state_ready_o),
      .voq_state_header_i  (voq_state_header_i),
      .credit_valid_i      (credit_valid_i),
      .credit_ready_o      (credit_ready_o),
      .credit_header_i     (credit_header_i),
      .rescue_valid_i      (rescue_valid_i),
      .rescue_ready_o      (rescue_ready_o),
      .rescue_header_i     (rescue_header_i),
      .rescue_tag_i        (rescue_tag_i),
      .data_push_o         (data_push_o),
      .data_pop_i          (data_pop),
      .data_head_valid_o   (data_head_valid),
      .data_head_second_o  (data_head_second),
      .data_head_o         (data_head),
      .control_push_o      (control_push_o),
      .control_pop_i       (control_pop),
      .take_rescue_o       (take_rescue_o),
      .take_voq_state_o    (take_voq_state_o),
      .control_head_valid_o(control_head_valid),
      .control_head_o      (control_head),
      .control_head_tag_o  (control_head_tag)
  );

  assign data_pop_o = data_pop;
  assign control_pop_o = control_pop;

  // Link order

  aln_spray_header_t [Lanes-1:0] out_header_q;
  aln_copy_tag_t out_tag_q;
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
  aln_spray_header_t [Slots-1:0] slot_header_q;
  link_mask_t [Slots-1:0] slot_mask_q;
  choices_t [Slots-1:0] slot_choice_q;
  aln_copy_tag_t control_tag_q;
  copy_wait_t control_wait_q;
  logic control_waited;
  aln_spray_header_t [Slots-1:0] incoming;
  link_mask_t [Slots-1:0] incoming_mask;
  link_mask_t [Slots-1:0] held_mask;
  logic [Slots-1:0] incoming_valid;
  choices_t [Slots-1:0] incoming_choice;
  choices_t [Slots-1:0] held_choice;

  assign incoming[0] = data_head[0];
  assign incoming[1] = data_head[1];
  assign incoming[ControlSlot] = control_head;
  assign incoming_valid[0] = data_head_valid;
  assign incoming_valid[1] = data_head_valid && data_head_second;
  assign incoming_valid[ControlSlot] = control_head_valid;
  assign control_waited = 32'(control_wait_q) == SprayCopyWaitLimit;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot_pick
    if (slot == ControlSlot) begin : g_copy
      assign incoming_mask[slot] = spray_copy_mask(
          spray_mask(incoming[slot].dst_card, dst_mask_q), control_head_tag, 1'b0
      );
      assign held_mask[slot] = spray_copy_mask(
          spray_mask(slot_header_q[slot].dst_card, dst_mask_q), control_tag_q, control_waited
      );
    end else begin : g_data
      assign incoming_mask[slot] = spray_mask(incoming[slot].dst_card, dst_mask_q);
      assign held_mask[slot] = spray_mask(slot_header_q[slot].dst_card, dst_mask_q);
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

  // Turn-back queue

  logic [TurnCountWidth-1:0] turn_count;
  aln_spray_header_t turn_head_header;
  aln_copy_tag_t turn_head_tag;
  link_mask_t turn_mask;
  choices_t turn_choice;
  logic turn_mask_known;
  logic turn_ready;
  logic turn_restart;
  logic [Lanes-1:0] turned;
  logic turn_pop;

  aln_spray_turn #(
      .Links  (Links),
      .Choices(Choices)
  ) u_turn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .turned_i     (turned),
      .lane_header_i(out_header_q),
      .lane_tag_i   (out_tag_q),
      .pop_i        (turn_pop),
      .dst_mask_i   (dst_mask_q),
      .eligible_i   (eligible),
      .order_i      (link_order),
      .count_o      (turn_count),
      .head_header_o(turn_head_header),
      .head_tag_o   (turn_head_tag),
      .mask_o       (turn_mask),
      .choice_o     (turn_choice),
      .mask_known_o (turn_mask_known),
      .ready_o      (turn_ready),
      .restart_o    (turn_restart),
      .write_o      (turn_write_o)
  );

  assign turn_shift_o = turn_pop;

  // Unreachable drops, one a cycle

  logic [Slots:0] unreachable;
  logic [Slots:0] drop;
  logic [Slots-1:0] slot_drop;
  logic turn_drop;

  always_comb begin
    unreachable[Slots] = turn_mask_known && turn_mask == '0;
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

  assign reserved = (TurnCountWidth + 1)'(turn_count) + (TurnCountWidth + 1)'(out_count) +
      (TurnCountWidth + 1)'(Lanes);
  assign allow_new = reserved <= (TurnCountWidth + 1)'(TurnDepth);
  assign turn_open = turn_ready && turn_mask != '0 &&
      |((turn_choice[0] | turn_choice[1] | turn_choice[2]) & eligible);

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      request[slot] = slot_valid_q[slot] && !unreachable[slot] && allow_new;
      lane_choice[slot] = slot_choice_q[slot];
    end
    if (turn_open) begin
      request[ControlSlot] = 1'b1;
      lane_choice[ControlSlot] = turn_choice;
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
  assign slot_load_o = slot_load;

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

  // Headers and tag beside the cells of the slots
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_load[slot]) begin
        slot_header_q[slot] <= incoming[slot];
      end
    end
    if (slot_load[ControlSlot]) begin
      control_tag_q <= control_head_tag;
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
    out_header_q[0] <= slot_header_q[0];
    out_header_q[1] <= slot_header_q[1];
    out_header_q[ControlSlot] <= turn_open ? turn_head_header : slot_header_q[ControlSlot];
    out_tag_q <= turn_open ? turn_head_tag : control_tag_q;
  end

  assign turn_open_o = turn_open;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      write_valid[lane]    = out_valid_q[lane] && |(out_select_q[lane] & link_up_i);
      turned[lane]         = out_valid_q[lane] && !write_valid[lane];
      write_select[lane]   = write_valid[lane] ? out_select_q[lane] : '0;
      write_bytes[lane]    = bytes_of(out_header_q[lane].len_words);
      write_valid_o[lane]  = write_valid[lane];
      write_select_o[lane] = write_select[lane];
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
    drop_card = turn_head_header.dst_card;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (drop[slot]) begin
        drop_card = slot_header_q[slot].dst_card;
      end
    end
    turned_card  = '0;
    turned_link  = '0;
    turned_found = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (turned[lane] && !turned_found) begin
        turned_found = 1'b1;
        turned_card  = out_header_q[lane].dst_card;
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

`ifndef SYNTHESIS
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
    check_turn_own = link_mask_t'(1) << turn_head_tag.link;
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
        check_slot_mask_q <= spray_mask(incoming[ControlSlot].dst_card, dst_mask_q);
        check_slot_late_q <= 1'b0;
        check_slot_choice_mask_q <= spray_mask(incoming[ControlSlot].dst_card, dst_mask_q);
        check_slot_choice_late_q <= 1'b0;
      end else begin
        if (check_slot_wait < SprayCopyWaitLimit) begin
          check_slot_wait <= check_slot_wait + 1;
        end
        check_slot_mask_q <= spray_mask(slot_header_q[ControlSlot].dst_card, dst_mask_q);
        check_slot_late_q <= check_slot_wait >= SprayCopyWaitLimit;
        check_slot_choice_mask_q <= check_slot_mask_q;
        check_slot_choice_late_q <= check_slot_late_q;
      end
      if (turn_restart) begin
        check_turn_wait <= 0;
      end else if (check_turn_wait < SprayCopyWaitLimit) begin
        check_turn_wait <= check_turn_wait + 1;
      end
      check_turn_mask_q <= spray_mask(turn_head_header.dst_card, dst_mask_q);
      check_turn_late_q <= check_turn_wait >= SprayCopyWaitLimit;
      check_turn_choice_mask_q <= check_turn_mask_q;
      check_turn_choice_late_q <= check_turn_late_q;
      check_own_allowed_q <= check_own_allowed;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  copy_off_own_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_o[ControlSlot] && out_tag_q.valid &&
      write_select_o[ControlSlot][out_tag_q.link] |-> check_own_allowed_q)
  else $error("aln_spray: copied cell written to its own link %0d early", out_tag_q.link);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    write_one_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_o[lane] |-> $onehot(
        write_select_o[lane]
    ))
    else $error("aln_spray: lane %0d writes to other than one link", lane);

    write_only_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_valid_o[lane] |-> (write_select_o[lane] & ~link_up_i) == '0)
    else $error("aln_spray: lane %0d writes to a link that is not up", lane);

    for (genvar other = lane + 1; other < Lanes; other++) begin : g_pair
      writes_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          write_valid_o[lane] && write_valid_o[other] |->
          (write_select_o[lane] & write_select_o[other]) == '0)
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
      32'(turn_count) + 32'(out_count) <= TurnDepth)
  else $error("aln_spray: turn-back queue could overflow");

  turned_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turned_pending_q != {TurnedPendingWidth{1'b1}})
  else $error("aln_spray: turned-back event count saturated");

  copy_tag_names_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rescue_valid_i && rescue_tag_i.valid |-> 32'(rescue_tag_i.link) < Links)
  else $error("aln_spray: copied cell tagged with link %0d", rescue_tag_i.link);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
