// Seen bytes per reorder context, for the credit scheduler's pool audit.
// Every context counts the payload bytes and the cells that reorder has
// released to the pool (released packets, timeout drops and skipped tails)
// and the cells it accepted on each merge lane. Each count sits in a RAM of
// its own with a copy for the answers, and a row written in an older
// generation of its source reads as zero. Each window report and each query
// of the scheduler is answered with the context's seen bytes and whether
// every accepted cell has been released.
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

    // Pool releases and drops, with the context, cells and job generation
    input aln_pool_release_t pool_release_i,
    input aln_pool_release_t pool_drop_i,
    input aln_ctx_index_t pool_ctx_i,
    input rob_span_t pool_cells_i,
    input rob_generation_t pool_generation_i,

    input  aln_rob_window_t window_i,
    input  aln_seen_query_t query_i,
    output aln_rob_seen_t   seen_o
);

  localparam int unsigned CountBits = ByteCountBits;

  // Tables 0 and 1 count the cells accepted on each lane, table 2 the pool
  // bytes and table 3 the pool cells
  localparam int unsigned Tables = 4;
  localparam int unsigned PoolTable = 2;
  localparam int unsigned PoolCellTable = 3;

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
  // accept takes that of its B1 cycle and a pool event that of its release
  // job. One whose generation has ended by now is dropped, because it
  // belongs to the old contexts and would throw off the new counts.
  event_t [Tables-1:0] event_q;
  rob_generation_t [Tables-1:0] event_generation;
  rob_generation_t [Tables-1:0] origin_generation_q;
  logic [Tables-1:0] event_keep;
  logic pool_valid;

  assign pool_valid = pool_release_i.valid || pool_drop_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      origin_generation_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        event_q[lane] <= '{valid: accept_i[lane], ctx: b1_ctx_q[lane], bytes: count_t'(1)};
        origin_generation_q[lane] <= generation_i[source_of(b1_ctx_q[lane])];
      end
      event_q[PoolTable] <= '{
          valid: pool_valid,
          ctx: pool_ctx_i,
          bytes: pool_release_i.valid ? pool_release_i.bytes : pool_drop_i.bytes
      };
      event_q[PoolCellTable] <= '{
          valid: pool_valid,
          ctx: pool_ctx_i,
          bytes: count_t'(pool_cells_i)
      };
      origin_generation_q[PoolTable] <= pool_generation_i;
      origin_generation_q[PoolCellTable] <= pool_generation_i;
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
  // Window reports go first. A query that meets one waits in its register,
  // and a second query arriving meanwhile is dropped, since the scheduler
  // asks again with the next report.
  aln_seen_query_t query_q;
  logic ask_window;
  logic ask_query;
  aln_ctx_index_t ask_ctx;

  assign ask_window = window_i.valid;
  assign ask_query  = !ask_window && query_q.valid;
  assign ask_ctx    = ask_window ? ctx_index(window_i.ctx) : ctx_index(query_q.ctx);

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
          valid: ask_window || ask_query,
          answer: ask_query,
          ctx: ask_window ? window_i.ctx : query_q.ctx,
          receive_point: ask_window ? window_i.receive_point : query_q.receive_point,
          tag: ask_window ? '0 : query_q.tag,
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
  event_t [Tables-1:0] write_q;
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
      row_t base;
      if (last_valid_q[table_index] && last_ctx_q[table_index] == write_q[table_index].ctx) begin
        base = last_row_q[table_index];
      end else if (write_fresh_q[table_index]) begin
        base = update_row[table_index];
      end else begin
        base = '0;
      end
      write_row[table_index].generation = write_generation_q[table_index];
      write_row[table_index].count = (base.generation == write_generation_q[table_index]) ?
          base.count + write_q[table_index].bytes : write_q[table_index].bytes;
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
  // uncorrectable error gives the pool fewer bytes than it carried.
  count_t [Tables-1:0] answer_count;
  count_t answer_pending;

  always_comb begin
    for (int table_index = 0; table_index < Tables; table_index++) begin
      answer_count[table_index] = (answer_fresh_q[table_index] &&
          answer_row[table_index].generation == read_q.generation) ?
          answer_row[table_index].count : '0;
    end
    answer_pending = answer_count[0] + answer_count[1] - answer_count[PoolCellTable];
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
          seen_bytes: answer_count[PoolTable]
      };
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  one_pool_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pool_release_i.valid && pool_drop_i.valid))
  else $error("aln_rob_seen: a release and a drop in one cycle");

  // Every release follows the accepts of its cells
  pending_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q.valid |-> !answer_pending[CountBits-1])
  else
    $error("aln_rob_seen: context %0d released more cells than it accepted", ctx_index(read_q.ctx));

  pool_matches_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_release_i.valid || pool_drop_i.valid |->
      (pool_release_i.valid ? pool_release_i.src_card : pool_drop_i.src_card) ==
      aln_card_t'(source_of(
      pool_ctx_i
  )))
  else
    $error(
        "aln_rob_seen: pool event of card %0d for context %0d", pool_release_i.src_card, pool_ctx_i
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
