// Two aln_crc16 widths side by side for the C++ test
module tb_aln_crc16 (
    input  logic [8*14-1:0] control_data_i,
    output logic [    15:0] control_crc_o,
    input  logic [ 8*9-1:0] check_data_i,
    output logic [    15:0] check_crc_o
);

  aln_crc16 #(
      .NumBytes(14)
  ) u_control_crc (
      .data_i(control_data_i),
      .crc_o (control_crc_o)
  );

  aln_crc16 #(
      .NumBytes(9)
  ) u_check_crc (
      .data_i(check_data_i),
      .crc_o (check_crc_o)
  );

endmodule
