// Layout build of the 1R1W RAM wrapper, tiled from ASAP7 register-file macros
//
// The layout flow reads this file in place of the behavioural wrapper. A RAM
// of more than 4,096 bits is built from fakeregfile_128x64 macros, a row of
// macros for every 128 words and a column for every 64 bits, with the row of
// the last read registered to select the read data. Smaller RAMs stay flops.
module aln_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter type data_t = logic [127:0],
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  wr_en_i,
    input  logic  [AddrWidth-1:0] wr_addr_i,
    input  data_t                 wr_data_i,
    input  logic                  rd_en_i,
    input  logic  [AddrWidth-1:0] rd_addr_i,
    output data_t                 rd_data_o
);

  localparam int unsigned Bits = $bits(data_t);
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroAddrWidth = 7;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Bits + MacroBits - 1) / MacroBits;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

  if (Depth * Bits <= 4096) begin : g_flops
    data_t memory[Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        memory[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= memory[rd_addr_i];
      end
    end
  end else begin : g_macros
    logic [Columns*MacroBits-1:0] write_word;
    logic [Rows-1:0][Columns*MacroBits-1:0] read_word;
    logic [MacroAddrWidth-1:0] write_index;
    logic [MacroAddrWidth-1:0] read_index;
    logic [RowBits-1:0] write_row;
    logic [RowBits-1:0] read_row;
    logic [RowBits-1:0] read_row_q;

    assign write_word = (Columns * MacroBits)'(wr_data_i);

    // Address split
    // A RAM of fewer than 128 words leaves the upper macro address bits at zero.
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign write_index = wr_addr_i[MacroAddrWidth-1:0];
      assign read_index  = rd_addr_i[MacroAddrWidth-1:0];
      assign write_row   = RowBits'(wr_addr_i >> MacroAddrWidth);
      assign read_row    = RowBits'(rd_addr_i >> MacroAddrWidth);
    end else begin : g_one_row
      assign write_index = MacroAddrWidth'(wr_addr_i);
      assign read_index  = MacroAddrWidth'(rd_addr_i);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        read_row_q <= read_row;
      end
    end

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i && read_row == RowBits'(row)),
            .raddr_in (read_index),
            .rdata_out(read_word[row][column*MacroBits+:MacroBits]),
            .wclk     (clk_i),
            .wen_in   (wr_en_i && write_row == RowBits'(row)),
            .waddr_in (write_index),
            .wdata_in (write_word[column*MacroBits+:MacroBits]),
            .wmask_in ({MacroBits{1'b1}})
        );
      end
    end

    assign rd_data_o = data_t'(read_word[read_row_q][Bits-1:0]);
  end

endmodule
