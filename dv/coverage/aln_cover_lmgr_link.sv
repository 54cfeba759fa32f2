// Cover points of one link state machine: every transition it can take
module aln_cover_lmgr_link (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] state,
    input logic [2:0] next_state
);

  localparam logic [2:0] Down = 3'd0;
  localparam logic [2:0] Align = 3'd1;
  localparam logic [2:0] Handshake = 3'd2;
  localparam logic [2:0] Up = 3'd3;
  localparam logic [2:0] Retrain = 3'd4;
  localparam logic [2:0] Failed = 3'd5;

  state_down_to_align : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Down && next_state == Align);
  state_align_to_handshake : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Align && next_state == Handshake);
  state_align_to_failed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Align && next_state == Failed);
  state_handshake_to_up : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Handshake && next_state == Up);
  state_handshake_to_failed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Handshake && next_state == Failed);
  state_up_to_retrain : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Up && next_state == Retrain);
  state_up_to_failed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Up && next_state == Failed);
  state_retrain_to_up : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Retrain && next_state == Up);
  state_retrain_to_failed : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Retrain && next_state == Failed);
  state_failed_to_down : cover property (@(posedge clk_i) disable iff (!rst_ni)
      state == Failed && next_state == Down);

endmodule

bind aln_lmgr_link aln_cover_lmgr_link u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .state     (state_q),
    .next_state(state_d)
);
