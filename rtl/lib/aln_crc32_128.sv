// CRC-32 (IEEE 802.3, reflected, as zlib's crc32) over 1 to 16 bytes of a word
//
// We fold the running register into the first four data bytes, move the used
// bytes to the top of a zero-filled 16-byte block and run one fixed 16-byte
// XOR network. Leading zero bytes leave a zero register unchanged, so this
// equals the CRC over the short word, and only a byte shifter sits in front of
// the single network instead of a mux over 16 per-length networks.
module aln_crc32_128 #(
    localparam int unsigned DataWidth  = 128,
    localparam int unsigned NumBytes   = DataWidth / 8,
    localparam int unsigned CountWidth = $clog2(NumBytes + 1)
) (
    input  logic [          31:0] crc_i,
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CountWidth-1:0] nbytes_i,
    output logic [          31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hEDB88320;

  // Output masks of the 16-byte network
  // Bit k of mask j is set when data bit k feeds register bit j, with the
  // register starting at zero and bit 0 of byte 0 shifted in first.
  typedef logic [31:0][DataWidth-1:0] masks_t;

  function automatic masks_t network_masks();
    masks_t state = '0;
    logic [DataWidth-1:0] feedback;
    for (int data_bit = 0; data_bit < DataWidth; data_bit++) begin
      feedback = state[0];
      feedback[data_bit] = ~feedback[data_bit];
      for (int reg_bit = 0; reg_bit < 31; reg_bit++) begin
        state[reg_bit] = state[reg_bit+1] ^ (Polynomial[reg_bit] ? feedback : '0);
      end
      state[31] = Polynomial[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam masks_t Masks = network_masks();

  logic [DataWidth-1:0] folded;
  logic [DataWidth-1:0] block;
  logic [CountWidth-1:0] lead_bytes;
  logic [31:0] carry;

  // Fold the register into bytes 0 to 3
  assign folded = data_i ^ {{(DataWidth - 32) {1'b0}}, crc_i};

  // Right-align the used bytes
  assign lead_bytes = CountWidth'(NumBytes) - nbytes_i;
  assign block = folded << {lead_bytes, 3'b000};

  // Register bits not yet shifted out
  // With fewer than four bytes part of crc_i never reaches bit 0 and simply
  // moves down by the bits consumed. A count of zero passes crc_i through.
  always_comb begin
    unique case (nbytes_i)
      CountWidth'(0): carry = crc_i;
      CountWidth'(1): carry = {8'h00, crc_i[31:8]};
      CountWidth'(2): carry = {16'h0000, crc_i[31:16]};
      CountWidth'(3): carry = {24'h000000, crc_i[31:24]};
      default: carry = '0;
    endcase
  end

  // 16-byte network
  always_comb begin
    for (int reg_bit = 0; reg_bit < 32; reg_bit++) begin
      crc_o[reg_bit] = carry[reg_bit] ^ (^(block & Masks[reg_bit]));
    end
  end

endmodule
