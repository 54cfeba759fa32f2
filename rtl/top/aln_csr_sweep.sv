// Counter table for many events a cycle, one RAM row per entry.
// Events land in small per-entry pre-counters in flops, and a sweep visits
// one row a cycle, adds the row's pre-counts to the RAM copy and writes it
// back, so every row is brought up to date once per Entries cycles. A
// snapshot of one counter is taken from the write-back of its row.
module aln_csr_sweep #(
    parameter int unsigned Entries = 24,
    parameter int unsigned Counters = 31,
    parameter int unsigned CountBits = 48,
    localparam int unsigned EntryBits = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned CounterBits = (Counters > 1) ? $clog2(Counters) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Entries-1:0][Counters-1:0] events_i,

    input  logic                   snapshot_valid_i,
    input  logic [  EntryBits-1:0] snapshot_entry_i,
    input  logic [CounterBits-1:0] snapshot_counter_i,
    output logic                   snapshot_done_o,
    output logic [  CountBits-1:0] snapshot_value_o,

    output logic init_done_o
);

  // A row is taken again Entries cycles after its last take, and the clear
  // pass adds up to Entries cycles before the first take.
  localparam int unsigned PreBits = $clog2(2 * Entries + 1);

  typedef logic [Counters-1:0][CountBits-1:0] row_t;
  typedef logic [Counters-1:0][PreBits-1:0] pre_row_t;

  pre_row_t [Entries-1:0] pre_q;
  logic clearing_q;
  logic [EntryBits-1:0] pointer_q;
  logic [EntryBits-1:0] next_pointer;

  logic take_valid_q;
  logic [EntryBits-1:0] take_entry_q;
  pre_row_t take_counts_q;
  logic take_snapshot_q;

  row_t read_row;
  logic sum_valid_q;
  logic [EntryBits-1:0] sum_entry_q;
  row_t sum_q;
  logic sum_snapshot_q;

  logic pending_q;
  logic [EntryBits-1:0] pending_entry_q;
  logic [CounterBits-1:0] pending_counter_q;
  logic take_now;
  logic snapshot_take;

  logic write_enable;
  logic [EntryBits-1:0] write_entry;
  row_t write_row;

  assign next_pointer = (pointer_q == EntryBits'(Entries - 1)) ? '0 : pointer_q + 1'b1;
  assign take_now = !clearing_q;
  assign snapshot_take = take_now && pending_q && !snapshot_valid_i && pointer_q == pending_entry_q;

  // Clear pass, then the sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q <= 1'b1;
      pointer_q  <= '0;
    end else begin
      pointer_q <= next_pointer;
      if (clearing_q && pointer_q == EntryBits'(Entries - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // Pre-counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        for (int counter = 0; counter < Counters; counter++) begin
          if (take_now && pointer_q == EntryBits'(entry)) begin
            pre_q[entry][counter] <= PreBits'(events_i[entry][counter]);
          end else begin
            pre_q[entry][counter] <= pre_q[entry][counter] + PreBits'(events_i[entry][counter]);
          end
        end
      end
    end
  end

  // Take stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q    <= 1'b0;
      take_entry_q    <= '0;
      take_counts_q   <= '0;
      take_snapshot_q <= 1'b0;
    end else begin
      take_valid_q    <= take_now;
      take_entry_q    <= pointer_q;
      take_counts_q   <= pre_q[pointer_q];
      take_snapshot_q <= snapshot_take;
    end
  end

  // Add stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q    <= 1'b0;
      sum_entry_q    <= '0;
      sum_q          <= '0;
      sum_snapshot_q <= 1'b0;
    end else begin
      sum_valid_q    <= take_valid_q;
      sum_entry_q    <= take_entry_q;
      sum_snapshot_q <= take_snapshot_q && !snapshot_valid_i;
      for (int counter = 0; counter < Counters; counter++) begin
        sum_q[counter] <= read_row[counter] + CountBits'(take_counts_q[counter]);
      end
    end
  end

  // Counter rows
  assign write_enable = clearing_q || sum_valid_q;
  assign write_entry  = clearing_q ? pointer_q : sum_entry_q;
  assign write_row    = clearing_q ? '0 : sum_q;

  aln_ram_1r1w #(
      .Depth (Entries),
      .data_t(row_t)
  ) u_rows (
      .clk_i    (clk_i),
      .wr_en_i  (write_enable),
      .wr_addr_i(write_entry),
      .wr_data_i(write_row),
      .rd_en_i  (take_now),
      .rd_addr_i(pointer_q),
      .rd_data_o(read_row)
  );

  // Snapshot of one counter. A new request drops one still in the pipeline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= 1'b0;
      pending_entry_q   <= '0;
      pending_counter_q <= '0;
      snapshot_done_o   <= 1'b0;
      snapshot_value_o  <= '0;
    end else begin
      snapshot_done_o <= 1'b0;
      if (snapshot_valid_i) begin
        pending_q         <= 1'b1;
        pending_entry_q   <= snapshot_entry_i;
        pending_counter_q <= snapshot_counter_i;
      end else if (snapshot_take) begin
        pending_q <= 1'b0;
      end
      if (sum_snapshot_q && !snapshot_valid_i) begin
        snapshot_done_o  <= 1'b1;
        snapshot_value_o <= sum_q[pending_counter_q];
      end
    end
  end

  assign init_done_o = !clearing_q;

`ifndef SYNTHESIS
  initial begin
    assert (Entries >= 3)
    else $error("aln_csr_sweep: a row must not be read before its write-back lands");
  end

  snapshot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snapshot_valid_i |-> 32'(snapshot_entry_i) < Entries && 32'(snapshot_counter_i) < Counters)
  else $error("aln_csr_sweep: snapshot of a counter that does not exist");

  for (genvar entry = 0; entry < Entries; entry++) begin : g_pre_check
    for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
      pre_count_no_wrap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pre_q[entry][counter] != '1 || !events_i[entry][counter] ||
          (take_now && pointer_q == EntryBits'(entry)))
      else $error("aln_csr_sweep: pre-counter %0d of row %0d wrapped", counter, entry);
    end
  end

  write_back_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_q |-> !clearing_q)
  else $error("aln_csr_sweep: write-back during the clear pass");
`endif

endmodule
