// SECDED encoder and decoder: clean words, every single-bit error, double-bit errors
module tb_aln_secded;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned WideData = 128;
  localparam int unsigned WideCode = 137;
  localparam int unsigned NarrowData = 64;
  localparam int unsigned NarrowCode = 72;
  localparam int unsigned CleanWords = 5000;
  localparam int unsigned SingleWords = 100;
  localparam int unsigned DoubleWordsAllPairs = 4;
  localparam int unsigned DoubleRandomPatterns = 50000;
  localparam logic [31:0] SeedSecdedWords = 32'h5EC0_0003;
  localparam int unsigned WatchdogTime = 10_000_000;

  logic passed = 1'b0;

  initial begin
    #(WatchdogTime);
    $display("FAIL lib_secded: watchdog expired");
    exit(1);
  end

  task automatic fail(input string reason);
    $display("FAIL lib_secded: %s", reason);
    exit(1);
  endtask

  logic [31:0] random_state = SeedSecdedWords;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // 128-bit pair
  logic [WideData-1:0] wide_data;
  logic [WideCode-1:0] wide_code;
  logic [WideCode-1:0] wide_error;
  logic [WideData-1:0] wide_decoded;
  logic wide_single;
  logic wide_double;
  logic [WideCode-WideData-1:0] wide_syndrome;

  aln_secded_enc #(
      .DataWidth(WideData)
  ) u_wide_enc (
      .data_i(wide_data),
      .code_o(wide_code)
  );

  aln_secded_dec #(
      .DataWidth(WideData)
  ) u_wide_dec (
      .code_i      (wide_code ^ wide_error),
      .data_o      (wide_decoded),
      .single_err_o(wide_single),
      .double_err_o(wide_double),
      .syndrome_o  (wide_syndrome)
  );

  // 64-bit pair
  logic [NarrowData-1:0] narrow_data;
  logic [NarrowCode-1:0] narrow_code;
  logic [NarrowCode-1:0] narrow_error;
  logic [NarrowData-1:0] narrow_decoded;
  logic narrow_single;
  logic narrow_double;
  logic [NarrowCode-NarrowData-1:0] narrow_syndrome;

  aln_secded_enc #(
      .DataWidth(NarrowData)
  ) u_narrow_enc (
      .data_i(narrow_data),
      .code_o(narrow_code)
  );

  aln_secded_dec #(
      .DataWidth(NarrowData)
  ) u_narrow_dec (
      .code_i      (narrow_code ^ narrow_error),
      .data_o      (narrow_decoded),
      .single_err_o(narrow_single),
      .double_err_o(narrow_double),
      .syndrome_o  (narrow_syndrome)
  );

  task automatic expect_wide(input string what, input bit corrected, input bit uncorrectable);
    #1;
    if (wide_code[WideData-1:0] !== wide_data) begin
      fail($sformatf("128-bit %s: code word does not carry the data in bits 127:0", what));
    end
    if (wide_single !== corrected || wide_double !== uncorrectable) begin
      fail($sformatf(
           "128-bit %s: flags single %0b double %0b, expected %0b %0b, error %h",
           what,
           wide_single,
           wide_double,
           corrected,
           uncorrectable,
           wide_error
           ));
    end
    // A flipped check bit shows as its own syndrome bit
    if ((wide_syndrome != '0) !== (corrected || uncorrectable) || ($onehot(
            wide_error
        ) && wide_error[WideData-1:0] == '0 && wide_syndrome !== wide_error[$bits(
            wide_error
        )-1:WideData])) begin
      fail($sformatf("128-bit %s: syndrome %h, error %h", what, wide_syndrome, wide_error));
    end
    if (!uncorrectable && wide_decoded !== wide_data) begin
      fail(
          $sformatf(
          "128-bit %s: decoded %h, expected %h, error %h", what, wide_decoded, wide_data, wide_error
          ));
    end
  endtask

  task automatic expect_narrow(input string what, input bit corrected, input bit uncorrectable);
    #1;
    if (narrow_single !== corrected || narrow_double !== uncorrectable) begin
      fail($sformatf(
           "64-bit %s: flags single %0b double %0b, expected %0b %0b, error %h",
           what,
           narrow_single,
           narrow_double,
           corrected,
           uncorrectable,
           narrow_error
           ));
    end
    // A flipped check bit shows as its own syndrome bit
    if ((narrow_syndrome != '0) !== (corrected || uncorrectable) || ($onehot(
            narrow_error
        ) && narrow_error[NarrowData-1:0] == '0 && narrow_syndrome !== narrow_error[$bits(
            narrow_error
        )-1:NarrowData])) begin
      fail($sformatf("64-bit %s: syndrome %h, error %h", what, narrow_syndrome, narrow_error));
    end
    if (!uncorrectable && narrow_decoded !== narrow_data) begin
      fail($sformatf("64-bit %s: decoded %h, expected %h", what, narrow_decoded, narrow_data));
    end
  endtask

  function automatic logic [WideData-1:0] random_wide();
    return {random32(), random32(), random32(), random32()};
  endfunction

  initial begin
    int unsigned double_checks;
    double_checks = 0;
    wide_error = '0;
    narrow_error = '0;

    // Clean words, including all zeros and all ones
    for (int unsigned word = 0; word < CleanWords; word++) begin
      wide_data   = (word == 0) ? '0 : (word == 1) ? '1 : random_wide();
      narrow_data = (word == 0) ? '0 : (word == 1) ? '1 : {random32(), random32()};
      expect_wide("clean", 1'b0, 1'b0);
      expect_narrow("clean", 1'b0, 1'b0);
    end

    // Every single-bit position
    for (int unsigned word = 0; word < SingleWords; word++) begin
      wide_data   = (word == 0) ? '0 : (word == 1) ? '1 : random_wide();
      narrow_data = (word == 0) ? '0 : (word == 1) ? '1 : {random32(), random32()};
      for (int unsigned position = 0; position < WideCode; position++) begin
        wide_error = WideCode'(1) << position;
        expect_wide("single", 1'b1, 1'b0);
      end
      for (int unsigned position = 0; position < NarrowCode; position++) begin
        narrow_error = NarrowCode'(1) << position;
        expect_narrow("single", 1'b1, 1'b0);
      end
    end

    // Every double-bit pattern on a few words
    for (int unsigned word = 0; word < DoubleWordsAllPairs; word++) begin
      wide_data   = (word == 0) ? '0 : random_wide();
      narrow_data = (word == 0) ? '0 : {random32(), random32()};
      for (int unsigned first = 0; first < WideCode; first++) begin
        for (int unsigned second = first + 1; second < WideCode; second++) begin
          wide_error = (WideCode'(1) << first) | (WideCode'(1) << second);
          expect_wide("double", 1'b0, 1'b1);
          double_checks++;
        end
      end
      for (int unsigned first = 0; first < NarrowCode; first++) begin
        for (int unsigned second = first + 1; second < NarrowCode; second++) begin
          narrow_error = (NarrowCode'(1) << first) | (NarrowCode'(1) << second);
          expect_narrow("double", 1'b0, 1'b1);
          double_checks++;
        end
      end
    end

    // Random double-bit patterns on random words
    for (int unsigned pattern = 0; pattern < DoubleRandomPatterns; pattern++) begin
      int unsigned first;
      int unsigned second;
      wide_data = random_wide();
      first = random32() % WideCode;
      second = (first + 1 + random32() % (WideCode - 1)) % WideCode;
      wide_error = (WideCode'(1) << first) | (WideCode'(1) << second);
      expect_wide("random double", 1'b0, 1'b1);
      double_checks++;
    end

    $display("%0d clean, %0d single-bit and %0d double-bit checks", 2 * CleanWords,
             SingleWords * (WideCode + NarrowCode), double_checks);
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("PASS lib_secded");
  end

endmodule
