// Cover points of error capture: every error class raised
module aln_cover_csr_errors #(
    parameter int unsigned Classes = 18
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Classes-1:0] fire
);

  // Bits as in INT_STATUS
  error_link_crc : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[0]);
  error_link_framing : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[1]);
  error_link_protocol : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[2]);
  error_link_malformed : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[3]);
  error_ring_ecc_corrected : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[4]);
  error_ring_ecc_uncorrectable : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[5]);
  error_link_retrain : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[6]);
  error_link_failed : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[7]);
  error_spray_drop : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[8]);
  error_tm_error : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[9]);
  error_credit_error : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[10]);
  error_context_drop : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[11]);
  error_context_timeout : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[12]);
  error_buffer_ecc_corrected : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[13]);
  error_buffer_ecc_uncorrectable : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[14]);
  error_reasm_error : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[15]);
  error_control_dropped : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[16]);
  error_link_damped : cover property (@(posedge clk_i) disable iff (!rst_ni) fire[17]);

endmodule

bind aln_csr_errors aln_cover_csr_errors #(
    .Classes(Classes)
) u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .fire  (fire_i)
);
