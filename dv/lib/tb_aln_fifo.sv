// aln_fifo against a queue model at several depths
module tb_aln_fifo;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned NumDepths = 4;
  localparam int unsigned Depths[NumDepths] = '{1, 2, 5, 8};
  localparam int unsigned Cycles = 6000;
  localparam int unsigned WatchdogCycles = Cycles + 200;
  localparam logic [31:0] SeedFifoTraffic = 32'h0F1F_0001;

  typedef struct packed {
    logic [11:0] tag;
    logic [19:0] payload;
  } item_t;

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
      $display("FAIL lib_fifo: watchdog expired at cycle %0d", cycle);
      exit(1);
    end
  end

  task automatic fail(input string reason);
    $display("FAIL lib_fifo: %s", reason);
    exit(1);
  endtask

  for (genvar block = 0; block < NumDepths; block++) begin : g_depth
    localparam int unsigned Depth = Depths[block];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic rst_n = 1'b0;
    logic flush = 1'b0;
    logic in_valid = 1'b0;
    logic in_ready;
    item_t in_data = '0;
    logic out_valid;
    logic out_ready = 1'b0;
    item_t out_data;
    logic [CountWidth-1:0] count;

    aln_fifo #(
        .data_t(item_t),
        .Depth (Depth)
    ) u_fifo (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    item_t model[$];
    logic [31:0] random_state = SeedFifoTraffic ^ block;
    int unsigned pushes = 0;
    int unsigned pops = 0;
    int unsigned full_cycles = 0;
    int unsigned flushes = 0;
    int unsigned resets = 0;

    function automatic logic [31:0] random32();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    function automatic bit chance(input int unsigned percent);
      return (random32() % 100) < percent;
    endfunction

    task automatic check_outputs(input string when);
      if (out_valid !== (model.size() != 0)) begin
        fail($sformatf(
             "depth %0d %s: out_valid %0b with %0d queued", Depth, when, out_valid, model.size()));
      end
      if (model.size() != 0 && out_data !== model[0]) begin
        fail($sformatf("depth %0d %s: out_data %h, expected %h", Depth, when, out_data, model[0]));
      end
      if (32'(count) != model.size()) begin
        fail($sformatf("depth %0d %s: count %0d, expected %0d", Depth, when, count, model.size()));
      end
      if (in_ready !== (model.size() < Depth && !flush)) begin
        fail($sformatf(
             "depth %0d %s: in_ready %0b with %0d queued, flush %0b",
             Depth,
             when,
             in_ready,
             model.size(),
             flush
             ));
      end
    endtask

    initial begin
      int unsigned push_percent;
      int unsigned pop_percent;
      logic [11:0] tag;
      tag = '0;

      // Reset, then an access in the first cycle after release
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      for (int unsigned step = 0; step < Cycles; step++) begin
        @(negedge clk);

        // Traffic phases that fill, drain and hover
        unique case ((step / 250) % 4)
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 15;
            pop_percent  = 85;
          end
          2: begin
            push_percent = 60;
            pop_percent  = 60;
          end
          default: begin
            push_percent = 100;
            pop_percent  = 100;
          end
        endcase

        in_valid = chance(push_percent) || step == 0;
        in_data = item_t'({tag, random32()});
        out_ready = chance(pop_percent);
        flush = step > 20 && chance(1);
        #1;
        check_outputs("before edge");
        if (model.size() == Depth) full_cycles++;

        // Reset in mid-traffic
        if (step == 2000 || step == 4100) begin
          #2;
          rst_n = 1'b0;
          model.delete();
          #1;
          check_outputs("in reset");
          resets++;
          @(negedge clk);
          in_valid = 1'b1;
          in_data  = item_t'({tag, random32()});
          #1;
          check_outputs("in reset");
          @(negedge clk);
          rst_n = 1'b1;
          flush = 1'b0;
          #1;
          check_outputs("first cycle after reset");
        end

        // Model update at the edge
        @(posedge clk);
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (flush) begin
          model.delete();
          flushes++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
          tag++;
        end
      end

      @(negedge clk);
      check_outputs("at end");
      if (full_cycles == 0 || flushes == 0 || resets != 2 || pops < Cycles / 4) begin
        fail($sformatf(
             "depth %0d: weak stimulus (full %0d, flushes %0d, resets %0d, pops %0d)",
             Depth,
             full_cycles,
             flushes,
             resets,
             pops
             ));
      end
      $display("depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d flushes, %0d resets", Depth,
               pushes, pops, full_cycles, flushes, resets);
      blocks_done++;
    end
  end

  initial begin
    wait (blocks_done == NumDepths);
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("PASS lib_fifo");
  end

endmodule
