// Behavioural 1R1W RAM, one write and one registered read a cycle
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

  data_t memory[Depth];

  // Write port
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      memory[wr_addr_i] <= wr_data_i;
    end
  end

  // Read port
  // A read and a write of the same address in one cycle return the old word.
  // Callers that need the new word must forward it themselves.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= memory[rd_addr_i];
    end
  end

`ifndef SYNTHESIS
  write_in_range :
  assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < Depth)
  else $error("aln_ram_1r1w: write address %0d beyond depth %0d", wr_addr_i, Depth);

  read_in_range :
  assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < Depth)
  else $error("aln_ram_1r1w: read address %0d beyond depth %0d", rd_addr_i, Depth);
`endif

endmodule
