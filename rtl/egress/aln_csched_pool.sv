// Reservation pool. Every source has its own share of bytes granted and not
// yet released, kept at or above zero, and the pool total is the sum of the
// shares through a pipelined adder tree. Grants of the last few cycles that
// the total does not show yet are held in a short delay line and taken off
// the room, so the room is never larger than the pool really has free. The
// pool size may change at any time: shares are never cut, and the room is
// clamped to the size it was last computed against.
module aln_csched_pool
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the pool size is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input grant_t grant_i,
    input aln_pool_release_t [EntryLanes-1:0] returned_i,
    input source_event_t clear_i,
    input aln_pool_release_t release_i,
    input aln_pool_release_t drop_i,
    input aln_pool_release_t audit_i,
    output aln_bytes_t room_o,
    output aln_bytes_t held_o
);

  localparam int unsigned ShareBits = ByteCountBits;
  localparam int unsigned SumBits = ShareBits + 4;
  localparam int unsigned Levels = (Sources > 1) ? $clog2(Sources) : 0;
  localparam int unsigned TreeWidth = 1 << Levels;
  localparam int unsigned TotalBits = ShareBits + Levels;

  // A register after every second level of the tree
  localparam int unsigned TreeStages = (Levels + 1) / 2;

  // A grant reaches the shares two cycles after its event register, then
  // passes the tree and the base register. It stays in the delay line one
  // cycle longer than that, because counting it twice only makes the room
  // smaller.
  localparam int unsigned DelayCycles = TreeStages + 3;

  localparam int unsigned InFlightBits = ShareBits + 4;

  typedef logic [ShareBits-1:0] share_t;
  typedef logic signed [SumBits-1:0] sum_t;
  typedef logic [TotalBits-1:0] total_t;

  typedef struct packed {
    logic    valid;
    source_t source;
    share_t  bytes;
  } event_t;

  function automatic event_t from_release(aln_pool_release_t release_event);
    event_t result;
    result.valid  = release_event.valid && 32'(release_event.src_card) < Sources;
    result.source = source_t'(release_event.src_card);
    result.bytes  = release_event.bytes;
    return result;
  endfunction

  // Event registers
  event_t charge_q;
  event_t [EntryLanes-1:0] returned_q;
  event_t release_q;
  event_t drop_q;
  event_t audit_q;
  source_event_t clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q   <= '0;
      returned_q <= '0;
      release_q  <= '0;
      drop_q     <= '0;
      audit_q    <= '0;
      clear_q    <= '0;
    end else begin
      charge_q.valid  <= grant_i.valid;
      charge_q.source <= grant_i.flow.source;
      charge_q.bytes  <= share_t'(grant_i.bytes);
      for (int lane = 0; lane < EntryLanes; lane++) begin
        returned_q[lane] <= from_release(returned_i[lane]);
      end
      release_q <= from_release(release_i);
      drop_q <= from_release(drop_i);
      audit_q <= from_release(audit_i);
      clear_q <= clear_i;
    end
  end

  function automatic sum_t bytes_for(event_t event_in, source_t source);
    return (event_in.valid && event_in.source == source) ? sum_t'(event_in.bytes) : '0;
  endfunction

  function automatic sum_t returned_for(event_t [EntryLanes-1:0] events, source_t source);
    sum_t sum;
    sum = '0;
    for (int lane = 0; lane < EntryLanes; lane++) begin
      sum = sum + bytes_for(events[lane], source);
    end
    return sum;
  endfunction

  // Releases per share
  // The entry lanes can return bytes of one source in the same cycle, so
  // their amounts and the audit's release are added per share in a stage of
  // their own. Every share
  // then adds a packet release, a drop and those returned bytes, and the
  // share update below stays one three-input add.
  sum_t [Sources-1:0] lane_returned_q;
  sum_t [Sources-1:0] released_q;
  event_t charge_merged_q;
  source_event_t clear_merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_returned_q <= '0;
      released_q <= '0;
      charge_merged_q <= '0;
      clear_merged_q <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        lane_returned_q[source] <= returned_for(returned_q, source_t'(source)) +
            bytes_for(audit_q, source_t'(source));
        released_q[source] <= bytes_for(
            release_q, source_t'(source)
        ) + bytes_for(
            drop_q, source_t'(source)
        ) + lane_returned_q[source];
      end
      charge_merged_q <= charge_q;
      clear_merged_q  <= clear_q;
    end
  end

  // Shares
  share_t [Sources-1:0] share_q;

  for (genvar source = 0; source < Sources; source++) begin : g_share
    sum_t charged;
    sum_t next;

    always_comb begin
      charged = '0;
      if (charge_merged_q.valid && charge_merged_q.source == source_t'(source)) begin
        charged = sum_t'(charge_merged_q.bytes);
      end
    end

    assign next = sum_t'(share_q[source]) + charged - released_q[source];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_q[source] <= '0;
      end else if (clear_merged_q.valid && clear_merged_q.source == source_t'(source)) begin
        share_q[source] <= '0;
      end else if (next < 0) begin
        share_q[source] <= '0;
      end else begin
        share_q[source] <= share_t'(next);
      end
    end
  end

  // Total of the shares
  total_t total;

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Width = TreeWidth >> level;
    total_t sums[Width];

    for (genvar index = 0; index < Width; index++) begin : g_node
      if (level == 0) begin : g_leaf
        if (index < Sources) begin : g_used
          assign sums[index] = total_t'(share_q[index]);
        end else begin : g_empty
          assign sums[index] = '0;
        end
      end else begin : g_sum
        total_t node;
        assign node = g_level[level-1].sums[2*index] + g_level[level-1].sums[2*index+1];
        if (level % 2 == 0 || level == Levels) begin : g_registered
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              sums[index] <= '0;
            end else begin
              sums[index] <= node;
            end
          end
        end else begin : g_direct
          assign sums[index] = node;
        end
      end
    end
  end

  assign total = g_level[Levels].sums[0];

  // Room
  total_t base_q;
  aln_bytes_t pool_q;
  share_t [DelayCycles-1:0] delay_q;
  logic [InFlightBits-1:0] in_flight_q;
  share_t room_q;
  share_t charge_bytes;
  logic signed [TotalBits+1:0] room_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      pool_q <= '0;
      delay_q <= '0;
      in_flight_q <= '0;
      room_q <= '0;
    end else begin
      base_q <= (total_t'(regs_i.pool_bytes) > total) ? total_t'(regs_i.pool_bytes) - total : '0;
      pool_q <= regs_i.pool_bytes;
      delay_q <= {delay_q[DelayCycles-2:0], charge_bytes};
      in_flight_q <= in_flight_q + InFlightBits'(charge_bytes) -
          InFlightBits'(delay_q[DelayCycles-1]);
      // The base was computed a cycle before, so a size written since then
      // is applied here as a cap
      if (room_next < 0) begin
        room_q <= '0;
      end else if (room_next > $signed({2'b00, total_t'(regs_i.pool_bytes)})) begin
        room_q <= regs_i.pool_bytes;
      end else begin
        room_q <= share_t'(room_next);
      end
    end
  end

  assign charge_bytes = charge_q.valid ? charge_q.bytes : '0;
  assign room_next = $signed(
      {2'b00, base_q}
  ) - $signed(
      (TotalBits + 2)'(in_flight_q)
  ) - $signed(
      (TotalBits + 2)'(charge_bytes)
  );
  assign room_o = room_q;

  // Bytes held, for the register block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_o <= '0;
    end else begin
      held_o <= (total > total_t'({ShareBits{1'b1}})) ? '1 : aln_bytes_t'(total);
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  room_within_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_q <= pool_q)
  else $error("aln_csched_pool: room %0d beyond the pool size %0d", room_q, pool_q);

  charge_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i.valid |-> grant_i.bytes <= grant_bytes_t'(room_o))
  else $error("aln_csched_pool: grant of %0d bytes with room %0d", grant_i.bytes, room_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

`ifndef SYNTHESIS
  // Formal properties, also proved by fv_pool. The total is the sum of the
  // shares, and no share holds more than was charged to it since its last
  // clear, which a share that went below zero would.
  localparam int unsigned CheckBits = ShareBits + 8;

  logic [CheckBits-1:0] share_sum;
  logic [CheckBits-1:0] charged_q [Sources];
  logic [$clog2(TreeStages+1)-1:0] history_q;

  always_comb begin
    share_sum = '0;
    for (int source = 0; source < Sources; source++) begin
      share_sum = share_sum + CheckBits'(share_q[source]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int source = 0; source < Sources; source++) begin
        charged_q[source] <= '0;
      end
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (clear_merged_q.valid && clear_merged_q.source == source_t'(source)) begin
          charged_q[source] <= '0;
        end else if (charge_merged_q.valid && charge_merged_q.source == source_t'(source)) begin
          charged_q[source] <= charged_q[source] + CheckBits'(charge_merged_q.bytes);
        end
      end
    end
  end

  // Samples taken before a reset do not count, because the tree is cleared
  // with the shares. The check waits until every sample it looks back on
  // was taken after the release.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (32'(history_q) < TreeStages) begin
      history_q <= history_q + 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  pool_is_sum_of_shares :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(history_q) == TreeStages |-> CheckBits'(total) == $past(
      share_sum, TreeStages
  ))
  else $error("aln_csched_pool: total %0d is not the sum of the shares", total);

  for (genvar source = 0; source < Sources; source++) begin : g_share_check
    pool_share_not_below_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CheckBits'(share_q[source]) <= charged_q[source])
    else $error("aln_csched_pool: share %0d holds more than was charged to it", source);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
