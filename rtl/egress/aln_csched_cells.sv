// VOQ-state input queue. Cells are written whole into a RAM ring, one a
// cycle, and read ahead into a two-cell output stage so that the sequencer
// can take a cell every cycle. Only the header word and the entry words are
// kept, because the CRC word is never read here.
module aln_csched_cells
  import aln_pkg::*;
#(
    parameter int unsigned Depth = 64,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    output logic in_ready_o,
    // The CRC word is not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_cell_t in_cell_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic out_valid_o,
    input logic out_ready_i,
    output aln_cell_t out_cell_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned KeptWords = VoqStateEntriesPerCell + 1;
  localparam int unsigned PointerBits = $clog2(Depth);

  typedef logic [KeptWords-1:0][WordBits-1:0] kept_t;
  typedef logic [PointerBits-1:0] pointer_t;

  pointer_t write_pointer_q;
  pointer_t read_pointer_q;
  logic [CountBits-1:0] stored_q;
  logic read_pending_q;
  logic push;
  logic read;
  kept_t read_data;

  // Output stage
  logic stage_ready;
  logic [1:0] stage_count;
  kept_t stage_data;

  aln_fifo #(
      .data_t(kept_t),
      .Depth (2)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (stage_ready),
      .in_data_i  (read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (stage_data),
      .count_o    (stage_count)
  );

  always_comb begin
    out_cell_o = '0;
    out_cell_o[KeptWords-1:0] = stage_data;
  end

  // Ring
  assign in_ready_o = stored_q != CountBits'(Depth);
  assign push = in_valid_i && in_ready_o;

  // A read is started only when the stage will have room for it, counting
  // the read still on its way and the pop of this cycle
  assign read = stored_q != '0 &&
      (2'(stage_count) + 2'(read_pending_q) - 2'(out_valid_o && out_ready_i)) < 2'd2;

  aln_ram_1r1w #(
      .Depth (Depth),
      .data_t(kept_t)
  ) u_ring (
      .clk_i    (clk_i),
      .wr_en_i  (push),
      .wr_addr_i(write_pointer_q),
      .wr_data_i(in_cell_i[KeptWords-1:0]),
      .rd_en_i  (read),
      .rd_addr_i(read_pointer_q),
      .rd_data_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
    end else begin
      read_pending_q <= read;
      if (push) write_pointer_q <= write_pointer_q + 1'b1;
      if (read) read_pointer_q <= read_pointer_q + 1'b1;
      stored_q <= stored_q + CountBits'(push) - CountBits'(read);
    end
  end

  assign count_o = stored_q + CountBits'(stage_count) + CountBits'(read_pending_q);

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  if (2 ** PointerBits != Depth) begin : g_depth_check
    $error("aln_csched_cells: depth must be a power of two");
  end

  stage_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> stage_ready)
  else $error("aln_csched_cells: read data arrived at a full output stage");

  stored_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_q <= CountBits'(Depth))
  else $error("aln_csched_cells: %0d cells stored in %0d slots", stored_q, Depth);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
