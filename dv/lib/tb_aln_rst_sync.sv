// aln_rst_sync: immediate assertion, release after exactly Stages clock edges
module tb_aln_rst_sync;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned Rounds = 40;
  localparam int unsigned WatchdogTime = 100_000;
  localparam logic [31:0] SeedResetOffsets = 32'h5A5C_0008;

  logic clk;
  logic rst_n;
  logic two_stage_rst_n;
  logic three_stage_rst_n;
  logic passed = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(WatchdogTime);
    $display("FAIL lib_rst_sync: watchdog expired");
    exit(1);
  end

  task automatic fail(input string reason);
    $display("FAIL lib_rst_sync: %s", reason);
    exit(1);
  endtask

  aln_rst_sync #(
      .Stages(2)
  ) u_two_stage (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(two_stage_rst_n)
  );

  aln_rst_sync #(
      .Stages(3)
  ) u_three_stage (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(three_stage_rst_n)
  );

  logic [31:0] random_state = SeedResetOffsets;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    for (int unsigned round = 0; round < Rounds; round++) begin
      // Release at an offset between edges that avoids the edge itself
      int unsigned two_stage_edges;
      int unsigned three_stage_edges;
      repeat (1 + random32() % 7) #1;
      rst_n = 1'b1;
      two_stage_edges = 0;
      three_stage_edges = 0;

      // Edges counted from release until each output rises
      for (int unsigned edge_count = 1; edge_count <= 5; edge_count++) begin
        @(posedge clk);
        #1;
        if (two_stage_rst_n && two_stage_edges == 0) two_stage_edges = edge_count;
        if (three_stage_rst_n && three_stage_edges == 0) three_stage_edges = edge_count;
      end
      if (two_stage_edges != 2 || three_stage_edges != 3) begin
        fail($sformatf(
             "round %0d: outputs rose after %0d and %0d edges, expected 2 and 3",
             round,
             two_stage_edges,
             three_stage_edges
             ));
      end

      // Assertion between edges must reach the outputs without a clock
      repeat (1 + random32() % 7) #1;
      rst_n = 1'b0;
      #1;
      if (two_stage_rst_n !== 1'b0 || three_stage_rst_n !== 1'b0) begin
        fail($sformatf("round %0d: reset assertion did not pass through at once", round));
      end
      repeat (1 + random32() % 3) @(posedge clk);
    end

    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("PASS lib_rst_sync");
  end

endmodule
