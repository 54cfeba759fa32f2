// RAM wrapper for equivalence proofs: the array is a black box shared by
// gold and gate, and an address or write data reaches it only with its
// enable, as in the RTL wrapper, whose read data holds while no read is enabled.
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

  aln_eqy_ram_core #(
      .Depth    (Depth),
      .AddrWidth(AddrWidth),
      .Width    ($bits(data_t))
  ) u_core (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_en_i ? wr_addr_i : '0),
      .wr_data_i(wr_en_i ? wr_data_i : '0),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_en_i ? rd_addr_i : '0),
      .rd_data_o(rd_data_o)
  );

endmodule
