// aln_rob_seen unit testbench: the seen and waiting counts of the pool audit
module tb_aln_rob_seen;
  import aln_pkg::*;
  import aln_rob_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam longint unsigned CountMask = (1 << ByteCountBits) - 1;
  localparam int unsigned Busy = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  string test_name;

  rob_generation_t [NumCards-1:0] generation = '0;
  aln_ctx_index_t [1:0] insert_ctx = '0;
  logic [1:0] accept = '0;
  aln_pool_release_t pool_release = '0;
  aln_pool_release_t pool_drop = '0;
  aln_ctx_index_t pool_ctx = '0;
  rob_span_t pool_cells = '0;
  rob_generation_t pool_generation = '0;
  aln_rob_window_t window = '0;
  aln_seen_query_t query = '0;
  aln_rob_seen_t seen;

  aln_rob_seen u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .generation_i     (generation),
      .insert_ctx_i     (insert_ctx),
      .accept_i         (accept),
      .pool_release_i   (pool_release),
      .pool_drop_i      (pool_drop),
      .pool_ctx_i       (pool_ctx),
      .pool_cells_i     (pool_cells),
      .pool_generation_i(pool_generation),
      .window_i         (window),
      .query_i          (query),
      .seen_o           (seen)
  );

  initial forever #5 clk = ~clk;

  always @(posedge clk) cycle++;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    exit(1);
  endfunction

  // Random numbers, seeded by the test name
  logic [31:0] random_state;

  function automatic logic [31:0] random32();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    return low + random32() % (high - low + 1);
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return random32() % 1000 < per_mille;
  endfunction

  // Reference model
  // Counts per context, taken two cycles after an event enters, with the
  // generation of the cycle in which the unit writes them. An event also
  // keeps a generation of its own (an accept that of its cycle, a pool
  // event that of its cells) and is dropped when that one has ended by then.
  // A generation step empties every count of its card. Waiting is counted
  // in cells.
  typedef struct {
    longint unsigned at;
    int ctx;
    int unsigned bytes;
    int unsigned cells;
    bit accepted;
    rob_generation_t generation;
  } event_t;

  typedef struct {
    int unsigned bytes;
    rob_generation_t generation;
  } cell_t;

  typedef struct {
    aln_ctx_index_t ctx;
    logic [23:0] seen_bytes;
    bit quiet;
    aln_ctx_seq_t point;
    bit answer;
    logic [AuditTagBits-1:0] tag;
  } answer_t;

  rob_generation_t model_generation[NumContexts];
  longint unsigned model_accepted[NumContexts];
  longint unsigned model_released[NumContexts];
  longint unsigned model_seen[NumContexts];
  cell_t waiting[NumContexts][$];
  event_t events[$];
  answer_t expected[$];
  int unsigned answers = 0;
  int unsigned quiet_answers = 0;
  int unsigned busy_answers = 0;
  int unsigned strays = 0;
  int unsigned dropped_accepts = 0;
  int unsigned dropped_releases = 0;
  int unsigned short_releases = 0;

  // A step of a card's generation, as reorder makes it at a session change
  function automatic void step_generation(input int card);
    generation[card] = generation[card] + 1'b1;
    for (int tclass = 0; tclass < NumClasses; tclass++) begin
      model_generation[card*NumClasses+tclass] = generation[card];
      model_accepted[card*NumClasses+tclass] = 0;
      model_released[card*NumClasses+tclass] = 0;
      model_seen[card*NumClasses+tclass] = 0;
    end
  endfunction

  function automatic int card_of_ctx(input int ctx);
    return ctx / NumClasses;
  endfunction

  function automatic void model_apply(input event_t item);
    int card;
    card = card_of_ctx(item.ctx);
    if (item.generation != generation[card]) begin
      if (item.accepted) dropped_accepts++;
      else dropped_releases++;
      return;
    end
    if (model_generation[item.ctx] != generation[card]) begin
      model_generation[item.ctx] = generation[card];
      model_accepted[item.ctx] = 0;
      model_released[item.ctx] = 0;
      model_seen[item.ctx] = 0;
    end
    if (item.accepted) begin
      model_accepted[item.ctx] += 1;
    end else begin
      model_released[item.ctx] += item.cells;
      model_seen[item.ctx] += item.bytes;
    end
  endfunction

  function automatic answer_t model_answer(input int ctx, input aln_ctx_seq_t point,
                                           input bit answer);
    answer_t result;
    result.ctx = aln_ctx_index_t'(ctx);
    result.point = point;
    result.answer = answer;
    result.tag = '0;
    if (model_generation[ctx] != generation[card_of_ctx(ctx)]) begin
      result.seen_bytes = '0;
      result.quiet = 1'b1;
    end else begin
      if (model_released[ctx] > model_accepted[ctx]) begin
        fail($sformatf(
             "model released %0d cells of context %0d after %0d accepts",
             model_released[ctx],
             ctx,
             model_accepted[ctx]
             ));
      end
      result.seen_bytes = 24'(model_seen[ctx] & CountMask);
      result.quiet = model_released[ctx] == model_accepted[ctx];
    end
    return result;
  endfunction

  // Answers
  always @(negedge clk) begin
    if (rst_n && seen.valid) begin
      answer_t want;
      if (expected.size() == 0) fail("answer nobody asked for");
      want = expected.pop_front();
      if (ctx_index(seen.ctx) != want.ctx || seen.answer != want.answer ||
          seen.receive_point != want.point || seen.seen_bytes != want.seen_bytes ||
          seen.quiet != want.quiet || seen.tag != want.tag) begin
        fail($sformatf(
             "context %0d answered seen %0d quiet %0d answer %0d point %0d tag %0d, expected context %0d seen %0d quiet %0d answer %0d point %0d tag %0d",
             ctx_index(seen.ctx), seen.seen_bytes, seen.quiet, seen.answer, seen.receive_point,
             seen.tag, want.ctx, want.seen_bytes, want.quiet, want.answer, want.point, want.tag));
      end
      answers++;
      if (seen.quiet) quiet_answers++;
      else busy_answers++;
    end
  end

  // Stimulus
  // A few busy contexts meet often on both lanes and the pool port. A
  // generation change of a card leaves some cells waiting, whose releases
  // then reach the new generation as strays, tagged with their own.
  int busy[Busy];
  bit insert_live[2];
  int insert_ctx_q[2];
  int unsigned insert_bytes_q[2];
  bit query_waiting = 1'b0;
  longint unsigned query_cycle = 0;
  int query_ctx = 0;
  aln_ctx_seq_t query_point = '0;
  logic [AuditTagBits-1:0] query_tag = '0;

  function automatic aln_ctx_id_t ctx_id(input int ctx);
    aln_ctx_id_t id;
    id.card = aln_card_t'(ctx / NumClasses);
    id.tclass = aln_class_t'(ctx % NumClasses);
    return id;
  endfunction

  // One pool event for up to the given number of the context's oldest
  // waiting cells, all of one generation as a release job's are. A short
  // event gives one of its cells no bytes, as a read with an uncorrectable
  // error does.
  function automatic void release_cells(input int ctx, input int unsigned most, input bit drop,
                                        input int unsigned short_per_mille);
    int unsigned bytes = 0;
    int unsigned cells = 0;
    int unsigned short_cell;
    bit short;
    rob_generation_t cell_generation;
    cell_generation = waiting[ctx][0].generation;
    short = chance(short_per_mille);
    short_cell = random_range(0, most - 1);
    while (cells < most && waiting[ctx].size() != 0 &&
           waiting[ctx][0].generation == cell_generation) begin
      cell_t item;
      item = waiting[ctx].pop_front();
      if (!(short && cells == short_cell)) bytes += item.bytes;
      cells++;
    end
    if (short && short_cell < cells) short_releases++;
    if (drop) begin
      pool_drop = '{
          valid: 1'b1,
          src_card: aln_card_t'(card_of_ctx(ctx)),
          bytes: aln_bytes_t'(bytes)
      };
    end else begin
      pool_release = '{
          valid: 1'b1,
          src_card: aln_card_t'(card_of_ctx(ctx)),
          bytes: aln_bytes_t'(bytes)
      };
    end
    pool_ctx = aln_ctx_index_t'(ctx);
    pool_cells = rob_span_t'(cells);
    pool_generation = cell_generation;
    events.push_back('{at: cycle + 1, ctx: ctx, bytes: bytes, cells: cells, accepted: 1'b0,
                     generation: cell_generation});
  endfunction

  task automatic run(input int unsigned cycles, input int unsigned event_per_mille,
                     input int unsigned change_per_mille, input int unsigned short_per_mille);
    repeat (cycles) begin
      @(negedge clk);

      // Events that the unit has written by now
      while (events.size() != 0 && events[0].at + 2 <= cycle + 1) model_apply(events.pop_front());

      // Generation changes take effect in this cycle
      if (chance(change_per_mille)) begin
        int card;
        card = card_of_ctx(busy[random_range(0, Busy - 1)]);
        step_generation(card);
        if (waiting[card*NumClasses].size() != 0 || waiting[card*NumClasses+1].size() != 0) strays++;
      end

      // Accepts of last cycle's inserts
      accept = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (insert_live[lane] && chance(800)) begin
          accept[lane] = 1'b1;
          waiting[insert_ctx_q[lane]].push_back(
              '{bytes: insert_bytes_q[lane],
              generation: generation[card_of_ctx(insert_ctx_q[lane])]});
          events.push_back('{at: cycle + 1, ctx: insert_ctx_q[lane], bytes: 0, cells: 1,
                           accepted: 1'b1, generation: generation[card_of_ctx(insert_ctx_q[lane])]
                           });
        end
      end

      // New inserts on two contexts, or a pair of cells of one
      insert_live = '{1'b0, 1'b0};
      insert_ctx  = '0;
      if (chance(event_per_mille)) begin
        insert_ctx_q[0] = busy[random_range(0, Busy - 1)];
        if (chance(300)) insert_ctx_q[1] = insert_ctx_q[0];
        else insert_ctx_q[1] = busy[random_range(0, Busy - 1)];
        for (int lane = 0; lane < 2; lane++) begin
          insert_live[lane] = chance(700);
          insert_bytes_q[lane] = random_range(1, 240);
          insert_ctx[lane] = aln_ctx_index_t'(insert_ctx_q[lane]);
        end
      end

      // A release or a drop of one to three waiting cells
      pool_release = '0;
      pool_drop = '0;
      pool_cells = '0;
      pool_generation = '0;
      if (chance(event_per_mille)) begin
        int ctx;
        ctx = busy[random_range(0, Busy - 1)];
        if (waiting[ctx].size() != 0) begin
          release_cells(ctx, random_range(1, 3), chance(500), short_per_mille);
        end
      end

      // Window reports, and queries in cycles the next one leaves free
      window = '0;
      if (chance(300)) begin
        int ctx;
        ctx = busy[random_range(0, Busy - 1)];
        window = '{valid: 1'b1, ctx: ctx_id(ctx), receive_point: aln_ctx_seq_t'(random32())};
        expected.push_back(model_answer(ctx, window.receive_point, 1'b0));
      end
      if (query_waiting && !window.valid) begin
        expected.push_back(model_answer(query_ctx, query_point, 1'b1));
        expected[$].tag = query_tag;
        query_waiting = 1'b0;
      end
      query = '0;
      if (!query_waiting && chance(200)) begin
        query_ctx = busy[random_range(0, Busy - 1)];
        query_point = aln_ctx_seq_t'(random32());
        query_tag = AuditTagBits'(random32());
        query = '{valid: 1'b1, ctx: ctx_id(query_ctx), receive_point: query_point, tag: query_tag};
        query_waiting = 1'b1;
      end
    end
  endtask

  // The drives of the last cycle are taken, then every input goes idle. A
  // query still waiting is asked in this cycle.
  task automatic quiet_inputs();
    @(negedge clk);
    while (events.size() != 0 && events[0].at + 2 <= cycle + 1) model_apply(events.pop_front());
    accept = '0;
    insert_live = '{1'b0, 1'b0};
    insert_ctx = '0;
    pool_release = '0;
    pool_drop = '0;
    pool_cells = '0;
    pool_generation = '0;
    window = '0;
    query = '0;
    if (query_waiting) begin
      expected.push_back(model_answer(query_ctx, query_point, 1'b1));
      expected[$].tag = query_tag;
      query_waiting = 1'b0;
    end
  endtask

  // Nothing moves, so every count is final and every context can be asked
  task automatic settle_and_ask();
    quiet_inputs();
    repeat (4) @(negedge clk);
    while (events.size() != 0) model_apply(events.pop_front());
    for (int index = 0; index < Busy; index++) begin
      window = '{valid: 1'b1, ctx: ctx_id(busy[index]), receive_point: aln_ctx_seq_t'(index)};
      expected.push_back(model_answer(busy[index], window.receive_point, 1'b0));
      @(negedge clk);
    end
    window = '0;
    repeat (4) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d answers missing", expected.size()));
  endtask

  // Every accepted cell released, then each busy context must read quiet
  task automatic drain(input int unsigned short_per_mille);
    quiet_inputs();
    foreach (busy[index]) begin
      int ctx = busy[index];
      while (waiting[ctx].size() != 0) begin
        @(negedge clk);
        while (events.size() != 0 && events[0].at + 2 <= cycle + 1) model_apply(events.pop_front());
        pool_drop = '0;
        release_cells(ctx, 1, 1'b0, short_per_mille);
      end
    end
    @(negedge clk);
    pool_release = '0;
    pool_cells = '0;
    pool_generation = '0;
    settle_and_ask();
    foreach (busy[index]) begin
      answer_t final_answer;
      final_answer = model_answer(busy[index], '0, 1'b0);
      if (!final_answer.quiet)
        fail($sformatf("context %0d still busy after the drain", busy[index]));
    end
  endtask

  // The first cycles after reset: a one-byte cell of the last context is
  // waiting, then released
  task automatic first_cell();
    int ctx = NumContexts - 1;
    window = '{valid: 1'b1, ctx: ctx_id(ctx), receive_point: '0};
    expected.push_back(model_answer(ctx, '0, 1'b0));
    insert_ctx = '0;
    insert_ctx[0] = aln_ctx_index_t'(ctx);
    @(negedge clk);
    window = '0;
    insert_ctx = '0;
    accept = 2'b01;
    events.push_back('{at: cycle + 1, ctx: ctx, bytes: 0, cells: 1, accepted: 1'b1,
                     generation: generation[card_of_ctx(ctx)]});
    @(negedge clk);
    accept = '0;
    repeat (3) @(negedge clk);
    while (events.size() != 0) model_apply(events.pop_front());
    window = '{valid: 1'b1, ctx: ctx_id(ctx), receive_point: 14'd1};
    expected.push_back(model_answer(ctx, 14'd1, 1'b0));
    if (expected[$].quiet) fail("model reads a waiting cell as quiet");
    @(negedge clk);
    window = '0;
    pool_release = '{valid: 1'b1, src_card: aln_card_t'(card_of_ctx(ctx)), bytes: 24'd1};
    pool_ctx = aln_ctx_index_t'(ctx);
    pool_cells = rob_span_t'(1);
    pool_generation = generation[card_of_ctx(ctx)];
    events.push_back('{at: cycle + 1, ctx: ctx, bytes: 1, cells: 1, accepted: 1'b0,
                     generation: generation[card_of_ctx(ctx)]});
    @(negedge clk);
    pool_release = '0;
    pool_cells = '0;
    pool_generation = '0;
    repeat (3) @(negedge clk);
    while (events.size() != 0) model_apply(events.pop_front());
    window = '{valid: 1'b1, ctx: ctx_id(ctx), receive_point: 14'd2};
    expected.push_back(model_answer(ctx, 14'd2, 1'b0));
    @(negedge clk);
    window = '0;
    repeat (3) @(negedge clk);
    if (expected.size() != 0) fail("answers missing after the first cell");
  endtask

  task automatic test_counts();
    first_cell();
    for (int index = 0; index < Busy; index++) begin
      // Contexts of six cards, with two contexts of a card in one bank pair
      busy[index] = (index % 6) * 64 + (index / 6) * 3;
    end
    for (int round = 0; round < 20; round++) begin
      run(2000, 600, 0, 0);
      settle_and_ask();
    end
    drain(0);
    $display("%s: %0d answers, %0d quiet, %0d busy", test_name, answers, quiet_answers,
             busy_answers);
    if (quiet_answers < 100 || busy_answers < 100) fail("weak run");
  endtask

  // PA-8: releases of cells of an ended generation reach the unit after the
  // step and must leave the new counts alone, so every context reads quiet
  // with its exact seen bytes after the drain.
  task automatic test_generation();
    for (int index = 0; index < Busy; index++) busy[index] = (index % 4) * 128 + (index / 4);
    for (int round = 0; round < 20; round++) begin
      run(2000, 600, 4, 0);
      settle_and_ask();
    end
    drain(0);
    $display(
        "%s: %0d answers, %0d generation changes with waiting cells, %0d accepts and %0d releases dropped",
        test_name, answers, strays, dropped_accepts, dropped_releases);
    if (strays < 10 || dropped_accepts == 0 || dropped_releases < 10) fail("weak run");
  endtask

  // PA-7: some pool events carry fewer bytes than their cells were accepted
  // with, and every context must still read quiet once all its cells are out.
  task automatic test_short();
    for (int index = 0; index < Busy; index++) busy[index] = (index % 6) * 64 + (index / 6) * 5;
    for (int round = 0; round < 10; round++) begin
      run(2000, 600, 0, 50);
      settle_and_ask();
    end
    drain(50);
    $display("%s: %0d answers, %0d short releases, %0d quiet, %0d busy", test_name, answers,
             short_releases, quiet_answers, busy_answers);
    if (short_releases < 50 || quiet_answers < 100 || busy_answers < 100) fail("weak run");
  endtask

  // PB-3: a context keeps counts while its card's generation steps 256
  // times without a single event of it. The generation then has its old
  // value again, and the counts must still read as empty.
  task automatic test_alias();
    int ctx = 5 * NumClasses + 7;
    for (int index = 0; index < Busy; index++) busy[index] = ctx;
    run(500, 600, 0, 0);
    settle_and_ask();
    if (model_answer(ctx, '0, 1'b0).seen_bytes == '0) fail("no counts before the steps");
    for (int round = 0; round < 256; round++) begin
      @(negedge clk);
      step_generation(5);
    end
    @(negedge clk);
    if (generation[5] != model_generation[ctx]) fail("model generation out of step");
    settle_and_ask();
    if (model_answer(ctx, '0, 1'b0).seen_bytes != '0) fail("model kept counts over the steps");
    $display("%s: %0d answers, counts empty after 256 steps", test_name, answers);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "csched_seen_counts";
    random_state = 32'h5EE0_0001 ^ test_name.len();
    foreach (test_name[index]) random_state = (random_state << 5) ^ random_state ^ test_name[index];
    if (random_state == '0) random_state = 32'h1;
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      model_generation[ctx] = '0;
      model_accepted[ctx] = 0;
      model_released[ctx] = 0;
      model_seen[ctx] = 0;
    end
    repeat (3) @(negedge clk);
    if (seen.valid !== 1'b0) fail("answer in reset");
    rst_n = 1'b1;
    @(negedge clk);
    if (test_name == "csched_seen_counts") test_counts();
    else if (test_name == "csched_seen_generation") test_generation();
    else if (test_name == "csched_seen_alias") test_alias();
    else if (test_name == "csched_seen_short") test_short();
    else fail("unknown test");
    $display("PASS %s", test_name);
    $finish;
  end

  initial begin
    #5000000000;
    fail("watchdog");
  end

endmodule
