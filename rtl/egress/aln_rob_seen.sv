// Seen bytes per reorder context, for the credit scheduler's pool audit.
// Every context counts the payload bytes and cells of its jobs (moves of E)
// that have reached the pool, the cells it accepted on each merge lane, and
// the settled point, the E up to which every job has reached the pool. Each
// count sits in a RAM of its own with a copy for the answers, and a row
// written in an older generation of its source reads as zero. Each job and
// each query of the scheduler is answered with the seen bytes, whether every
// accepted cell has been released, and whether the answer's E is settled.
module aln_rob_seen
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input rob_generation_t [NumCards-1:0] generation_i,

    // Inserts at B0, accepts at B1
    input aln_ctx_index_t [1:0] insert_ctx_i,
    input logic [1:0] accept_i,

    // Jobs as they reach the pool, in the order they moved E
    input rob_job_t job_i,

    input  aln_seen_query_t query_i,
    output aln_rob_seen_t   seen_o
);

  localparam int unsigned CountBits = ByteCountBits;

  // Tables 0 and 1 count the cells accepted on each lane, table 2 the bytes
  // and table 3 the cells of jobs, and table 4 holds the settled point
  localparam int unsigned Tables = 5;
  localparam int unsigned PoolTable = 2;
  localparam int unsigned PoolCellTable = 3;
  localparam int unsigned PointTable = 4;
  localparam int unsigned GapBit = CtxSeqBits;

  typedef logic [CountBits-1:0] count_t;

  typedef struct packed {
    logic           valid;
    aln_ctx_index_t ctx;
    count_t         bytes;
  } event_t;

  typedef struct packed {
    rob_generation_t generation;
    count_t          count;
  } row_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CardIndexBits-1:0] source_of(aln_ctx_index_t ctx);
    return ctx[CtxIndexBits-1:ClassBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Accepted cells
  aln_ctx_index_t [1:0] b1_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_ctx_q <= '0;
    end else begin
      b1_ctx_q <= insert_ctx_i;
    end
  end

  // Events of the cycle, one per table
  // Every event keeps a generation from before it reaches the tables. An
  // accept takes that of its B1 cycle and a job that of its context word.
  // One whose generation has ended by now is dropped, because it belongs to
  // the old contexts and would throw off the new counts. The point table's
  // event carries the job's end, with its start beside it.
  event_t [Tables-1:0] event_q;
  rob_generation_t [Tables-1:0] event_generation;
  rob_generation_t [Tables-1:0] origin_generation_q;
  logic [Tables-1:0] event_keep;
  aln_ctx_seq_t job_from_q;
  event_t [Tables-1:0] write_q;
  row_t [Tables-1:0] write_base;
  aln_ctx_seq_t job_from_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      origin_generation_q <= '0;
      job_from_q <= '0;
      job_from_write_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        event_q[lane] <= '{valid: accept_i[lane], ctx: b1_ctx_q[lane], bytes: count_t'(1)};
        origin_generation_q[lane] <= generation_i[source_of(b1_ctx_q[lane])];
      end
      event_q[PoolTable] <= '{valid: job_i.valid, ctx: job_i.ctx, bytes: job_i.bytes};
      event_q[PoolCellTable] <= '{
          valid: job_i.valid,
          ctx: job_i.ctx,
          bytes: count_t'(job_i.cells)
      };
      event_q[PointTable] <= '{valid: job_i.valid, ctx: job_i.ctx, bytes: count_t'(job_i.to)};
      for (int table_index = PoolTable; table_index < Tables; table_index++) begin
        origin_generation_q[table_index] <= job_i.generation;
      end
      job_from_q <= job_i.from;
      job_from_write_q <= job_from_q;
    end
  end

  always_comb begin
    for (int table_index = 0; table_index < Tables; table_index++) begin
      event_generation[table_index] = generation_i[source_of(event_q[table_index].ctx)];
      event_keep[table_index] = event_q[table_index].valid &&
          origin_generation_q[table_index] == event_generation[table_index];
    end
  end

  // Session steps
  // The rows of a source's contexts are marked empty at each step of its
  // generation. The 8-bit generation alone would let a row that was left
  // alone for 256 steps read as current again.
  rob_generation_t [NumCards-1:0] generation_q;
  logic [NumCards-1:0] step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
    end else begin
      generation_q <= generation_i;
    end
  end

  always_comb begin
    for (int card = 0; card < NumCards; card++)
    step[card] = generation_i[card] != generation_q[card];
  end

  // Ask of the cycle
  // A job asks from its write cycle, so the copies hold it when they are
  // read. Jobs go first. A query that meets one waits in its register, and
  // a second query arriving meanwhile is dropped, since the scheduler asks
  // again with the next report.
  aln_seen_query_t query_q;
  logic ask_job;
  logic ask_query;
  aln_ctx_index_t ask_ctx;
  logic job_settled;
  aln_ctx_seq_t job_to;

  assign ask_job = write_q[PointTable].valid;
  assign ask_query = !ask_job && query_q.valid;
  assign ask_ctx = ask_job ? write_q[PointTable].ctx : ctx_index(query_q.ctx);
  assign job_to = aln_ctx_seq_t'(write_q[PointTable].bytes);

  // A job that starts at the settled point moves it to the job's end. One
  // that starts elsewhere marks a gap, and the context answers unsettled
  // for the rest of the session, since an earlier job may still be missing.
  assign job_settled = !write_base[PointTable].count[GapBit] &&
      aln_ctx_seq_t'(write_base[PointTable].count) == job_from_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q <= '0;
    end else if (ask_query || !query_q.valid) begin
      query_q <= query_i;
    end
  end

  // The ask is held one cycle before the answer copies are read. By then
  // every update of an event that entered before the ask has been written,
  // and the update of the event that entered with it is still in its write
  // cycle, where the RAM returns the old word.
  typedef struct packed {
    logic                    valid;
    logic                    answer;
    logic                    settled;
    aln_ctx_id_t             ctx;
    aln_ctx_seq_t            receive_point;
    logic [AuditTagBits-1:0] tag;
    rob_generation_t         generation;
  } ask_t;

  ask_t ask_q;
  ask_t read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_q  <= '0;
      read_q <= '0;
    end else begin
      ask_q <= '{
          valid: ask_job || ask_query,
          answer: ask_query,
          settled: job_settled,
          ctx: '{card: aln_card_t'(source_of(ask_ctx)), tclass: ask_ctx[ClassBits-1:0]},
          receive_point: ask_job ? job_to : query_q.receive_point,
          tag: ask_job ? '0 : query_q.tag,
          generation: generation_i[source_of(ask_ctx)]
      };
      read_q <= ask_q;
    end
  end

  // Count tables
  // Each table reads its row in the event's cycle and writes the sum in the
  // next. An update of the row written in the cycle of its read takes that
  // write, because the RAM returns the old word.
  row_t [Tables-1:0] update_row;
  row_t [Tables-1:0] answer_row;
  rob_generation_t [Tables-1:0] write_generation_q;
  logic [Tables-1:0] write_fresh_q;
  logic [Tables-1:0] last_valid_q;
  aln_ctx_index_t [Tables-1:0] last_ctx_q;
  row_t [Tables-1:0] last_row_q;
  row_t [Tables-1:0] write_row;
  logic [Tables-1:0][NumContexts-1:0] row_valid_q;
  logic [Tables-1:0] answer_fresh_q;

  for (genvar table_index = 0; table_index < Tables; table_index++) begin : g_table
    aln_ram_1r1w #(
        .Depth (NumContexts),
        .data_t(row_t)
    ) u_update (
        .clk_i    (clk_i),
        .wr_en_i  (write_q[table_index].valid),
        .wr_addr_i(write_q[table_index].ctx),
        .wr_data_i(write_row[table_index]),
        .rd_en_i  (event_q[table_index].valid),
        .rd_addr_i(event_q[table_index].ctx),
        .rd_data_o(update_row[table_index])
    );

    aln_ram_1r1w #(
        .Depth (NumContexts),
        .data_t(row_t)
    ) u_answer (
        .clk_i    (clk_i),
        .wr_en_i  (write_q[table_index].valid),
        .wr_addr_i(write_q[table_index].ctx),
        .wr_data_i(write_row[table_index]),
        .rd_en_i  (ask_q.valid),
        .rd_addr_i(ctx_index(ask_q.ctx)),
        .rd_data_o(answer_row[table_index])
    );

    always_comb begin
      if (last_valid_q[table_index] && last_ctx_q[table_index] == write_q[table_index].ctx) begin
        write_base[table_index] = last_row_q[table_index];
      end else if (write_fresh_q[table_index]) begin
        write_base[table_index] = update_row[table_index];
      end else begin
        write_base[table_index] = '0;
      end
      if (write_base[table_index].generation != write_generation_q[table_index]) begin
        write_base[table_index].count = '0;
      end
      write_row[table_index].generation = write_generation_q[table_index];
      if (table_index == PointTable) begin
        write_row[table_index].count = job_settled ? write_q[table_index].bytes :
            (write_base[table_index].count | (count_t'(1) << GapBit));
      end else begin
        write_row[table_index].count = write_base[table_index].count + write_q[table_index].bytes;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q[table_index] <= '0;
        write_generation_q[table_index] <= '0;
        write_fresh_q[table_index] <= 1'b0;
        last_valid_q[table_index] <= 1'b0;
        last_ctx_q[table_index] <= '0;
        last_row_q[table_index] <= '0;
        row_valid_q[table_index] <= '0;
        answer_fresh_q[table_index] <= 1'b0;
      end else begin
        write_q[table_index] <= event_q[table_index];
        write_q[table_index].valid <= event_keep[table_index];
        write_generation_q[table_index] <= event_generation[table_index];
        write_fresh_q[table_index] <= row_valid_q[table_index][event_q[table_index].ctx];
        last_valid_q[table_index] <= write_q[table_index].valid;
        last_ctx_q[table_index] <= write_q[table_index].ctx;
        last_row_q[table_index] <= write_row[table_index];
        for (int card = 0; card < NumCards; card++) begin
          if (step[card]) row_valid_q[table_index][card*NumClasses+:NumClasses] <= '0;
        end
        if (write_q[table_index].valid) row_valid_q[table_index][write_q[table_index].ctx] <= 1'b1;
        answer_fresh_q[table_index] <= row_valid_q[table_index][ctx_index(ask_q.ctx)];
      end
    end
  end

  // Answers
  // Pending counts cells rather than bytes, because a cell read with an
  // uncorrectable error gives the pool fewer bytes than it carried. A query
  // is settled when the settled point has reached its E.
  count_t [Tables-1:0] answer_count;
  count_t answer_pending;
  logic answer_settled;

  always_comb begin
    for (int table_index = 0; table_index < Tables; table_index++) begin
      answer_count[table_index] = (answer_fresh_q[table_index] &&
          answer_row[table_index].generation == read_q.generation) ?
          answer_row[table_index].count : '0;
    end
    answer_pending = answer_count[0] + answer_count[1] - answer_count[PoolCellTable];
    answer_settled = read_q.answer ? !answer_count[PointTable][GapBit] &&
        aln_ctx_seq_t'(answer_count[PointTable]) == read_q.receive_point : read_q.settled;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_o <= '0;
    end else begin
      seen_o <= '{
          valid: read_q.valid,
          answer: read_q.answer,
          ctx: read_q.ctx,
          receive_point: read_q.receive_point,
          tag: read_q.tag,
          quiet: answer_pending == '0,
          settled: answer_settled,
          seen_bytes: answer_count[PoolTable]
      };
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  // Every release follows the accepts of its cells
  pending_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q.valid |-> !answer_pending[CountBits-1])
  else
    $error("aln_rob_seen: context %0d released more cells than it accepted", ctx_index(read_q.ctx));

  // Jobs of a context reach the pool in the order they moved E
  jobs_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ask_job |-> job_settled)
  else
    $error(
        "aln_rob_seen: job of context %0d from %0d to %0d, settled point %0d",
        write_q[PointTable].ctx,
        job_from_write_q,
        job_to,
        write_base[PointTable].count
    );

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
