// Spray candidates: the first few usable links of one cell in link order
module aln_spray_pick #(
    parameter int unsigned Links   = 24,
    parameter int unsigned Choices = 3
) (
    input  logic [  Links-1:0]            usable_i,
    input  logic [  Links-1:0][Links-1:0] before_i,
    output logic [Choices-1:0][Links-1:0] choice_o
);

  localparam int unsigned CountWidth = $clog2(Choices + 1);
  localparam int unsigned Leaves = 2 ** $clog2(Links);

  typedef logic [CountWidth-1:0] count_t;

  function automatic count_t add_saturated(count_t left, count_t right);
    logic [CountWidth:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum > (CountWidth + 1)'(Choices)) ? count_t'(Choices) : count_t'(sum);
  endfunction

  // Counting tree, saturated at Choices so every node stays narrow
  function automatic count_t count_saturated(logic [Links-1:0] bits);
    count_t level[Leaves];
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      level[leaf] = (leaf < Links) ? count_t'(bits[leaf]) : '0;
    end
    for (int span = Leaves / 2; span >= 1; span /= 2) begin
      for (int node = 0; node < span; node++) begin
        level[node] = add_saturated(level[2*node], level[2*node+1]);
      end
    end
    return level[0];
  endfunction

  // A usable link with k usable links before it is choice k
  count_t [Links-1:0] ahead;

  always_comb begin
    for (int link = 0; link < Links; link++) begin
      ahead[link] = count_saturated(usable_i & before_i[link]);
    end
    for (int choice = 0; choice < Choices; choice++) begin
      for (int link = 0; link < Links; link++) begin
        choice_o[choice][link] = usable_i[link] && ahead[link] == count_t'(choice);
      end
    end
  end

endmodule
