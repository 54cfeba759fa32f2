// Synchronous FIFO in flops with valid/ready on both sides
module aln_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);

  data_t slots[Depth];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  // Handshakes
  // No push is taken while flush_i is high, so nothing accepted is lost. A pop
  // in the flush cycle still completes.
  assign in_ready_o = (count_q != CountWidth'(Depth)) && !flush_i;
  assign out_valid_o = count_q != '0;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  assign out_data_o = slots[read_pointer_q];
  assign count_o = count_q;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      slots[write_pointer_q] <= in_data_i;
    end
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else if (flush_i) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CountWidth'(Depth))
  else $error("aln_fifo: push while full");

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("aln_fifo: pop while empty");

  if (2 ** CountWidth - 1 > Depth) begin : g_count_check
    count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth))
    else $error("aln_fifo: count %0d beyond depth %0d", count_q, Depth);
  end

  logic out_stalled;
  assign out_stalled = out_valid_o && !out_ready_i && !flush_i;

  out_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(
      out_data_o
  ) && out_valid_o)
  else $error("aln_fifo: output withdrawn or changed before ready");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
