// Cell buffers of one receiver, toward the egress merge.
// Five slots in flops are used in turn: up to four hold received cells in
// arrival order and the next one takes the words of the cell on the wire, so
// a cell is never copied. A rejected cell leaves its slot to the next cell.
// XOFF is asked for from two held cells on. It reaches the far transmitter
// only after the link latency, so the two further slots are what covers the
// merge's wait for a link under a burst of short cells.
module aln_lrx_buf
  import aln_pkg::*;
#(
    localparam int unsigned WordIndexBits = $clog2(CellWords)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          word_valid_i,
    input logic      [WordIndexBits-1:0] word_index_i,
    input aln_word_t                     word_i,
    input logic                          accept_i,

    output aln_rx_cell_t cell_o,
    input  logic         pop_i,
    output logic         full_o,
    output logic         xoff_o
);

  localparam int unsigned Held = 4;
  localparam int unsigned NumSlots = Held + 1;
  localparam int unsigned XoffLevel = 2;
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned CountBits = $clog2(Held + 1);

  typedef logic [SlotBits-1:0] slot_index_t;

  aln_cell_t slots_q[NumSlots];
  slot_index_t head_q;
  logic [CountBits-1:0] count_q;
  slot_index_t fill;
  logic pop;
  aln_cell_t head_cell;
  logic [LenWordsBits-1:0] head_len;
  // Only the length field of the head header is needed
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t head_header;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slot_index_t next_slot(slot_index_t slot);
    return (slot == slot_index_t'(NumSlots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Slot that takes the words on the wire
  always_comb begin
    fill = head_q;
    for (int step = 0; step < Held; step++) begin
      if (32'(step) < 32'(count_q)) begin
        fill = next_slot(fill);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      slots_q[fill][word_index_i] <= word_i;
    end
  end

  // Order of the held cells
  assign pop = pop_i && count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= next_slot(head_q);
      end
      count_q <= count_q + CountBits'(accept_i) - CountBits'(pop);
    end
  end

  // Head cell
  // Words past the cell length still hold an older cell, so they are shown
  // as zero.
  assign head_cell = slots_q[head_q];
  assign head_header = aln_cell_hdr_t'(head_cell[0][HeaderBits-1:0]);
  assign head_len = head_header.len_words;

  always_comb begin
    cell_o.valid  = count_q != '0;
    cell_o.second = xoff_o;
    for (int word = 0; word < CellWords; word++) begin
      cell_o.data[word] = (32'(word) < 32'(head_len)) ? head_cell[word] : '0;
    end
  end

  // A head popped in this cycle frees its slot for a cell that completes now
  assign full_o = 32'(count_q) == Held && !pop;
  assign xoff_o = 32'(count_q) >= XoffLevel;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  no_accept_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !full_o)
  else $error("aln_lrx_buf: cell accepted with every buffer full");

  count_within_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Held)
  else $error("aln_lrx_buf: %0d cells held", count_q);

  pop_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> cell_o.valid)
  else $error("aln_lrx_buf: pop with no cell");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
