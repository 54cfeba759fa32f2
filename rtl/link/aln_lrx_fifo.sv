// Receive FIFO of one link, ahead of the cell slots that face the merge.
// Cells that find the slots busy are written here a word a cycle, and a cell
// that fails its verdict is taken back by moving the write pointer to the last
// accepted cell. Waiting cells leave a word a cycle when the slots have room,
// with the length read from the header word as it comes out of the RAM. XOFF
// follows the words of waiting cells.
module aln_lrx_fifo
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg,
    localparam int unsigned Depth = Cfg.rx_fifo_words,
    localparam int unsigned AddrBits = $clog2(Depth),
    localparam int unsigned PointerBits = AddrBits + 1,
    localparam int unsigned WordIndexBits = $clog2(CellWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // Cell words on their way in, and the verdict of the cell
    input  logic      write_i,
    input  aln_word_t write_word_i,
    input  logic      cell_done_i,
    input  logic      accept_i,
    input  logic      discard_i,
    output logic      room_o,
    output logic      empty_o,

    // Waiting cells toward the slots, one cycle after the read
    input  logic                          move_room_i,
    output logic                          out_valid_o,
    output logic      [WordIndexBits-1:0] out_index_o,
    output logic                          out_last_o,
    output aln_word_t                     out_word_o,

    output logic xoff_o
);

  typedef logic [PointerBits-1:0] pointer_t;

  pointer_t write_q;
  pointer_t commit_q;
  pointer_t read_q;
  pointer_t write_next;
  logic [PointerBits-1:0] written;
  logic [PointerBits-1:0] waiting;
  logic write;

  logic moving_q;
  logic [WordIndexBits-1:0] issue_index_q;
  logic [LenWordsBits-1:0] move_len_q;
  logic out_valid_q;
  logic [WordIndexBits-1:0] out_index_q;
  logic out_last_q;
  logic xoff_q;

  logic start;
  logic issue;
  logic issue_last;
  aln_word_t read_word;
  // Only the length field of the header word is read here
  /* verilator lint_off UNUSEDSIGNAL */
  aln_cell_hdr_t out_header;
  /* verilator lint_on UNUSEDSIGNAL */

  // Levels
  assign written = write_q - read_q;
  assign waiting = commit_q - read_q;
  assign room_o = 32'(written) < Depth;
  assign empty_o = write_q == read_q && !moving_q && !out_valid_q;

  // Write side
  // A cell that fails its verdict, or is cut off by a restart, goes back to
  // the last accepted cell. Its last word is written in the verdict cycle, so
  // an accepted cell commits up to the pointer after that word.
  assign write = write_i && room_o;
  assign write_next = write_q + pointer_t'(write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q  <= '0;
      commit_q <= '0;
    end else if (discard_i) begin
      write_q <= commit_q;
    end else if (cell_done_i) begin
      if (accept_i) begin
        write_q  <= write_next;
        commit_q <= write_next;
      end else begin
        write_q <= commit_q;
      end
    end else begin
      write_q <= write_next;
    end
  end

  // Read side
  // Cells are at least four words long, so the length read with word 0 is
  // known before word 3 is issued.
  assign start = !moving_q && waiting != '0 && move_room_i;
  assign issue_last = moving_q && 32'(issue_index_q) >= MinCellWords - 1 &&
      32'(issue_index_q) + 1 == 32'(move_len_q);
  assign issue = start || moving_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= '0;
      moving_q      <= 1'b0;
      issue_index_q <= '0;
      out_valid_q   <= 1'b0;
      out_index_q   <= '0;
      out_last_q    <= 1'b0;
    end else begin
      if (issue) begin
        read_q <= read_q + 1'b1;
      end
      if (start) begin
        moving_q      <= 1'b1;
        issue_index_q <= WordIndexBits'(1);
      end else if (moving_q) begin
        moving_q      <= !issue_last;
        issue_index_q <= issue_index_q + 1'b1;
      end
      out_valid_q <= issue;
      out_index_q <= start ? '0 : issue_index_q;
      out_last_q  <= issue_last;
    end
  end

  assign out_header = aln_cell_hdr_t'(read_word[HeaderBits-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_len_q <= LenWordsBits'(CellWords);
    end else if (out_valid_q && out_index_q == '0) begin
      move_len_q <= out_header.len_words;
    end
  end

  aln_ram_1r1w #(
      .Depth (Depth),
      .data_t(aln_word_t)
  ) u_words (
      .clk_i    (clk_i),
      .wr_en_i  (write),
      .wr_addr_i(write_q[AddrBits-1:0]),
      .wr_data_i(write_word_i),
      .rd_en_i  (issue),
      .rd_addr_i(read_q[AddrBits-1:0]),
      .rd_data_o(read_word)
  );

  assign out_valid_o = out_valid_q;
  assign out_index_o = out_index_q;
  assign out_last_o  = out_last_q;
  assign out_word_o  = read_word;

  // XOFF from the words of waiting cells, with a gap between the levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q <= 1'b0;
    end else if (32'(waiting) >= Cfg.rx_xoff_words) begin
      xoff_q <= 1'b1;
    end else if (32'(waiting) < Cfg.rx_xon_words) begin
      xoff_q <= 1'b0;
    end
  end

  assign xoff_o = xoff_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(written) <= Depth)
  else $error("aln_lrx_fifo: %0d words written of %0d", written, Depth);

  commit_between_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting <= written)
  else $error("aln_lrx_fifo: accepted words beyond the written ones");

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> waiting != '0)
  else $error("aln_lrx_fifo: read of a word no accepted cell holds");

  move_within_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && out_index_q == '0 |-> out_header.len_words >= LenWordsBits'(MinCellWords) &&
      out_header.len_words <= LenWordsBits'(CellWords))
  else $error("aln_lrx_fifo: waiting cell with a bad length");

  xoff_at_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(waiting) >= Cfg.rx_xoff_words |=> xoff_q)
  else $error("aln_lrx_fifo: no XOFF with %0d words waiting", $past(waiting));

  xon_below_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(waiting) < Cfg.rx_xon_words |=> !xoff_q)
  else $error("aln_lrx_fifo: XOFF with %0d words waiting", $past(waiting));

  levels_ordered :
  assert property (@(posedge clk_i) Cfg.rx_xon_words < Cfg.rx_xoff_words &&
                   Cfg.rx_xoff_words + CellWords <= Depth)
  else $error("aln_lrx_fifo: XON level not below the XOFF level");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
