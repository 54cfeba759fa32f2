// Control of the segmenter. It runs the input buffer and stage A handshakes,
// counts the residue lanes and the bytes and cells of each packet, and builds
// both cell headers, while the data slices follow its pops, advances and
// residue count. Context sequences sit in a RAM read at a packet's first beat
// and written back at its last beat. A packet of a command issued before a
// session adoption is discarded whole: it makes no cells and uses no
// sequence, but it is still reported so that its command retires.
module aln_seg_control
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    localparam int unsigned CellLanes = MaxPayloadBytes / WordBytes,
    localparam int unsigned LaneCountWidth = $clog2(CellLanes)
) (
    input logic clk_i,
    input logic rst_ni,
    input aln_card_t card_id_i,
    input logic s_axis_tvalid_i,
    output logic s_axis_tready_o,
    input logic [BeatBytes-1:0] s_axis_tkeep_i,
    input logic s_axis_tlast_i,
    input aln_ingress_user_t s_axis_tuser_i,
    input logic restart_valid_i,
    input aln_seg_restart_t restart_i,
    output aln_voq_id_t old_voq_o,
    input logic old_i,
    output logic beat_valid_o,
    output logic pop_o,
    output logic advance_o,
    output logic [LaneCountWidth-1:0] residue_count_o,
    output logic [1:0] cell_valid_o,
    output aln_cell_hdr_t [1:0] cell_header_o,
    input logic cells_ready_i,
    output logic report_valid_o,
    output aln_seg_report_t report_o,
    output logic init_done_o,
    output aln_seg_events_t events_o
);

  localparam int unsigned Cards = Cfg.num_cards;
  localparam int unsigned Classes = Cfg.num_classes;
  localparam int unsigned Contexts = Cards * Classes;
  localparam int unsigned CardIndexWidth = (Cards > 1) ? $clog2(Cards) : 1;
  localparam int unsigned ContextIndexWidth = (Contexts > 1) ? $clog2(Contexts) : 1;
  localparam int unsigned ResidueLanes = CellLanes - 1;
  localparam int unsigned BeatByteCountWidth = $clog2(BeatBytes + 1);
  localparam int unsigned RemainWidth = $clog2(ResidueLanes * WordBytes + BeatBytes + 1);
  localparam int unsigned CellCountWidth = $bits(report_o.cells);

  localparam logic [LaneCountWidth-1:0] LastResidue = LaneCountWidth'(ResidueLanes);
  localparam logic [7:0] FullPayload = 8'(MaxPayloadBytes);

  typedef logic [ContextIndexWidth-1:0] context_index_t;

  typedef struct packed {
    aln_ingress_user_t    user;
    logic                 last;
    logic [BeatBytes-1:0] keep;
  } beat_t;

  function automatic context_index_t context_of(logic [CardIndexWidth-1:0] card,
                                                aln_class_t tclass);
    return {card, tclass};
  endfunction

  // Reset and init

  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Input buffer
  // Each data slice holds a buffer of its own bits with the same pushes and
  // pops, so both stay in step.

  beat_t in_beat;
  beat_t head_beat;
  logic fifo_in_ready;
  logic head_valid;
  logic pop;
  logic [1:0] fifo_count;

  assign in_beat = '{user: s_axis_tuser_i, last: s_axis_tlast_i, keep: s_axis_tkeep_i};

  assign s_axis_tready_o = fifo_in_ready && init_done_q;
  assign beat_valid_o = s_axis_tvalid_i && init_done_q;
  assign pop_o = pop;

  aln_fifo #(
      .data_t(beat_t),
      .Depth (2)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_valid_o),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (in_beat),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head_beat),
      .count_o    (fifo_count)
  );

  // Stage A handshake

  logic  a_valid_q;
  logic  a_first_q;
  beat_t a_beat_q;
  logic  head_first_q;
  logic  out_valid_q;
  logic  out_free;
  logic  advance;

  logic  out_discard_q;

  assign out_free  = !out_valid_q || cells_ready_i || out_discard_q;
  assign advance   = a_valid_q && out_free;
  assign pop       = head_valid && (!a_valid_q || out_free);

  assign advance_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q    <= 1'b0;
      a_first_q    <= 1'b0;
      head_first_q <= 1'b1;
    end else begin
      if (pop) begin
        a_valid_q    <= 1'b1;
        a_first_q    <= head_first_q;
        head_first_q <= head_beat.last;
      end else if (advance) begin
        a_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      a_beat_q <= head_beat;
    end
  end

  // Sequence RAM
  // A context's counter is read when its packet's first beat enters stage A
  // and written back when the last beat leaves it.

  aln_ctx_seq_t seq_read;
  logic seq_write;
  context_index_t seq_write_context;
  aln_ctx_seq_t seq_write_value;

  aln_ram_1r1w #(
      .Depth (Contexts),
      .data_t(aln_ctx_seq_t)
  ) u_seq_ram (
      .clk_i(clk_i),
      .wr_en_i(seq_write),
      .wr_addr_i(seq_write_context),
      .wr_data_i(seq_write_value),
      .rd_en_i(pop && head_first_q),
      .rd_addr_i(context_of(
          head_beat.user.voq.card[CardIndexWidth-1:0], head_beat.user.voq.tclass
      )),
      .rd_data_o(seq_read)
  );

  // Restarts and sessions
  // Stale bits reset to ones stand in for an init sweep of the RAM. A restart
  // sets the eight bits of its card at once. The packet in progress keeps the
  // session and sequence it started with, so the restart lands on the next
  // packet boundary of that card without any waiting.

  aln_session_t [Cards-1:0] session_q;
  logic [Contexts-1:0] stale_q;
  aln_voq_id_t packet_voq_q;
  logic restart_in_range;
  logic [CardIndexWidth-1:0] restart_card;

  assign restart_in_range = 32'(restart_i.card) < Cards;
  assign restart_card = restart_i.card[CardIndexWidth-1:0];

  // Stage A context

  context_index_t a_context;
  logic [CardIndexWidth-1:0] a_card;
  logic [LaneCountWidth-1:0] residue_count_q;

  assign a_context = context_of(a_card, a_beat_q.user.voq.tclass);
  assign a_card = a_beat_q.user.voq.card[CardIndexWidth-1:0];
  assign residue_count_o = residue_count_q;

  // Stage A byte counts

  logic [BeatBytes-1:0] keep_hole;
  logic keep_has_hole;
  logic [$clog2(BeatBytes)-1:0] keep_first_hole;
  logic [BeatBytes-1:0] keep_hole_onehot;
  logic [BeatByteCountWidth-1:0] beat_bytes;
  logic [RemainWidth-1:0] remain_bytes;
  logic two_cells;
  logic first_eop;
  logic [7:0] first_payload;
  logic [7:0] second_payload;

  assign keep_hole = ~a_beat_q.keep;

  aln_ffs #(
      .Width(BeatBytes)
  ) u_keep_ffs (
      .vec_i   (keep_hole),
      .valid_o (keep_has_hole),
      .index_o (keep_first_hole),
      .onehot_o(keep_hole_onehot)
  );

  assign beat_bytes = keep_has_hole ? BeatByteCountWidth'(keep_first_hole) :
      BeatByteCountWidth'(BeatBytes);
  assign remain_bytes = RemainWidth'({residue_count_q, 4'b0000}) + RemainWidth'(beat_bytes);

  assign two_cells = a_beat_q.last ? (remain_bytes > RemainWidth'(MaxPayloadBytes)) :
      (residue_count_q == LastResidue);
  assign first_eop = a_beat_q.last && !two_cells;
  assign first_payload = first_eop ? remain_bytes[7:0] : FullPayload;
  assign second_payload = a_beat_q.last ? 8'(remain_bytes - RemainWidth'(MaxPayloadBytes)) :
      FullPayload;

  // Stage A sequence and session

  aln_ctx_seq_t seq_q;
  logic write_back_valid_q;
  context_index_t write_back_context_q;
  aln_ctx_seq_t write_back_value_q;
  aln_session_t packet_session_q;
  aln_ctx_seq_t first_seq;
  aln_ctx_seq_t seq_next;
  aln_session_t a_session;
  logic a_stale;

  assign a_stale = stale_q[a_context];

  // Packets of old commands
  // The VOQ unit answers for the beat in stage A, so the answer and the
  // session choice below see the same restart.
  logic packet_discard_q;
  logic a_discard;

  assign old_voq_o = a_beat_q.user.voq;
  assign a_discard = a_first_q ? old_i : packet_discard_q;

  always_comb begin
    if (!a_first_q) begin
      first_seq = seq_q;
    end else if (a_stale) begin
      first_seq = '0;
    end else if (write_back_valid_q && write_back_context_q == a_context) begin
      first_seq = write_back_value_q;
    end else begin
      first_seq = seq_read;
    end
  end

  assign seq_next = first_seq + (two_cells ? aln_ctx_seq_t'(2) : aln_ctx_seq_t'(1));

  always_comb begin
    if (!a_first_q) begin
      a_session = packet_session_q;
    end else begin
      a_session = session_q[a_card];
    end
  end

  assign seq_write = advance && a_beat_q.last && !a_discard;
  assign seq_write_context = a_context;
  assign seq_write_value = seq_next;

  // Stage A packet totals

  aln_pkt_len_t packet_bytes_q;
  logic [CellCountWidth-1:0] packet_cells_q;
  aln_pkt_len_t packet_bytes;
  logic [CellCountWidth-1:0] packet_cells;

  assign packet_bytes = (a_first_q ? '0 : packet_bytes_q) + aln_pkt_len_t'(beat_bytes);
  assign packet_cells = (a_first_q ? '0 : packet_cells_q) +
      (two_cells ? CellCountWidth'(2) : CellCountWidth'(1));

  // Cell headers

  aln_cell_hdr_t first_header;
  aln_cell_hdr_t second_header;

  always_comb begin
    first_header                = '0;
    first_header.unit           = UnitData;
    first_header.len_words      = cell_words(first_payload);
    first_header.session        = a_session;
    first_header.src_card       = card_id_i;
    first_header.sop            = a_first_q;
    first_header.eop            = first_eop;
    first_header.dst_card       = a_beat_q.user.voq.card;
    first_header.dst_port       = a_beat_q.user.voq.port;
    first_header.tclass         = a_beat_q.user.voq.tclass;
    first_header.ctx_seq        = first_seq;
    first_header.payload_bytes  = first_payload;

    second_header               = first_header;
    second_header.len_words     = cell_words(second_payload);
    second_header.sop           = 1'b0;
    second_header.eop           = a_beat_q.last;
    second_header.ctx_seq       = first_seq + aln_ctx_seq_t'(1);
    second_header.payload_bytes = second_payload;
  end

  // Stage A state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residue_count_q      <= '0;
      seq_q                <= '0;
      packet_session_q     <= '0;
      packet_bytes_q       <= '0;
      packet_cells_q       <= '0;
      packet_voq_q         <= '0;
      packet_discard_q     <= 1'b0;
      write_back_valid_q   <= 1'b0;
      write_back_context_q <= '0;
      write_back_value_q   <= '0;
    end else if (advance) begin
      seq_q            <= seq_next;
      packet_session_q <= a_session;
      packet_bytes_q   <= packet_bytes;
      packet_cells_q   <= packet_cells;
      packet_voq_q     <= a_beat_q.user.voq;
      packet_discard_q <= a_discard;
      if (a_beat_q.last || residue_count_q == LastResidue) begin
        residue_count_q <= '0;
      end else begin
        residue_count_q <= residue_count_q + 1'b1;
      end
      if (a_beat_q.last && !a_discard) begin
        write_back_valid_q   <= 1'b1;
        write_back_context_q <= a_context;
        write_back_value_q   <= seq_next;
      end
    end
  end

  // Restart and stale state
  // A restart in the cycle a first beat leaves stage A must win over that
  // packet clearing its stale bit, because the packet still used the old state.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= '0;
      stale_q   <= '1;
    end else begin
      if (advance && a_first_q && !a_discard) begin
        stale_q[a_context] <= 1'b0;
      end
      if (restart_valid_i && restart_in_range) begin
        session_q[restart_card] <= restart_i.session;
        for (int class_index = 0; class_index < Classes; class_index++) begin
          stale_q[{restart_card, ClassBits'(class_index)}] <= 1'b1;
        end
      end
    end
  end

  // Output stage

  logic second_valid_q;
  aln_cell_hdr_t [1:0] header_q;
  logic out_eop_q;
  aln_seg_report_t out_report_q;
  logic report_valid_q;
  aln_seg_report_t report_q;
  logic out_fire;

  assign out_fire = out_valid_q && (cells_ready_i || out_discard_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q    <= 1'b0;
      out_discard_q  <= 1'b0;
      second_valid_q <= 1'b0;
      out_eop_q      <= 1'b0;
      report_valid_q <= 1'b0;
      report_q       <= '0;
    end else begin
      if (advance) begin
        out_valid_q    <= 1'b1;
        out_discard_q  <= a_discard;
        second_valid_q <= two_cells && !a_discard;
        out_eop_q      <= a_beat_q.last;
      end else if (out_fire) begin
        out_valid_q    <= 1'b0;
        out_discard_q  <= 1'b0;
        second_valid_q <= 1'b0;
        out_eop_q      <= 1'b0;
      end
      report_valid_q <= out_fire && out_eop_q;
      if (out_fire && out_eop_q) begin
        report_q <= out_report_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      header_q[0]            <= first_header;
      header_q[1]            <= second_header;
      out_report_q.voq       <= a_beat_q.user.voq;
      out_report_q.bytes     <= packet_bytes;
      out_report_q.cells     <= a_discard ? '0 : packet_cells;
      out_report_q.session   <= a_session;
      out_report_q.discarded <= a_discard;
    end
  end

  assign cell_valid_o = {second_valid_q, out_valid_q && !out_discard_q};
  assign cell_header_o = header_q;
  assign report_valid_o = report_valid_q;
  assign report_o = report_q;

  // Events
  assign events_o = '{
          packet_segmented: report_valid_q && !report_q.discarded,
          packet_discarded: report_valid_q && report_q.discarded
      };

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{fifo_count, keep_hole_onehot};

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  keep_full_before_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && s_axis_tready_o && !s_axis_tlast_i |-> &s_axis_tkeep_i)
  else $error("aln_seg: partial tkeep on a beat that is not the last");

  keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && s_axis_tready_o |->
      s_axis_tkeep_i[0] && ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0))
  else $error("aln_seg: tkeep not contiguous from byte 0");

  user_constant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && !a_first_q |-> a_beat_q.user.voq == packet_voq_q)
  else $error("aln_seg: tuser changed inside a packet");

  second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_valid_o[1] |-> cell_valid_o[0])
  else $error("aln_seg: second cell without the first");

  no_ready_in_reset :
  assert property (@(posedge clk_i) !init_done_q |-> !s_axis_tready_o)
  else $error("aln_seg: tready before init done");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
