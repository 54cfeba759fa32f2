// CRC-16/IBM-3740 (polynomial 0x1021, register preset to 0xFFFF, no final XOR)
module aln_crc16 #(
    parameter  int unsigned NumBytes  = 14,
    localparam int unsigned DataWidth = 8 * NumBytes
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [         15:0] crc_o
);

  localparam logic [15:0] Polynomial = 16'h1021;
  localparam logic [15:0] Preset = 16'hFFFF;

  // Output masks and constant term
  // Bytes go in from byte 0 (bits 7:0) upward, each most significant bit
  // first. Bit k of mask j is set when data bit k feeds register bit j, and
  // the constant term is what the preset alone leaves in the register.
  typedef logic [15:0][DataWidth-1:0] masks_t;

  function automatic masks_t network_masks();
    masks_t state = '0;
    logic [DataWidth-1:0] feedback;
    for (int byte_index = 0; byte_index < NumBytes; byte_index++) begin
      for (int bit_in_byte = 7; bit_in_byte >= 0; bit_in_byte--) begin
        feedback = state[15];
        feedback[8*byte_index+bit_in_byte] = ~feedback[8*byte_index+bit_in_byte];
        for (int reg_bit = 15; reg_bit > 0; reg_bit--) begin
          state[reg_bit] = state[reg_bit-1] ^ (Polynomial[reg_bit] ? feedback : '0);
        end
        state[0] = Polynomial[0] ? feedback : '0;
      end
    end
    return state;
  endfunction

  function automatic logic [15:0] preset_term();
    logic [15:0] state = Preset;
    for (int step = 0; step < DataWidth; step++) begin
      state = state[15] ? {state[14:0], 1'b0} ^ Polynomial : {state[14:0], 1'b0};
    end
    return state;
  endfunction

  localparam masks_t Masks = network_masks();
  localparam logic [15:0] PresetTerm = preset_term();

  always_comb begin
    for (int reg_bit = 0; reg_bit < 16; reg_bit++) begin
      crc_o[reg_bit] = PresetTerm[reg_bit] ^ (^(data_i & Masks[reg_bit]));
    end
  end

endmodule
