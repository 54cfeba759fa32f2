// Reference model of one link direction for the link smoke tests
// The model class lives in the test package, and it reads only the header
// fields it checks; state passed by reference counts as unused to lint.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package link_smoke_pkg;
  import aln_pkg::*;

  function automatic logic [31:0] crc32_cell(aln_cell_t data, int unsigned len);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int index = 0; index < 16 * len - CrcBytes; index++) begin
      crc ^= {24'd0, data[index/16][8*(index%16)+:8]};
      for (int step = 0; step < 8; step++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  typedef enum int {
    KindData,
    KindCredit,
    KindMalformed,
    KindNull
  } kind_e;

  // Every cell the spray side wrote, in write order
  typedef struct {
    aln_cell_t     stamped;
    aln_cell_t     shown;
    logic          deliverable;
    logic          delivered;
    logic          rescued;
    logic          excused;
    int unsigned   epoch;
    aln_link_seq_t seq;
  } entry_t;

  // One direction: the sender side writes cells into the ring, the far
  // receiver must pass up every deliverable one exactly once and in order,
  // except cells handed to rescue after a failure, which must be exactly the
  // unacknowledged ones, and cells lost with a reset end.
  class direction_model;
    string name;
    entry_t entries[$];
    int unsigned next_index = 0;
    int unsigned epoch = 0;
    int unsigned epoch_written = 0;
    int epoch_index[int unsigned];
    int older_index[int unsigned];
    int rescue_last = -1;
    int unsigned written = 0;
    int unsigned write_limit = '1;
    int unsigned delivered = 0;
    int unsigned rescued = 0;
    int unsigned malformed = 0;
    int unsigned nulls = 0;
    int unsigned random_state;
    string failure = "";

    function new(string label, int unsigned seed);
      name = label;
      random_state = seed;
    endfunction

    function void fail(string reason);
      if (failure == "") begin
        failure = $sformatf("%s: %s", name, reason);
      end
    endfunction

    // A cell as the spray hands it over. The CRC field and the words past the
    // cell carry junk, which the link must not pass on.
    function aln_cell_t make_cell(kind_e kind, aln_card_t src, aln_card_t dst);
      aln_cell_t new_cell;
      aln_cell_hdr_t header;
      int unsigned payload;
      int unsigned len;
      header = '0;
      header.src_card = src;
      header.dst_card = dst;
      header.dst_port = aln_port_t'(next_random(random_state) % NumPorts);
      header.tclass = aln_class_t'(next_random(random_state) % NumClasses);
      header.ctx_seq = aln_ctx_seq_t'(written);
      header.session = 4'd3;
      header.link_seq = 12'hABC;
      header.sop = 1'b1;
      header.eop = next_random(random_state) % 3 == 0;
      payload = header.eop ? 1 + next_random(random_state) % MaxPayloadBytes : MaxPayloadBytes;
      header.unit = UnitData;
      unique case (kind)
        KindCredit: begin
          header.unit = UnitCredit;
          payload = MaxPayloadBytes;
        end
        KindMalformed: header.dst_card = dst + 1'b1;
        KindNull: header.unit = UnitNull;
        default: ;
      endcase
      header.payload_bytes = 8'(payload);
      len = int'(cell_words(8'(payload)));
      header.len_words = 5'(len);
      for (int word = 0; word < CellWords; word++) begin
        for (int part = 0; part < 4; part++) begin
          new_cell[word][32*part+:32] = next_random(random_state);
        end
      end
      for (int index = HeaderBytes + payload; index < 16 * len - CrcBytes; index++) begin
        new_cell[index/16][8*(index%16)+:8] = '0;
      end
      new_cell[0][HeaderBits-1:0] = header;
      return new_cell;
    endfunction

    // The sender's sequence state was reset, numbering starts again at 0
    // Rescued cells of the epoch that just ended may still be on their way
    function void new_epoch();
      epoch++;
      epoch_written = 0;
      older_index   = epoch_index;
      epoch_index.delete();
    endfunction

    function aln_link_seq_t next_seq();
      return aln_link_seq_t'(epoch_written);
    endfunction

    function void write(aln_cell_t cell_in, kind_e kind);
      entry_t entry;
      aln_cell_hdr_t header;
      int unsigned len;
      entry.stamped = cell_in;
      header = aln_cell_hdr_t'(cell_in[0][HeaderBits-1:0]);
      header.link_seq = next_seq();
      entry.stamped[0][HeaderBits-1:0] = header;
      len = int'(header.len_words);
      entry.shown = entry.stamped;
      entry.shown[len-1][127:96] = crc32_cell(entry.shown, len);
      for (int word = len; word < CellWords; word++) begin
        entry.shown[word] = '0;
      end
      entry.deliverable = kind == KindData || kind == KindCredit;
      entry.delivered = 1'b0;
      entry.rescued = 1'b0;
      entry.excused = 1'b0;
      entry.epoch = epoch;
      entry.seq = next_seq();
      epoch_index[epoch_written] = entries.size();
      entries.push_back(entry);
      epoch_written++;
      written++;
      if (kind == KindMalformed) malformed++;
      if (kind == KindNull) nulls++;
    endfunction

    // A ring slot turned into a null cell, so the cell is no longer expected
    function void nulled(aln_link_seq_t seq);
      int index;
      index = epoch_index[int'(seq)];
      entries[index].deliverable = 1'b0;
      nulls++;
    endfunction

    function void deliver(aln_cell_t cell_in);
      while (next_index < entries.size()) begin
        if (!entries[next_index].deliverable) begin
          next_index++;
        end else if (cell_in == entries[next_index].shown) begin
          entries[next_index].delivered = 1'b1;
          next_index++;
          delivered++;
          return;
        end else if (entries[next_index].rescued || entries[next_index].excused) begin
          next_index++;
        end else begin
          fail($sformatf(
               "delivered cell is not cell %0d (epoch %0d, sequence %0d)",
               next_index,
               entries[next_index].epoch,
               entries[next_index].seq
               ));
          return;
        end
      end
      fail("delivered a cell that was never written or was already delivered");
    endfunction

    function void rescue(aln_cell_t cell_in);
      aln_cell_hdr_t header;
      int index;
      header = aln_cell_hdr_t'(cell_in[0][HeaderBits-1:0]);
      if (epoch_index.exists(
              int'(header.link_seq)
          ) && cell_in == entries[epoch_index[int'(header.link_seq)]].stamped) begin
        index = epoch_index[int'(header.link_seq)];
      end else if (older_index.exists(int'(header.link_seq))) begin
        index = older_index[int'(header.link_seq)];
      end else begin
        fail($sformatf("rescued sequence %0d was never written", header.link_seq));
        return;
      end
      if (cell_in != entries[index].stamped) begin
        fail($sformatf("rescued cell of sequence %0d differs from the written one", header.link_seq
             ));
      end
      if (index <= rescue_last) begin
        fail("rescue out of sequence order");
      end
      rescue_last = index;
      entries[index].rescued = 1'b1;
      rescued++;
    endfunction

    // The receiving end was reset, and what it held is gone
    function void excuse_pending();
      foreach (entries[index]) begin
        if (!entries[index].delivered) begin
          entries[index].excused = 1'b1;
        end
      end
    endfunction

    function void dump(int unsigned limit);
      int unsigned shown_count = 0;
      foreach (entries[index]) begin
        if (entries[index].deliverable && !entries[index].delivered && !entries[index].rescued &&
            !entries[index].excused && shown_count < limit) begin
          $display("%s: entry %0d epoch %0d sequence %0d outstanding, next index %0d", name, index,
                   entries[index].epoch, entries[index].seq, next_index);
          shown_count++;
        end
      end
    endfunction

    function int unsigned outstanding();
      int unsigned count = 0;
      foreach (entries[index]) begin
        if (entries[index].deliverable && !entries[index].delivered && !entries[index].rescued &&
            !entries[index].excused) begin
          count++;
        end
      end
      return count;
    endfunction
  endclass

  // Penalty model of one end
  // The decay counter runs from the end of reset. A failure and a decay step
  // in one cycle apply the failure first and the step a cycle later.
  class damp_model;
    string name;
    int unsigned level = 0;
    int unsigned count = 0;
    logic step_pending = 1'b0;
    logic added = 1'b0;
    logic suppressed = 1'b0;

    function new(string label);
      name = label;
    endfunction

    function void cycle_edge(aln_regs_t regs, logic failed, logic suppress_seen, logic release_seen,
                             ref string error);
      logic step;
      logic suppress;
      logic release_now;
      step  = regs.damp_decay_cycles != 0 && count >= int'(regs.damp_decay_cycles) - 1;
      count = (step || regs.damp_decay_cycles == 0) ? 0 : count + 1;

      // A clear LINK_ENABLE bit of link 0 holds the penalty at 0 and leaves
      // the link unsuppressed
      if (!regs.link_enable[0]) begin
        if ((suppress_seen || release_seen) && error == "") begin
          error = $sformatf(
              "%s: suppress %0d release %0d seen with LINK_ENABLE clear",
              name,
              suppress_seen,
              release_seen
          );
        end
        level = 0;
        added = 1'b0;
        suppressed = 1'b0;
        step_pending = 1'b0;
        return;
      end
      suppress = added && !suppressed && level >= int'(regs.damp_suppress) &&
          regs.damp_penalty != 0;
      release_now = suppressed && level < int'(regs.damp_reuse);
      if ((suppress != suppress_seen || release_now != release_seen) && error == "") begin
        error = $sformatf(
            "%s: suppress %0d release %0d seen, %0d and %0d expected at penalty %0d",
            name,
            suppress_seen,
            release_seen,
            suppress,
            release_now,
            level
        );
      end
      if (suppress) suppressed = 1'b1;
      else if (release_now) suppressed = 1'b0;
      added = failed;
      if (failed) begin
        level = level + int'(regs.damp_penalty);
        if (level > int'(regs.damp_ceiling)) level = int'(regs.damp_ceiling);
        step_pending = step;
      end else if (step || step_pending) begin
        level = level - (level + 15) / 16;
        step_pending = 1'b0;
      end
    endfunction
  endclass

endpackage
