// Seen bytes per reorder context, for the credit scheduler's pool audit.
// Every context counts the payload bytes of its cells that reorder has
// released to the pool (released packets, timeout drops and skipped tails)
// and the bytes of accepted cells still waiting for that release. Both
// counts start again when the source's generation moves on. Each window
// report and each query of the scheduler is answered with the context's
// seen bytes and whether nothing accepted is still waiting.
module aln_rob_seen
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input rob_generation_t [NumCards-1:0] generation_i,

    // Inserts at B0, accepts at B1
    input aln_ctx_index_t [1:0] insert_ctx_i,
    input logic [1:0][7:0] insert_bytes_i,
    input logic [1:0] accept_i,

    // Pool releases and drops, with the context of either
    input aln_pool_release_t pool_release_i,
    input aln_pool_release_t pool_drop_i,
    input aln_ctx_index_t pool_ctx_i,

    input aln_rob_window_t window_i,
    input aln_seen_query_t query_i,
    output aln_rob_seen_t seen_o
);

  localparam int unsigned CountBits = ByteCountBits;
  localparam logic [7:0] FullPayload = 8'(MaxPayloadBytes);

  typedef logic [CountBits-1:0] count_t;

  typedef struct packed {
    logic           valid;
    aln_ctx_index_t ctx;
    count_t         bytes;
  } event_t;

  // Accepted cells
  // The pool hears at most a full payload per cell, so a larger count in a
  // header is clipped here the same way.
  aln_ctx_index_t [1:0] b1_ctx_q;
  logic [1:0][7:0] b1_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_ctx_q   <= '0;
      b1_bytes_q <= '0;
    end else begin
      b1_ctx_q <= insert_ctx_i;
      for (int lane = 0; lane < 2; lane++) begin
        b1_bytes_q[lane] <= (insert_bytes_i[lane] > FullPayload) ? FullPayload :
            insert_bytes_i[lane];
      end
    end
  end

  event_t [1:0] accepted_q;
  event_t pool_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      pool_q <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        accepted_q[lane] <= '{valid: accept_i[lane], ctx: b1_ctx_q[lane], bytes: count_t'(b1_bytes_q[lane])};
      end
      pool_q <= '{
          valid: pool_release_i.valid || pool_drop_i.valid,
          ctx: pool_ctx_i,
          bytes: pool_release_i.valid ? pool_release_i.bytes : pool_drop_i.bytes
      };
    end
  end

  // Counts
  // Pending is the accepted bytes less the released bytes, modulo 2^24. A
  // release of an ended generation that reaches the pool after the change
  // lands in the new one and takes pending below zero, which only makes
  // the scheduler release less.
  count_t pending_q[NumContexts];
  count_t seen_q[NumContexts];
  rob_generation_t generation_q[NumContexts];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CardIndexBits-1:0] source_of(aln_ctx_index_t ctx);
    return ctx[CtxIndexBits-1:ClassBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic current(aln_ctx_index_t ctx);
    return generation_q[ctx] == generation_i[source_of(ctx)];
  endfunction

  // Each context takes the sum of its events of the cycle in one write. The
  // lanes hold different contexts, or a pair of cells of one context.
  logic pair;

  assign pair = accepted_q[0].valid && accepted_q[1].valid &&
      accepted_q[0].ctx == accepted_q[1].ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        pending_q[ctx] <= '0;
        seen_q[ctx] <= '0;
        generation_q[ctx] <= '0;
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (accepted_q[lane].valid && !(lane == 1 && pair)) begin
          automatic aln_ctx_index_t ctx = accepted_q[lane].ctx;
          automatic count_t pending = current(ctx) ? pending_q[ctx] : '0;
          automatic count_t accepted = accepted_q[lane].bytes;
          automatic count_t released = '0;
          if (lane == 0 && pair) accepted = accepted + accepted_q[1].bytes;
          if (pool_q.valid && pool_q.ctx == ctx) released = pool_q.bytes;
          pending_q[ctx] <= pending + accepted - released;
          if (!current(ctx)) begin
            seen_q[ctx] <= released;
            generation_q[ctx] <= generation_i[source_of(ctx)];
          end else begin
            seen_q[ctx] <= seen_q[ctx] + released;
          end
        end
      end
      if (pool_q.valid && !(accepted_q[0].valid && accepted_q[0].ctx == pool_q.ctx) &&
          !(accepted_q[1].valid && accepted_q[1].ctx == pool_q.ctx)) begin
        automatic aln_ctx_index_t ctx = pool_q.ctx;
        pending_q[ctx] <= (current(ctx) ? pending_q[ctx] : '0) - pool_q.bytes;
        seen_q[ctx] <= (current(ctx) ? seen_q[ctx] : '0) + pool_q.bytes;
        generation_q[ctx] <= generation_i[source_of(ctx)];
      end
    end
  end

  // Answers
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

  logic [CountBits-1:0] ask_pending;

  assign ask_pending = current(ask_ctx) ? pending_q[ask_ctx] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_o <= '0;
    end else begin
      seen_o <= '{
          valid: ask_window || ask_query,
          answer: ask_query,
          ctx: ask_window ? window_i.ctx : query_q.ctx,
          receive_point: ask_window ? window_i.receive_point : query_q.receive_point,
          quiet: ask_pending == '0 || ask_pending[CountBits-1],
          seen_bytes: current(ask_ctx) ? seen_q[ask_ctx] : '0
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

  pool_matches_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pool_release_i.valid || pool_drop_i.valid |->
      (pool_release_i.valid ? pool_release_i.src_card : pool_drop_i.src_card) ==
      aln_card_t'(source_of(pool_ctx_i)))
  else $error("aln_rob_seen: pool event of card %0d for context %0d", pool_release_i.src_card,
              pool_ctx_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
