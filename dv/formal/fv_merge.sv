// Every link head offered to the egress merge is popped within its bound
module fv_merge
  import aln_pkg::*;
  import aln_rob_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input aln_cell_t [NumLinks-1:0] head_data_i,
    input aln_link_mask_t complete_i,
    input logic [RowBanks-1:0] bank_block_i,
    input logic credit_cell_ready_i,
    input logic voq_state_ready_i,
    input logic reach_ready_i,
    input logic [LinkIndexBits-1:0] watched_i
);

  // Any head within ten cycles for every link and three more, and a data head
  // within two cycles for every link and one more
  localparam int unsigned Bound = NumLinks * 10 + 3;
  localparam int unsigned DataBound = NumLinks * 2 + 1;
  localparam int unsigned WaitBits = $clog2(Bound + 2);

  aln_rx_cell_t [NumLinks-1:0] rx_cells;
  aln_link_mask_t rx_pop;
  rob_lane_t [1:0] lanes;
  logic credit_cell_valid;
  aln_cell_t credit_cell;
  logic voq_state_valid;
  aln_cell_t voq_state_cell;
  aln_reach_cell_t reach_cell;
  logic control_dropped;
  aln_control_detail_t control_detail;

  // The buffer has room on both lanes throughout
  aln_rob_merge u_merge (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (1'b1),
      .rx_cells_i         (rx_cells),
      .rx_pop_o           (rx_pop),
      .bank_block_i       (bank_block_i),
      .lane_open_i        (2'b11),
      .lanes_o            (lanes),
      .credit_cell_valid_o(credit_cell_valid),
      .credit_cell_ready_i(credit_cell_ready_i),
      .credit_cell_o      (credit_cell),
      .voq_state_valid_o  (voq_state_valid),
      .voq_state_ready_i  (voq_state_ready_i),
      .voq_state_cell_o   (voq_state_cell),
      .reach_cell_o       (reach_cell),
      .reach_ready_i      (reach_ready_i),
      .control_dropped_o  (control_dropped),
      .control_detail_o   (control_detail)
  );

  // Reset in the first cycle, one link watched for the whole run
  logic started = 1'b0;
  logic [LinkIndexBits-1:0] watched = '0;
  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (!started) begin
      watched <= watched_i;
    end
  end

  // Receivers
  // Each link holds up to four cells and offers the oldest, with the second
  // bit from two cells on. A cell is at least four words of one a cycle, so
  // one completes at most every fourth cycle. A cell that completes with
  // four held and no pop is an overrun and is not kept.
  localparam int unsigned Held = 4;
  localparam int unsigned MinCellCycles = 4;

  logic [2:0] held_q[NumLinks];
  logic [2:0] gap_q[NumLinks];
  aln_link_mask_t arrive;
  aln_word_t [NumLinks-1:0] head_word_q;
  aln_link_mask_t kept_q;
  logic [RowBanks-1:0] bank_block_q;

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      arrive[link] = complete_i[link] && 32'(gap_q[link]) >= MinCellCycles &&
          (32'(held_q[link]) < Held || rx_pop[link]);
      rx_cells[link].valid = held_q[link] != '0;
      rx_cells[link].second = held_q[link] >= 3'd2;
      // Only the header word steers the merge, so the other words are left
      // free in every cycle
      rx_cells[link].data = head_data_i[link];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int link = 0; link < NumLinks; link++) begin
        held_q[link] <= '0;
        gap_q[link]  <= 3'(MinCellCycles);
      end
      head_word_q <= '0;
      kept_q <= '0;
      bank_block_q <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        held_q[link] <= held_q[link] + 3'(arrive[link]) - 3'(rx_pop[link]);
        if (arrive[link]) begin
          gap_q[link] <= 3'd1;
        end else if (32'(gap_q[link]) < MinCellCycles) begin
          gap_q[link] <= gap_q[link] + 1'b1;
        end
        kept_q[link] <= rx_cells[link].valid && !rx_pop[link];
      end
      for (int link = 0; link < NumLinks; link++) begin
        head_word_q[link] <= head_data_i[link][0];
      end
      bank_block_q <= bank_block_i;
    end
  end

  // A head keeps its header until the pop. The dispatcher never blocks one
  // bank in two cycles in a row.
  always_comb begin
    assume (32'(watched_i) < NumLinks);
    if (!started) begin
      assume (!rst_ni);
    end
    if (started && rst_ni) begin
      assume ((bank_block_i & bank_block_q) == '0);
      for (int link = 0; link < NumLinks; link++) begin
        if (kept_q[link]) begin
          assume (head_data_i[link][0] == head_word_q[link]);
        end
      end
    end
  end

  // Cycles the watched head has been offered without a pop
  logic [WaitBits-1:0] wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!rx_cells[watched].valid || rx_pop[watched]) begin
      wait_q <= '0;
    end else if (32'(wait_q) <= Bound) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Cycles the watched data head has been offered without a pop
  aln_cell_hdr_t watched_header;
  logic watched_data;
  logic [WaitBits-1:0] data_wait_q;

  assign watched_header = aln_cell_hdr_t'(rx_cells[watched].data[0][HeaderBits-1:0]);
  assign watched_data   = rx_cells[watched].valid && watched_header.unit == UnitData;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q <= '0;
    end else if (!watched_data || rx_pop[watched]) begin
      data_wait_q <= '0;
    end else if (32'(data_wait_q) <= DataBound) begin
      data_wait_q <= data_wait_q + 1'b1;
    end
  end

  // Checks
  merge_head_within_bound :
  assert property (@(posedge clk_i) !(started && rst_ni) || 32'(wait_q) < Bound);

  merge_data_head_within_bound :
  assert property (@(posedge clk_i) !(started && rst_ni) || 32'(data_wait_q) <= DataBound);

endmodule
