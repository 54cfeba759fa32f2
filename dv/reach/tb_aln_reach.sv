// aln_reach against a per-link mask model: aging, link down and table swaps
module tb_aln_reach;
  import aln_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned Cycles = 60000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned TableLatency = 3;
  localparam int unsigned HistoryDepth = 8;
  localparam logic [31:0] SeedReachMasks = 32'h5245_4143;  // "REAC"

  typedef logic [NumLinks-1:0] link_mask_t;
  typedef link_mask_t [NumCards-1:0] table_t;
  typedef logic [NumCards-1:0] card_mask_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  aln_regs_t regs;
  aln_reach_cell_t reach_cell;
  logic reach_ready;
  aln_link_mask_t link_up;
  table_t dst_link_mask;
  aln_card_mask_t dst_reachable;

  aln_reach u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .regs_i         (regs),
      .reach_cell_i   (reach_cell),
      .reach_ready_o  (reach_ready),
      .link_up_i      (link_up),
      .dst_link_mask_o(dst_link_mask),
      .dst_reachable_o(dst_reachable)
  );

  initial forever #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL reach_table: watchdog expired at cycle %0d", cycle);
      exit(1);
    end
  end

  task automatic fail(input string reason);
    $display("FAIL reach_table: %s (cycle %0d)", reason, cycle);
    exit(1);
  endtask

  // Random source
  logic [31:0] random_state = SeedReachMasks;

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return (random32() % 1000) < per_mille;
  endfunction

  // Model of the per-link masks, written from the unit description
  int unsigned table_changes = 0;
  int unsigned wide_swaps = 0;
  int unsigned aged_out = 0;
  int unsigned cells_sent = 0;
  card_mask_t model_mask[NumLinks];
  int unsigned model_age[NumLinks];
  table_t history[$];

  function automatic table_t model_table();
    table_t rows;
    for (int card = 0; card < NumCards; card++) begin
      for (int link = 0; link < NumLinks; link++) begin
        rows[card][link] = model_mask[link][card];
      end
    end
    return rows;
  endfunction

  function automatic card_mask_t reachable_of(table_t rows);
    card_mask_t result;
    for (int card = 0; card < NumCards; card++) result[card] = |rows[card];
    return result;
  endfunction

  task automatic model_reset();
    for (int link = 0; link < NumLinks; link++) begin
      model_mask[link] = '0;
      model_age[link]  = 0;
    end
    history.delete();
    for (int depth = 0; depth < HistoryDepth; depth++) history.push_back('0);
  endtask

  // One clock edge of the model. A refreshed mask lives for exactly
  // reach_age_timeout cycles. Inputs are the ones captured before the edge.
  logic accepted;
  aln_reach_cell_t cell_seen;
  aln_link_mask_t up_seen;

  task automatic model_edge();
    for (int link = 0; link < NumLinks; link++) begin
      if (!up_seen[link]) begin
        model_mask[link] = '0;
        model_age[link]  = 0;
      end else if (accepted && 32'(cell_seen.link) == link) begin
        model_mask[link] = card_mask_t'(cell_seen.data[1][NumCards-1:0]);
        model_age[link]  = 1;
      end else if (model_age[link] >= 32'(regs.reach_age_timeout)) begin
        if (model_mask[link] != '0) aged_out++;
        model_mask[link] = '0;
      end else begin
        model_age[link]++;
      end
    end
    history.push_front(model_table());
    void'(history.pop_back());
  endtask

  // Checks
  table_t previous_table = '0;

  task automatic check_outputs();
    table_t expected;
    bit matches_version;
    int unsigned rows_changed;
    expected = history[TableLatency-1];
    if (dst_link_mask !== expected) begin
      for (int card = 0; card < NumCards; card++) begin
        if (dst_link_mask[card] !== expected[card]) begin
          fail($sformatf("card %0d row %h, expected %h", card, dst_link_mask[card], expected[card]
               ));
        end
      end
    end
    if (dst_reachable !== reachable_of(expected)) begin
      fail($sformatf("reachable %h, expected %h", dst_reachable, reachable_of(expected)));
    end

    // Every table seen must be one whole version of the model
    if (dst_link_mask != previous_table) begin
      matches_version = 1'b0;
      foreach (history[depth]) if (history[depth] == dst_link_mask) matches_version = 1'b1;
      if (!matches_version) fail("table mixes rows of two versions");
      rows_changed = 0;
      for (int card = 0; card < NumCards; card++) begin
        if (dst_link_mask[card] != previous_table[card]) rows_changed++;
      end
      table_changes++;
      if (rows_changed > 1) wide_swaps++;
    end
    previous_table = dst_link_mask;
  endtask

  // Stimulus
  task automatic drive_idle();
    reach_cell = '0;
  endtask

  task automatic drive_random(input int unsigned cell_per_mille, input int unsigned flap_per_mille);
    aln_cell_hdr_t   header;
    aln_reach_mask_t mask;
    drive_idle();
    if (chance(cell_per_mille)) begin
      reach_cell.valid = 1'b1;
      reach_cell.link  = LinkIdBits'(random32() % NumLinks);
      unique case (random32() % 4)
        0: mask = '1;
        1: mask = '0;
        default: mask = {random32(), random32()};
      endcase
      header = '0;
      header.unit = UnitReach;
      header.len_words = LenWordsBits'(4);
      header.src_card = aln_card_t'(reach_cell.link >> 1);
      header.payload_bytes = 8'd48;
      reach_cell.data[0][HeaderBits-1:0] = header;
      reach_cell.data[1][63:0] = mask;
    end
    for (int link = 0; link < NumLinks; link++) begin
      if (chance(flap_per_mille)) link_up[link] = ~link_up[link];
    end
  endtask

  task automatic capture_inputs();
    #1;
    accepted  = reach_cell.valid && reach_ready;
    cell_seen = reach_cell;
    up_seen   = link_up;
  endtask

  initial begin
    int unsigned phase;
    regs = '0;
    regs.reach_age_timeout = 24'd300;
    link_up = '0;
    drive_idle();
    model_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    link_up = '1;

    // A cell offered in the first cycle after reset waits for ready
    reach_cell.valid = 1'b1;
    reach_cell.link = '0;
    reach_cell.data[1][63:0] = '1;
    capture_inputs();
    if (reach_ready !== 1'b0) fail("ready high in the first cycle after reset");

    for (int unsigned step = 0; step < Cycles; step++) begin
      @(posedge clk);
      if (accepted) cells_sent++;
      if (rst_n) model_edge();
      else model_reset();
      @(negedge clk);
      if (rst_n) check_outputs();

      // Phases: busy, flapping, quiet so masks age out, short timeout
      phase = (step / 3000) % 4;
      unique case (phase)
        0: begin
          regs.reach_age_timeout = 24'd300;
          drive_random(40, 0);
        end
        1: drive_random(30, 2);
        2: begin
          drive_random(2, 0);
          if (step % 3000 == 0) link_up = '1;
        end
        default: begin
          regs.reach_age_timeout = 24'(20 + random32() % 60);
          drive_random(20, 1);
        end
      endcase

      // Reset in mid-traffic, then a cell offered in the first cycle after it
      if (step == 21000 || step == 47000) begin
        rst_n = 1'b0;
        #1;
        if (reach_ready !== 1'b0 || dst_link_mask !== '0 || dst_reachable !== '0) begin
          fail("outputs not cleared in reset");
        end
        previous_table = '0;
      end else if (!rst_n) begin
        rst_n = 1'b1;
        drive_random(1000, 0);
        #1;
        if (reach_ready !== 1'b0) fail("ready high in the first cycle after reset");
      end
      capture_inputs();
    end

    if (cells_sent < 1000 || table_changes < 500 || wide_swaps < 100 || aged_out < 20) begin
      fail($sformatf(
           "weak stimulus (cells %0d, table changes %0d, wide swaps %0d, aged out %0d)",
           cells_sent,
           table_changes,
           wide_swaps,
           aged_out
           ));
    end
    $display("reach_table: %0d cells, %0d table changes, %0d multi-row swaps, %0d aged out",
             cells_sent, table_changes, wide_swaps, aged_out);
    $display("PASS reach_table");
    $finish;
  end

endmodule
