// aln_ffs and aln_ffs_rot: exhaustive at small widths, random sparse vectors at wide ones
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
    logic [IndexWidth-1:0] start;
    logic rotated_valid;
    logic [IndexWidth-1:0] rotated_index;
    logic [Width-1:0] rotated_onehot;

    aln_ffs #(
        .Width(Width)
    ) u_ffs (
        .vec_i   (vec),
        .valid_o (valid),
        .index_o (index),
        .onehot_o(onehot)
    );

    aln_ffs_rot #(
        .Width(Width)
    ) u_ffs_rot (
        .vec_i   (vec),
        .start_i (start),
        .valid_o (rotated_valid),
        .index_o (rotated_index),
        .onehot_o(rotated_onehot)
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
      int rotated;
      lowest  = -1;
      rotated = -1;
      for (int position = Width - 1; position >= 0; position--) begin
        if (vec[position]) lowest = position;
      end
      for (int offset = Width - 1; offset >= 0; offset--) begin
        if (vec[(32'(start)+offset)%Width]) rotated = (32'(start) + offset) % Width;
      end
      #1;
      if (rotated_valid !== (rotated >= 0)) begin
        fail($sformatf(
             "width %0d, vector %h, start %0d: rotated valid %0b", Width, vec, start, rotated_valid
             ));
      end
      if (rotated >= 0 && (32'(rotated_index) != rotated ||
                           rotated_onehot !== Width'(1) << rotated)) begin
        fail($sformatf(
             "width %0d, vector %h, start %0d: rotated index %0d, expected %0d",
             Width,
             vec,
             start,
             rotated_index,
             rotated
             ));
      end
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
          for (int unsigned first = 0; first < Width; first++) begin
            vec   = Width'(value);
            start = IndexWidth'(first);
            check_vector();
          end
        end
        blocks_done++;
      end
    end else begin : g_random
      // Single bits everywhere, then random vectors thinned so the lowest set
      // bit lands across the whole width
      initial begin
        for (int unsigned position = 0; position < Width; position++) begin
          vec   = Width'(1) << position;
          start = IndexWidth'(random32() % Width);
          check_vector();
        end
        for (int unsigned count = 0; count < RandomVectors; count++) begin
          int unsigned keep_percent;
          keep_percent = 1 + random32() % 30;
          for (int unsigned position = 0; position < Width; position++) begin
            vec[position] = random32() % 100 < keep_percent;
          end
          start = IndexWidth'(random32() % Width);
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
