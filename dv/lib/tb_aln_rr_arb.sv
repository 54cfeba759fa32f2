// aln_rr_arb against a pointer model at several widths
module tb_aln_rr_arb;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned NumSizes = 4;
  localparam int unsigned Sizes[NumSizes] = '{1, 3, 24, 64};
  localparam int unsigned Cycles = 8000;
  localparam int unsigned WatchdogCycles = Cycles + 200;
  localparam logic [31:0] SeedArbiterRequests = 32'hA7B0_0006;

  logic clk;
  int unsigned cycle;
  int unsigned blocks_done = 0;
  logic passed = 1'b0;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL lib_rr_arb: watchdog expired at cycle %0d", cycle);
      exit(1);
    end
  end

  task automatic fail(input string reason);
    $display("FAIL lib_rr_arb: %s", reason);
    exit(1);
  endtask

  for (genvar block = 0; block < NumSizes; block++) begin : g_size
    localparam int unsigned NumReq = Sizes[block];
    localparam int unsigned IndexWidth = (NumReq > 1) ? $clog2(NumReq) : 1;

    logic rst_n = 1'b0;
    logic [NumReq-1:0] req = '0;
    logic advance = 1'b0;
    logic grant_valid;
    logic [NumReq-1:0] grant;
    logic [IndexWidth-1:0] grant_index;

    aln_rr_arb #(
        .NumReq(NumReq)
    ) u_arb (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .req_i        (req),
        .advance_i    (advance),
        .grant_valid_o(grant_valid),
        .grant_o      (grant),
        .grant_index_o(grant_index)
    );

    logic [31:0] random_state = SeedArbiterRequests ^ block;

    function automatic logic [31:0] random32();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    // Next requester at or after the pointer, wrapping
    function automatic int expected_winner(input logic [NumReq-1:0] requests, input int pointer);
      for (int offset = 0; offset < NumReq; offset++) begin
        int candidate = (pointer + offset) % NumReq;
        if (requests[candidate]) return candidate;
      end
      return -1;
    endfunction

    initial begin
      int pointer;
      int winner;
      int unsigned density;
      int unsigned grants;
      int unsigned wraps;
      pointer = 0;
      grants  = 0;
      wraps   = 0;

      repeat (2) @(negedge clk);
      rst_n = 1'b1;

      for (int unsigned step = 0; step < Cycles; step++) begin
        @(negedge clk);

        // Reset in mid-traffic, with requests in the first cycle after it
        if (step == Cycles / 2) begin
          rst_n   = 1'b0;
          pointer = 0;
          @(negedge clk);
          rst_n = 1'b1;
        end

        // Sparse, dense and full request phases
        density = (step / 500) % 3 == 0 ? 10 : (step / 500) % 3 == 1 ? 60 : 100;
        for (int unsigned index = 0; index < NumReq; index++) begin
          req[index] = random32() % 100 < density;
        end
        advance = random32() % 100 < 75;
        #1;

        winner = expected_winner(req, pointer);
        if (grant_valid !== (winner >= 0)) begin
          fail($sformatf(
               "%0d requesters, step %0d: grant_valid %0b, expected %0b",
               NumReq,
               step,
               grant_valid,
               winner >= 0
               ));
        end
        if (winner >= 0 && (grant !== NumReq'(1) << winner || 32'(grant_index) != winner)) begin
          fail($sformatf(
               "%0d requesters, step %0d: grant %h index %0d, expected index %0d",
               NumReq,
               step,
               grant,
               grant_index,
               winner
               ));
        end
        if (winner < 0 && grant !== '0) begin
          fail($sformatf("%0d requesters, step %0d: grant %h without request", NumReq, step, grant
               ));
        end

        @(posedge clk);
        if (advance && winner >= 0) begin
          if (winner == NumReq - 1) wraps++;
          pointer = (winner + 1) % NumReq;
          grants++;
        end
      end

      if (grants < Cycles / 4 || (NumReq > 1 && wraps < 10)) begin
        fail($sformatf(
             "%0d requesters: weak stimulus (%0d grants, %0d wraps)", NumReq, grants, wraps));
      end
      $display("%0d requesters: %0d grants, %0d pointer wraps", NumReq, grants, wraps);
      blocks_done++;
    end
  end

  initial begin
    wait (blocks_done == NumSizes);
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("PASS lib_rr_arb");
  end

endmodule
