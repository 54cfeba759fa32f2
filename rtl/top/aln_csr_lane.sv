// Counter table fed by one update a cycle, such as one merge lane of the
// reorder unit. Each update adds one to some columns of one row in a
// read-modify-write pipeline that forwards its own recent write-backs. A
// mirror RAM takes the same writes and gives software a read port of its
// own, so a counter read never holds up an update.
module aln_csr_lane #(
    parameter  int unsigned Entries   = 512,
    parameter  int unsigned Columns   = 5,
    parameter  int unsigned CountBits = 48,
    localparam int unsigned EntryBits = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [EntryBits-1:0] update_entry_i,
    input logic [  Columns-1:0] update_columns_i,

    input  logic                                read_valid_i,
    input  logic [EntryBits-1:0]                read_entry_i,
    output logic [  Columns-1:0][CountBits-1:0] read_row_o,

    output logic init_done_o
);

  typedef logic [Columns-1:0][CountBits-1:0] row_t;

  logic clearing_q;
  logic [EntryBits-1:0] clear_entry_q;

  logic update_valid;
  logic fetch_valid_q;
  logic [EntryBits-1:0] fetch_entry_q;
  logic [Columns-1:0] fetch_columns_q;
  row_t fetch_row;

  logic write_valid_q;
  logic [EntryBits-1:0] write_entry_q;
  row_t write_row_q;
  logic written_valid_q;
  logic [EntryBits-1:0] written_entry_q;
  row_t written_row_q;

  row_t base_row;
  logic write_enable;
  logic [EntryBits-1:0] write_entry;
  row_t write_row;

  assign update_valid = |update_columns_i && !clearing_q;

  // Clear pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q    <= 1'b1;
      clear_entry_q <= '0;
    end else if (clearing_q) begin
      clear_entry_q <= clear_entry_q + 1'b1;
      if (clear_entry_q == EntryBits'(Entries - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // Fetch stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      fetch_entry_q   <= '0;
      fetch_columns_q <= '0;
    end else begin
      fetch_valid_q   <= update_valid;
      fetch_entry_q   <= update_entry_i;
      fetch_columns_q <= update_columns_i;
    end
  end

  // The RAM returns the old row for a write in the cycle of the read, so
  // the two write-backs that the read can have missed are forwarded.
  always_comb begin
    base_row = fetch_row;
    if (written_valid_q && written_entry_q == fetch_entry_q) begin
      base_row = written_row_q;
    end
    if (write_valid_q && write_entry_q == fetch_entry_q) begin
      base_row = write_row_q;
    end
  end

  // Add stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= 1'b0;
      write_entry_q   <= '0;
      write_row_q     <= '0;
      written_valid_q <= 1'b0;
      written_entry_q <= '0;
      written_row_q   <= '0;
    end else begin
      write_valid_q   <= fetch_valid_q;
      write_entry_q   <= fetch_entry_q;
      written_valid_q <= write_valid_q;
      written_entry_q <= write_entry_q;
      written_row_q   <= write_row_q;
      for (int column = 0; column < Columns; column++) begin
        write_row_q[column] <= base_row[column] + CountBits'(fetch_columns_q[column]);
      end
    end
  end

  assign write_enable = clearing_q || write_valid_q;
  assign write_entry  = clearing_q ? clear_entry_q : write_entry_q;
  assign write_row    = clearing_q ? '0 : write_row_q;

  // Working copy and mirror
  aln_ram_1r1w #(
      .Depth (Entries),
      .data_t(row_t)
  ) u_rows (
      .clk_i    (clk_i),
      .wr_en_i  (write_enable),
      .wr_addr_i(write_entry),
      .wr_data_i(write_row),
      .rd_en_i  (update_valid),
      .rd_addr_i(update_entry_i),
      .rd_data_o(fetch_row)
  );

  aln_ram_1r1w #(
      .Depth (Entries),
      .data_t(row_t)
  ) u_mirror (
      .clk_i    (clk_i),
      .wr_en_i  (write_enable),
      .wr_addr_i(write_entry),
      .wr_data_i(write_row),
      .rd_en_i  (read_valid_i),
      .rd_addr_i(read_entry_i),
      .rd_data_o(read_row_o)
  );

  assign init_done_o = !clearing_q;

`ifndef SYNTHESIS
  no_update_while_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clearing_q |-> !(|update_columns_i))
  else $error("aln_csr_lane: update during the clear pass is lost");

  entry_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid |-> 32'(update_entry_i) < Entries)
  else $error("aln_csr_lane: update of row %0d beyond %0d", update_entry_i, Entries);

  write_after_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_q |-> !clearing_q)
  else $error("aln_csr_lane: write-back during the clear pass");
`endif

endmodule
