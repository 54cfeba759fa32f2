// Port and root token buckets of the credit scheduler. Every grant is charged
// to its port and to the root, and bytes that a flow returns unused are added
// back, so the buckets follow the bytes really sent. A bucket gains its rate
// every cycle, is capped at the burst and may go below zero after a grant.
module aln_csched_shaper
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Only the rates are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                  regs_i,
    input  grant_t                     grant_i,
    input  grant_t    [EntryLanes-1:0] refund_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [  NumPorts-1:0] port_ok_o,
    output logic                       root_ok_o
);

  // Bytes with eight fraction bits, like the rate registers
  localparam int unsigned TokenBits = 32;
  localparam int unsigned FractionBits = 8;
  localparam int unsigned BurstBytes = 32768;
  localparam int unsigned ChargeBits = ByteCountBits;
  localparam int unsigned RefundBits = ChargeBits + EntryLaneBits;

  typedef logic signed [TokenBits-1:0] tokens_t;
  typedef logic signed [TokenBits+1:0] token_sum_t;
  typedef logic [ChargeBits-1:0] byte_count_t;
  typedef logic [RefundBits-1:0] refund_sum_t;
  typedef logic [PortIndexBits-1:0] port_t;

  localparam token_sum_t TokenCap = token_sum_t'(BurstBytes) <<< FractionBits;
  localparam token_sum_t TokenFloor = -(token_sum_t'(1) <<< (TokenBits - 2));

  typedef struct packed {
    logic        valid;
    port_t       port;
    byte_count_t bytes;
  } charge_t;

  function automatic charge_t charge_of(grant_t event_in);
    charge_t result;
    result.valid = event_in.valid;
    result.port  = port_t'(event_in.flow.row[RowBits-1:ClassBits]);
    if (event_in.bytes > grant_bytes_t'({ChargeBits{1'b1}})) begin
      result.bytes = '1;
    end else begin
      result.bytes = byte_count_t'(event_in.bytes);
    end
    return result;
  endfunction

  function automatic tokens_t refill(tokens_t tokens, logic [15:0] rate, logic charged,
                                     byte_count_t charge, refund_sum_t refund);
    token_sum_t next;
    next = token_sum_t'(tokens) + token_sum_t'(rate);
    if (charged) next = next - (token_sum_t'(charge) <<< FractionBits);
    next = next + (token_sum_t'(refund) <<< FractionBits);
    if (next > TokenCap) next = TokenCap;
    if (next < TokenFloor) next = TokenFloor;
    return tokens_t'(next);
  endfunction

  // Refunds of one cycle, of one port or of all
  function automatic refund_sum_t refund_sum(charge_t [EntryLanes-1:0] refunds, logic by_port,
                                             port_t port);
    refund_sum_t sum;
    sum = '0;
    for (int lane = 0; lane < EntryLanes; lane++) begin
      if (refunds[lane].valid && (!by_port || refunds[lane].port == port)) begin
        sum = sum + refund_sum_t'(refunds[lane].bytes);
      end
    end
    return sum;
  endfunction

  // Events are registered before they reach the buckets, which keeps the
  // token adds off the decide stage. The refunds of the entry lanes are
  // added per port in a stage of their own, so they run a cycle later than
  // the grants, which only keeps the buckets low for a cycle longer.
  charge_t grant_q;
  charge_t [EntryLanes-1:0] refund_q;
  refund_sum_t [NumPorts-1:0] port_refund_q;
  refund_sum_t root_refund_q;
  tokens_t [NumPorts-1:0] port_tokens_q;
  tokens_t root_tokens_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      refund_q <= '0;
      port_refund_q <= '0;
      root_refund_q <= '0;
    end else begin
      grant_q <= charge_of(grant_i);
      for (int lane = 0; lane < EntryLanes; lane++) begin
        refund_q[lane] <= charge_of(refund_i[lane]);
      end
      for (int port = 0; port < NumPorts; port++) begin
        port_refund_q[port] <= refund_sum(refund_q, 1'b1, port_t'(port));
      end
      root_refund_q <= refund_sum(refund_q, 1'b0, '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_tokens_q <= '0;
      root_tokens_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        port_tokens_q[port] <= refill(
            port_tokens_q[port],
            regs_i.port_rate,
            grant_q.valid && grant_q.port == port_t'(port),
            grant_q.bytes,
            port_refund_q[port]
        );
      end
      root_tokens_q <= refill(
          root_tokens_q, regs_i.root_rate, grant_q.valid, grant_q.bytes, root_refund_q
      );
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_ok
    assign port_ok_o[port] = !port_tokens_q[port][TokenBits-1];
  end
  assign root_ok_o = !root_tokens_q[TokenBits-1];

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  tokens_within_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_sum_t'(root_tokens_q) <= TokenCap)
  else $error("aln_csched_shaper: root bucket above its cap");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
