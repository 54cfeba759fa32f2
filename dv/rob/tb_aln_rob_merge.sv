// aln_rob_merge alone against its stated head bounds
module tb_aln_rob_merge;
  import aln_pkg::*;
  import aln_rob_pkg::*;

  import "DPI-C" function void exit(input int status);

  // Bounds of the specification (Reorder, Link heads)
  localparam int unsigned AnyHeadBound = 243;
  localparam int unsigned SecondHeadBound = 9;
  localparam int unsigned SecondPopGap = SecondHeadBound + 1;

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
  // Each link holds a queue of context indices. The head shows the first,
  // and second is set while two or more wait.
  int link_queue[NumLinks][$];
  int unsigned next_seq[NumContexts];
  int unsigned shown_cycle[NumLinks];
  int unsigned second_cycle[NumLinks];
  logic second_checked[NumLinks];
  int unsigned last_pop[NumLinks];
  logic gap_checked[NumLinks];

  int unsigned longest_any = 0;
  int unsigned longest_second = 0;
  int unsigned longest_gap = 0;
  int unsigned second_heads = 0;
  int unsigned overrides = 0;
  int unsigned pops = 0;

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

  function automatic int urgent_count();
    int count = 0;
    for (int link = 0; link < NumLinks; link++) count += link_queue[link].size() >= 2 ? 1 : 0;
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int urgent_links;
      urgent_links = 0;
      for (int link = 0; link < NumLinks; link++) begin
        urgent_links += (rx_cells[link].valid && rx_cells[link].second) ? 1 : 0;
      end

      // Pops of this cycle
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_pop[link]) begin
          int unsigned wait_cycles;
          wait_cycles = cycle - shown_cycle[link];
          if (link_queue[link].size() == 0) fail($sformatf("pop of empty link %0d", link));
          void'(link_queue[link].pop_front());
          pops++;
          if (wait_cycles > longest_any) longest_any = wait_cycles;
          if (wait_cycles > AnyHeadBound)
            fail($sformatf("head of link %0d waited %0d cycles", link, wait_cycles));
          if (second_checked[link]) begin
            wait_cycles = cycle - second_cycle[link];
            second_heads++;
            if (wait_cycles > longest_second) longest_second = wait_cycles;
            if (wait_cycles > SecondHeadBound)
              fail($sformatf("second-bit head of link %0d waited %0d cycles", link, wait_cycles));
          end
          if (gap_checked[link]) begin
            if (cycle - last_pop[link] > longest_gap) longest_gap = cycle - last_pop[link];
            if (cycle - last_pop[link] > SecondPopGap)
              fail($sformatf("link %0d with the second bit popped %0d cycles after its last pop",
                             link, cycle - last_pop[link]));
          end
          last_pop[link] = cycle;
          gap_checked[link] = rx_cells[link].second && urgent_links <= 2;
          second_checked[link] = 1'b0;
        end else if (rx_cells[link].valid && rx_cells[link].second && second_checked[link] &&
                     urgent_links > 2) begin
          second_checked[link] = 1'b0;
        end
        if (urgent_links > 2 || !rx_cells[link].second) gap_checked[link] = 1'b0;
      end
      // Heads still waiting
      for (int link = 0; link < NumLinks; link++) begin
        if (rx_cells[link].valid && !rx_pop[link] && cycle - shown_cycle[link] > AnyHeadBound)
          fail($sformatf("head of link %0d not popped", link));
        if (rx_cells[link].valid && !rx_pop[link] && second_checked[link] &&
            cycle - second_cycle[link] > SecondHeadBound)
          fail($sformatf("second-bit head of link %0d not popped", link));
      end
      if (u_dut.use_turn && u_dut.turn_due && u_dut.any_urgent && !u_dut.urgent[u_dut.turn_index])
        overrides++;

      // Refill
      foreach (deep_links[index]) begin
        int link;
        link = deep_links[index];
        while (link_queue[link].size() < 3) link_queue[link].push_back(contexts_of[link]);
      end
      foreach (shallow_links[index]) begin
        int link;
        link = shallow_links[index];
        if (link_queue[link].size() == 0 && random_below(100) < 30)
          link_queue[link].push_back(contexts_of[link]);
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
        logic second;
        second = link_queue[link].size() >= 2;
        if (rx_pop[link] || !rx_cells[link].valid) begin
          rx_cells[link].valid <= link_queue[link].size() != 0;
          if (link_queue[link].size() != 0) begin
            rx_cells[link].data <= data_cell(link_queue[link][0]);
            shown_cycle[link] = cycle + 1;
          end
        end
        rx_cells[link].second <= second;
        if (second && (rx_pop[link] || !rx_cells[link].second || !rx_cells[link].valid)) begin
          second_cycle[link]   = cycle + 1;
          second_checked[link] = urgent_count() <= 2;
        end
      end
    end
    cycle <= cycle + 1;
  end

  task automatic report(string name);
    $display(
        "rob_merge_bound: %s, %0d pops, longest wait %0d cycles (bound %0d), second-bit heads %0d with the longest %0d cycles (bound %0d), longest gap between pops of a second-bit link %0d (bound %0d), %0d turn overrides",
        name, pops, longest_any, AnyHeadBound, second_heads, longest_second, SecondHeadBound,
        longest_gap, SecondPopGap, overrides);
  endtask

  task automatic clear_phase();
    deep_links.delete();
    shallow_links.delete();
    repeat (300) @(posedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      if (link_queue[link].size() != 0) fail("links did not drain between phases");
      second_checked[link] = 1'b0;
      gap_checked[link] = 1'b0;
    end
    longest_any = 0;
    longest_second = 0;
    longest_gap = 0;
    second_heads = 0;
    overrides = 0;
    pops = 0;
  endtask

  initial begin
    rx_cells = '0;
    bank_block = '0;
    lane_open = 2'b11;
    for (int link = 0; link < NumLinks; link++) begin
      shown_cycle[link] = 0;
      second_cycle[link] = 0;
      second_checked[link] = 1'b0;
      gap_checked[link] = 1'b0;
      last_pop[link] = 0;
    end
    for (int ctx = 0; ctx < NumContexts; ctx++) next_seq[ctx] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Two links with the second bit and six single-cell links, every head in
    // bank 1 and each link of its own context, with bank 1 busy in every
    // second cycle. The link in turn then waits out its patience and goes
    // first over the two.
    phase_name = "two second-bit links and six single cells in one busy bank";
    for (int link = 0; link < 8; link++) begin
      contexts_of[link] = bank_context(1, link);
      if (link == 2 || link == 5) deep_links.push_back(link);
      else shallow_links.push_back(link);
    end
    repeat (PhaseCycles) @(posedge clk);
    report(phase_name);
    if (overrides == 0) fail("the link in turn never went first over a second-bit link");
    if (longest_second < 6)
      fail($sformatf("longest second-bit wait only %0d cycles", longest_second));
    clear_phase();

    // Every link in use over two banks, with the two second-bit links moved
    // every few hundred cycles and never more than two at a time
    phase_name = "moving second-bit links over two busy banks";
    random_banks = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      contexts_of[link] = bank_context(link % 2, link / 2);
      if (link < 2) deep_links.push_back(link);
      else shallow_links.push_back(link);
    end
    for (int round = 0; round < PhaseCycles / 400; round++) begin
      int leaving;
      int joining;
      repeat (400) @(posedge clk);
      leaving = deep_links.pop_front();
      shallow_links.push_back(leaving);
      while (link_queue[leaving].size() >= 2) @(posedge clk);
      joining = shallow_links[random_below(shallow_links.size() - 1)];
      foreach (shallow_links[index]) begin
        if (shallow_links[index] == joining) shallow_links.delete(index);
      end
      deep_links.push_back(joining);
    end
    report(phase_name);
    clear_phase();

    $display("PASS rob_merge_bound");
    $finish;
  end

endmodule
