// aln_ram_1r1w against an array model, including same-address read and write
module tb_aln_ram_1r1w;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 100;
  localparam logic [31:0] SeedRamTraffic = 32'h0A11_0002;

  // Wide instance: non-power-of-two depth and a struct word
  localparam int unsigned WideDepth = 48;
  localparam int unsigned WideAddrWidth = $clog2(WideDepth);

  typedef struct packed {
    logic [8:0]   check;
    logic [127:0] data;
  } wide_word_t;

  // Narrow instance: the smallest depth
  localparam int unsigned NarrowDepth = 1;

  typedef logic [7:0] narrow_word_t;

  logic clk;
  int unsigned cycle;
  logic passed = 1'b0;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL lib_ram: watchdog expired at cycle %0d", cycle);
      exit(1);
    end
  end

  task automatic fail(input string reason);
    $display("FAIL lib_ram: %s", reason);
    exit(1);
  endtask

  logic [31:0] random_state = SeedRamTraffic;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  logic wide_wr_en = 1'b0;
  logic [WideAddrWidth-1:0] wide_wr_addr = '0;
  wide_word_t wide_wr_data = '0;
  logic wide_rd_en = 1'b0;
  logic [WideAddrWidth-1:0] wide_rd_addr = '0;
  wide_word_t wide_rd_data;

  aln_ram_1r1w #(
      .Depth (WideDepth),
      .data_t(wide_word_t)
  ) u_wide_ram (
      .clk_i    (clk),
      .wr_en_i  (wide_wr_en),
      .wr_addr_i(wide_wr_addr),
      .wr_data_i(wide_wr_data),
      .rd_en_i  (wide_rd_en),
      .rd_addr_i(wide_rd_addr),
      .rd_data_o(wide_rd_data)
  );

  logic narrow_wr_en = 1'b0;
  narrow_word_t narrow_wr_data = '0;
  logic narrow_rd_en = 1'b0;
  narrow_word_t narrow_rd_data;

  aln_ram_1r1w #(
      .Depth (NarrowDepth),
      .data_t(narrow_word_t)
  ) u_narrow_ram (
      .clk_i    (clk),
      .wr_en_i  (narrow_wr_en),
      .wr_addr_i(1'b0),
      .wr_data_i(narrow_wr_data),
      .rd_en_i  (narrow_rd_en),
      .rd_addr_i(1'b0),
      .rd_data_o(narrow_rd_data)
  );

  // Models
  wide_word_t wide_model[WideDepth];
  bit wide_written[WideDepth];
  narrow_word_t narrow_model;
  bit narrow_written = 1'b0;

  initial begin
    wide_word_t wide_expected;
    bit wide_known;
    narrow_word_t narrow_expected;
    bit narrow_known;
    int unsigned same_address_reads;
    int unsigned held_checks;

    wide_known = 1'b0;
    narrow_known = 1'b0;
    wide_expected = '0;
    narrow_expected = '0;
    same_address_reads = 0;
    held_checks = 0;
    foreach (wide_written[index]) wide_written[index] = 1'b0;

    for (int unsigned step = 0; step < Cycles; step++) begin
      @(negedge clk);

      // Stimulus, with reads biased to recently written addresses
      wide_wr_en = random32() % 100 < 60;
      wide_wr_addr = WideAddrWidth'(random32() % WideDepth);
      wide_wr_data = wide_word_t'({random32(), random32(), random32(), random32(), random32()});
      wide_rd_en = random32() % 100 < 70;
      wide_rd_addr = (random32() % 4 == 0) ? wide_wr_addr : WideAddrWidth'(random32() % WideDepth);
      narrow_wr_en = random32() % 2 == 0;
      narrow_wr_data = narrow_word_t'(random32());
      narrow_rd_en = random32() % 2 == 0;

      // Expected read data is the word before this cycle's write
      if (wide_rd_en) begin
        wide_known = wide_written[wide_rd_addr];
        wide_expected = wide_model[wide_rd_addr];
        if (wide_wr_en && wide_wr_addr == wide_rd_addr && wide_known) same_address_reads++;
      end
      if (narrow_rd_en) begin
        narrow_known = narrow_written;
        narrow_expected = narrow_model;
      end
      if (!wide_rd_en && wide_known) held_checks++;

      @(posedge clk);
      if (wide_wr_en) begin
        wide_model[wide_wr_addr]   = wide_wr_data;
        wide_written[wide_wr_addr] = 1'b1;
      end
      if (narrow_wr_en) begin
        narrow_model   = narrow_wr_data;
        narrow_written = 1'b1;
      end

      #1;
      if (wide_known && wide_rd_data !== wide_expected) begin
        fail($sformatf("step %0d: wide read %h, expected %h", step, wide_rd_data, wide_expected));
      end
      if (narrow_known && narrow_rd_data !== narrow_expected) begin
        fail($sformatf(
             "step %0d: narrow read %h, expected %h", step, narrow_rd_data, narrow_expected));
      end
    end

    if (same_address_reads < 100 || held_checks < 1000) begin
      fail(
          $sformatf(
          "weak stimulus (%0d same-address reads, %0d held checks)", same_address_reads, held_checks
          ));
    end
    $display("%0d same-address reads, %0d held-data checks", same_address_reads, held_checks);
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("PASS lib_ram");
  end

endmodule
