// Every fabric element sends a card mask on each of its links. We keep the
// latest mask per link with an age counter, drop it when it ages out or the
// link leaves UP, and turn the masks into a per-destination link table. The
// table is rebuilt whole into a shadow copy and then made active in one
// step, so the spray always reads rows that belong to a single version.
module aln_reach
  import aln_pkg::*;
#(
    parameter aln_cfg_t Cfg = AlnCfg
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the age timeout is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input aln_regs_t regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input aln_reach_cell_t reach_cell_i,
    output logic reach_ready_o,
    input aln_link_mask_t link_up_i,
    output aln_link_mask_t [NumCards-1:0] dst_link_mask_o,
    output aln_card_mask_t dst_reachable_o
);

  localparam int unsigned Links = Cfg.num_links;
  localparam int unsigned Cards = Cfg.num_cards;
  localparam int unsigned AgeBits = $bits(regs_i.reach_age_timeout);

  typedef logic [Cards-1:0] card_mask_t;
  typedef logic [Links-1:0] link_mask_t;

  card_mask_t [Links-1:0] link_mask_q;
  logic [Links-1:0][AgeBits-1:0] age_q;
  logic [Links-1:0] changed;
  logic table_dirty_q;
  logic shadow_valid_q;
  link_mask_t [Cards-1:0] table_rows;
  link_mask_t [Cards-1:0] shadow_q;
  card_mask_t shadow_reachable_q;
  link_mask_t [Cards-1:0] active_q;
  card_mask_t active_reachable_q;
  logic ready_q;

  // Input side
  // Ready rises one cycle after reset ends, so no cell is taken in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign reach_ready_o = ready_q;

  // Per-link masks and ages
  for (genvar link = 0; link < Links; link++) begin : g_link
    logic refresh;
    logic expired;
    card_mask_t cell_mask;

    assign cell_mask = card_mask_t'(reach_cell_i.data[1][Cards-1:0]);
    assign refresh = ready_q && reach_cell_i.valid && link_up_i[link] &&
        (32'(reach_cell_i.link) == link);
    assign expired = age_q[link] >= regs_i.reach_age_timeout;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_mask_q[link] <= '0;
        age_q[link] <= '0;
      end else if (!link_up_i[link]) begin
        link_mask_q[link] <= '0;
        age_q[link] <= '0;
      end else if (refresh) begin
        link_mask_q[link] <= cell_mask;
        age_q[link] <= AgeBits'(1);
      end else if (expired) begin
        link_mask_q[link] <= '0;
      end else begin
        age_q[link] <= age_q[link] + 1'b1;
      end
    end

    assign changed[link] = (!link_up_i[link] && link_mask_q[link] != '0) ||
        (refresh && cell_mask != link_mask_q[link]) ||
        (!refresh && expired && link_mask_q[link] != '0);
  end

  // Shadow build and swap
  // The shadow is rebuilt from the masks one cycle after they change and
  // becomes active the cycle after that. A change during the build only
  // marks the table dirty again, so the next build picks it up.
  always_comb begin
    for (int card = 0; card < Cards; card++) begin
      for (int link = 0; link < Links; link++) begin
        table_rows[card][link] = link_mask_q[link][card];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_dirty_q <= 1'b0;
      shadow_valid_q <= 1'b0;
      shadow_q <= '0;
      shadow_reachable_q <= '0;
      active_q <= '0;
      active_reachable_q <= '0;
    end else begin
      table_dirty_q  <= |changed;
      shadow_valid_q <= table_dirty_q;
      if (table_dirty_q) begin
        shadow_q <= table_rows;
        for (int card = 0; card < Cards; card++) begin
          shadow_reachable_q[card] <= |table_rows[card];
        end
      end
      if (shadow_valid_q) begin
        active_q <= shadow_q;
        active_reachable_q <= shadow_reachable_q;
      end
    end
  end

  assign dst_link_mask_o = active_q;
  assign dst_reachable_o = active_reachable_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  link_index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reach_cell_i.valid |-> 32'(reach_cell_i.link) < Links)
  else $error("aln_reach: reachability cell on link %0d", reach_cell_i.link);

  reachable_matches_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_reachable_o == reachable_of(active_q))
  else $error("aln_reach: reachable vector disagrees with the active table");

  down_link_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ((link_mask_q & ~mask_of_up(
      $past(link_up_i)
  )) == '0))
  else $error("aln_reach: a link that was down kept its mask");
  /* verilator lint_on SYNCASYNCNET */

  function automatic card_mask_t reachable_of(link_mask_t [Cards-1:0] rows);
    card_mask_t result;
    for (int card = 0; card < Cards; card++) begin
      result[card] = |rows[card];
    end
    return result;
  endfunction

  function automatic card_mask_t [Links-1:0] mask_of_up(link_mask_t up);
    card_mask_t [Links-1:0] result;
    for (int link = 0; link < Links; link++) begin
      result[link] = up[link] ? '1 : '0;
    end
    return result;
  endfunction
`endif

endmodule
