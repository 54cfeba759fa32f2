// Replay ring of one link: 16 word RAMs with SECDED on every word.
// A cell is written whole into one slot, the transmitter reads one word a
// cycle and the link manager reads a whole cell a cycle for rescue. Read data
// leaves the RAMs registered and is decoded here, so both read results are
// valid the cycle after the read.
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

  // Word RAMs
  for (genvar word = 0; word < CellWords; word++) begin : g_word
    logic read_en;
    logic [SlotBits-1:0] read_slot;
    aln_ecc_word_t stored_code;

    aln_secded_enc #(
        .DataWidth(WordBits)
    ) u_enc (
        .data_i(write_cell_i[word]),
        .code_o(write_code[word])
    );

    assign stored_code = write_code[word] ^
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
        .wr_data_i(stored_code),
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

  // Transmit word
  assign read_data_o = decoded[read_word_q];
  assign read_single_err_o = single_err[read_word_q];
  assign read_double_err_o = double_err[read_word_q];
  assign read_syndrome_o = syndrome[read_word_q];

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
