// Replay ring of one link: 16 word RAMs with SECDED on every word.
// A cell is written whole into one slot, the transmitter reads one word a
// cycle and the link manager reads a whole cell a cycle for rescue. Read data
// leaves the RAMs registered and is decoded here, so both read results are
// valid the cycle after the read. The write comes from the transmitter's
// write register, a cycle after the spray write, and a transmit read of the
// slot being written in its cycle takes the written word (forwarding), so a
// transmit read sees every spray write of the cycles before it.
module aln_ltx_ring
  import aln_pkg::*;
#(
    parameter int unsigned Slots = RingSlots,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned WordIndexBits = $clog2(CellWords)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     write_en_i,
    input logic      [SlotBits-1:0] write_slot_i,
    input aln_cell_t                write_cell_i,

    // Error injection into one code word of the write
    input logic                              flip_en_i,
    input logic          [WordIndexBits-1:0] flip_word_i,
    input aln_ecc_word_t                     flip_mask_i,

    input  logic                          read_en_i,
    input  logic      [     SlotBits-1:0] read_slot_i,
    input  logic      [WordIndexBits-1:0] read_word_i,
    output aln_word_t                     read_data_o,
    output logic                          read_single_err_o,
    output logic                          read_double_err_o,
    output logic      [      EccBits-1:0] read_syndrome_o,

    input  logic                          rescue_en_i,
    input  logic      [     SlotBits-1:0] rescue_slot_i,
    input  logic      [ LenWordsBits-1:0] rescue_len_i,
    output aln_cell_t                     rescue_cell_o,
    output logic                          rescue_single_err_o,
    output logic                          rescue_double_err_o,
    output logic      [WordIndexBits-1:0] rescue_error_word_o,
    output logic      [      EccBits-1:0] rescue_syndrome_o
);

  aln_ecc_word_t [CellWords-1:0] write_code;
  aln_ecc_word_t [CellWords-1:0] read_code;
  aln_cell_t decoded;
  logic [CellWords-1:0] single_err;
  logic [CellWords-1:0] double_err;
  logic [CellWords-1:0][EccBits-1:0] syndrome;
  logic [CellWords-1:0] rescue_single;
  logic [CellWords-1:0] rescue_double;
  logic rescue_single_found;
  logic rescue_double_found;
  logic [WordIndexBits-1:0] rescue_single_word;
  logic [WordIndexBits-1:0] rescue_double_word;
  logic [CellWords-1:0] rescue_words;
  logic [WordIndexBits-1:0] read_word_q;
  logic [LenWordsBits-1:0] rescue_len_q;
  aln_ecc_word_t [CellWords-1:0] stored_code;
  logic forward_q;
  aln_word_t forward_data;
  logic forward_single;
  logic forward_double;
  logic [EccBits-1:0] forward_syndrome;
  aln_word_t forward_data_q;
  logic forward_single_q;
  logic forward_double_q;
  logic [EccBits-1:0] forward_syndrome_q;

  // Word RAMs
  for (genvar word = 0; word < CellWords; word++) begin : g_word
    logic read_en;
    logic [SlotBits-1:0] read_slot;

    aln_secded_enc #(
        .DataWidth(WordBits)
    ) u_enc (
        .data_i(write_cell_i[word]),
        .code_o(write_code[word])
    );

    assign stored_code[word] = write_code[word] ^
        ((flip_en_i && flip_word_i == WordIndexBits'(word)) ? flip_mask_i : '0);

    // Rescue reads every word RAM, a transmit read only its own word
    assign read_en = rescue_en_i || (read_en_i && read_word_i == WordIndexBits'(word));
    assign read_slot = rescue_en_i ? rescue_slot_i : read_slot_i;

    aln_ram_1r1w #(
        .Depth (Slots),
        .data_t(aln_ecc_word_t)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (write_en_i),
        .wr_addr_i(write_slot_i),
        .wr_data_i(stored_code[word]),
        .rd_en_i  (read_en),
        .rd_addr_i(read_slot),
        .rd_data_o(read_code[word])
    );

    aln_secded_dec #(
        .DataWidth(WordBits)
    ) u_dec (
        .code_i      (read_code[word]),
        .data_o      (decoded[word]),
        .single_err_o(single_err[word]),
        .double_err_o(double_err[word]),
        .syndrome_o  (syndrome[word])
    );

    assign rescue_words[word] = LenWordsBits'(word) < rescue_len_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q  <= '0;
      rescue_len_q <= '0;
    end else begin
      if (read_en_i) begin
        read_word_q <= read_word_i;
      end
      if (rescue_en_i) begin
        rescue_len_q <= rescue_len_i;
      end
    end
  end

  // Forwarding
  // A RAM read of the slot it writes in the same cycle returns the old word.
  // A transmit read of the slot being written therefore takes the word from
  // the write, decoded here as the RAM word would be in the next cycle, so an
  // injected flip shows as it does from the RAM. Rescue reads never meet the
  // spray write of their slot, and the transmitter asserts it.
  aln_secded_dec #(
      .DataWidth(WordBits)
  ) u_forward_dec (
      .code_i      (stored_code[read_word_i]),
      .data_o      (forward_data),
      .single_err_o(forward_single),
      .double_err_o(forward_double),
      .syndrome_o  (forward_syndrome)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= read_en_i && write_en_i && read_slot_i == write_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    forward_data_q     <= forward_data;
    forward_single_q   <= forward_single;
    forward_double_q   <= forward_double;
    forward_syndrome_q <= forward_syndrome;
  end

  // Transmit word
  assign read_data_o = forward_q ? forward_data_q : decoded[read_word_q];
  assign read_single_err_o = forward_q ? forward_single_q : single_err[read_word_q];
  assign read_double_err_o = forward_q ? forward_double_q : double_err[read_word_q];
  assign read_syndrome_o = forward_q ? forward_syndrome_q : syndrome[read_word_q];

  // Rescue cell
  // Words past the cell length hold whatever the spray wrote there, so their
  // errors are not the cell's.
  assign rescue_cell_o = decoded;
  assign rescue_single_err_o = |(single_err & rescue_words);
  assign rescue_double_err_o = |(double_err & rescue_words);

  // Lowest failing word of a rescued cell, an uncorrectable one first
  assign rescue_single = single_err & rescue_words;
  assign rescue_double = double_err & rescue_words;

  aln_ffs #(
      .Width(CellWords)
  ) u_single_word (
      .vec_i   (rescue_single),
      .valid_o (rescue_single_found),
      .index_o (rescue_single_word),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index of the word is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aln_ffs #(
      .Width(CellWords)
  ) u_double_word (
      .vec_i   (rescue_double),
      .valid_o (rescue_double_found),
      .index_o (rescue_double_word),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only the index of the word is used
      .onehot_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rescue_error_word_o = rescue_double_found ? rescue_double_word :
      rescue_single_found ? rescue_single_word : '0;
  assign rescue_syndrome_o = (rescue_double_found || rescue_single_found) ?
      syndrome[rescue_error_word_o] : '0;

`ifndef SYNTHESIS
  one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rescue_en_i && read_en_i))
  else $error("aln_ltx_ring: transmit and rescue read in one cycle");
`endif

endmodule
