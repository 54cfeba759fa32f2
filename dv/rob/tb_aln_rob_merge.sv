// aln_rob_merge alone against its stated head bounds
module tb_aln_rob_merge;
  import aln_pkg::*;
  import aln_rob_pkg::*;

  import "DPI-C" function void exit(input int status);

  // Bounds of the specification (Reorder, Link heads): a data head within
  // 2 x 24 + 1 cycles, and a cell with k cells ahead within (k + 1) x 50
  localparam int unsigned HeadBound = 2 * NumLinks + 1;
  localparam int unsigned CellStep = HeadBound + 1;

  localparam int unsigned PhaseCycles = 40000;
  localparam logic [31:0] SeedMergeBound = 32'h4d52_4742;  // "MRGB"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  aln_rx_cell_t [NumLinks-1:0] rx_cells;
  aln_link_mask_t rx_pop;
  logic [RowBanks-1:0] bank_block;
  logic [1:0] lane_open;
  rob_lane_t [1:0] lanes;
  logic credit_valid;
  aln_cell_t credit_cell;
  logic voq_state_valid;
  aln_cell_t voq_state_cell;
  aln_reach_cell_t reach_cell;
  logic control_dropped;
  aln_control_detail_t control_detail;

  aln_rob_merge u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_i           (rst_n),
      .rx_cells_i         (rx_cells),
      .rx_pop_o           (rx_pop),
      .bank_block_i       (bank_block),
      .lane_open_i        (lane_open),
      .lanes_o            (lanes),
      .credit_cell_valid_o(credit_valid),
      .credit_cell_ready_i(1'b1),
      .credit_cell_o      (credit_cell),
      .voq_state_valid_o  (voq_state_valid),
      .voq_state_ready_i  (1'b1),
      .voq_state_cell_o   (voq_state_cell),
      .reach_cell_o       (reach_cell),
      .reach_ready_i      (1'b1),
      .control_dropped_o  (control_dropped),
      .control_detail_o   (control_detail)
  );

  initial forever #5 clk = ~clk;

  string phase_name = "";

  task automatic fail(input string reason);
    $display("FAIL rob_merge_bound: %s: %s (cycle %0d)", phase_name, reason, cycle);
    exit(1);
  endtask

  // Random source
  logic [31:0] random_state = SeedMergeBound;

  function automatic int unsigned random_below(int unsigned bound);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state % bound;
  endfunction

  // Receivers
  // Each link holds a queue of context indices with the cycle each cell
  // arrived and the cells ahead of it then. The head shows the first, and
  // second is set while two or more wait.
  int link_queue[NumLinks][$];
  int unsigned arrival_cycle[NumLinks][$];
  int unsigned ahead_count[NumLinks][$];
  int unsigned next_seq[NumContexts];
  int unsigned shown_cycle[NumLinks];

  int unsigned longest_head = 0;
  int unsigned longest_cell = 0;
  int unsigned longest_cell_ahead = 0;
  int unsigned most_second = 0;
  int unsigned pops = 0;

  task automatic push_cell(int link, int ctx);
    ahead_count[link].push_back(link_queue[link].size());
    arrival_cycle[link].push_back(cycle);
    link_queue[link].push_back(ctx);
  endtask

  function automatic aln_cell_t data_cell(int ctx);
    aln_cell_hdr_t header;
    aln_cell_t result;
    header = '0;
    header.unit = UnitData;
    header.len_words = LenWordsBits'(MinCellWords);
    header.src_card = aln_card_t'(ctx / NumClasses);
    header.tclass = aln_class_t'(ctx % NumClasses);
    header.ctx_seq = aln_ctx_seq_t'(next_seq[ctx]);
    header.sop = 1'b1;
    header.eop = 1'b1;
    header.payload_bytes = 8'd48;
    next_seq[ctx]++;
    result = '0;
    result[0][HeaderBits-1:0] = header;
    return result;
  endfunction

  // Contexts of one context bank, one per card, so that no two make a pair
  function automatic int bank_context(int bank, int index);
    int card = index;
    int tclass = bank ^ (card % RowBanks);
    return card * NumClasses + tclass;
  endfunction

  // Scenario state
  int deep_links[$];
  int shallow_links[$];
  int draining[$];
  int contexts_of[NumLinks];
  int unsigned block_percent = 90;
  int block_bank = 1;
  logic random_banks = 1'b0;
  int last_block = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      int second_links;
      second_links = 0;
      for (int link = 0; link < NumLinks; link++) begin
        second_links += (rx_cells[link].valid && rx_cells[link].second) ? 1 : 0;
      end
      if (second_links > most_second) most_second = second_links;

      // Pops of this cycle
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_pop[link]) begin
          int unsigned head_wait;
          int unsigned cell_wait;
          int unsigned ahead;
          if (link_queue[link].size() == 0) fail($sformatf("pop of empty link %0d", link));
          head_wait = cycle - shown_cycle[link];
          cell_wait = cycle - arrival_cycle[link].pop_front();
          ahead = ahead_count[link].pop_front();
          void'(link_queue[link].pop_front());
          pops++;
          if (head_wait > longest_head) longest_head = head_wait;
          if (cell_wait > longest_cell) begin
            longest_cell = cell_wait;
            longest_cell_ahead = ahead;
          end
          if (head_wait > HeadBound)
            fail($sformatf("head of link %0d waited %0d cycles", link, head_wait));
          if (cell_wait > (ahead + 1) * CellStep)
            fail($sformatf(
                 "cell of link %0d with %0d ahead waited %0d cycles", link, ahead, cell_wait));
        end
      end

      // Heads still waiting
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_cells[link].valid && !rx_pop[link] && cycle - shown_cycle[link] > HeadBound)
          fail($sformatf("head of link %0d not popped", link));
      end

      // Refill
      foreach (deep_links[index]) begin
        int link;
        link = deep_links[index];
        while (link_queue[link].size() < 3) push_cell(link, contexts_of[link]);
      end
      foreach (shallow_links[index]) begin
        int link;
        link = shallow_links[index];
        if (link_queue[link].size() == 0 && random_below(100) < 30)
          push_cell(link, contexts_of[link]);
      end

      // Bank blocks, one bank a cycle and never one bank twice in a row
      begin
        int bank;
        bank = -1;
        if (random_below(100) < block_percent) begin
          bank = random_banks ? random_below(2) : block_bank;
          if (bank == last_block) bank = -1;
        end
        bank_block <= '0;
        if (bank >= 0) bank_block[bank] <= 1'b1;
        last_block = bank;
      end

      // Heads as seen in the next cycle
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_pop[link] || !rx_cells[link].valid) begin
          rx_cells[link].valid <= link_queue[link].size() != 0;
          if (link_queue[link].size() != 0) begin
            rx_cells[link].data <= data_cell(link_queue[link][0]);
            shown_cycle[link] = cycle + 1;
          end
        end
        rx_cells[link].second <= link_queue[link].size() >= 2;
      end
    end
    cycle <= cycle + 1;
  end

  task automatic report(string name);
    $display(
        "rob_merge_bound: %s, %0d pops, up to %0d links with the second bit, longest head wait %0d cycles (bound %0d), longest cell wait %0d cycles with %0d ahead (bound %0d)",
        name, pops, most_second, longest_head, HeadBound, longest_cell, longest_cell_ahead,
        (longest_cell_ahead + 1) * CellStep);
  endtask

  task automatic clear_phase();
    deep_links.delete();
    shallow_links.delete();
    repeat (300) @(posedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      if (link_queue[link].size() != 0) fail("links did not drain between phases");
    end
    longest_head = 0;
    longest_cell = 0;
    longest_cell_ahead = 0;
    most_second = 0;
    pops = 0;
  endtask

  initial begin
    rx_cells   = '0;
    bank_block = '0;
    lane_open  = 2'b11;
    for (int link = 0; link < NumLinks; link++) shown_cycle[link] = 0;
    for (int ctx = 0; ctx < NumContexts; ctx++) next_seq[ctx] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Six links that always hold two cells or more and six single-cell links,
    // every head in bank 1 and each link of its own context, with bank 1 busy
    // in every second cycle
    phase_name = "six second-bit links and six single cells in one busy bank";
    for (int link = 0; link < 12; link++) begin
      contexts_of[link] = bank_context(1, link);
      if (link % 2 == 0) deep_links.push_back(link);
      else shallow_links.push_back(link);
    end
    repeat (PhaseCycles) @(posedge clk);
    report(phase_name);
    if (most_second < 6) fail($sformatf("only %0d links had the second bit", most_second));
    clear_phase();

    // Every link holds two cells or more, all heads in one bank busy in every
    // second cycle, which is the worst case of the bound
    phase_name = "every link with the second bit in one busy bank";
    block_percent = 100;
    for (int link = 0; link < NumLinks; link++) begin
      contexts_of[link] = bank_context(1, link);
      deep_links.push_back(link);
    end
    repeat (PhaseCycles) @(posedge clk);
    report(phase_name);
    if (most_second != NumLinks) fail("not every link had the second bit");
    if (longest_head < NumLinks)
      fail($sformatf("longest head wait only %0d cycles, the case was not reached", longest_head));
    clear_phase();

    // Every link in use over two banks, with the deep links moved every few
    // hundred cycles and between three and twelve of them at a time
    phase_name = "moving second-bit links over two busy banks";
    block_percent = 90;
    random_banks = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      contexts_of[link] = bank_context(link % 2, link / 2);
      if (link < 3) deep_links.push_back(link);
      else shallow_links.push_back(link);
    end
    for (int round = 0; round < PhaseCycles / 400; round++) begin
      int moving;
      repeat (400) @(posedge clk);
      if (deep_links.size() > 3 && (deep_links.size() >= 12 || random_below(2) == 0)) begin
        moving = deep_links.pop_front();
        shallow_links.push_back(moving);
      end else begin
        int pick;
        pick   = random_below(shallow_links.size());
        moving = shallow_links[pick];
        shallow_links.delete(pick);
        deep_links.push_back(moving);
      end
    end
    report(phase_name);
    if (most_second < 3) fail($sformatf("only %0d links had the second bit", most_second));
    clear_phase();

    $display("PASS rob_merge_bound");
    $finish;
  end

endmodule
