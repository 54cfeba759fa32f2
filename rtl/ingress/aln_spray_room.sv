// Spray link state and room. We register each link's UP, XOFF and full flags
// and keep our own room below the two full limits of its ring, so that no
// write finds its link full although the full flag arrives late.
module aln_spray_room
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    localparam int unsigned Links = Cfg.num_links,
    localparam int unsigned Lanes = Cfg.spray_lanes,
    localparam int unsigned CellBytesWidth = $clog2(CellBytes + 1)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  aln_link_mask_t                                    link_up_i,
    input  aln_tx_status_t [NumLinks-1:0]                     tx_status_i,
    input  logic           [   Lanes-1:0]                     lane_valid_i,
    input  logic           [   Lanes-1:0][         Links-1:0] lane_select_i,
    input  logic           [   Lanes-1:0][CellBytesWidth-1:0] lane_bytes_i,
    input  logic           [   Lanes-1:0]                     write_valid_i,
    input  logic           [   Lanes-1:0][         Links-1:0] write_select_i,
    output logic           [   Links-1:0]                     eligible_o,
    output logic           [   Links-1:0]                     open_o,
    output aln_link_mask_t                                    drained_o
);

  localparam int unsigned QueuedWidth = $bits(tx_status_i[0].queued_bytes);

  typedef logic [Links-1:0] link_mask_t;
  typedef logic [CellBytesWidth-1:0] cell_bytes_t;

  // Link status
  // We check the status one cycle after aln_ltx shows it and write one cycle
  // after that, so up to two of our writes to one link are not in it yet.
  // XOFF and the full of a copy are seen that late. A cell written meanwhile
  // waits in the ring, and a copy waits out such writes before it reads.

  link_mask_t up_q;
  link_mask_t full_q;
  link_mask_t xoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q   <= '0;
      full_q <= '1;
      xoff_q <= '0;
    end else begin
      up_q <= link_up_i;
      for (int link = 0; link < Links; link++) begin
        full_q[link] <= tx_status_i[link].full;
        xoff_q[link] <= tx_status_i[link].xoff;
      end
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

  // Lanes write distinct links, so the bytes of one link come from at most
  // one lane
  always_comb begin
    for (int link = 0; link < Links; link++) begin
      writing[link] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_valid_i[lane] && lane_select_i[lane][link]) begin
          writing[link] |= lane_bytes_i[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q    <= '0;
      held_q      <= '0;
      written_q   <= '0;
      byte_room_q <= '0;
      slot_room_q <= '0;
    end else begin
      for (int link = 0; link < Links; link++) begin
        queued_q[link]  <= tx_status_i[link].queued_bytes;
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

  assign eligible_o = up_q & ~full_q & ~xoff_q & room_left;
  assign open_o     = eligible_o & room_fits;
  assign drained_o  = ~up_q;

`ifndef SYNTHESIS
  link_mask_t unsent_full;
  link_mask_t slots_full;

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      unsent_full[link] = 32'(tx_status_i[link].queued_bytes) >= UnsentLimit;
      slots_full[link]  = 32'(tx_status_i[link].held_cells) >= HeldLimit;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    write_below_unsent_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_valid_i[lane] |-> (write_select_i[lane] & unsent_full) == '0)
    else $error("aln_spray: lane %0d writes to a link holding 256 bytes not yet sent", lane);

    write_below_held_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_valid_i[lane] |-> (write_select_i[lane] & slots_full) == '0)
    else $error("aln_spray: lane %0d writes to a ring with fewer than four free slots", lane);

    write_not_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_valid_i[lane] |-> (write_select_i[lane] & drained_o) == '0)
    else $error("aln_spray: lane %0d writes to a drained link", lane);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
