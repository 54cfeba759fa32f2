// Spray link order. We estimate each link's load as its queued bytes plus
// what we wrote to it in the last few cycles, compare every pair of links in
// one stage and register the result. Links written in the two most recent
// cycles are not yet in that order, so they are moved behind all the others.
module aln_spray_rank
  import aln_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Lanes = SprayLanes,
    // Cycles a write takes to show up in queued_bytes, counted from the ring
    // write to our registered copy of the status
    parameter int unsigned Window = 3,
    parameter int unsigned QueuedWidth = 16,
    localparam int unsigned CellBytesWidth = $clog2(CellBytes + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Links-1:0][QueuedWidth-1:0] queued_i,
    input logic [Lanes-1:0] write_valid_i,
    input logic [Lanes-1:0][Links-1:0] write_select_i,
    input logic [Lanes-1:0][CellBytesWidth-1:0] write_bytes_i,
    output logic [Links-1:0][Links-1:0] before_o
);

  localparam int unsigned RecentWidth = $clog2(Window * CellBytes + 1);
  localparam int unsigned LoadWidth = QueuedWidth + 1;

  typedef logic [CellBytesWidth-1:0] cell_bytes_t;
  typedef logic [RecentWidth-1:0] recent_t;
  typedef logic [LoadWidth-1:0] load_t;

  typedef struct packed {
    logic [Lanes-1:0] valid;
    logic [Lanes-1:0][Links-1:0] select;
    logic [Lanes-1:0][CellBytesWidth-1:0] bytes;
  } writes_t;

  function automatic logic [Links-1:0] links_written(logic [Lanes-1:0] valid,
                                                     logic [Lanes-1:0][Links-1:0] select);
    logic [Links-1:0] links;
    links = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (valid[lane]) begin
        links |= select[lane];
      end
    end
    return links;
  endfunction

  // Recent writes

  writes_t current;
  writes_t history_q[Window];
  recent_t [Links-1:0] recent_q;
  cell_bytes_t [Links-1:0] added;
  cell_bytes_t [Links-1:0] expired;

  assign current = '{valid: write_valid_i, select: write_select_i, bytes: write_bytes_i};

  // Lanes always write distinct links, so the bytes of one link come from
  // at most one lane.
  always_comb begin
    for (int link = 0; link < Links; link++) begin
      added[link]   = '0;
      expired[link] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (current.valid[lane] && current.select[lane][link]) begin
          added[link] |= current.bytes[lane];
        end
        if (history_q[Window-1].valid[lane] && history_q[Window-1].select[lane][link]) begin
          expired[link] |= history_q[Window-1].bytes[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int age = 0; age < Window; age++) begin
        history_q[age] <= '0;
      end
      recent_q <= '0;
    end else begin
      history_q[0] <= current;
      for (int age = 1; age < Window; age++) begin
        history_q[age] <= history_q[age-1];
      end
      for (int link = 0; link < Links; link++) begin
        recent_q[link] <= recent_q[link] + recent_t'(added[link]) - recent_t'(expired[link]);
      end
    end
  end

  // Load estimate

  logic [Links-1:0][QueuedWidth-1:0] queued_q;
  load_t [Links-1:0] load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int link = 0; link < Links; link++) begin
        queued_q[link] <= queued_i[link];
      end
    end
  end

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      load[link] = load_t'(queued_q[link]) + load_t'(recent_q[link]);
    end
  end

  // Pairwise order
  // One bit per pair (l, j) with j < l says link j goes before link l. Ties
  // go to the link that comes first from a start point rotating every cycle,
  // so idle links share the traffic instead of the lowest ones taking it all.

  localparam int unsigned Pairs = Links * (Links - 1) / 2;

  function automatic int unsigned pair_index(int unsigned link, int unsigned other);
    return link * (link - 1) / 2 + other;
  endfunction

  localparam int unsigned LinkIndexWidth = (Links > 1) ? $clog2(Links) : 1;

  logic [Pairs-1:0] lower_first;
  logic [Pairs-1:0] lower_first_q;
  logic [LinkIndexWidth-1:0] start_q;

  always_comb begin
    for (int unsigned link = 1; link < Links; link++) begin
      for (int unsigned other = 0; other < link; other++) begin
        lower_first[pair_index(link, other)] = (load[other] < load[link]) ||
            (load[other] == load[link] && !(other < 32'(start_q) && 32'(start_q) <= link));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_first_q <= '0;
      start_q <= '0;
    end else begin
      lower_first_q <= lower_first;
      start_q <= (32'(start_q) == Links - 1) ? '0 : start_q + 1'b1;
    end
  end

  // Tiers: links written in the last two cycles go last

  logic [Links-1:0] hot;
  logic [Links-1:0][Links-1:0] load_before;

  assign hot = links_written(
      current.valid, current.select
  ) | links_written(
      history_q[0].valid, history_q[0].select
  );

  always_comb begin
    for (int unsigned link = 0; link < Links; link++) begin
      for (int unsigned other = 0; other < Links; other++) begin
        if (other < link) begin
          load_before[link][other] = lower_first_q[pair_index(link, other)];
        end else if (other > link) begin
          load_before[link][other] = !lower_first_q[pair_index(other, link)];
        end else begin
          load_before[link][other] = 1'b0;
        end
        if (other == link) begin
          before_o[link][other] = 1'b0;
        end else if (hot[link] != hot[other]) begin
          before_o[link][other] = hot[link];
        end else begin
          before_o[link][other] = load_before[link][other];
        end
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    write_one_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i[lane] |-> $onehot(
        write_select_i[lane]
    ))
    else $error("aln_spray_rank: write select not one-hot");
  end

  order_strict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) before_o[1][0] != before_o[0][1])
  else $error("aln_spray_rank: order not antisymmetric");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
