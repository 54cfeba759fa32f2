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

  // Named, so that a proof can merge the write enable's partition with these
  logic [AddrWidth-1:0] write_address;
  data_t write_data;
  logic [AddrWidth-1:0] read_address;

  assign write_address = wr_en_i ? wr_addr_i : '0;
  assign write_data = wr_en_i ? wr_data_i : '0;
  assign read_address = rd_en_i ? rd_addr_i : '0;

  aln_eqy_ram_core #(
      .Depth    (Depth),
      .AddrWidth(AddrWidth),
      .Width    ($bits(data_t))
  ) u_core (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(write_address),
      .wr_data_i(write_data),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(read_address),
      .rd_data_o(rd_data_o)
  );

endmodule
