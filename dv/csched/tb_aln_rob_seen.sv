// aln_rob_seen unit testbench: the seen, waiting and settled answers of the pool audit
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
  rob_job_t job = '0;
  aln_seen_query_t query = '0;
  aln_rob_seen_t seen;

  aln_rob_seen u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .generation_i     (generation),
      .insert_ctx_i     (insert_ctx),
      .accept_i         (accept),
      .job_i            (job),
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
  // in cells. Jobs of the current generation start where the context's last
  // one ended, so every one that is counted is settled.
  typedef struct {
    longint unsigned at;
    int ctx;
    int unsigned bytes;
    int unsigned cells;
    bit accepted;
    rob_generation_t generation;
    aln_ctx_seq_t from;
    aln_ctx_seq_t to;
    int id;
  } event_t;

  // A job's answer is asked two cycles after the job enters
  typedef struct {
    longint unsigned due;
    int ctx;
    aln_ctx_seq_t to;
    int id;
  } job_ask_t;

  typedef struct {
    int unsigned bytes;
    rob_generation_t generation;
  } cell_t;

  typedef struct {
    aln_ctx_index_t ctx;
    logic [23:0] seen_bytes;
    bit quiet;
    bit settled;
    aln_ctx_seq_t point;
    bit answer;
    logic [AuditTagBits-1:0] tag;
  } answer_t;

  rob_generation_t model_generation[NumContexts];
  longint unsigned model_accepted[NumContexts];
  longint unsigned model_released[NumContexts];
  longint unsigned model_seen[NumContexts];
  aln_ctx_seq_t model_point[NumContexts];
  aln_ctx_seq_t next_point[NumContexts];
  cell_t waiting[NumContexts][$];
  job_ask_t job_asks[$];
  bit job_kept[int];
  bit job_settled[int];
  int job_count = 0;
  int unsigned empty_jobs = 0;
  int unsigned settled_queries = 0;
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
      model_point[card*NumClasses+tclass] = '0;
      next_point[card*NumClasses+tclass] = '0;
    end
  endfunction

  function automatic int card_of_ctx(input int ctx);
    return ctx / NumClasses;
  endfunction

  function automatic void model_apply(input event_t item);
    int card;
    card = card_of_ctx(item.ctx);
    if (!item.accepted) job_kept[item.id] = 1'b0;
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
      model_point[item.ctx] = '0;
    end
    if (item.accepted) begin
      model_accepted[item.ctx] += 1;
    end else begin
      model_released[item.ctx] += item.cells;
      model_seen[item.ctx] += item.bytes;
      job_kept[item.id] = 1'b1;
      job_settled[item.id] = item.from == model_point[item.ctx];
      if (job_settled[item.id]) model_point[item.ctx] = item.to;
    end
  endfunction

  // A query is settled when the settled point has reached its E, and a job
  // takes the settled flag of its own update
  function automatic answer_t model_answer(input int ctx, input aln_ctx_seq_t point,
                                           input bit answer, input bit settled);
    answer_t result;
    result.ctx = aln_ctx_index_t'(ctx);
    result.point = point;
    result.answer = answer;
    result.tag = '0;
    result.settled = settled;
    if (model_generation[ctx] != generation[card_of_ctx(ctx)]) begin
      result.seen_bytes = '0;
      result.quiet = 1'b1;
      if (answer) result.settled = point == '0;
    end else begin
      if (answer) result.settled = point == model_point[ctx];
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
          seen.quiet != want.quiet || seen.settled != want.settled || seen.tag != want.tag) begin
        fail($sformatf(
             "context %0d answered seen %0d quiet %0d settled %0d answer %0d point %0d tag %0d, expected context %0d seen %0d quiet %0d settled %0d answer %0d point %0d tag %0d",
             ctx_index(seen.ctx), seen.seen_bytes, seen.quiet, seen.settled, seen.answer,
             seen.receive_point, seen.tag, want.ctx, want.seen_bytes, want.quiet, want.settled,
             want.answer, want.point, want.tag));
      end
      if (seen.answer && seen.settled) settled_queries++;
      answers++;
      if (seen.quiet) quiet_answers++;
      else busy_answers++;
    end
  end

  // Stimulus
  // A few busy contexts meet often on both lanes and the job port. A
  // generation change of a card leaves some cells waiting, whose jobs then
  // reach the new generation as strays, tagged with their own.
  int busy[Busy];
  bit insert_live[2];
  int insert_ctx_q[2];
  int unsigned insert_bytes_q[2];
  bit query_waiting = 1'b0;
  int query_ctx = 0;
  aln_ctx_seq_t query_point = '0;
  logic [AuditTagBits-1:0] query_tag = '0;

  function automatic aln_ctx_id_t ctx_id(input int ctx);
    aln_ctx_id_t id;
    id.card = aln_card_t'(ctx / NumClasses);
    id.tclass = aln_class_t'(ctx % NumClasses);
    return id;
  endfunction

  // One job for up to the given number of the context's oldest waiting
  // cells, all of one generation as a job's are, or an empty job that moves
  // E past lost cells only. A job of the current generation starts where
  // the last one ended and may pass up to two lost cells as well. A short
  // job gives one of its cells no bytes, as a read with an uncorrectable
  // error does.
  function automatic void start_job(input int ctx, input int unsigned most,
                                    input int unsigned short_per_mille);
    int unsigned bytes = 0;
    int unsigned cells = 0;
    int unsigned short_cell;
    bit short;
    rob_generation_t job_generation;
    aln_ctx_seq_t from;
    aln_ctx_seq_t to;
    job_generation = generation[card_of_ctx(ctx)];
    if (waiting[ctx].size() != 0) job_generation = waiting[ctx][0].generation;
    short = chance(short_per_mille);
    short_cell = random_range(0, most - 1);
    while (cells < most && waiting[ctx].size() != 0 &&
           waiting[ctx][0].generation == job_generation) begin
      cell_t item;
      item = waiting[ctx].pop_front();
      if (!(short && cells == short_cell)) bytes += item.bytes;
      cells++;
    end
    if (short && short_cell < cells) short_releases++;
    if (cells == 0) empty_jobs++;
    if (job_generation == generation[card_of_ctx(ctx)]) begin
      from = next_point[ctx];
      to = from + aln_ctx_seq_t'(cells) + aln_ctx_seq_t'(random_range(cells == 0 ? 1 : 0, 2));
      next_point[ctx] = to;
    end else begin
      from = aln_ctx_seq_t'(random32());
      to = from + aln_ctx_seq_t'(cells);
    end
    job = '{
        valid: 1'b1,
        ctx: aln_ctx_index_t'(ctx),
        generation: job_generation,
        from: from,
        to: to,
        cells: rob_span_t'(cells),
        bytes: ByteCountBits'(bytes)
    };
    events.push_back('{at: cycle + 1, ctx: ctx, bytes: bytes, cells: cells, accepted: 1'b0,
                       generation: job_generation, from: from, to: to, id: job_count});
    job_asks.push_back('{due: cycle + 2, ctx: ctx, to: to, id: job_count});
    job_count++;
  endfunction

  // Events the unit has written by now
  function automatic void apply_events();
    while (events.size() != 0 && events[0].at + 2 <= cycle + 1) model_apply(events.pop_front());
  endfunction

  // Answers of the jobs that ask in this cycle, after any generation step of
  // the cycle. Says whether a job takes the ask.
  function automatic bit ask_jobs();
    bit job_asks_now = 1'b0;
    while (job_asks.size() != 0 && job_asks[0].due <= cycle) begin
      job_ask_t item;
      item = job_asks.pop_front();
      if (item.due != cycle) fail("job ask overtaken");
      if (job_kept[item.id]) begin
        expected.push_back(model_answer(item.ctx, item.to, 1'b0, job_settled[item.id]));
        job_asks_now = 1'b1;
      end
      job_kept.delete(item.id);
      job_settled.delete(item.id);
    end
    return job_asks_now;
  endfunction

  // A waiting query is asked in a cycle that no job takes
  function automatic void ask_query(input bit job_asks_now);
    if (query_waiting && !job_asks_now) begin
      expected.push_back(model_answer(query_ctx, query_point, 1'b1, 1'b0));
      expected[$].tag = query_tag;
      query_waiting = 1'b0;
    end
  endfunction

  // Half the queries ask at the context's own E
  function automatic void new_query(input int ctx);
    query_ctx = ctx;
    query_point = chance(500) ? next_point[ctx] : aln_ctx_seq_t'(random32());
    query_tag = AuditTagBits'(random32());
    query = '{valid: 1'b1, ctx: ctx_id(query_ctx), receive_point: query_point, tag: query_tag};
    query_waiting = 1'b1;
  endfunction

  task automatic run(input int unsigned cycles, input int unsigned event_per_mille,
                     input int unsigned change_per_mille, input int unsigned short_per_mille);
    repeat (cycles) begin
      bit job_asks_now;
      @(negedge clk);
      apply_events();

      // Generation changes take effect in this cycle
      if (chance(change_per_mille)) begin
        int card;
        card = card_of_ctx(busy[random_range(0, Busy - 1)]);
        step_generation(card);
        if (waiting[card*NumClasses].size() != 0 || waiting[card*NumClasses+1].size() != 0) strays++;
      end
      job_asks_now = ask_jobs();

      // Accepts of last cycle's inserts
      accept = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (insert_live[lane] && chance(800)) begin
          accept[lane] = 1'b1;
          waiting[insert_ctx_q[lane]].push_back('{bytes: insert_bytes_q[lane],
                                                  generation: generation[card_of_ctx(
                                                      insert_ctx_q[lane]
                                                  )]});
          events.push_back('{at: cycle + 1, ctx: insert_ctx_q[lane], bytes: 0, cells: 1,
                             accepted: 1'b1,
                             generation: generation[card_of_ctx(insert_ctx_q[lane])],
                             from: '0, to: '0, id: 0});
        end
      end

      // New inserts on two contexts, or a pair of cells of one
      insert_live = '{1'b0, 1'b0};
      insert_ctx = '0;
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

      // A job of one to three waiting cells, now and then an empty one
      job = '0;
      if (chance(event_per_mille)) begin
        int ctx;
        ctx = busy[random_range(0, Busy - 1)];
        if (waiting[ctx].size() != 0 || chance(100)) start_job(ctx, random_range(1, 3), short_per_mille);
      end

      // Queries
      ask_query(job_asks_now);
      query = '0;
      if (!query_waiting && chance(200)) new_query(busy[random_range(0, Busy - 1)]);
    end
  endtask

  // The drives of the last cycle are taken, then every input goes idle
  task automatic quiet_inputs();
    bit job_asks_now;
    @(negedge clk);
    apply_events();
    job_asks_now = ask_jobs();
    accept = '0;
    insert_live = '{1'b0, 1'b0};
    insert_ctx = '0;
    job = '0;
    query = '0;
    ask_query(job_asks_now);
    repeat (4) begin
      @(negedge clk);
      apply_events();
      job_asks_now = ask_jobs();
      ask_query(job_asks_now);
    end
  endtask

  // Nothing moves, so every count is final and every context is asked at
  // its own E, which must read settled
  task automatic settle_and_ask();
    quiet_inputs();
    while (events.size() != 0) model_apply(events.pop_front());
    for (int index = 0; index < Busy; index++) begin
      query = '{valid: 1'b1, ctx: ctx_id(busy[index]), receive_point: next_point[busy[index]],
                tag: AuditTagBits'(index)};
      @(negedge clk);
      query = '0;
      expected.push_back(model_answer(busy[index], next_point[busy[index]], 1'b1, 1'b0));
      expected[$].tag = AuditTagBits'(index);
      if (!expected[$].settled) fail($sformatf("context %0d not settled at rest", busy[index]));
    end
    repeat (6) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d answers missing", expected.size()));
  endtask

  // Every accepted cell released, then each busy context must read quiet
  task automatic drain(input int unsigned short_per_mille);
    bit job_asks_now;
    quiet_inputs();
    foreach (busy[index]) begin
      int ctx = busy[index];
      while (waiting[ctx].size() != 0) begin
        @(negedge clk);
        apply_events();
        job_asks_now = ask_jobs();
        start_job(ctx, 1, short_per_mille);
      end
    end
    @(negedge clk);
    apply_events();
    job_asks_now = ask_jobs();
    job = '0;
    settle_and_ask();
    foreach (busy[index]) begin
      answer_t final_answer;
      final_answer = model_answer(busy[index], next_point[busy[index]], 1'b1, 1'b0);
      if (!final_answer.quiet) fail($sformatf("context %0d still busy after the drain", busy[index]));
    end
  endtask

  // The first cycles after reset: a one-byte cell of the last context is
  // accepted, and its job is answered busy before and quiet after
  task automatic first_cell();
    int ctx = NumContexts - 1;
    bit job_asks_now;
    busy[0] = ctx;
    insert_ctx = '0;
    insert_ctx[0] = aln_ctx_index_t'(ctx);
    @(negedge clk);
    insert_ctx = '0;
    accept = 2'b01;
    waiting[ctx].push_back('{bytes: 1, generation: generation[card_of_ctx(ctx)]});
    events.push_back('{at: cycle + 1, ctx: ctx, bytes: 0, cells: 1, accepted: 1'b1,
                       generation: generation[card_of_ctx(ctx)], from: '0, to: '0, id: 0});
    @(negedge clk);
    accept = '0;
    apply_events();
    job_asks_now = ask_jobs();
    start_job(ctx, 1, 0);
    repeat (6) begin
      @(negedge clk);
      job = '0;
      apply_events();
      job_asks_now = ask_jobs();
    end
    if (expected.size() != 0) fail("answers missing after the first cell");
    if (answers != 1 || quiet_answers != 1) fail("first job not answered quiet");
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
    $display("%s: %0d answers, %0d quiet, %0d busy, %0d empty jobs, %0d settled queries",
             test_name, answers, quiet_answers, busy_answers, empty_jobs, settled_queries);
    if (quiet_answers < 100 || busy_answers < 100 || empty_jobs < 50 || settled_queries < 100) begin
      fail("weak run");
    end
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
    if (model_answer(ctx, '0, 1'b0, 1'b0).seen_bytes == '0) fail("no counts before the steps");
    for (int round = 0; round < 256; round++) begin
      @(negedge clk);
      step_generation(5);
    end
    @(negedge clk);
    if (generation[5] != model_generation[ctx]) fail("model generation out of step");
    settle_and_ask();
    if (model_answer(ctx, '0, 1'b0, 1'b0).seen_bytes != '0) fail("model kept counts over the steps");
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
      model_point[ctx] = '0;
      next_point[ctx] = '0;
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
