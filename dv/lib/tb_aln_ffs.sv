// aln_ffs: exhaustive at small widths, random sparse vectors at wide ones
module tb_aln_ffs;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned NumWidths = 5;
  localparam int unsigned Widths[NumWidths] = '{1, 5, 10, 64, 256};
  localparam int unsigned ExhaustiveLimit = 10;
  localparam int unsigned RandomVectors = 20000;
  localparam logic [31:0] SeedSparseVectors = 32'hFF50_0007;
  localparam int unsigned WatchdogTime = 10_000_000;

  int unsigned blocks_done = 0;
  logic passed = 1'b0;

  initial begin
    #(WatchdogTime);
    $display("FAIL lib_ffs: watchdog expired");
    exit(1);
  end

  task automatic fail(input string reason);
    $display("FAIL lib_ffs: %s", reason);
    exit(1);
  endtask

  for (genvar block = 0; block < NumWidths; block++) begin : g_width
    localparam int unsigned Width = Widths[block];
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;

    logic [Width-1:0] vec;
    logic valid;
    logic [IndexWidth-1:0] index;
    logic [Width-1:0] onehot;

    aln_ffs #(
        .Width(Width)
    ) u_ffs (
        .vec_i   (vec),
        .valid_o (valid),
        .index_o (index),
        .onehot_o(onehot)
    );

    logic [31:0] random_state = SeedSparseVectors ^ block;

    function automatic logic [31:0] random32();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    task automatic check_vector();
      int lowest;
      lowest = -1;
      for (int position = Width - 1; position >= 0; position--) begin
        if (vec[position]) lowest = position;
      end
      #1;
      if (valid !== (lowest >= 0)) begin
        fail($sformatf("width %0d, vector %h: valid %0b", Width, vec, valid));
      end
      if (lowest >= 0 && (32'(index) != lowest || onehot !== Width'(1) << lowest)) begin
        fail($sformatf(
             "width %0d, vector %h: index %0d one-hot %h, expected %0d",
             Width,
             vec,
             index,
             onehot,
             lowest
             ));
      end
      if (lowest < 0 && onehot !== '0) begin
        fail($sformatf("width %0d: one-hot %h for an empty vector", Width, onehot));
      end
    endtask

    if (Width <= ExhaustiveLimit) begin : g_exhaustive
      initial begin
        for (int unsigned value = 0; value < 2 ** Width; value++) begin
          vec = Width'(value);
          check_vector();
        end
        blocks_done++;
      end
    end else begin : g_random
      // Single bits everywhere, then random vectors thinned so the lowest set
      // bit lands across the whole width
      initial begin
        for (int unsigned position = 0; position < Width; position++) begin
          vec = Width'(1) << position;
          check_vector();
        end
        for (int unsigned count = 0; count < RandomVectors; count++) begin
          int unsigned keep_percent;
          keep_percent = 1 + random32() % 30;
          for (int unsigned position = 0; position < Width; position++) begin
            vec[position] = random32() % 100 < keep_percent;
          end
          check_vector();
        end
        blocks_done++;
      end
    end
  end

  initial begin
    wait (blocks_done == NumWidths);
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("PASS lib_ffs");
  end

endmodule
