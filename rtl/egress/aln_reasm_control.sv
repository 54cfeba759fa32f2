// Reassembly control: packet checks, ring positions and the beat descriptors.
// Released pairs are registered once, with their header checks done ahead of
// the register, and the payload slices hold the data. We place each pair at
// 16-byte steps in the ring of four beats and let the oldest beat leave once
// it is full or closes its packet. A broken packet is dropped whole while none
// of its beats has left, and otherwise closed with tlast and the error flag.
module aln_reasm_control
  import aln_pkg::*;
  import aln_reasm_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] release_valid_i,
    input logic [1:0] release_ecc_i,
    input aln_cell_hdr_t [1:0] header_i,
    output logic load_o,
    output logic append_zero_o,
    output logic [PositionBits-1:0] write_at_o,
    output logic [RingChunks-1:0] written_o,
    output logic fire_o,
    output logic [SlotBits-1:0] read_slot_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic m_axis_tlast_o,
    output aln_egress_user_t m_axis_tuser_o,
    output aln_reasm_events_t events_o,
    output aln_reasm_detail_t detail_o
);

  localparam int unsigned FillBits = $clog2(RingChunks + 1);
  localparam int unsigned ChunkCountBits = $clog2(PairChunks + 1);
  localparam int unsigned BeatByteBits = $clog2(BeatBytes + 1);
  localparam int unsigned PacketBytesBits = 15;

  // A pair is taken only while a new packet could still start on a beat
  // boundary with a whole pair behind it.
  localparam int unsigned ReadyFill = RingChunks - 2 * BeatChunks;

  localparam logic [PacketBytesBits-1:0] MinPacket = PacketBytesBits'(Cfg.min_packet_bytes);
  localparam logic [PacketBytesBits-1:0] MaxPacket = PacketBytesBits'(Cfg.max_packet_bytes);
  localparam logic [7:0] FullPayload = 8'(MaxPayloadBytes);

  typedef logic [FillBits-1:0] fill_t;
  typedef logic [PositionBits-1:0] position_t;

  typedef struct packed {
    aln_class_t tclass;
    aln_port_t  port;
    aln_card_t  src_card;
  } beat_user_t;

  typedef struct packed {
    logic                    last;
    logic                    error;
    logic [BeatByteBits-1:0] bytes;
    beat_user_t              user;
  } beat_meta_t;

  // State
  logic [SlotBits-1:0] read_slot_q;
  fill_t fill_q;
  beat_meta_t [RingBeats-1:0] meta_q;
  logic in_packet_q;
  logic discard_q;
  logic first_left_q;
  fill_t packet_chunks_q;
  logic [PacketBytesBits-1:0] packet_bytes_q;
  beat_user_t user_q;
  logic ready_q;

  logic out_valid_q;
  logic [BeatBytes-1:0] out_keep_q;
  logic out_last_q;
  aln_egress_user_t out_user_q;

  // Header checks ahead of the input register
  // Only the fields that shape the packet are read here
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t header0;
  aln_cell_hdr_t header1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pair_early;
  logic bad_payload0;
  logic bad_payload1;
  logic lane1_fault;
  aln_cell_detail_t [1:0] cell_detail;

  assign header0 = header_i[0];
  assign header1 = header_i[1];
  assign pair_early = release_valid_i[1];

  function automatic logic [ChunkCountBits-1:0] payload_chunks(logic [7:0] payload_bytes);
    return ChunkCountBits'(payload_bytes[7:4]) + ChunkCountBits'(payload_bytes[3:0] != '0);
  endfunction

  function automatic logic payload_bad(logic eop, logic [7:0] payload_bytes);
    return (payload_bytes == '0) || (payload_bytes > FullPayload) ||
        (!eop && payload_bytes != FullPayload);
  endfunction

  assign bad_payload0 = payload_bad(header0.eop, header0.payload_bytes);
  assign bad_payload1 = payload_bad(header1.eop, header1.payload_bytes);
  assign lane1_fault = pair_early && !bad_payload0 && !release_ecc_i[0] &&
      (header1.sop || bad_payload1 || release_ecc_i[1]);
  always_comb begin
    cell_detail = '0;
    cell_detail[0].src_card = header0.src_card;
    cell_detail[0].tclass = header0.tclass;
    cell_detail[0].eop = header0.eop;
    cell_detail[0].sop = header0.sop;
    cell_detail[0].ctx_seq = header0.ctx_seq;
    cell_detail[1].src_card = header1.src_card;
    cell_detail[1].tclass = header1.tclass;
    cell_detail[1].eop = header1.eop;
    cell_detail[1].sop = header1.sop;
    cell_detail[1].ctx_seq = header1.ctx_seq;
  end

  // Input register
  // It cuts the path from the release stage to the packet checks. It takes a
  // pair whenever it is empty or the ring takes its pair, so two cells a cycle
  // still pass.
  logic in_valid_q;
  logic sop_in;
  logic eop_in;
  logic ecc_in;
  logic bad_shape;
  logic [ChunkCountBits-1:0] chunks_in;
  logic [PacketBytesBits-1:0] bytes_in;
  beat_user_t user_in;
  aln_cell_detail_t detail_in;
  logic load;
  logic take;

  assign load = !in_valid_q || ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      sop_in     <= 1'b0;
      eop_in     <= 1'b0;
      ecc_in     <= 1'b0;
      bad_shape  <= 1'b0;
      chunks_in  <= '0;
      bytes_in   <= '0;
      user_in    <= '0;
      detail_in  <= '0;
    end else if (load) begin
      in_valid_q <= release_valid_i[0];
      sop_in <= header0.sop;
      // The pair counts as one unit of the packet, lane 0 first
      eop_in <= pair_early ? header1.eop : header0.eop;
      ecc_in <= release_ecc_i[0] || (pair_early && release_ecc_i[1]);
      bad_shape <= bad_payload0 || (pair_early && (header1.sop || header0.eop || bad_payload1));
      chunks_in <= pair_early ? ChunkCountBits'(CellChunks) + payload_chunks(
          header1.payload_bytes
      ) : payload_chunks(
          header0.payload_bytes
      );
      bytes_in   <= pair_early ? PacketBytesBits'(header0.payload_bytes) +
          PacketBytesBits'(header1.payload_bytes) : PacketBytesBits'(header0.payload_bytes);
      user_in <= '{tclass: header0.tclass, port: header0.dst_port, src_card: header0.src_card};
      detail_in <= cell_detail[lane1_fault];
    end
  end

  assign take = in_valid_q && ready_q;

  logic [PacketBytesBits-1:0] total;
  logic broken_in;

  assign total = sop_in ? bytes_in : packet_bytes_q + bytes_in;

  // Anything that ends the packet early
  assign broken_in = ecc_in || bad_shape || total > MaxPacket || (eop_in && total < MinPacket) ||
      (sop_in && in_packet_q);

  // Output register
  // The first beat of a packet stays in the ring for a cycle when a broken
  // pair of that packet arrives, so the drop decision never depends on tready.
  logic out_free;
  logic hold_first;
  logic fire;
  logic fire_current;

  assign out_free = !out_valid_q || m_axis_tready_i;
  assign hold_first = take && broken_in && in_packet_q && !first_left_q &&
      fill_q == packet_chunks_q;
  assign fire = out_free && fill_q >= fill_t'(BeatChunks) && !hold_first;
  assign fire_current = fire && in_packet_q && fill_q == packet_chunks_q;

  function automatic logic [BeatBytes-1:0] keep_mask(logic [BeatByteBits-1:0] bytes);
    logic [BeatBytes-1:0] mask;
    for (int index = 0; index < BeatBytes; index++) begin
      mask[index] = BeatByteBits'(index) < bytes;
    end
    return mask;
  endfunction

  beat_meta_t head_meta;
  assign head_meta = meta_q[read_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_keep_q  <= '0;
      out_user_q  <= '0;
    end else if (out_free) begin
      out_valid_q <= fire;
      if (fire) begin
        out_last_q <= head_meta.last;
        out_keep_q <= head_meta.last ? keep_mask(head_meta.bytes) : '1;
        out_user_q <= '{
            error: head_meta.error,
            tclass: head_meta.user.tclass,
            port: head_meta.user.port,
            src_card: head_meta.user.src_card
        };
      end
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tkeep_o  = out_keep_q;
  assign m_axis_tlast_o  = out_last_q;
  assign m_axis_tuser_o  = out_user_q;

  // Input step
  // Positions count chunks from the oldest beat in the ring, so they do not
  // move when that beat leaves in the same cycle.
  function automatic fill_t round_up(fill_t fill);
    return (fill + fill_t'(BeatChunks - 1)) & ~fill_t'(BeatChunks - 1);
  endfunction

  function automatic logic [BeatByteBits-1:0] chunk_bytes(fill_t end_chunk);
    logic [BeatChunkBits-1:0] used = BeatChunkBits'(end_chunk - 1'b1);
    return BeatByteBits'({1'b0, used} + 1'b1) << $clog2(WordBytes);
  endfunction

  function automatic logic [BeatByteBits-1:0] last_beat_bytes(logic [7:0] tail);
    return (tail == '0) ? BeatByteBits'(BeatBytes) : BeatByteBits'(tail);
  endfunction

  logic append;
  logic append_zero;
  fill_t append_at;
  logic [ChunkCountBits-1:0] append_chunks;
  logic [1:0] close;
  fill_t [1:0] close_at;
  logic [1:0] close_error;
  logic [1:0][BeatByteBits-1:0] close_bytes;
  fill_t fill_end;
  logic in_packet_d;
  logic discard_d;
  logic first_left_d;
  fill_t packet_chunks_d;
  logic [PacketBytesBits-1:0] packet_bytes_d;
  beat_user_t user_d;
  logic event_malformed;
  logic event_error_end;
  logic event_ecc_drop;

  always_comb begin
    fill_t position;
    logic  left;
    logic  dropped;

    append = 1'b0;
    append_zero = 1'b0;
    append_at = fill_q;
    append_chunks = chunks_in;
    close = '0;
    close_at = '0;
    close_error = '0;
    close_bytes = '0;
    fill_end = fill_q;
    in_packet_d = in_packet_q;
    discard_d = discard_q;
    first_left_d = first_left_q || fire_current;
    packet_chunks_d = packet_chunks_q;
    packet_bytes_d = packet_bytes_q;
    user_d = user_q;
    event_malformed = 1'b0;
    event_error_end = 1'b0;
    event_ecc_drop = 1'b0;
    position = fill_q;
    left = first_left_q && !sop_in;
    dropped = 1'b0;

    if (take) begin
      // Previous packet without its EOP
      if (sop_in && in_packet_q) begin
        event_malformed = 1'b1;
        if (!first_left_q) begin
          position = fill_q - packet_chunks_q;
        end else if (packet_chunks_q[BeatChunkBits-1:0] != '0) begin
          event_error_end = 1'b1;
          close[0] = 1'b1;
          close_at[0] = fill_q;
          close_error[0] = 1'b1;
          close_bytes[0] = chunk_bytes(fill_q);
          position = round_up(fill_q);
        end else begin
          // Every beat of it is complete, so an extra beat carries the error
          // end. The new packet is given up for lack of room.
          event_error_end = 1'b1;
          append = 1'b1;
          append_zero = 1'b1;
          append_at = fill_q;
          append_chunks = ChunkCountBits'(1);
          close[0] = 1'b1;
          close_at[0] = fill_q + 1'b1;
          close_error[0] = 1'b1;
          close_bytes[0] = BeatByteBits'(WordBytes);
          position = fill_q + fill_t'(BeatChunks);
          dropped = 1'b1;
        end
        in_packet_d = 1'b0;
      end

      if (dropped) begin
        discard_d = !eop_in;
        fill_end  = position;
      end else if (!sop_in && !in_packet_q) begin
        // Cells outside a packet
        if (!discard_q) begin
          event_malformed = 1'b1;
        end
        discard_d = !eop_in;
      end else begin
        if (sop_in) begin
          in_packet_d = 1'b1;
          discard_d = 1'b0;
          first_left_d = 1'b0;
          packet_chunks_d = '0;
          user_d = user_in;
        end
        packet_bytes_d = total;

        if (!(ecc_in || bad_shape || total > MaxPacket || (eop_in && total < MinPacket))) begin
          append = 1'b1;
          append_at = position;
          fill_end = position + fill_t'(chunks_in);
          packet_chunks_d = (sop_in ? '0 : packet_chunks_q - (fire_current ? fill_t'(BeatChunks) :
              '0)) + fill_t'(chunks_in);
          if (eop_in) begin
            in_packet_d = 1'b0;
            close[1] = 1'b1;
            close_at[1] = fill_end;
            close_bytes[1] = last_beat_bytes(total[7:0]);
            fill_end = round_up(fill_end);
          end
        end else if (left) begin
          // Some beats have left: keep what came and end the packet here
          event_error_end = 1'b1;
          event_malformed = !ecc_in;
          append = 1'b1;
          append_at = position;
          fill_end = position + fill_t'(chunks_in);
          in_packet_d = 1'b0;
          discard_d = !eop_in;
          close[1] = 1'b1;
          close_at[1] = fill_end;
          close_error[1] = 1'b1;
          close_bytes[1] = chunk_bytes(fill_end);
          fill_end = round_up(fill_end);
        end else begin
          // Nothing has left: drop the packet whole
          if (ecc_in) begin
            event_ecc_drop = 1'b1;
          end else begin
            event_malformed = 1'b1;
          end
          in_packet_d = 1'b0;
          discard_d = !eop_in;
          fill_end = sop_in ? position : fill_q - packet_chunks_q;
        end
      end
    end else if (fire_current) begin
      packet_chunks_d = packet_chunks_q - fill_t'(BeatChunks);
    end
    if (!in_packet_d) begin
      packet_chunks_d = '0;
    end
  end

  // Ring write
  // The slices rotate the pair to the write position, which comes from
  // registers and the incoming cells only.
  position_t write_at;
  logic [RingChunks-1:0] written;

  assign write_at = {read_slot_q, BeatChunkBits'(0)} + append_at[PositionBits-1:0];

  always_comb begin
    logic [RingChunks-1:0] mask;
    mask = '0;
    for (int chunk = 0; chunk < RingChunks; chunk++) begin
      mask[chunk] = chunk < append_chunks;
    end
    written = RingChunks'({mask, mask} >> (RingChunks - 32'(write_at)));
    if (!append) begin
      written = '0;
    end
  end

  assign append_zero_o = append_zero;
  assign write_at_o = write_at;
  assign written_o = written;
  assign fire_o = fire;
  assign read_slot_o = read_slot_q;

  // Beat descriptors
  beat_meta_t [RingBeats-1:0] meta_d;

  function automatic logic [SlotBits-1:0] slot_at(logic [SlotBits-1:0] read_slot, fill_t position);
    return read_slot + SlotBits'(position >> BeatChunkBits);
  endfunction

  always_comb begin
    logic [SlotBits-1:0] close_slot;
    meta_d = meta_q;
    close_slot = '0;
    if (fire) begin
      meta_d[read_slot_q].last  = 1'b0;
      meta_d[read_slot_q].error = 1'b0;
      meta_d[read_slot_q].bytes = '0;
    end
    if (append) begin
      for (int slot = 0; slot < RingBeats; slot++) begin
        if (written[slot*BeatChunks+:BeatChunks] != '0) begin
          meta_d[slot].user = user_d;
        end
      end
    end
    for (int index = 0; index < 2; index++) begin
      if (close[index]) begin
        close_slot = slot_at(read_slot_q, close_at[index] - 1'b1);
        meta_d[close_slot].last = 1'b1;
        meta_d[close_slot].error = close_error[index];
        meta_d[close_slot].bytes = close_bytes[index];
      end
    end
  end

  fill_t fill_d;
  assign fill_d = fill_end - (fire ? fill_t'(BeatChunks) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q     <= '0;
      fill_q          <= '0;
      meta_q          <= '0;
      in_packet_q     <= 1'b0;
      discard_q       <= 1'b0;
      first_left_q    <= 1'b0;
      packet_chunks_q <= '0;
      packet_bytes_q  <= '0;
      user_q          <= '0;
      ready_q         <= 1'b0;
    end else begin
      read_slot_q     <= read_slot_q + SlotBits'(fire);
      fill_q          <= fill_d;
      meta_q          <= meta_d;
      in_packet_q     <= in_packet_d;
      discard_q       <= discard_d;
      first_left_q    <= first_left_d;
      packet_chunks_q <= packet_chunks_d;
      packet_bytes_q  <= packet_bytes_d;
      user_q          <= user_d;
      ready_q         <= fill_d <= fill_t'(ReadyFill);
    end
  end

  assign load_o = load;

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
      detail_o <= '0;
    end else begin
      detail_o <= '{released: detail_in};
      events_o <= '{
          malformed: event_malformed,
          error_end: event_error_end,
          ecc_drop: event_ecc_drop,
          packet_out: m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o
      };
    end
  end

  logic unused_position;
  assign unused_position = append_at[PositionBits];

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  pair_needs_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i[1] |-> release_valid_i[0])
  else $error("aln_reasm: lane 1 valid without lane 0");

  input_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && !take |=> in_valid_q && $stable(
      bytes_in
  ) && $stable(
      sop_in
  ))
  else $error("aln_reasm: registered pair changed before the ring took it");

  fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= fill_t'(RingChunks))
  else $error("aln_reasm: ring overflow, fill %0d", fill_q);

  packet_inside_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_chunks_q <= fill_q)
  else $error("aln_reasm: packet larger than the ring contents");

  keep_from_byte_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> ((m_axis_tkeep_o + 1'b1) & m_axis_tkeep_o) == '0 && m_axis_tkeep_o[0])
  else $error("aln_reasm: tkeep not contiguous from byte 0");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
