// Logic of the reorder unit that sits between its blocks. It decodes the
// context of each merge lane, steers the inserts and the dispatcher's
// operation to their banks, and stamps the buffer tags with the context's
// generation. It also holds the unit's enable and cycle count, keeps the pool
// events of ended generations back, and registers the window reports, events
// and detail words.
module aln_rob_hub
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Initialization and time
    input logic [RowBanks-1:0] window_init_done_i,
    input logic buffer_init_done_i,
    output logic enable_o,
    output rob_wait_t now_o,

    // Inserts and operations toward the banks
    // Only the header of a lane's first word is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input rob_lane_t [1:0] lanes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input aln_session_t [NumCards-1:0] session_i,
    input logic [NumCards-1:0] opened_i,
    input rob_generation_t [NumCards-1:0] generation_i,
    input rob_op_t op_i,
    output rob_insert_t [RowBanks-1:0][1:0] insert_o,
    output rob_op_t [RowBanks-1:0] op_o,
    output aln_session_t [1:0] lane_session_o,
    output aln_ctx_index_t [1:0] lane_ctx_o,

    // Accepts toward the buffer
    input logic [RowBanks-1:0][1:0] accept_i,
    output logic [1:0] lane_accept_o,
    output rob_tag_t [1:0] accept_tag_o,

    // Pool events of the release stage
    input logic [CardIndexBits-1:0] job_card_i,
    input rob_generation_t job_generation_i,
    input aln_pool_release_t engine_release_i,
    input aln_pool_release_t engine_drop_i,
    output aln_pool_release_t pool_release_o,
    output aln_pool_release_t pool_drop_o,

    // Window reports
    input logic [RowBanks-1:0] window_valid_i,
    input rob_entry_t [RowBanks-1:0] window_entry_i,
    input aln_ctx_seq_t [RowBanks-1:0] window_point_i,
    output aln_rob_window_t window_o,

    // Events of the blocks
    input aln_rob_cell_e [RowBanks-1:0][1:0] cell_event_i,
    input rob_entry_t [RowBanks-1:0] cell_entry_i,
    input aln_drop_detail_t [RowBanks-1:0][1:0] cell_detail_i,
    input logic [RowBanks-1:0] timeout_i,
    input logic [RowBanks-1:0] packet_lost_i,
    input logic [RowBanks-1:0] tail_discard_i,
    input rob_entry_t [RowBanks-1:0] restart_entry_i,
    input aln_timeout_detail_t [RowBanks-1:0] timeout_detail_i,
    input aln_ctx_index_t released_ctx_i,
    input logic [1:0] ecc_corrected_i,
    input logic [1:0] ecc_uncorrectable_i,
    input aln_ecc_detail_t [1:0] ecc_detail_i,
    input logic control_dropped_i,
    input aln_control_detail_t control_detail_i,
    input logic session_reset_i,
    output aln_rob_events_t events_o,
    output aln_rob_detail_t detail_o
);

  // Initialization
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= window_init_done_i == '1 && buffer_init_done_i;
    end
  end

  assign enable_o = enable_q;

  // Cycle count for the waits of contexts
  rob_wait_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign now_o = now_q;

  // Inserts at B0
  rob_insert_t [1:0] lane_insert;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      // Only the fields that place the cell are read here
      /* verilator lint_off UNUSEDSIGNAL */
      aln_cell_hdr_t header;
      /* verilator lint_on UNUSEDSIGNAL */
      aln_ctx_index_t ctx;
      logic [CardIndexBits-1:0] card;
      header = aln_cell_hdr_t'(lanes_i[lane].data[0][HeaderBits-1:0]);
      card = header.src_card[CardIndexBits-1:0];
      ctx = ctx_index('{card: header.src_card, tclass: header.tclass});
      lane_ctx_o[lane] = ctx;
      lane_session_o[lane] = header.session;
      lane_insert[lane] = '{
          valid: lanes_i[lane].valid,
          lane: lane[0],
          session_ok:
          32'(
          header.src_card
          ) <
          NumCards
          &&
          opened_i[card]
          &&
          session_i[card]
          ==
          header.session,
          entry: entry_of(ctx),
          seq: header.ctx_seq,
          sop: header.sop,
          eop: header.eop
      };
    end
  end

  // Bank steering
  always_comb begin
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int lane = 0; lane < 2; lane++) begin
        insert_o[bank][lane] = '0;
        if (lanes_i[lane].valid && lanes_i[lane].bank == rob_bank_t'(bank)) begin
          insert_o[bank][lane] = lane_insert[lane];
        end
      end
      op_o[bank] = op_i;
      op_o[bank].valid = op_i.valid && op_i.bank == rob_bank_t'(bank);
    end
  end

  // Buffer tags
  // The tag takes the generation that the context word is stamped with
  aln_ctx_index_t [1:0] b1_ctx_q;

  always_ff @(posedge clk_i) begin
    b1_ctx_q <= lane_ctx_o;
  end

  always_comb begin
    lane_accept_o = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      lane_accept_o |= accept_i[bank];
    end
    for (int lane = 0; lane < 2; lane++) begin
      accept_tag_o[lane] = '{
          ctx: b1_ctx_q[lane],
          generation: generation_i[b1_ctx_q[lane][CtxIndexBits-1:ClassBits]]
      };
    end
  end

  // Pool events
  // A job of an ended generation still delivers its packet, but its bytes
  // must not reach the pool, because the session step released the source's
  // whole share and the new session may already hold grants.
  logic job_current;

  assign job_current = job_generation_i == generation_i[job_card_i];

  always_comb begin
    pool_release_o = engine_release_i;
    pool_drop_o = engine_drop_i;
    pool_release_o.valid = engine_release_i.valid && job_current;
    pool_drop_o.valid = engine_drop_i.valid && job_current;
  end

  // Window reports, one bank at a time
  aln_rob_window_t window_next;

  always_comb begin
    window_next = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      aln_ctx_index_t ctx;
      ctx = ctx_of(rob_bank_t'(bank), window_entry_i[bank]);
      if (window_valid_i[bank]) begin
        window_next = '{
            valid: 1'b1,
            ctx: '{card: aln_card_t'(ctx[CtxIndexBits-1:ClassBits]), tclass: ctx[ClassBits-1:0]},
            receive_point: window_point_i[bank]
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_o <= '0;
    end else begin
      window_o <= window_next;
    end
  end

  // Events and their detail words
  aln_rob_events_t events_d;
  aln_drop_detail_t [1:0] lane_drop_d;
  aln_timeout_detail_t timeout_detail_d;

  always_comb begin
    events_d = '0;
    lane_drop_d = '0;
    timeout_detail_d = '0;
    for (int bank = 0; bank < RowBanks; bank++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (cell_event_i[bank][lane] != RobCellNone) begin
          events_d.lane_event[lane] = cell_event_i[bank][lane];
          events_d.lane_ctx[lane]   = ctx_of(rob_bank_t'(bank), cell_entry_i[bank]);
          lane_drop_d[lane]         = cell_detail_i[bank][lane];
        end
      end
      if (timeout_i[bank] || tail_discard_i[bank]) begin
        events_d.timeout_ctx = ctx_of(rob_bank_t'(bank), restart_entry_i[bank]);
        timeout_detail_d     = timeout_detail_i[bank];
      end
    end
    events_d.timeout = timeout_i != '0;
    events_d.packet_lost = packet_lost_i != '0;
    events_d.tail_discard = tail_discard_i != '0;
    events_d.packet_released = engine_release_i.valid;
    events_d.released_ctx = released_ctx_i;
    events_d.ecc_corrected = ecc_corrected_i;
    events_d.ecc_uncorrectable = ecc_uncorrectable_i;
    events_d.control_dropped = control_dropped_i;
    events_d.session_reset = session_reset_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= events_d;
    end
  end

  // The release stage registers its ECC flags from the read data it holds,
  // and the buffer registers the detail in step with them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detail_o <= '0;
    end else begin
      detail_o <= '{
          lane_drop: lane_drop_d,
          timeout: timeout_detail_d,
          control: control_detail_i,
          ecc: ecc_detail_i
      };
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_owner_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(timeout_i | tail_discard_i))
  else $error("aln_rob: two timeouts or skips in one cycle");

  // The dispatcher picks three cycles ahead and the merge keeps off that bank
  op_meets_no_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |-> !(lanes_i[0].valid && lanes_i[0].bank == op_i.bank) &&
      !(lanes_i[1].valid && lanes_i[1].bank == op_i.bank))
  else $error("aln_rob: an operation and an insert met in one bank");

  one_window_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(window_valid_i))
  else $error("aln_rob: two window reports in one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
