// Pool-byte audit. Sources report per context a packet start s and the
// payload bytes they sent before it, and reorder reports the bytes it has
// released to the pool. When a settled answer of reorder brings E to exactly
// s, the bytes sent before s that never reached the pool (sent less seen
// less what we released before) are released once here. A start that E has
// not reached two reorder timeouts after it was first reported is released
// the same way once nothing of the context waits in reorder. Reports and seen answers share one
// read-modify-write pipeline over a table of 512 contexts, and every row and
// operation carries the generation of its source, so nothing read before a
// session step is written after it.
module aln_csched_audit
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the window size is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic report_valid_i,
    input source_t report_source_i,
    // The reserved bits of a report are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_context_report_t report_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input aln_rob_seen_t seen_i,
    input source_event_t clear_i,
    output aln_seen_query_t query_o,
    output aln_pool_release_t release_o
);

  localparam int unsigned Contexts = Sources * NumClasses;
  localparam int unsigned ContextBits = SourceBits + ClassBits;
  localparam int unsigned CountBits = ByteCountBits;
  localparam int unsigned ReportQueue = 4;
  localparam int unsigned AnswerQueue = 8;

  // Report age in steps of 256 cycles
  localparam int unsigned AgeShift = 8;
  localparam int unsigned AgeBits = 16;

  // Window answers of a source are ignored this long after its session
  // step, the same guard as the window reports. An answer to a query brings
  // back the generation it was asked in, so it needs no guard.
  localparam int unsigned GuardCycles = 63;
  localparam int unsigned GuardBits = $clog2(GuardCycles + 1);

  // Generation of a source, moved by every session step
  localparam int unsigned TagBits = AuditTagBits;

  typedef logic [ContextBits-1:0] context_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [AgeBits-1:0] age_t;
  typedef logic [TagBits-1:0] tag_t;

  // One row per context. The row of a context whose source changed session
  // reads as zero, with no report.
  typedef struct packed {
    tag_t         tag;
    logic         report;
    aln_ctx_seq_t start;
    age_t         since;
    count_t       sent;
    count_t       released;
  } row_t;

  // E with the seen bytes and settled flag of the answer that moved it
  typedef struct packed {
    logic         settled;
    count_t       seen;
    aln_ctx_seq_t point;
  } point_row_t;

  typedef struct packed {
    logic         valid;
    logic         is_report;
    logic         answer;
    logic         quiet;
    logic         settled;
    tag_t         tag;
    context_t     ctx;
    aln_ctx_seq_t point;
    count_t       bytes;
  } op_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic source_t source_of(context_t ctx);
    return ctx[ContextBits-1:ClassBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Largest release, W full cells
  count_t limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      limit_q <= (count_t'(regs_i.window_cells) << 8) - (count_t'(regs_i.window_cells) << 4);
    end
  end

  // Report age
  // A start is old once two reorder timeouts have passed since it was first
  // reported. One timeout covers a cell's age limit, one rescue and the
  // merge wait, and a late cell accepted after the release would release
  // its bytes again, so we wait for a second one. The steps add two, so the
  // coarse clock never makes a report old early, and a report older than
  // the clock's wrap only reads younger.
  logic [AgeShift+AgeBits-1:0] clock_q;
  age_t age_limit_q;
  age_t now;
  logic [24:0] age_wait;

  assign now = clock_q[AgeShift+:AgeBits];
  assign age_wait = {regs_i.reorder_timeout, 1'b0} >> AgeShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
      age_limit_q <= '0;
    end else begin
      clock_q <= clock_q + 1'b1;
      age_limit_q <= (age_wait >= 25'((1 << AgeBits) - 3)) ? '1 : age_t'(age_wait) + age_t'(2);
    end
  end

  // Session guard
  logic [Sources-1:0][GuardBits-1:0] guard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (clear_i.valid && clear_i.source == source_t'(source)) begin
          guard_q[source] <= GuardBits'(GuardCycles);
        end else if (guard_q[source] != '0) begin
          guard_q[source] <= guard_q[source] - 1'b1;
        end
      end
    end
  end

  // Source generations
  tag_t [Sources-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (clear_i.valid) begin
      tag_q[clear_i.source] <= tag_q[clear_i.source] + 1'b1;
    end
  end

  // Answers
  // An answer to a query must still be of the generation it was asked in,
  // and a window answer must not fall into the guard after a session step.
  op_t  seen_in;
  op_t  seen_q;
  logic seen_keep;

  assign seen_in = '{
          valid: 1'b1,
          is_report: 1'b0,
          answer: seen_i.answer,
          quiet: seen_i.quiet,
          settled: seen_i.settled,
          tag: seen_i.answer ? seen_i.tag : tag_q[source_t'(seen_i.ctx.card)],
          ctx: {source_t'(seen_i.ctx.card), seen_i.ctx.tclass},
          point: seen_i.receive_point,
          bytes: seen_i.seen_bytes
      };

  assign seen_keep = seen_i.valid && 32'(seen_i.ctx.card) < Sources &&
      (seen_i.answer ? seen_i.tag == tag_q[source_t'(seen_i.ctx.card)] :
                       guard_q[source_t'(seen_i.ctx.card)] == '0) &&
      !(clear_i.valid && clear_i.source == source_t'(seen_i.ctx.card));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_in;
      seen_q.valid <= seen_keep;
    end
  end

  logic seen_now;
  assign seen_now = seen_q.valid && seen_q.tag == tag_q[source_of(
      seen_q.ctx
  )] && !(clear_i.valid && clear_i.source == source_of(
      seen_q.ctx
  ));

  // E of every context
  // Every answer to a job writes its E, seen and settled flag here at once,
  // without a read, so most answers never need the table, and a report that
  // finds s = E settled decides from this row without a query. A context's
  // E reads as 0 until its first answer of the generation.
  logic point_write;
  point_row_t point_in;
  point_row_t point_read;
  logic [Contexts-1:0] point_valid_q;
  op_t pick;

  assign point_write = seen_now && !seen_q.answer;
  assign point_in = '{settled: seen_q.settled, seen: seen_q.bytes, point: seen_q.point};

  aln_ram_1r1w #(
      .Depth (Contexts),
      .data_t(point_row_t)
  ) u_points (
      .clk_i    (clk_i),
      .wr_en_i  (point_write),
      .wr_addr_i(seen_q.ctx),
      .wr_data_i(point_in),
      .rd_en_i  (pick.valid),
      .rd_addr_i(pick.ctx),
      .rd_data_o(point_read)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= '0;
    end else begin
      if (point_write) point_valid_q[seen_q.ctx] <= 1'b1;
      if (clear_i.valid) point_valid_q[clear_i.source*NumClasses+:NumClasses] <= '0;
    end
  end

  // Stored starts
  // A flop per context says that a report is stored, and its start sits in
  // a RAM written with the row. Only an answer that can decide goes on to
  // the table: one to a query, or one whose E is at or past the stored
  // start. A report still in the pipeline takes the E of this answer at
  // S1, or an answer of its S2 cycle finds it stored a cycle later, so the
  // filter need not look into the pipeline.
  logic write_valid;
  context_t write_ctx;
  row_t write_row;
  logic [Contexts-1:0] stored_q;
  aln_ctx_seq_t stored_start;
  op_t decide_q;
  logic decide_now;
  aln_ctx_seq_t decide_start;
  aln_ctx_seq_t decide_past;
  logic decide_needed;
  logic last_valid_q;
  context_t last_ctx_q;
  row_t last_row_q;

  aln_ram_1r1w #(
      .Depth (Contexts),
      .data_t(aln_ctx_seq_t)
  ) u_starts (
      .clk_i    (clk_i),
      .wr_en_i  (write_valid),
      .wr_addr_i(write_ctx),
      .wr_data_i(write_row.start),
      .rd_en_i  (seen_q.valid),
      .rd_addr_i(seen_q.ctx),
      .rd_data_o(stored_start)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      decide_q <= '0;
    end else begin
      if (write_valid) stored_q[write_ctx] <= write_row.report;
      if (clear_i.valid) stored_q[clear_i.source*NumClasses+:NumClasses] <= '0;
      decide_q <= seen_q;
      decide_q.valid <= seen_now;
    end
  end

  assign decide_start = (last_valid_q && last_ctx_q == decide_q.ctx) ? last_row_q.start :
      stored_start;
  assign decide_past = decide_q.point - decide_start;
  assign decide_now = decide_q.valid && decide_q.tag == tag_q[source_of(decide_q.ctx)];
  assign decide_needed = decide_q.answer || (stored_q[decide_q.ctx] && !decide_past[CtxSeqBits-1]);

  // Queues
  // Reports and deciding answers each wait in a short queue, and one that
  // finds its queue full is dropped, since the next report or move of E
  // of the context carries the same kind of news. Answers go first, and a
  // waiting report gets every second pick. A session step empties the
  // report queue. Answers carry their generation, so those of the stepped
  // source die in the pipeline and the others wait on.
  op_t  report_in;
  op_t  report_head;
  logic report_waiting;
  logic report_take;
  logic report_room;
  op_t  answer_head;
  logic answer_waiting;
  logic answer_take;
  logic answer_room;
  logic report_turn_q;

  assign report_in = '{
          valid: 1'b1,
          is_report: 1'b1,
          answer: 1'b0,
          quiet: 1'b0,
          settled: 1'b0,
          tag: tag_q[report_source_i],
          ctx: {report_source_i, report_i.tclass},
          point: report_i.ctx_seq,
          bytes: count_t'(report_i.bytes)
      };

  aln_fifo #(
      .data_t(op_t),
      .Depth (ReportQueue)
  ) u_reports (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i.valid),
      .in_valid_i (report_valid_i && report_i.valid),
      .in_ready_o (report_room),
      .in_data_i  (report_in),
      .out_valid_o(report_waiting),
      .out_ready_i(report_take),
      .out_data_o (report_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aln_fifo #(
      .data_t(op_t),
      .Depth (AnswerQueue)
  ) u_answers (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (decide_now && decide_needed),
      .in_ready_o (answer_room),
      .in_data_i  (decide_q),
      .out_valid_o(answer_waiting),
      .out_ready_i(answer_take),
      .out_data_o (answer_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // S0: pick and read
  row_t read_row;

  assign answer_take = answer_waiting && !clear_i.valid && !(report_waiting && report_turn_q);
  assign report_take = report_waiting && !clear_i.valid && !answer_take;
  assign pick = answer_take ? answer_head : (report_take ? report_head : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_turn_q <= 1'b0;
    end else begin
      report_turn_q <= answer_take && report_waiting;
    end
  end

  aln_ram_1r1w #(
      .Depth (Contexts),
      .data_t(row_t)
  ) u_rows (
      .clk_i    (clk_i),
      .wr_en_i  (write_valid),
      .wr_addr_i(write_ctx),
      .wr_data_i(write_row),
      .rd_en_i  (pick.valid),
      .rd_addr_i(pick.ctx),
      .rd_data_o(read_row)
  );

  // Row valid bits
  logic [Contexts-1:0] row_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else begin
      if (write_valid) row_valid_q[write_ctx] <= 1'b1;
      if (clear_i.valid) row_valid_q[clear_i.source*NumClasses+:NumClasses] <= '0;
    end
  end

  // S1: forward and sum
  // The row comes from the RAM, from the write of the op one ahead (S2), or
  // from the write before that, which the RAM read missed. A row of another
  // generation reads as empty, and the tag compares sit beside the context
  // compares to keep them off the subtract path.
  op_t  s1_q;
  op_t  s2_q;
  row_t s2_row_q;
  row_t s2_write;
  row_t s1_row;
  logic s1_kill;
  logic s2_kill;
  logic s1_point_valid_q;

  assign s1_kill = clear_i.valid && clear_i.source == source_of(s1_q.ctx);
  assign s2_kill = clear_i.valid && clear_i.source == source_of(s2_q.ctx);

  always_comb begin
    if (s2_q.valid && !s2_kill && s2_q.ctx == s1_q.ctx && s2_q.tag == s1_q.tag) begin
      s1_row = s2_write;
    end else if (last_valid_q && last_ctx_q == s1_q.ctx && last_row_q.tag == s1_q.tag) begin
      s1_row = last_row_q;
    end else if (row_valid_q[s1_q.ctx] && read_row.tag == s1_q.tag) begin
      s1_row = read_row;
    end else begin
      s1_row = '0;
    end
    s1_row.tag = s1_q.tag;
  end

  // An op is current while its source's generation has not moved
  logic s1_current;
  logic s2_current_q;

  assign s1_current = s1_q.tag == tag_q[source_of(s1_q.ctx)];

  // E as the op sees it
  // The E RAM is read at S0. The answer written in that same cycle, which
  // the read misses, and the one of S1's cycle are put on top at S1. An
  // answer of S2's cycle that moves E to the start of a report at S2 finds
  // the report stored one cycle later and goes in itself.
  logic point_last_valid_q;
  context_t point_last_ctx_q;
  point_row_t point_last_q;
  point_row_t s1_e_row;
  aln_ctx_seq_t s1_e;

  always_comb begin
    if (point_write && seen_q.ctx == s1_q.ctx) begin
      s1_e_row = point_in;
    end else if (point_last_valid_q && point_last_ctx_q == s1_q.ctx) begin
      s1_e_row = point_last_q;
    end else if (s1_point_valid_q) begin
      s1_e_row = point_read;
    end else begin
      s1_e_row = '0;
    end
  end

  assign s1_e = s1_e_row.point;

  aln_ctx_seq_t s1_ahead;
  aln_ctx_seq_t s1_behind;
  aln_ctx_seq_t s1_point;
  aln_ctx_seq_t s1_short;
  logic s1_old;
  logic s1_late;

  assign s1_point = (s1_q.is_report || s1_q.answer) ? s1_e : s1_q.point;
  assign s1_ahead = s1_q.point - s1_e;
  assign s1_behind = s1_point - s1_row.start;
  assign s1_short = s1_row.start - s1_e;
  assign s1_old = age_t'(now - s1_row.since) >= age_limit_q;

  // An old start that E stays below, with E unchanged since the query
  assign s1_late = s1_row.report && s1_old && s1_short != '0 &&
      32'(s1_short) <= 32'(regs_i.window_cells) &&
      (s1_q.is_report ? s1_q.point == s1_row.start : s1_q.answer && s1_q.point == s1_e);

  logic s2_hit_q;
  logic s2_late_q;
  logic s2_passed_q;
  logic s2_in_window_q;
  logic s2_at_e_q;
  logic s2_e_settled_q;
  aln_ctx_seq_t s2_point_q;
  aln_ctx_seq_t s2_e_q;
  count_t s2_amount_q;
  count_t s2_total_q;
  count_t s2_capped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_point_valid_q <= 1'b0;
      s2_q <= '0;
      s2_row_q <= '0;
      s2_hit_q <= 1'b0;
      s2_late_q <= 1'b0;
      s2_passed_q <= 1'b0;
      s2_in_window_q <= 1'b0;
      s2_at_e_q <= 1'b0;
      s2_e_settled_q <= 1'b0;
      s2_point_q <= '0;
      s2_e_q <= '0;
      s2_amount_q <= '0;
      s2_total_q <= '0;
      s2_capped_q <= '0;
      s2_current_q <= 1'b0;
      point_last_valid_q <= 1'b0;
      point_last_ctx_q <= '0;
      point_last_q <= '0;
    end else begin
      s1_q <= pick;
      if (clear_i.valid && clear_i.source == source_of(pick.ctx)) s1_q.valid <= 1'b0;
      s1_point_valid_q <= point_valid_q[pick.ctx];
      s2_q <= s1_q;
      if (s1_kill) s2_q.valid <= 1'b0;
      s2_row_q <= s1_row;
      s2_hit_q <= s1_row.report && s1_point == s1_row.start;
      s2_late_q <= s1_late;
      s2_passed_q <= s1_row.report && s1_behind != '0 && !s1_behind[CtxSeqBits-1];
      s2_in_window_q <= 32'(s1_ahead) <= 32'(regs_i.window_cells);
      s2_at_e_q <= s1_q.point == s1_e;
      s2_e_settled_q <= s1_e_row.settled;
      s2_point_q <= s1_point;
      s2_e_q <= s1_e;
      // A report decides with its own sent bytes and the seen bytes kept with E
      if (s1_q.is_report) begin
        s2_amount_q <= s1_q.bytes - s1_e_row.seen - s1_row.released;
        s2_total_q  <= s1_q.bytes - s1_e_row.seen;
      end else begin
        s2_amount_q <= s1_row.sent - s1_q.bytes - s1_row.released;
        s2_total_q  <= s1_row.sent - s1_q.bytes;
      end
      s2_capped_q <= s1_row.released + limit_q;
      s2_current_q <= s1_current && !s1_kill;
      point_last_valid_q <= point_write;
      point_last_ctx_q <= seen_q.ctx;
      point_last_q <= point_in;
    end
  end

  // S2: decide and write
  // A settled answer at E = s, a report that finds s = E settled, or a quiet
  // answer below an old start either releases the missing bytes or finds
  // none, and the report is used up. At most W full
  // cells go in one release and the rest waits for the next decision. A
  // difference of 2^23 or more is negative and releases nothing. A report
  // that repeats the stored start keeps the time it was first reported.
  logic   s2_settled_hit;
  logic   s2_release;
  logic   s2_query;
  logic   s2_over;
  count_t s2_bytes;

  // A query is settled at its own E, which must still be the E we hold
  assign s2_settled_hit = s2_hit_q && s2_q.settled && (!s2_q.answer || s2_at_e_q);
  assign s2_over = s2_amount_q > limit_q;
  assign s2_bytes = s2_over ? limit_q : s2_amount_q;

  always_comb begin
    s2_write   = s2_row_q;
    s2_release = 1'b0;
    s2_query   = 1'b0;
    if (s2_q.is_report) begin
      if (s2_in_window_q && s2_at_e_q && s2_e_settled_q) begin
        s2_write.report = 1'b0;
        s2_release = s2_amount_q != '0 && !s2_amount_q[CountBits-1];
      end else if (s2_in_window_q) begin
        s2_write.report = 1'b1;
        s2_write.start  = s2_q.point;
        s2_write.sent   = s2_q.bytes;
        if (!(s2_row_q.report && s2_row_q.start == s2_q.point)) s2_write.since = now;
        s2_query = s2_at_e_q || s2_late_q;
      end
    end else begin
      if (s2_settled_hit || (s2_q.answer && s2_late_q && s2_q.quiet)) begin
        s2_write.report = 1'b0;
        s2_release = s2_amount_q != '0 && !s2_amount_q[CountBits-1];
      end else if (s2_passed_q) begin
        s2_write.report = 1'b0;
      end
    end
    if (s2_release) s2_write.released = s2_over ? s2_capped_q : s2_total_q;
  end

  assign write_valid = s2_q.valid && s2_current_q && !s2_kill;
  assign write_ctx   = s2_q.ctx;
  assign write_row   = s2_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_ctx_q   <= '0;
      last_row_q   <= '0;
      query_o      <= '0;
      release_o    <= '0;
    end else begin
      last_valid_q <= write_valid;
      last_ctx_q <= write_ctx;
      last_row_q <= write_row;
      query_o <= '{
          valid: write_valid && s2_query,
          ctx: '{card: aln_card_t'(source_of(s2_q.ctx)), tclass: s2_q.ctx[ClassBits-1:0]},
          receive_point: s2_e_q,
          tag: s2_q.tag
      };
      release_o <= '{
          valid: write_valid && s2_release,
          src_card: aln_card_t'(source_of(s2_q.ctx)),
          bytes: s2_bytes
      };
    end
  end

  // A full queue drops the report or answer
  logic unused_room;
  assign unused_room = report_room ^ answer_room;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  release_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_o.valid |-> release_o.bytes != '0 && release_o.bytes <= limit_q)
  else $error("aln_csched_audit: release of %0d bytes beyond %0d", release_o.bytes, limit_q);

  // One release per report, and only settled at E = s or below an old start
  // with nothing waiting
  release_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid && s2_release |-> !s2_write.report && (s2_q.is_report ?
      s2_at_e_q && s2_e_settled_q : s2_row_q.report &&
      ((s2_point_q == s2_row_q.start && s2_q.settled) || (s2_q.answer && s2_late_q && s2_q.quiet))))
  else $error("aln_csched_audit: release away from the report's start");

  // A late release only after two whole reorder timeouts
  late_after_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid && s2_release && !s2_q.is_report && s2_point_q != s2_row_q.start |->
      32'(age_t'(now - s2_row_q.since)) >= 32'(age_wait))
  else $error("aln_csched_audit: late release before the reorder timeout");

  // The released total of a context only grows by what is released
  released_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid && !s2_release |-> s2_write.released == s2_row_q.released)
  else $error("aln_csched_audit: released total moved without a release");

  released_by_amount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid && s2_release |-> count_t'(s2_write.released - s2_row_q.released) == s2_bytes)
  else $error("aln_csched_audit: released total moved by other than the release");

  // Nothing read in an ended generation is written
  write_in_generation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid |-> s2_q.tag == tag_q[source_of(
      s2_q.ctx
  )] && write_row.tag == s2_q.tag)
  else $error("aln_csched_audit: row written across a session step");

  // A waiting report is never passed over twice in a row
  report_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_turn_q && report_waiting && !clear_i.valid |-> report_take)
  else $error("aln_csched_audit: a waiting report lost its turn");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
