// Spray final choice: distinct links for the lanes of one cycle, in lane
// priority order, each lane taking its best candidate that is still open.
// Every candidate is one link, so a clash between two lanes is a compare of
// two candidates, made in parallel for all pairs. Only the short chain of
// per-candidate picks then runs through the lanes in order.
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

  typedef logic [Choices-1:0] pick_t;

  // Candidate state, independent of the other lanes
  pick_t [Lanes-1:0] open_choice;
  pick_t [Lanes-1:0] fresh_choice;
  logic [Lanes-1:0][Choices-1:0][Lanes-1:0][Choices-1:0] clash;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int choice = 0; choice < Choices; choice++) begin
        open_choice[lane][choice]  = request_i[lane] && |(choice_i[lane][choice] & open_i);
        fresh_choice[lane][choice] = !(|(choice_i[lane][choice] & recent_i));
        for (int other = 0; other < Lanes; other++) begin
          for (int other_choice = 0; other_choice < Choices; other_choice++) begin
            clash[lane][choice][other][other_choice] = other < lane &&
                |(choice_i[lane][choice] & choice_i[other][other_choice]);
          end
        end
      end
    end
  end

  // Picks in lane order
  // A candidate written last cycle is not in the link order yet, so a lane
  // takes it only when none of its other candidates is open.
  pick_t [Lanes-1:0] pick;

  always_comb begin
    pick = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      pick_t usable;
      pick_t fresh;
      logic  found;
      for (int choice = 0; choice < Choices; choice++) begin
        logic taken;
        taken = 1'b0;
        for (int other = 0; other < lane; other++) begin
          taken |= (pick[other] & clash[lane][choice][other]) != '0;
        end
        usable[choice] = open_choice[lane][choice] && !taken;
      end
      fresh = usable & fresh_choice[lane];
      found = 1'b0;
      for (int choice = 0; choice < Choices; choice++) begin
        if (!found && fresh[choice]) begin
          pick[lane][choice] = 1'b1;
          found = 1'b1;
        end
      end
      for (int choice = 0; choice < Choices; choice++) begin
        if (!found && usable[choice]) begin
          pick[lane][choice] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      grant_o[lane]  = pick[lane] != '0;
      select_o[lane] = '0;
      for (int choice = 0; choice < Choices; choice++) begin
        select_o[lane] |= pick[lane][choice] ? choice_i[lane][choice] : '0;
      end
    end
  end

endmodule
