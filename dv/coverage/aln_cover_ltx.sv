// Cover points of one transmitter: REPLAY_NUM rollover against the cell leaving
module aln_cover_ltx (
    input logic clk_i,
    input logic rst_ni,
    input logic rollover,
    input logic busy,
    input logic start
);

  // The rollover is decided while a cell is on its way out, past its first word
  corner_rollover_mid_cell : cover property (@(posedge clk_i) disable iff (!rst_ni)
      rollover && busy && !start);

  rollover_between_cells : cover property (@(posedge clk_i) disable iff (!rst_ni)
      rollover && !busy);

endmodule

bind aln_ltx aln_cover_ltx u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rollover(retrain_event),
    .busy    (busy),
    .start   (start)
);
