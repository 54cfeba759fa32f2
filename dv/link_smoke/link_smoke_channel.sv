// One direction of a fabric link for the link smoke test
// The wire monitor reads only some header fields
/* verilator lint_off UNUSEDSIGNAL */
module link_smoke_channel
  import aln_pkg::*;
#(
    parameter longint unsigned Latency = 20,
    parameter int unsigned StrobePercent = 92,
    parameter int unsigned Seed = 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic      strobe_o,
    input  aln_word_t tx_word_i,
    output logic      rx_valid_o,
    output aln_word_t rx_word_o,

    // Corrupt one payload word of the next cell that starts, or of every
    // cell, or lose every word, or lose the link-management words of the
    // marked steps
    input logic       corrupt_arm_i,
    input logic       corrupt_all_i,
    input logic       blackout_i,
    input logic [3:0] drop_lm_steps_i,

    // Keep the first good copy of the cells with sequences from record_from_i
    // on, and send one of them again on inject_i at the next unit boundary
    input  logic          record_i,
    input  aln_link_seq_t record_from_i,
    input  int unsigned   record_count_i,
    input  logic          inject_i,
    input  aln_link_seq_t inject_seq_i,
    output int unsigned   injected_o,

    output int unsigned   cells_seen_o,
    output int unsigned   cell_crc_errors_o,
    output int unsigned   ctrl_crc_errors_o,
    output int unsigned   framing_errors_o,
    output int unsigned   corrupted_o,
    output aln_link_seq_t last_bad_seq_o
);

  typedef struct {
    aln_word_t word;
    longint unsigned due;
  } flight_t;

  flight_t flight[$];
  longint unsigned cycle;
  int unsigned random_state;

  // Wire parser state
  logic in_cell;
  int unsigned cell_len;
  aln_word_t wire_words[$];
  logic armed;
  logic corrupt_this_cell;
  aln_cell_t recorded[int unsigned];
  int unsigned recorded_len[int unsigned];
  logic inject_pending;
  aln_link_seq_t inject_seq;
  logic drop_word;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Bitwise reference CRCs, written from the format definitions
  function automatic logic [31:0] crc32_bytes(byte unsigned data[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc ^= {24'd0, data[index]};
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] crc16_bytes(byte unsigned data[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (data[index]) begin
      crc ^= {data[index], 8'd0};
      for (int step = 0; step < 8; step++) begin
        crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
      end
    end
    return crc;
  endfunction

  initial begin
    random_state = Seed;
    cycle = 0;
    strobe_o = 1'b0;
    rx_valid_o = 1'b0;
    rx_word_o = '0;
    in_cell = 1'b0;
    cell_len = 0;
    armed = 1'b0;
    corrupt_this_cell = 1'b0;
    cells_seen_o = 0;
    cell_crc_errors_o = 0;
    ctrl_crc_errors_o = 0;
    framing_errors_o = 0;
    corrupted_o = 0;
    injected_o = 0;
    inject_pending = 1'b0;
    inject_seq = '0;
    last_bad_seq_o = '0;
  end

  // Strobe pattern and delivery
  initial begin
    forever begin
      @(negedge clk_i);
      cycle++;
      strobe_o <= rst_ni && (next_random() % 100) < StrobePercent;
      if (flight.size() != 0 && flight[0].due <= cycle) begin
        rx_valid_o <= 1'b1;
        rx_word_o  <= flight[0].word;
        void'(flight.pop_front());
      end else begin
        rx_valid_o <= 1'b0;
        rx_word_o  <= '0;
      end
    end
  end

  // Words taken by the PCS
  initial begin
    forever begin
      @(posedge clk_i);
      if (corrupt_arm_i) begin
        armed <= 1'b1;
      end
      if (strobe_o) begin
        aln_word_t word;
        byte unsigned bytes[$];
        word = tx_word_i;
        bytes.delete();
        drop_word = 1'b0;

        if (!in_cell) begin
          logic [7:0] unit;
          unit = word[7:0];
          if (unit[7:4] == UnitClassCell) begin
            in_cell  = 1'b1;
            cell_len = int'(word[12:8]);
            wire_words.delete();
            corrupt_this_cell = armed || corrupt_all_i;
            if (armed) begin
              armed <= 1'b0;
            end
            if (cell_len < MinCellWords || cell_len > CellWords) begin
              framing_errors_o++;
              in_cell = 1'b0;
            end
          end else if (unit == UnitAck || unit == UnitNak || unit == UnitFlow ||
                       unit == UnitLinkMgmt) begin
            for (int index = 0; index < Crc16Bytes; index++) begin
              bytes.push_back(word[8*index+:8]);
            end
            if (crc16_bytes(bytes) != word[127:112]) begin
              ctrl_crc_errors_o++;
            end
            if (unit == UnitLinkMgmt) begin
              aln_lm_body_t body;
              body = aln_lm_body_t'(word[CtrlBodyBits+7:8]);
              drop_word = drop_lm_steps_i[body.step];
            end
          end else if (unit != UnitIdle && word != AlignWord) begin
            framing_errors_o++;
          end
        end

        if (in_cell) begin
          wire_words.push_back(word);
          if (wire_words.size() == cell_len) begin
            aln_cell_hdr_t header;
            header = aln_cell_hdr_t'(wire_words[0][HeaderBits-1:0]);
            for (int index = 0; index < 16 * cell_len - CrcBytes; index++) begin
              bytes.push_back(wire_words[index/16][8*(index%16)+:8]);
            end
            cells_seen_o++;
            if (crc32_bytes(bytes) != wire_words[cell_len-1][127:96]) begin
              cell_crc_errors_o++;
              last_bad_seq_o = header.link_seq;
            end else if (record_i && 32'(header.link_seq - record_from_i) < record_count_i &&
                         !recorded.exists(
                    int'(header.link_seq)
                )) begin
              for (int index = 0; index < cell_len; index++) begin
                recorded[int'(header.link_seq)][index] = wire_words[index];
              end
              recorded_len[int'(header.link_seq)] = cell_len;
            end
            in_cell = 1'b0;
          end
        end

        // The third word of an armed cell gets one bit flipped on the wire
        if (in_cell && corrupt_this_cell && wire_words.size() == 3) begin
          word[70] = ~word[70];
          corrupt_this_cell = 1'b0;
          corrupted_o++;
        end
        // A dropped word leaves an idle word in its place, because a lit
        // wire without words for DARK_LIMIT cycles fails the link
        if (!blackout_i) begin
          flight.push_back('{word: drop_word ? '0 : word, due: cycle + Latency});
        end
      end

      // Injected copy, between two units
      if (inject_i) begin
        inject_pending = 1'b1;
        inject_seq = inject_seq_i;
      end
      if (inject_pending && !in_cell && recorded.exists(int'(inject_seq))) begin
        for (int index = 0; index < recorded_len[int'(inject_seq)]; index++) begin
          flight.push_back('{word: recorded[int'(inject_seq)][index], due: cycle + Latency});
        end
        inject_pending = 1'b0;
        injected_o++;
      end
    end
  end

endmodule
