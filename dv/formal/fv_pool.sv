// The reservation pool holds the sum of its shares and never drops below zero
module fv_pool
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_regs_t regs_i,
    input grant_t grant_i,
    input aln_pool_release_t [EntryLanes-1:0] returned_i,
    input source_event_t clear_i,
    input aln_pool_release_t release_i,
    input aln_pool_release_t drop_i,
    input aln_pool_release_t audit_i
);

  aln_bytes_t room;
  aln_bytes_t held;

  aln_csched_pool u_pool (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .regs_i    (regs_i),
      .grant_i   (grant_i),
      .returned_i(returned_i),
      .clear_i   (clear_i),
      .release_i (release_i),
      .drop_i    (drop_i),
      .audit_i   (audit_i),
      .room_o    (room),
      .held_o    (held)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // A grant needs room, and grants come at most every second cycle
  logic granted_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
    end else begin
      granted_q <= grant_i.valid;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
    if (grant_i.valid) begin
      assume (grant_i.bytes <= grant_bytes_t'(room));
      assume (!granted_q);
    end
  end

  // Bytes charged to every share since it was last cleared, at the point
  // where charges and clears reach the shares. A share can never hold more,
  // and one that went below zero would wrap far above it.
  localparam int unsigned ChargedBits = ByteCountBits + 8;
  logic [ChargedBits-1:0] charged_q[Sources];
  logic [ChargedBits:0] charged_next[Sources];

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      charged_next[source] = {1'b0, charged_q[source]} +
          (ChargedBits + 1)'(u_pool.charge_merged_q.bytes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int source = 0; source < Sources; source++) begin
        charged_q[source] <= '0;
      end
    end else begin
      for (int source = 0; source < Sources; source++) begin
        if (u_pool.clear_merged_q.valid && u_pool.clear_merged_q.source == source_t'(source)) begin
          charged_q[source] <= '0;
        end else if (u_pool.charge_merged_q.valid &&
                     u_pool.charge_merged_q.source == source_t'(source)) begin
          charged_q[source] <= charged_next[source][ChargedBits] ? '1 :
              charged_next[source][ChargedBits-1:0];
        end
      end
    end
  end

  // Sum of the shares, delayed by the register stages of the total (one
  // after every second level of its adder tree) and the held register
  localparam int unsigned SumBits = ByteCountBits + 8;
  localparam int unsigned Levels = (Sources > 1) ? $clog2(Sources) : 0;
  localparam int unsigned Delay = (Levels + 1) / 2 + 1;

  logic [SumBits-1:0] share_sum;
  logic [SumBits-1:0] sum_q[Delay];
  logic [Delay-1:0] sum_valid_q;
  aln_bytes_t sum_held;

  always_comb begin
    share_sum = '0;
    for (int source = 0; source < Sources; source++) begin
      share_sum = share_sum + SumBits'(u_pool.share_q[source]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= '0;
      for (int stage = 0; stage < Delay; stage++) begin
        sum_q[stage] <= '0;
      end
    end else begin
      sum_valid_q <= {sum_valid_q[Delay-2:0], 1'b1};
      sum_q[0] <= share_sum;
      for (int stage = 1; stage < Delay; stage++) begin
        sum_q[stage] <= sum_q[stage-1];
      end
    end
  end

  // The held bytes saturate at the largest byte count
  assign sum_held = (sum_q[Delay-1] > SumBits'({ByteCountBits{1'b1}})) ? '1 :
      aln_bytes_t'(sum_q[Delay-1]);

  // Checks
  pool_is_sum_of_shares :
  assert property (@(posedge clk_i)
      !(started && rst_ni && sum_valid_q[Delay-1]) || held == sum_held);

  for (genvar source = 0; source < Sources; source++) begin : g_share
    pool_share_not_below_zero :
    assert property (@(posedge clk_i)
        !(started && rst_ni) || ChargedBits'(u_pool.share_q[source]) <= charged_q[source]);
  end

endmodule
