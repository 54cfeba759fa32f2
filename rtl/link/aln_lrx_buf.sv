// Receive buffer of one link: four held cells toward the egress merge, a
// fifth slot for the cell in assembly, and the receive FIFO behind them.
// A cell that starts while four cells are held, or while the FIFO is busy,
// goes through the FIFO, any other straight into the fifth slot. Slots are
// used in turn, so a cell is never copied once it is in one. XOFF comes from
// the FIFO, so the slots only decide the merge's urgency bit.
module aln_lrx_buf
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    localparam int unsigned WordIndexBits = $clog2(CellWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic restart_i,

    input  logic                          word_valid_i,
    input  logic      [WordIndexBits-1:0] word_index_i,
    input  aln_word_t                     word_i,
    input  logic                          cell_done_i,
    input  logic                          accept_i,
    output logic                          overrun_o,

    output aln_rx_cell_t cell_o,
    input  logic         pop_i,
    output logic         xoff_o
);

  localparam int unsigned Held = Cfg.rx_held_cells;
  localparam int unsigned NumSlots = Held + 1;
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned CountBits = $clog2(Held + 1);

  typedef logic [SlotBits-1:0] slot_index_t;

  aln_cell_t slots_q[NumSlots];
  slot_index_t head_q;
  logic [CountBits-1:0] count_q;
  logic via_fifo_q;
  logic lost_q;
  slot_index_t fill;
  logic pop;
  logic cell_start;
  logic via_fifo;
  logic fifo_room;
  logic fifo_empty;
  logic direct_accept;
  logic move_room;
  logic move_valid;
  logic [WordIndexBits-1:0] move_index;
  logic move_last;
  aln_word_t move_word;
  logic slot_write;
  logic [WordIndexBits-1:0] slot_index;
  aln_word_t slot_word;
  aln_cell_t head_cell;
  logic [LenWordsBits-1:0] head_len;
  // Only the length field of the head header is needed
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t head_header;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic slot_index_t next_slot(slot_index_t slot);
    return (slot == slot_index_t'(NumSlots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Route of the cell on the wire
  // The route is chosen at the first word. A direct cell finds fewer than four
  // cells held and nothing in the FIFO, so its slot stays free until it ends.
  assign cell_start = word_valid_i && word_index_i == '0;
  assign via_fifo   = cell_start ? (32'(count_q) >= Held || !fifo_empty) : via_fifo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      via_fifo_q <= 1'b0;
      lost_q     <= 1'b0;
    end else begin
      if (cell_start) begin
        via_fifo_q <= via_fifo;
      end
      if (cell_start || cell_done_i) begin
        lost_q <= 1'b0;
      end
      if (word_valid_i && via_fifo && !fifo_room && !cell_done_i) begin
        lost_q <= 1'b1;
      end
    end
  end

  // A word that finds the FIFO full makes its cell an overrun
  assign overrun_o = via_fifo && (lost_q || (word_valid_i && !fifo_room));

  // Receive FIFO
  // The FIFO starts a cell toward the slots only while fewer than four cells
  // are held, counting a cell whose last word lands in this cycle.
  assign move_room = 32'(count_q) + 32'(move_valid && move_last) < Held;

  aln_lrx_fifo #(
      .Cfg(Cfg)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (word_valid_i && via_fifo),
      .write_word_i(word_i),
      .cell_done_i (cell_done_i && via_fifo),
      .accept_i    (accept_i),
      .discard_i   (restart_i),
      .room_o      (fifo_room),
      .empty_o     (fifo_empty),
      .move_room_i (move_room),
      .out_valid_o (move_valid),
      .out_index_o (move_index),
      .out_last_o  (move_last),
      .out_word_o  (move_word),
      .xoff_o      (xoff_o)
  );

  // Slot that takes the next cell
  always_comb begin
    fill = head_q;
    for (int step = 0; step < Held; step++) begin
      if (32'(step) < 32'(count_q)) begin
        fill = next_slot(fill);
      end
    end
  end

  assign slot_write = move_valid || (word_valid_i && !via_fifo);
  assign slot_index = move_valid ? move_index : word_index_i;
  assign slot_word  = move_valid ? move_word : word_i;

  always_ff @(posedge clk_i) begin
    if (slot_write) begin
      slots_q[fill][slot_index] <= slot_word;
    end
  end

  // Order of the held cells
  assign pop = pop_i && count_q != '0;
  assign direct_accept = accept_i && !via_fifo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= next_slot(head_q);
      end
      count_q <= count_q + CountBits'(direct_accept || (move_valid && move_last)) - CountBits'(pop);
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
    cell_o.second = count_q >= CountBits'(2);
    for (int word = 0; word < CellWords; word++) begin
      cell_o.data[word] = (32'(word) < 32'(head_len)) ? head_cell[word] : '0;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  count_within_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Held)
  else $error("aln_lrx_buf: %0d cells held", count_q);

  direct_cell_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) direct_accept |-> 32'(count_q) < Held)
  else $error("aln_lrx_buf: direct cell accepted with every slot held");

  one_writer_a_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(move_valid && word_valid_i && !via_fifo))
  else $error("aln_lrx_buf: FIFO and wire write the fifth slot together");

  moved_cell_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_valid && move_last |-> 32'(count_q) < Held)
  else $error("aln_lrx_buf: waiting cell moved with every slot held");

  pop_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> cell_o.valid)
  else $error("aln_lrx_buf: pop with no cell");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
