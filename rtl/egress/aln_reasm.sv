// Packet reassembly from released cells into egress beats.
// Cell payloads are appended at 16-byte steps to an accumulator of four beats,
// and beat 0 of the accumulator leaves as soon as it is full or closes its
// packet, so every packet starts at byte 0 of a beat. We check SOP, EOP and the
// byte count as cells arrive, drop a broken packet whole while none of its
// beats has left, and otherwise close it with tlast and the error flag.
module aln_reasm
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input aln_release_cell_t [1:0] release_i,
    output logic release_ready_o,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [BeatBits-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic m_axis_tlast_o,
    output aln_egress_user_t m_axis_tuser_o,
    output aln_reasm_events_t events_o
);

  localparam int unsigned ChunkBits = WordBits;
  localparam int unsigned BeatChunks = BeatBytes / WordBytes;
  localparam int unsigned CellChunks = MaxPayloadBytes / WordBytes;
  localparam int unsigned PairChunks = 2 * CellChunks;
  localparam int unsigned AccBeats = 4;
  localparam int unsigned AccChunks = AccBeats * BeatChunks;
  localparam int unsigned FillBits = $clog2(AccChunks + 1);
  localparam int unsigned SlotBits = $clog2(AccBeats);
  localparam int unsigned ChunkCountBits = $clog2(PairChunks + 1);
  localparam int unsigned BeatByteBits = $clog2(BeatBytes + 1);
  localparam int unsigned PacketBytesBits = 15;
  localparam int unsigned PayloadOffsetBits = HeaderBytes * 8;

  // A pair is taken only while a new packet could still start on a beat
  // boundary with a whole pair behind it.
  localparam int unsigned ReadyFill = AccChunks - 2 * BeatChunks;

  localparam logic [PacketBytesBits-1:0] MinPacket = PacketBytesBits'(Cfg.min_packet_bytes);
  localparam logic [PacketBytesBits-1:0] MaxPacket = PacketBytesBits'(Cfg.max_packet_bytes);
  localparam logic [7:0] FullPayload = 8'(MaxPayloadBytes);

  typedef logic [FillBits-1:0] fill_t;
  typedef logic [AccChunks-1:0][ChunkBits-1:0] acc_t;
  typedef logic [PairChunks-1:0][ChunkBits-1:0] pair_t;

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

  typedef beat_meta_t [AccBeats-1:0] meta_t;

  // State
  acc_t acc_q;
  fill_t fill_q;
  meta_t meta_q;
  logic in_packet_q;
  logic discard_q;
  logic first_left_q;
  logic [SlotBits-1:0] start_slot_q;
  logic [PacketBytesBits-1:0] packet_bytes_q;
  beat_user_t user_q;
  logic ready_q;

  logic out_valid_q;
  logic [BeatBits-1:0] out_data_q;
  logic [BeatBytes-1:0] out_keep_q;
  logic out_last_q;
  aln_egress_user_t out_user_q;

  acc_t acc_d;
  fill_t fill_d;
  meta_t meta_d;
  logic in_packet_d;
  logic discard_d;
  logic first_left_d;
  logic [SlotBits-1:0] start_slot_d;
  logic [PacketBytesBits-1:0] packet_bytes_d;
  beat_user_t user_d;

  // Cell fields
  // Only the fields that shape the packet are read here
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t header0;
  aln_cell_hdr_t header1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic pair;
  logic sop_in;
  logic eop_in;
  logic ecc_in;
  logic bad_shape;
  logic [ChunkCountBits-1:0] chunks_in;
  logic [PacketBytesBits-1:0] bytes_in;
  pair_t pair_payload;
  beat_user_t user_in;

  logic [CellBits-1:0] flat0;
  logic [CellBits-1:0] flat1;

  assign flat0 = release_i[0].data;
  assign flat1 = release_i[1].data;
  assign header0 = aln_cell_hdr_t'(flat0[HeaderBits-1:0]);
  assign header1 = aln_cell_hdr_t'(flat1[HeaderBits-1:0]);
  assign take = release_i[0].valid && ready_q;
  assign pair = release_i[1].valid;

  function automatic logic [ChunkCountBits-1:0] payload_chunks(logic [7:0] payload_bytes);
    return ChunkCountBits'(payload_bytes[7:4]) + ChunkCountBits'(payload_bytes[3:0] != '0);
  endfunction

  function automatic logic payload_bad(logic eop, logic [7:0] payload_bytes);
    return (payload_bytes == '0) || (payload_bytes > FullPayload) ||
        (!eop && payload_bytes != FullPayload);
  endfunction

  always_comb begin
    for (int chunk = 0; chunk < CellChunks; chunk++) begin
      pair_payload[chunk] = flat0[PayloadOffsetBits+chunk*ChunkBits+:ChunkBits];
      pair_payload[CellChunks+chunk] = flat1[PayloadOffsetBits+chunk*ChunkBits+:ChunkBits];
    end
  end

  // The pair counts as one unit of the packet, lane 0 first
  assign sop_in = header0.sop;
  assign eop_in = pair ? header1.eop : header0.eop;
  assign ecc_in = release_i[0].ecc_error || (pair && release_i[1].ecc_error);
  logic bad_payload0;
  logic bad_payload1;
  logic [ChunkCountBits-1:0] chunks1;

  assign bad_payload0 = payload_bad(header0.eop, header0.payload_bytes);
  assign bad_payload1 = payload_bad(header1.eop, header1.payload_bytes);
  assign bad_shape = bad_payload0 || (pair && (header1.sop || header0.eop || bad_payload1));
  assign chunks1 = payload_chunks(header1.payload_bytes);
  assign chunks_in = pair ? ChunkCountBits'(CellChunks) + chunks1 : payload_chunks(
      header0.payload_bytes
  );
  assign bytes_in = pair ? PacketBytesBits'(header0.payload_bytes) +
      PacketBytesBits'(header1.payload_bytes) : PacketBytesBits'(header0.payload_bytes);
  assign user_in = '{tclass: header0.tclass, port: header0.dst_port, src_card: header0.src_card};

  // Output register
  logic out_free;
  logic beat_ready;
  logic fire;

  assign out_free = !out_valid_q || m_axis_tready_i;
  assign beat_ready = fill_q >= fill_t'(BeatChunks);
  assign fire = out_free && beat_ready;

  function automatic logic [BeatBytes-1:0] keep_mask(logic [BeatByteBits-1:0] bytes);
    logic [BeatBytes-1:0] mask;
    for (int index = 0; index < BeatBytes; index++) begin
      mask[index] = BeatByteBits'(index) < bytes;
    end
    return mask;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_keep_q  <= '0;
      out_user_q  <= '0;
    end else if (out_free) begin
      out_valid_q <= beat_ready;
      if (beat_ready) begin
        out_last_q <= meta_q[0].last;
        out_keep_q <= meta_q[0].last ? keep_mask(meta_q[0].bytes) : '1;
        out_user_q <= '{
            error: meta_q[0].error,
            tclass: meta_q[0].user.tclass,
            port: meta_q[0].user.port,
            src_card: meta_q[0].user.src_card
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      out_data_q <= acc_q[BeatChunks-1:0];
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_data_q;
  assign m_axis_tkeep_o  = out_keep_q;
  assign m_axis_tlast_o  = out_last_q;
  assign m_axis_tuser_o  = out_user_q;

  // Accumulator after this cycle's beat
  acc_t acc_shifted;
  fill_t fill_shifted;
  meta_t meta_shifted;
  logic [SlotBits-1:0] start_slot_shifted;
  logic first_left_shifted;

  always_comb begin
    acc_shifted = acc_q;
    fill_shifted = fill_q;
    meta_shifted = meta_q;
    start_slot_shifted = start_slot_q;
    first_left_shifted = first_left_q;
    if (fire) begin
      acc_shifted  = acc_q >> BeatBits;
      fill_shifted = fill_q - fill_t'(BeatChunks);
      for (int slot = 0; slot < AccBeats - 1; slot++) begin
        meta_shifted[slot] = meta_q[slot+1];
      end
      meta_shifted[AccBeats-1] = '{last: 1'b0, error: 1'b0, bytes: '0, user: user_q};
      if (start_slot_q == '0) begin
        first_left_shifted = first_left_q || in_packet_q;
      end else begin
        start_slot_shifted = start_slot_q - 1'b1;
      end
    end
  end

  function automatic fill_t round_up(fill_t fill);
    return (fill + fill_t'(BeatChunks - 1)) & ~fill_t'(BeatChunks - 1);
  endfunction

  function automatic logic [SlotBits-1:0] slot_of(fill_t chunk);
    return SlotBits'(chunk >> $clog2(BeatChunks));
  endfunction

  // Closes the beat holding the chunk before end as a packet's last beat
  function automatic meta_t close_beat(meta_t meta, fill_t end_chunk, logic error,
                                       logic [BeatByteBits-1:0] bytes);
    meta_t result = meta;
    logic [SlotBits-1:0] slot = slot_of(end_chunk - 1'b1);
    result[slot].last  = 1'b1;
    result[slot].error = error;
    result[slot].bytes = bytes;
    return result;
  endfunction

  function automatic logic [BeatByteBits-1:0] chunk_bytes(fill_t end_chunk);
    logic [$clog2(BeatChunks)-1:0] used = $clog2(BeatChunks)'(end_chunk - 1'b1);
    return BeatByteBits'({1'b0, used} + 1'b1) << $clog2(WordBytes);
  endfunction

  function automatic logic [BeatByteBits-1:0] last_beat_bytes(logic [7:0] tail);
    return (tail == '0) ? BeatByteBits'(BeatBytes) : BeatByteBits'(tail);
  endfunction

  // Input step
  logic append;
  logic append_zero;
  fill_t append_at;
  logic [ChunkCountBits-1:0] append_chunks;
  logic event_malformed;
  logic event_error_end;
  logic event_ecc_drop;

  always_comb begin
    logic [PacketBytesBits-1:0] total;
    logic broken;
    logic left;
    fill_t fill_work;
    fill_t fill_end;

    meta_d = meta_shifted;
    fill_d = fill_shifted;
    in_packet_d = in_packet_q;
    discard_d = discard_q;
    first_left_d = first_left_shifted;
    start_slot_d = start_slot_shifted;
    packet_bytes_d = packet_bytes_q;
    user_d = user_q;
    append = 1'b0;
    append_zero = 1'b0;
    append_at = fill_shifted;
    append_chunks = chunks_in;
    event_malformed = 1'b0;
    event_error_end = 1'b0;
    event_ecc_drop = 1'b0;
    total = '0;
    broken = 1'b0;
    left = first_left_shifted;
    fill_work = fill_shifted;
    fill_end = '0;

    if (take) begin
      // Previous packet without its EOP
      if (sop_in && in_packet_q) begin
        event_malformed = 1'b1;
        in_packet_d = 1'b0;
        if (!left) begin
          fill_work = fill_t'(start_slot_shifted) << $clog2(BeatChunks);
        end else if (fill_work > (fill_t'(start_slot_shifted) << $clog2(BeatChunks))) begin
          event_error_end = 1'b1;
          meta_d = close_beat(meta_d, fill_work, 1'b1, chunk_bytes(fill_work));
          fill_work = round_up(fill_work);
        end else begin
          // Every beat of it has left, so an extra beat carries the error end.
          // The new packet is given up for lack of room.
          event_error_end = 1'b1;
          append = 1'b1;
          append_zero = 1'b1;
          append_at = fill_work;
          append_chunks = ChunkCountBits'(1);
          fill_work = fill_work + fill_t'(BeatChunks);
          meta_d = close_beat(meta_d, fill_work, 1'b1, BeatByteBits'(WordBytes));
          broken = 1'b1;
          discard_d = !eop_in;
        end
      end

      if (broken) begin
        fill_d = fill_work;
      end else if (!sop_in && !in_packet_q) begin
        // Cells outside a packet
        if (!discard_q) begin
          event_malformed = 1'b1;
        end
        discard_d = !eop_in;
        fill_d = fill_work;
      end else begin
        if (sop_in) begin
          in_packet_d = 1'b1;
          discard_d = 1'b0;
          left = 1'b0;
          first_left_d = 1'b0;
          start_slot_d = slot_of(fill_work);
          user_d = user_in;
          for (int slot = 0; slot < AccBeats; slot++) begin
            if (SlotBits'(slot) >= slot_of(fill_work)) begin
              meta_d[slot].user = user_in;
            end
          end
          total = bytes_in;
        end else begin
          total = packet_bytes_q + bytes_in;
        end
        packet_bytes_d = total;
        fill_end = fill_work + fill_t'(chunks_in);

        if (!ecc_in && !bad_shape && total <= MaxPacket && !(eop_in && total < MinPacket)) begin
          append = 1'b1;
          append_at = fill_work;
          fill_d = fill_end;
          if (eop_in) begin
            in_packet_d = 1'b0;
            meta_d = close_beat(meta_d, fill_end, 1'b0, last_beat_bytes(total[7:0]));
            fill_d = round_up(fill_end);
          end
        end else if (left) begin
          // Some beats have left: keep what came and end the packet here
          event_error_end = 1'b1;
          event_malformed = !ecc_in;
          append = 1'b1;
          append_at = fill_work;
          in_packet_d = 1'b0;
          discard_d = !eop_in;
          meta_d = close_beat(meta_d, fill_end, 1'b1, chunk_bytes(fill_end));
          fill_d = round_up(fill_end);
        end else begin
          // Nothing has left: drop the packet whole
          if (ecc_in) begin
            event_ecc_drop = 1'b1;
          end else begin
            event_malformed = 1'b1;
          end
          in_packet_d = 1'b0;
          discard_d = !eop_in;
          fill_d = fill_t'(start_slot_d) << $clog2(BeatChunks);
        end
      end
    end
  end

  // Realigner
  always_comb begin
    acc_t block;
    logic [AccChunks-1:0] written;
    block   = '0;
    written = '0;
    if (!append_zero) begin
      block[PairChunks-1:0] = pair_payload;
    end
    for (int chunk = 0; chunk < AccChunks; chunk++) begin
      written[chunk] = chunk < append_chunks;
    end
    block   = block << (ChunkBits * append_at);
    written = written << append_at;
    acc_d   = acc_shifted;
    if (append) begin
      for (int chunk = 0; chunk < AccChunks; chunk++) begin
        if (written[chunk]) begin
          acc_d[chunk] = block[chunk];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q         <= '0;
      meta_q         <= '0;
      in_packet_q    <= 1'b0;
      discard_q      <= 1'b0;
      first_left_q   <= 1'b0;
      start_slot_q   <= '0;
      packet_bytes_q <= '0;
      user_q         <= '0;
      ready_q        <= 1'b0;
    end else begin
      fill_q         <= fill_d;
      meta_q         <= meta_d;
      in_packet_q    <= in_packet_d;
      discard_q      <= discard_d;
      first_left_q   <= first_left_d;
      start_slot_q   <= start_slot_d;
      packet_bytes_q <= packet_bytes_d;
      user_q         <= user_d;
      ready_q        <= fill_d <= fill_t'(ReadyFill);
    end
  end

  assign release_ready_o = ready_q;

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '{
          malformed: event_malformed,
          error_end: event_error_end,
          ecc_drop: event_ecc_drop,
          packet_out: m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o
      };
    end
  end

  logic unused_regs;
  assign unused_regs = ^regs_i;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  pair_needs_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i[1].valid |-> release_i[0].valid)
  else $error("aln_reasm: lane 1 valid without lane 0");

  fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= fill_t'(AccChunks))
  else $error("aln_reasm: accumulator overflow, fill %0d", fill_q);

  beat_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tlast_o
  ) && $stable(
      m_axis_tkeep_o
  ))
  else $error("aln_reasm: beat changed before it was taken");

  keep_from_byte_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o |-> ((m_axis_tkeep_o + 1'b1) & m_axis_tkeep_o) == '0 && m_axis_tkeep_o[0])
  else $error("aln_reasm: tkeep not contiguous from byte 0");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
