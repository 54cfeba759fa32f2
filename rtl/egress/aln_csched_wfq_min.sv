// Pipelined minimum over a row of keys, reduced four to one in every stage
module aln_csched_wfq_min #(
    parameter int unsigned Width = 64,
    parameter int unsigned KeyBits = 32,
    parameter type payload_t = logic,
    localparam int unsigned IndexBits = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  payload_t                              payload_i,
    input  logic     [    Width-1:0]              candidate_i,
    input  logic     [    Width-1:0][KeyBits-1:0] key_i,
    output logic                                  valid_o,
    output payload_t                              payload_o,
    output logic                                  found_o,
    output logic     [IndexBits-1:0]              index_o
);

  function automatic int unsigned width_at(int unsigned stage);
    int unsigned width = Width;
    for (int unsigned step = 0; step < stage; step++) width = (width + 3) / 4;
    return width;
  endfunction

  function automatic int unsigned stage_count();
    int unsigned count = 0;
    int unsigned width = Width;
    while (width > 1) begin
      width = (width + 3) / 4;
      count++;
    end
    return (count == 0) ? 1 : count;
  endfunction

  localparam int unsigned Stages = stage_count();

  typedef struct packed {
    logic                 found;
    logic [IndexBits-1:0] index;
    logic [KeyBits-1:0]   key;
  } entry_t;

  // The left entry has the lower index and keeps a tie
  function automatic entry_t lower(entry_t left, entry_t right);
    if (!left.found) return right;
    if (right.found && right.key < left.key) return right;
    return left;
  endfunction

  for (genvar stage = 1; stage <= Stages; stage++) begin : g_stage
    for (genvar group = 0; group < width_at(stage); group++) begin : g_group
      entry_t lanes[4];
      // The key of the last stage is not needed outside
      /* verilator lint_off UNUSEDSIGNAL */
      entry_t result_q;
      /* verilator lint_on UNUSEDSIGNAL */

      for (genvar lane = 0; lane < 4; lane++) begin : g_lane
        if (group * 4 + lane >= width_at(stage - 1)) begin : g_pad
          assign lanes[lane] = '0;
        end else if (stage == 1) begin : g_input
          assign lanes[lane] = '{
                  found: candidate_i[group*4+lane],
                  index: IndexBits'(group * 4 + lane),
                  key: key_i[group*4+lane]
              };
        end else begin : g_inner
          assign lanes[lane] = g_stage[stage-1].g_group[group*4+lane].result_q;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          result_q <= '0;
        end else begin
          result_q <= lower(lower(lanes[0], lanes[1]), lower(lanes[2], lanes[3]));
        end
      end
    end
  end

  // Valid and payload alongside
  logic [Stages-1:0] valid_q;
  payload_t [Stages-1:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      payload_q <= '0;
    end else begin
      valid_q[0]   <= valid_i;
      payload_q[0] <= payload_i;
      for (int stage = 1; stage < Stages; stage++) begin
        valid_q[stage]   <= valid_q[stage-1];
        payload_q[stage] <= payload_q[stage-1];
      end
    end
  end

  assign valid_o   = valid_q[Stages-1];
  assign payload_o = payload_q[Stages-1];
  assign found_o   = g_stage[Stages].g_group[0].result_q.found;
  assign index_o   = g_stage[Stages].g_group[0].result_q.index;

endmodule
