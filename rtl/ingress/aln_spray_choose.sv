// Spray final choice: distinct links for the lanes of one cycle, in lane
// priority order, each lane taking its best candidate that is still open
module aln_spray_choose #(
    parameter int unsigned Links   = 24,
    parameter int unsigned Lanes   = 3,
    parameter int unsigned Choices = 3
) (
    input  logic [Lanes-1:0]                         request_i,
    input  logic [Lanes-1:0][Choices-1:0][Links-1:0] choice_i,
    input  logic [Links-1:0]                         open_i,
    input  logic [Links-1:0]                         recent_i,
    output logic [Lanes-1:0]                         grant_o,
    output logic [Lanes-1:0][  Links-1:0]            select_o
);

  // A candidate written last cycle is not in the link order yet, so a lane
  // takes it only when none of its other candidates is open.
  always_comb begin
    logic [Links-1:0] taken;
    logic [Choices-1:0] open_choice;
    logic [Choices-1:0] fresh_choice;
    logic found;
    taken = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int choice = 0; choice < Choices; choice++) begin
        open_choice[choice]  = request_i[lane] && |(choice_i[lane][choice] & open_i & ~taken);
        fresh_choice[choice] = open_choice[choice] && !(|(choice_i[lane][choice] & recent_i));
      end
      select_o[lane] = '0;
      found = 1'b0;
      for (int choice = 0; choice < Choices; choice++) begin
        if (!found && fresh_choice[choice]) begin
          select_o[lane] = choice_i[lane][choice];
          found = 1'b1;
        end
      end
      for (int choice = 0; choice < Choices; choice++) begin
        if (!found && open_choice[choice]) begin
          select_o[lane] = choice_i[lane][choice];
          found = 1'b1;
        end
      end
      grant_o[lane] = found;
      taken |= select_o[lane];
    end
  end

endmodule
