// Storage of the proof RAM wrapper, left as a black box
(* blackbox *)
module aln_eqy_ram_core #(
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrWidth = 6,
    parameter int unsigned Width = 128
) (
    input  logic                 clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);
endmodule
