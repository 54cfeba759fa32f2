// Grant selection. One bit per flow says that the flow may want a grant and
// has none in flight. Flows are served in rotation by a two-level round
// robin: a row of 64 sources for one (port, class) is chosen first, then a
// source within that row from the row's own pointer. A row takes part only
// while its port and the root have tokens, so the shapers gate the picks and
// each grant is charged to them.
module aln_csched_grant
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only the rates are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Sources-1:0] enable_i,
    input bit_update_t bit_update_i,
    input source_event_t column_clear_i,
    input grant_t grant_i,
    output logic pick_valid_o,
    input logic pick_ready_i,
    output flow_t pick_flow_o
);

  localparam int unsigned Rows = RowsPerSource;
  localparam int unsigned Columns = Sources;
  localparam int unsigned ColumnBits = SourceBits;

  // Token buckets in bytes with eight fraction bits, like the rate registers
  localparam int unsigned TokenBits = 32;
  localparam int unsigned FractionBits = 8;
  localparam int unsigned ChargeLimitBytes = 1 << 20;
  localparam int unsigned BurstBytes = 32768;

  typedef logic signed [TokenBits-1:0] tokens_t;
  typedef logic signed [TokenBits+1:0] token_sum_t;
  typedef logic [Columns-1:0] row_bits_t;

  localparam token_sum_t TokenCap = token_sum_t'(BurstBytes) <<< FractionBits;
  localparam token_sum_t TokenFloor = -(token_sum_t'(1) <<< (TokenBits - 2));

  function automatic tokens_t refill(tokens_t tokens, logic [15:0] rate, logic charged,
                                     grant_bytes_t bytes);
    token_sum_t charge;
    token_sum_t next;
    charge = '0;
    if (charged) begin
      charge = (bytes > grant_bytes_t'(ChargeLimitBytes)) ?
          token_sum_t'(ChargeLimitBytes) : token_sum_t'(bytes);
    end
    next = token_sum_t'(tokens) + token_sum_t'(rate) - (charge <<< FractionBits);
    if (next > TokenCap) next = TokenCap;
    if (next < TokenFloor) next = TokenFloor;
    return tokens_t'(next);
  endfunction

  // Shapers
  // The grant is registered before it is charged, which keeps the token add
  // off the decide stage. The buckets run one cycle late.
  grant_t grant_q;
  tokens_t [NumPorts-1:0] port_tokens_q;
  tokens_t root_tokens_q;
  logic [NumPorts-1:0] port_ok;
  logic root_ok;
  logic [PortIndexBits-1:0] grant_port;

  assign grant_port = grant_q.flow.row[RowBits-1:ClassBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      port_tokens_q <= '0;
      root_tokens_q <= '0;
    end else begin
      grant_q <= grant_i;
      for (int port = 0; port < NumPorts; port++) begin
        port_tokens_q[port] <= refill(
            port_tokens_q[port],
            regs_i.port_rate,
            grant_q.valid && 32'(grant_port) == port,
            grant_q.bytes
        );
      end
      root_tokens_q <= refill(root_tokens_q, regs_i.root_rate, grant_q.valid, grant_q.bytes);
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_ok
    assign port_ok[port] = !port_tokens_q[port][TokenBits-1];
  end
  assign root_ok = !root_tokens_q[TokenBits-1];

  // Eligibility bits, one row per (port, class)
  row_bits_t [Rows-1:0] eligible_q;

  // Row requests
  logic [Rows-1:0] row_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_request_q <= '0;
    end else begin
      for (int row = 0; row < Rows; row++) begin
        row_request_q[row] <= |(eligible_q[row] & enable_i) && port_ok[row>>ClassBits] && root_ok;
      end
    end
  end

  // Row choice
  logic row_found;
  // The index is enough, the one-hot forms are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Rows-1:0] row_onehot;
  row_bits_t from_onehot;
  row_bits_t any_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  row_t row_index;
  logic row_valid_q;
  row_t row_q;

  aln_rr_arb #(
      .NumReq(Rows)
  ) u_row_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (row_request_q),
      .advance_i    (1'b1),
      .grant_valid_o(row_found),
      .grant_o      (row_onehot),
      .grant_index_o(row_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_q <= '0;
    end else begin
      row_valid_q <= row_found;
      row_q <= row_index;
    end
  end

  // Row read
  logic [Rows-1:0][ColumnBits-1:0] column_pointer_q;
  logic column_valid_q;
  row_t column_row_q;
  row_bits_t column_bits_q;
  row_bits_t column_from_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_valid_q <= 1'b0;
      column_row_q   <= '0;
      column_bits_q  <= '0;
      column_from_q  <= '0;
    end else begin
      column_valid_q <= row_valid_q;
      column_row_q   <= row_q;
      column_bits_q  <= eligible_q[row_q] & enable_i;
      column_from_q  <= ~((row_bits_t'(1) << column_pointer_q[row_q]) - 1'b1);
    end
  end

  // Source choice
  // The row was read a cycle ago, so the flow picked in the previous cycle
  // may still show and is masked out.
  logic last_valid_q;
  row_t last_row_q;
  row_bits_t last_column_q;
  row_bits_t candidates;
  logic from_found;
  logic [ColumnBits-1:0] from_index;
  logic any_found;
  logic [ColumnBits-1:0] any_index;
  logic [ColumnBits-1:0] column;
  logic take;
  logic pick_valid_q;
  flow_t pick_flow_q;

  assign candidates = column_bits_q &
      ~((last_valid_q && last_row_q == column_row_q) ? last_column_q : '0);

  aln_ffs #(
      .Width(Columns)
  ) u_from_ffs (
      .vec_i   (candidates & column_from_q),
      .valid_o (from_found),
      .index_o (from_index),
      .onehot_o(from_onehot)
  );

  aln_ffs #(
      .Width(Columns)
  ) u_any_ffs (
      .vec_i   (candidates),
      .valid_o (any_found),
      .index_o (any_index),
      .onehot_o(any_onehot)
  );

  assign column = from_found ? from_index : any_index;
  assign take   = column_valid_q && any_found && (!pick_valid_q || pick_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_flow_q <= '0;
      last_valid_q <= 1'b0;
      last_row_q <= '0;
      last_column_q <= '0;
      column_pointer_q <= '0;
    end else begin
      last_valid_q  <= take;
      last_row_q    <= column_row_q;
      last_column_q <= row_bits_t'(1) << column;
      if (take) begin
        pick_valid_q <= 1'b1;
        pick_flow_q <= '{source: source_t'(column), row: column_row_q};
        column_pointer_q[column_row_q] <= column + 1'b1;
      end else if (pick_ready_i) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_flow_o  = pick_flow_q;

  // Eligibility updates
  // A pick clears its bit in the same cycle as any other update, and wins,
  // because the grant in flight sets the bit again if the flow still wants.
  row_bits_t [Rows-1:0] eligible_next;

  always_comb begin
    eligible_next = eligible_q;
    if (bit_update_i.valid) begin
      eligible_next[bit_update_i.flow.row][bit_update_i.flow.source] = bit_update_i.eligible;
    end
    if (column_clear_i.valid) begin
      for (int row = 0; row < Rows; row++) begin
        eligible_next[row][column_clear_i.source] = 1'b0;
      end
    end
    if (take) begin
      eligible_next[column_row_q][column] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible_next;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  pick_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(
      pick_flow_o
  ))
  else $error("aln_csched_grant: pick changed before it was taken");

  no_pick_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && last_valid_q && last_row_q == column_row_q |-> !last_column_q[column])
  else $error("aln_csched_grant: flow picked in two cycles in a row");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
