// Credit scheduler selection testbench. The test is chosen with +test=NAME.
module tb_aln_csched_grant;
  import aln_pkg::*;
  import aln_csched_pkg::*;

  import "DPI-C" function void exit(input int status);

  localparam int unsigned Rows = RowsPerSource;
  localparam int unsigned Flows = Sources * Rows;
  localparam int unsigned TokenCapBytes = 32768;

  // The flow pipeline decides a pick four cycles after taking it and takes
  // at most one pick every second cycle
  localparam int unsigned DecideCycles = 4;
  // Shortest spacing of the grants of one port
  localparam longint unsigned PortGrantCycles = 21;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic setup_done = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 400000;
  string test_name;
  string seed_name;

  aln_regs_t regs;
  logic [Sources-1:0] enable = '0;
  logic [Sources-1:0] queue_room = '1;
  bit_update_t bit_update = '0;
  bit_update_t entry_update = '0;
  source_event_t column_clear = '0;
  grant_t grant = '0;
  grant_t refund = '0;
  logic pick_valid;
  logic pick_ready = 1'b0;
  flow_t pick_flow;
  claim_t claim;

  // The model gives one update and one refund a cycle, on the port of the
  // entry lane that owns the flow's source
  bit_update_t [EntryLanes-1:0] lane_updates;
  grant_t [EntryLanes-1:0] lane_refunds;

  always_comb begin
    lane_updates = '0;
    lane_refunds = '0;
    lane_updates[lane_of(entry_update.flow)] = entry_update;
    lane_refunds[lane_of(refund.flow)] = refund;
  end

  aln_csched_grant u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .regs_i        (regs),
      .enable_i      (enable),
      .queue_room_i  (queue_room),
      .bit_update_i  (bit_update),
      .entry_update_i(lane_updates),
      .column_clear_i(column_clear),
      .grant_i       (grant),
      .refund_i      (lane_refunds),
      .tag_refund_i  (refund),
      .claim_i       (claim),
      .pick_valid_o  (pick_valid),
      .pick_ready_i  (pick_ready),
      .pick_flow_o   (pick_flow)
  );

  initial forever #5 clk = ~clk;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    exit(1);
  endfunction

  function automatic void finish_test();
    $display("PASS %s", test_name);
    $finish;
  endfunction

  // Random source with named seeds
  logic [31:0] random_state;

  function automatic logic [31:0] seed_of(input string name);
    logic [31:0] seed = 32'h811C_9DC5;
    for (int index = 0; index < name.len(); index++) begin
      seed = (seed ^ 32'(name[index])) * 32'h0100_0193;
    end
    return (seed == '0) ? 32'h1 : seed;
  endfunction

  function automatic logic [31:0] random32();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    return low + (random32() % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned per_mille);
    return (random32() % 1000) < per_mille;
  endfunction

  function automatic aln_regs_t default_regs();
    aln_regs_t value;
    value = '0;
    value.credit_quantum_log2 = 4'd9;
    value.need_cap = 24'd16384;
    value.pool_bytes = 24'd262144;
    value.port_rate = 16'd7529;
    value.root_rate = 16'd60235;
    for (int port = 0; port < NumPorts; port++) begin
      value.class_strict[port] = '0;
      for (int tclass = 0; tclass < NumClasses; tclass++) value.class_weight[port][tclass] = 8'd1;
    end
    for (int card = 0; card < NumCards; card++) value.source_weight[card] = 8'd1;
    return value;
  endfunction

  function automatic int flow_id(input int source, input int port, input int tclass);
    return source * Rows + port * NumClasses + tclass;
  endfunction

  function automatic int source_of(input int flow);
    return flow / Rows;
  endfunction

  function automatic int port_of(input int flow);
    return (flow % Rows) / NumClasses;
  endfunction

  function automatic int class_of(input int flow);
    return flow % NumClasses;
  endfunction

  function automatic int unsigned weight_value(input logic [7:0] weight);
    return (weight == '0) ? 1 : int'(weight);
  endfunction

  function automatic int unsigned source_weight(input int flow);
    return weight_value(regs.source_weight[source_of(flow)]);
  endfunction

  function automatic int unsigned class_weight(input int flow);
    return weight_value(regs.class_weight[port_of(flow)][class_of(flow)]);
  endfunction

  // ---------------------------------------------------------------------
  // Sources and the flow pipeline, modeled from the specification
  // ---------------------------------------------------------------------

  // A flow that is active asks for its need again after each grant, once
  // its report turnaround has passed. Of each grant it uses whole packets
  // and returns the rest after its round trip.
  bit active[Flows];
  int unsigned need_bytes[Flows];
  int unsigned packet_bytes[Flows];
  bit model_eligible[Flows];
  longint unsigned granted_bytes[Flows];
  longint unsigned refunded_bytes[Flows];
  longint unsigned grant_count[Flows];
  longint unsigned last_grant_cycle[Flows];
  longint unsigned longest_gap[Flows];
  longint unsigned base_charged[Flows];
  longint unsigned base_grants[Flows];

  int unsigned turnaround = 24;
  int unsigned round_trip = 300;
  int unsigned delivery = 100;
  int unsigned pick_stall_per_mille = 0;
  // Periodic holds of pick_ready, hold cycles out of every period
  int unsigned pick_hold_cycles = 0;
  int unsigned pick_hold_period = 0;

  typedef struct {
    longint unsigned due;
    int flow;
    int unsigned refund_bytes;
    bit report;
  } source_event_t_tb;

  typedef struct {
    longint unsigned due;
    int flow;
  } pick_entry_t;

  typedef struct {
    longint unsigned due;
    int unsigned bytes;
  } pool_release_t;

  source_event_t_tb source_events[$];
  pick_entry_t picks[$];
  pool_release_t pool_releases[$];
  longint unsigned pool_used = 0;
  bit claim_valid = 1'b0;
  int claim_flow = 0;
  int unsigned claim_bytes = 0;
  bit took_last = 1'b0;

  // The claim as the flow pipeline reports it
  assign claim.valid = claim_valid;
  assign claim.flow  = flow_t'(claim_flow);
  longint unsigned picks_taken = 0;
  longint unsigned grants_total = 0;

  function automatic longint unsigned charged(input int flow);
    return granted_bytes[flow] - refunded_bytes[flow];
  endfunction

  function automatic int unsigned quantum();
    return 1 << regs.credit_quantum_log2;
  endfunction

  function automatic int unsigned grant_size(input int flow);
    return ((need_bytes[flow] + quantum() - 1) / quantum()) * quantum();
  endfunction

  function automatic int unsigned used_of(input int flow, input int unsigned bytes);
    int unsigned packets;
    if (packet_bytes[flow] == 0) return bytes;
    packets = bytes / packet_bytes[flow];
    return (packets == 0) ? bytes : packets * packet_bytes[flow];
  endfunction

  function automatic void start_flow(input int flow, input int unsigned need,
                                     input int unsigned packet);
    active[flow] = 1'b1;
    need_bytes[flow] = need;
    packet_bytes[flow] = packet;
    last_grant_cycle[flow] = cycle;
    source_events.push_back('{due: cycle, flow : flow, refund_bytes: 0, report: 1'b1});
  endfunction

  function automatic void stop_flow(input int flow);
    active[flow] = 1'b0;
    source_events.push_back('{due: cycle, flow : flow, refund_bytes: 0, report: 1'b1});
  endfunction

  // Pick decision, with the pool room and the claim rule of the flow pipeline
  function automatic void decide_pick(input int flow);
    int unsigned bytes;
    longint unsigned room;
    bit considered;
    bit fits;
    bit claim_fits;
    bit granted;
    considered = model_eligible[flow] && enable[source_of(flow)];
    bytes = grant_size(flow);
    room = (pool_used >= regs.pool_bytes) ? 0 : regs.pool_bytes - pool_used;
    fits = bytes <= room;
    claim_fits = !(claim_valid && claim_flow != flow) || (bytes + claim_bytes <= room);
    granted = considered && fits && claim_fits && queue_room[source_of(flow)];

    if (claim_valid && claim_flow == flow) begin
      if (granted || !model_eligible[flow]) claim_valid = 1'b0;
    end else if (!claim_valid && considered && !fits && bytes <= regs.pool_bytes) begin
      claim_valid = 1'b1;
      claim_flow  = flow;
      claim_bytes = bytes;
    end

    bit_update.valid = 1'b1;
    bit_update.flow = flow_t'(flow);
    bit_update.eligible = model_eligible[flow] && !granted;
    if (granted) begin
      int unsigned used;
      grant.valid = 1'b1;
      grant.flow = flow_t'(flow);
      grant.bytes = grant_bytes_t'(bytes);
      model_eligible[flow] = 1'b0;
      pool_used += bytes;
      granted_bytes[flow] += bytes;
      grant_count[flow]++;
      grants_total++;
      if (cycle - last_grant_cycle[flow] > longest_gap[flow]) begin
        longest_gap[flow] = cycle - last_grant_cycle[flow];
      end
      last_grant_cycle[flow] = cycle;
      used = used_of(flow, bytes);
      pool_releases.push_back('{due: cycle + round_trip + delivery, bytes: used});
      if (turnaround >= round_trip) begin
        source_events.push_back('{due: cycle + round_trip, flow : flow,
                                refund_bytes: bytes - used, report: 1'b1});
      end else begin
        source_events.push_back('{due: cycle + turnaround, flow : flow, refund_bytes: 0,
                                report: 1'b1});
        if (bytes != used) begin
          source_events.push_back('{due: cycle + round_trip, flow : flow,
                                  refund_bytes: bytes - used, report: 1'b0});
        end
      end
    end
  endfunction

  // A VOQ-state entry applied in the entry path
  function automatic void decide_entry(input source_event_t_tb entry);
    if (entry.report) model_eligible[entry.flow] = active[entry.flow];
    entry_update.valid = 1'b1;
    entry_update.flow = flow_t'(entry.flow);
    entry_update.eligible = model_eligible[entry.flow];
    if (claim_valid && claim_flow == entry.flow && !model_eligible[entry.flow]) begin
      claim_valid = 1'b0;
    end
    if (entry.refund_bytes != 0) begin
      refund.valid = 1'b1;
      refund.flow  = flow_t'(entry.flow);
      refund.bytes = grant_bytes_t'(entry.refund_bytes);
      refunded_bytes[entry.flow] += entry.refund_bytes;
      pool_used -= entry.refund_bytes;
    end
  endfunction

  // Grant spacing of one watched port
  int watch_port = -1;
  int watch_flow = 0;
  longint unsigned port_grants = 0;
  longint unsigned port_gaps = 0;
  longint unsigned last_port_grant = 0;
  longint unsigned shortest_port_gap = 0;
  longint unsigned longest_port_gap = 0;
  longint unsigned row_refunds_with_grant = 0;

  // The count has already moved on to the next cycle here, so a pick taken
  // in this cycle is decided DecideCycles - 1 counts later
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) fail("watchdog expired");
    took_last = 1'b0;
    if (rst_n && pick_valid && pick_ready) begin
      took_last = 1'b1;
      picks_taken++;
      picks.push_back('{due: cycle + DecideCycles - 1, flow : int'(pick_flow)});
    end
    if (!rst_n && pick_valid !== 1'b0) fail("pick offered in reset");

    if (rst_n && grant.valid && port_of(int'(grant.flow)) == watch_port) begin
      if (port_grants != 0) begin
        if (port_gaps == 0 || cycle - last_port_grant < shortest_port_gap) begin
          shortest_port_gap = cycle - last_port_grant;
        end
        if (cycle - last_port_grant > longest_port_gap) longest_port_gap = cycle - last_port_grant;
        port_gaps++;
      end
      port_grants++;
      last_port_grant = cycle;
      watch_flow = int'(grant.flow);
      if (refund.valid && refund.flow.row == grant.flow.row) row_refunds_with_grant++;
    end
  end

  // Session change of one source, applied at the next decision
  int clear_request = -1;

  // Refunds of 16 bytes beside the model's own, left out of its pool and
  // share counts, either of a flow named here or of each flow of the watched
  // port in the cycle of its decision
  int extra_refund_flow = -1;
  bit refund_at_decision = 1'b0;

  // A VOQ-state entry is applied first, then a pick whose time has come is
  // decided, which may see that entry
  always @(negedge clk) begin
    bit_update = '0;
    entry_update = '0;
    grant = '0;
    refund = '0;
    column_clear = '0;
    if (rst_n) begin
      while (pool_releases.size() != 0 && pool_releases[0].due <= cycle) begin
        pool_used -= pool_releases.pop_front().bytes;
      end
      if (clear_request >= 0) begin
        column_clear.valid = 1'b1;
        column_clear.source = source_t'(clear_request);
        enable[clear_request] = 1'b0;
        for (int row = 0; row < Rows; row++) model_eligible[clear_request*Rows+row] = 1'b0;
        if (claim_valid && source_of(claim_flow) == clear_request) claim_valid = 1'b0;
        clear_request = -1;
      end
      if (refund_at_decision && picks.size() != 0) begin
        if (picks[0].due <= cycle && port_of(picks[0].flow) == watch_port) begin
          extra_refund_flow = picks[0].flow;
        end
      end
      begin
        int oldest = -1;
        foreach (source_events[index]) begin
          if (source_events[index].due <= cycle && enable[source_events[index].flow / Rows] &&
              (oldest < 0 || source_events[index].due < source_events[oldest].due)) begin
            oldest = index;
          end
        end
        if (oldest >= 0) begin
          decide_entry(source_events[oldest]);
          source_events.delete(oldest);
        end
      end
      if (extra_refund_flow >= 0 && !refund.valid) begin
        refund.valid = 1'b1;
        refund.flow = flow_t'(extra_refund_flow);
        refund.bytes = grant_bytes_t'(16);
        extra_refund_flow = -1;
      end
      if (picks.size() != 0 && picks[0].due <= cycle) begin
        decide_pick(picks.pop_front().flow);
      end
    end
    pick_ready = rst_n && !took_last && !chance(pick_stall_per_mille) &&
        !(pick_hold_period != 0 && cycle % pick_hold_period < pick_hold_cycles);
  end

  // ---------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------

  longint unsigned window_start = 0;

  function automatic void open_window();
    window_start = cycle;
    for (int flow = 0; flow < Flows; flow ++) begin
      base_charged[flow] = charged(flow);
      base_grants[flow] = grant_count[flow];
      longest_gap[flow] = 0;
      last_grant_cycle[flow] = cycle;
    end
  endfunction

  function automatic longint unsigned window_bytes(input int flow);
    return charged(flow) - base_charged[flow];
  endfunction

  function automatic real rate_bytes(input logic [15:0] rate);
    return real'(rate) / 256.0;
  endfunction

  // Two flows that stay eligible differ in charged bytes over weight by at
  // most twice the largest grant over each weight
  function automatic void check_pair(input int first, input int second,
                                     input int unsigned first_weight,
                                     input int unsigned second_weight, input string level);
    real first_norm;
    real second_norm;
    real bound;
    int unsigned largest;
    largest = (grant_size(first) > grant_size(second)) ? grant_size(first) : grant_size(second);
    first_norm = real'(window_bytes(first)) / real'(first_weight);
    second_norm = real'(window_bytes(second)) / real'(second_weight);
    bound = 2.0 * real'(largest) / real'(first_weight) + 2.0 * real'(largest) / real'(second_weight);
    $display(
        "  %s pair %0d (weight %0d, %0d bytes) and %0d (weight %0d, %0d bytes): gap %0.1f, bound %0.1f",
        level, first, first_weight, window_bytes(first), second, second_weight, window_bytes(second
        ), (first_norm > second_norm) ? first_norm - second_norm : second_norm - first_norm, bound);
    if (first_norm > second_norm + bound || second_norm > first_norm + bound) begin
      fail($sformatf("%s share of flows %0d and %0d beyond the bound", level, first, second));
    end
  endfunction

  // The same bound for two classes, from their summed bytes
  function automatic void check_sums(
      input longint unsigned first_bytes, input int unsigned first_weight,
      input longint unsigned second_bytes, input int unsigned second_weight,
      input int unsigned largest, input string level);
    real first_norm;
    real second_norm;
    real bound;
    first_norm = real'(first_bytes) / real'(first_weight);
    second_norm = real'(second_bytes) / real'(second_weight);
    bound = 2.0 * real'(largest) / real'(first_weight) + 2.0 * real'(largest) / real'(second_weight);
    $display("  %s sums %0d (weight %0d) and %0d (weight %0d): gap %0.1f, bound %0.1f", level,
             first_bytes, first_weight, second_bytes, second_weight,
             (first_norm > second_norm) ? first_norm - second_norm : second_norm - first_norm,
             bound);
    if (first_norm > second_norm + bound || second_norm > first_norm + bound) begin
      fail($sformatf("%s shares beyond the bound", level));
    end
  endfunction

  // Largest relative error of each flow against its weighted share of the total
  function automatic real share_error(input int flows[$], input int unsigned weights[$]);
    longint unsigned total = 0;
    int unsigned weight_sum = 0;
    real worst = 0.0;
    foreach (flows[index]) begin
      total += window_bytes(flows[index]);
      weight_sum += weights[index];
    end
    foreach (flows[index]) begin
      real expected;
      real error;
      expected = real'(total) * real'(weights[index]) / real'(weight_sum);
      error = (real'(window_bytes(flows[index])) - expected) / expected;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    return worst;
  endfunction

  function automatic longint unsigned port_bytes(input int port);
    longint unsigned total = 0;
    for (int flow = 0; flow < Flows; flow ++) begin
      if (port_of(flow) == port) total += window_bytes(flow);
    end
    return total;
  endfunction

  // Bytes charged to a bucket can exceed its rate only by the cap and one grant
  function automatic void check_rate_limit(input longint unsigned bytes, input logic [15:0] rate,
                                           input string name);
    real limit;
    limit = rate_bytes(rate) * real'(cycle - window_start) + real'(TokenCapBytes) +
        real'(regs.need_cap) + real'(quantum());
    if (real'(bytes) > limit) begin
      fail($sformatf("%s charged %0d bytes, more than its rate allows (%0.0f)", name, bytes, limit
           ));
    end
  endfunction

  function automatic real port_fill(input int port);
    return real'(port_bytes(port)) / (rate_bytes(regs.port_rate) * real'(cycle - window_start));
  endfunction

  function automatic void check_gaps(input int flows[$], input longint unsigned limit);
    foreach (flows[index]) begin
      if (longest_gap[flows[index]] > limit) begin
        fail($sformatf(
             "flow %0d waited %0d cycles for a grant, limit %0d",
             flows[index],
             longest_gap[flows[index]],
             limit
             ));
      end
    end
  endfunction

  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (pick_valid !== 1'b0) fail("pick valid in reset");
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Two flows of one row weighted 255 and 1
  task automatic test_weights_255();
    int first = flow_id(0, 0, 0);
    int second = flow_id(1, 0, 0);
    regs.source_weight[0] = 8'd255;
    regs.source_weight[1] = 8'd1;
    start_flow(first, 2048, 0);
    start_flow(second, 2048, 0);
    run_cycles(5000);
    open_window();
    run_cycles(120000);
    $display("  grants %0d and %0d", grant_count[first], grant_count[second]);
    check_pair(first, second, 255, 1, "source");
    if (window_bytes(second) == 0) fail("weight 1 flow starved");
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));
  endtask

  // Sixteen flows of one row weighted 1 to 4, four at each weight
  task automatic test_weights_1to4();
    int flows[$];
    int unsigned weights[$];
    real worst;
    for (int source = 0; source < 16; source++) begin
      regs.source_weight[source] = 8'(1 + source / 4);
      flows.push_back(flow_id(source, 0, 0));
      weights.push_back(1 + source / 4);
      start_flow(flow_id(source, 0, 0), 1024, 0);
    end
    run_cycles(5000);
    open_window();
    run_cycles(100000);
    foreach (flows[first]) begin
      for (int second = first + 1; second < flows.size(); second++) begin
        check_pair(flows[first], flows[second], weights[first], weights[second], "source");
      end
    end
    worst = share_error(flows, weights);
    $display("  largest share error %0.2f%%, port filled to %0.3f", 100.0 * worst, port_fill(0));
    if (worst > 0.03) fail($sformatf("share error %0.2f%% above 3%%", 100.0 * worst));
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));
  endtask

  // A strict class takes the whole port, and the others share it when it stops
  task automatic test_strict();
    int  strict_flow = flow_id(0, 0, 7);
    int  low_flow = flow_id(1, 0, 0);
    int  mid_flow = flow_id(2, 0, 1);
    int  strict_low_flow = flow_id(3, 0, 5);
    real strict_part;
    regs.class_strict[0] = 8'hA0;
    start_flow(strict_flow, 2048, 0);
    start_flow(low_flow, 2048, 0);
    start_flow(mid_flow, 2048, 0);
    start_flow(strict_low_flow, 2048, 0);
    run_cycles(3000);
    open_window();
    run_cycles(30000);
    strict_part = real'(window_bytes(strict_flow)) / real'(port_bytes(0));
    $display("  strict class 7 took %0.4f of %0d bytes", strict_part, port_bytes(0));
    if (strict_part < 0.97) fail("strict class did not take the port");
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));

    stop_flow(strict_flow);
    run_cycles(3000);
    open_window();
    run_cycles(30000);
    strict_part = real'(window_bytes(strict_low_flow)) / real'(port_bytes(0));
    $display("  strict class 5 took %0.4f of %0d bytes", strict_part, port_bytes(0));
    if (strict_part < 0.97) fail("second strict class did not take the port");

    stop_flow(strict_low_flow);
    run_cycles(3000);
    open_window();
    run_cycles(30000);
    check_pair(low_flow, mid_flow, 1, 1, "class");
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));
  endtask

  // Classes of one port weighted 1 to 4, one flow each
  task automatic test_class_shares();
    int flows[$];
    int unsigned weights[$];
    real worst;
    for (int tclass = 0; tclass < 4; tclass++) begin
      regs.class_weight[0][tclass] = 8'(tclass + 1);
      flows.push_back(flow_id(tclass, 0, tclass));
      weights.push_back(tclass + 1);
      start_flow(flow_id(tclass, 0, tclass), 1024, 0);
    end
    run_cycles(5000);
    open_window();
    run_cycles(80000);
    foreach (flows[first]) begin
      for (int second = first + 1; second < flows.size(); second++) begin
        check_pair(flows[first], flows[second], weights[first], weights[second], "class");
      end
    end
    worst = share_error(flows, weights);
    $display("  largest class share error %0.2f%%", 100.0 * worst);
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));
  endtask

  // Class sums and source pairs of the flows of one port against the pair
  // bound, and each class share against what that bound leaves of it
  function automatic void check_class_backlog(input int port, input int classes, input int sources);
    longint unsigned class_bytes[$];
    int unsigned weights[$];
    int unsigned weight_sum = 0;
    longint unsigned total = 0;
    int unsigned largest;
    largest = grant_size(flow_id(0, port, 0));
    for (int tclass = 0; tclass < classes; tclass++) begin
      longint unsigned bytes = 0;
      for (int source = 0; source < sources; source++) begin
        bytes += window_bytes(flow_id(source, port, tclass));
      end
      class_bytes.push_back(bytes);
      weights.push_back(class_weight(flow_id(0, port, tclass)));
      weight_sum += weights[tclass];
      total += bytes;
    end
    for (int first = 0; first < classes; first++) begin
      for (int second = first + 1; second < classes; second++) begin
        check_sums(class_bytes[first], weights[first], class_bytes[second], weights[second],
                   largest, "class");
      end
    end

    // The pair bound puts share i within 2L (W - w_i + (n - 1) w_i) / (W x total)
    // of w_i / W, for n classes of summed weight W
    for (int tclass = 0; tclass < classes; tclass++) begin
      real share;
      real expected;
      real tolerance;
      share = real'(class_bytes[tclass]) / real'(total);
      expected = real'(weights[tclass]) / real'(weight_sum);
      tolerance = 2.0 * real'(largest) * real'(weight_sum - weights[tclass] +
          (classes - 1) * weights[tclass]) / (real'(weight_sum) * real'(total));
      $display("  class %0d share %0.3f, expected %0.3f within %0.3f", tclass, share, expected,
               tolerance);
      if (share > expected + tolerance || share < expected - tolerance) begin
        fail($sformatf("class %0d share %0.3f, expected %0.3f", tclass, share, expected));
      end
    end

    for (int tclass = 0; tclass < classes; tclass++) begin
      for (int first = 0; first < sources; first++) begin
        for (int second = first + 1; second < sources; second++) begin
          check_pair(flow_id(first, port, tclass), flow_id(second, port, tclass), 1, 1, "source");
        end
      end
    end
  endfunction

  // Eight sources in each of classes 0 to 3 of port 8, weighted 1 to 4, all
  // backlogged with 1,500-byte packets and 2,048-byte needs. With several
  // flows in a class, a pick chosen before the tag update of the grant ahead
  // of it still finds a flow to take. At the largest port rate the port is
  // granted as fast as the selection allows, which is where such picks would
  // come through.
  task automatic test_class_backlog();
    localparam int Port = 8;
    localparam int Classes = 4;
    localparam int ClassSources = 8;
    regs.need_cap = 24'd2048;
    pick_stall_per_mille = 100;
    for (int tclass = 0; tclass < Classes; tclass++) begin
      regs.class_weight[Port][tclass] = 8'(tclass + 1);
    end
    for (int source = 0; source < ClassSources; source++) begin
      for (int tclass = 0; tclass < Classes; tclass++) begin
        run_cycles(random_range(0, 20));
        start_flow(flow_id(source, Port, tclass), 2048, 1500);
      end
    end
    run_cycles(5000);
    open_window();
    run_cycles(16000);
    check_class_backlog(Port, Classes, ClassSources);
    $display("  port filled to %0.3f", port_fill(Port));
    if (port_fill(Port) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(Port)));
    check_rate_limit(port_bytes(Port), regs.port_rate, "port 8");

    regs.port_rate = 16'hFFFF;
    run_cycles(3000);
    open_window();
    run_cycles(16000);
    $display("  at the largest port rate, %0d bytes a cycle", port_bytes(Port
             ) / (cycle - window_start));
    check_class_backlog(Port, Classes, ClassSources);
  endtask

  function automatic void clear_port_gaps();
    port_grants = 0;
    port_gaps = 0;
    shortest_port_gap = 0;
    longest_port_gap = 0;
  endfunction

  task automatic wait_port_grant(input longint unsigned limit);
    longint unsigned seen = port_grants;
    longint unsigned start = cycle;
    while (port_grants == seen) begin
      if (cycle - start > limit)
        fail($sformatf("no grant of port %0d in %0d cycles", watch_port, limit));
      @(negedge clk);
    end
  endtask

  function automatic void check_port_gaps(input string step, input longint unsigned longest);
    $display("  %s: %0d grants of port %0d, %0d to %0d cycles apart", step, port_grants,
             watch_port, shortest_port_gap, longest_port_gap);
    if (port_gaps < 20)
      fail($sformatf("%s: only %0d grants of port %0d", step, port_grants, watch_port));
    if (shortest_port_gap < PortGrantCycles) begin
      fail($sformatf(
           "%s: grants %0d cycles apart, %0d at least", step, shortest_port_gap, PortGrantCycles));
    end
    if (longest_port_gap > longest) begin
      fail($sformatf("%s: grants %0d cycles apart, %0d at most", step, longest_port_gap, longest));
    end
  endfunction

  // One cycle of reset. The flow pipeline loses its picks with it, and the
  // sources report again.
  task automatic pulse_reset();
    rst_n = 1'b0;
    picks.delete();
    @(negedge clk);
    rst_n = 1'b1;
    for (int flow = 0; flow < Flows; flow ++) begin
      if (active[flow]) begin
        source_events.push_back('{due: cycle, flow : flow, refund_bytes: 0, report: 1'b1});
      end
    end
  endtask

  // Three backlogged flows in classes 1 and 2 of port 0 at the largest rates,
  // where the port is granted as fast as the selection allows. Then, at every
  // offset from a grant's decision to past its class update: the class of
  // that grant goes in or out of strict, the class and source weights change,
  // and a one-cycle reset hits. Last, refunds of the same row arrive at every
  // offset from a grant. A grant whose class update frees no lock would stop
  // the port, and a lock freed before that update would let grants come
  // closer than the limit.
  task automatic test_mark_window();
    localparam int Port = 0;
    localparam int Offsets = 16;
    int flows[$];
    regs.port_rate = 16'hFFFF;
    regs.root_rate = 16'hFFFF;
    flows = '{flow_id(0, Port, 1), flow_id(1, Port, 1), flow_id(2, Port, 2)};
    foreach (flows[index]) start_flow(flows[index], 1024, 0);
    watch_port = Port;
    run_cycles(2000);
    clear_port_gaps();
    run_cycles(4000);
    check_port_gaps("alone", 2 * PortGrantCycles);
    if (shortest_port_gap != PortGrantCycles) fail("port alone not granted at its limit");

    // Strict mask
    clear_port_gaps();
    for (int offset = 0; offset < Offsets; offset++) begin
      for (int turn = 0; turn < 2; turn++) begin
        wait_port_grant(2 * PortGrantCycles);
        run_cycles(offset);
        regs.class_strict[Port][class_of(watch_flow)] =
            !regs.class_strict[Port][class_of(watch_flow)];
      end
    end
    regs.class_strict[Port] = '0;
    check_port_gaps("strict mask writes", 2 * PortGrantCycles);

    // Weights
    clear_port_gaps();
    for (int offset = 0; offset < Offsets; offset++) begin
      for (int turn = 0; turn < 2; turn++) begin
        wait_port_grant(2 * PortGrantCycles);
        run_cycles(offset);
        regs.class_weight[Port][class_of(watch_flow)] = 8'(random_range(0, 255));
        regs.source_weight[source_of(watch_flow)] = 8'(random_range(0, 255));
      end
    end
    check_port_gaps("weight writes", 2 * PortGrantCycles);

    // Reset
    for (int offset = 0; offset < Offsets; offset++) begin
      wait_port_grant(2 * PortGrantCycles);
      run_cycles(offset);
      pulse_reset();
      wait_port_grant(1000);
    end
    clear_port_gaps();
    run_cycles(2000);
    check_port_gaps("after resets", 2 * PortGrantCycles);

    // Refunds of the granted flow, in the cycle of the decision and after it
    clear_port_gaps();
    refund_at_decision = 1'b1;
    run_cycles(2000);
    refund_at_decision = 1'b0;
    for (int offset = 0; offset < Offsets; offset++) begin
      for (int turn = 0; turn < 2; turn++) begin
        wait_port_grant(2 * PortGrantCycles);
        run_cycles(offset);
        extra_refund_flow = watch_flow;
      end
    end
    check_port_gaps("refunds", 2 * PortGrantCycles);
    $display("  %0d refunds of the granted row in the cycle of the grant", row_refunds_with_grant);
    if (row_refunds_with_grant == 0) fail("no refund of the granted row in the cycle of a grant");
  endtask

  // Weights and the strict mask change under traffic
  task automatic test_weight_change();
    int first = flow_id(0, 0, 0);
    int second = flow_id(1, 0, 0);
    int other = flow_id(2, 0, 1);
    int flows[$];
    flows = '{first, second, other};
    pick_stall_per_mille = 200;
    start_flow(first, 2048, 0);
    start_flow(second, 2048, 0);
    start_flow(other, 2048, 0);
    run_cycles(3000);
    open_window();
    run_cycles(30000);
    check_pair(first, second, 1, 1, "source");
    check_sums(window_bytes(first) + window_bytes(second), 1, window_bytes(other), 1, 2048,
               "class");
    check_gaps(flows, 2000);

    run_cycles(random_range(1, 97));
    regs.source_weight[0]   = 8'd3;
    regs.class_weight[0][1] = 8'd2;
    run_cycles(3000);
    open_window();
    run_cycles(40000);
    check_pair(first, second, 3, 1, "source");
    if (window_bytes(first) + window_bytes(second) == 0) fail("class 0 starved");
    check_sums(window_bytes(first) + window_bytes(second), 1, window_bytes(other), 2, 2048,
               "class");
    check_gaps(flows, 4000);
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));

    run_cycles(random_range(1, 97));
    regs.class_strict[0] = 8'h02;
    run_cycles(2000);
    open_window();
    run_cycles(20000);
    if (real'(window_bytes(other)) < 0.97 * real'(port_bytes(0))) begin
      fail("class 1 made strict did not take the port");
    end

    run_cycles(random_range(1, 97));
    regs.class_strict[0] = 8'h00;
    run_cycles(3000);
    open_window();
    run_cycles(30000);
    check_gaps(flows, 4000);
    if (window_bytes(first) == 0 || window_bytes(second) == 0) fail("class 0 not served again");
    if (port_fill(0) < 0.95) fail($sformatf("port filled to %0.3f only", port_fill(0)));
    if (picks_taken == 0) fail("no picks");
  endtask

  // A large need among small ones with the pool as the bottleneck. The large
  // flow must keep its byte share against the small flows of its own row.
  task automatic test_starve();
    int big_flow = flow_id(0, 0, 0);
    int flows[$];
    regs.pool_bytes = 24'd20480;
    regs.port_rate  = 16'hFFFF;
    regs.root_rate  = 16'hFFFF;
    start_flow(big_flow, 16384, 0);
    for (int source = 1; source <= 8; source++) begin
      int little_flow = flow_id(source, (source <= 4) ? 0 : 1, 0);
      start_flow(little_flow, 1024, 0);
      flows.push_back(little_flow);
    end
    run_cycles(3000);
    open_window();
    run_cycles(60000);
    $display("  large flow %0d grants, %0d bytes, longest wait %0d cycles", grant_count[big_flow],
             window_bytes(big_flow), longest_gap[big_flow]);
    if (window_bytes(big_flow) == 0) fail("large need starved by small ones");
    for (int index = 0; index < 4; index++) check_pair(big_flow, flows[index], 1, 1, "source");
    foreach (flows[index]) begin
      if (window_bytes(flows[index]) == 0) fail($sformatf("small flow %0d starved", flows[index]));
    end
  endtask

  // Returned bytes refund the port, so 9,216-byte packets fill it
  task automatic test_refund();
    real fill;
    round_trip = 400;
    turnaround = 400;
    for (int source = 0; source < 4; source++) begin
      start_flow(flow_id(source, 0, 0), 16384, 9216);
    end
    run_cycles(5000);
    open_window();
    run_cycles(40000);
    fill = port_fill(0);
    $display("  port filled to %0.4f with 9,216-byte packets", fill);
    if (fill < 0.97) fail($sformatf("port filled to %0.4f, below 0.97", fill));
    check_rate_limit(port_bytes(0), regs.port_rate, "port 0");
  endtask

  // Shares count the bytes used, so a flow that returns part of each grant
  // gets as many bytes through as one that uses all of it
  task automatic test_refund_shares();
    int returning = flow_id(0, 0, 0);
    int using_all = flow_id(1, 0, 0);
    round_trip = 400;
    turnaround = 400;
    start_flow(returning, 16384, 9216);
    start_flow(using_all, 16384, 0);
    run_cycles(5000);
    open_window();
    run_cycles(60000);
    check_pair(returning, using_all, 1, 1, "source");
    if (port_fill(0) < 0.97) fail($sformatf("port filled to %0.3f only", port_fill(0)));
  endtask

  // A source whose credit queue stays full must not hold its rows
  task automatic test_queue_full();
    int blocked = flow_id(0, 0, 0);
    int other = flow_id(1, 0, 0);
    int flows[$];
    flows = '{blocked, other};
    regs.source_weight[0] = 8'd200;
    start_flow(blocked, 2048, 0);
    start_flow(other, 2048, 0);
    run_cycles(3000);
    queue_room[0] = 1'b0;
    run_cycles(500);
    open_window();
    run_cycles(20000);
    $display("  while the queue of source 0 is full, port filled to %0.3f", port_fill(0));
    if (window_bytes(blocked) != 0) fail("grant to a source with a full credit queue");
    if (port_fill(0) < 0.95) fail("row held by a source with a full credit queue");
    queue_room[0] = 1'b1;
    run_cycles(2000);
    open_window();
    run_cycles(20000);
    check_gaps(flows, 20000);
    if (real'(window_bytes(blocked)) < 0.9 * real'(port_bytes(0)))
      fail("source 0 not served again");
  endtask

  // One flow runs alone at the largest rate until the virtual times have
  // moved more than 2^31 units, then an idle flow and an idle class return
  task automatic test_wrap();
    int runner = flow_id(1, 0, 0);
    int sleeper = flow_id(0, 0, 0);
    int other_class = flow_id(2, 0, 1);
    int flows[$];
    longint unsigned moved;
    flows = '{runner, sleeper, other_class};
    regs.port_rate = 16'hFFFF;
    regs.root_rate = 16'hFFFF;
    start_flow(runner, 16384, 0);
    run_cycles(700000);
    moved = 16 * charged(runner);
    $display("  virtual time moved about %0d units", moved);
    if (moved <= 64'h8000_0000) fail("virtual time moved too little for the test");
    start_flow(sleeper, 16384, 0);
    start_flow(other_class, 16384, 0);
    open_window();
    run_cycles(40000);
    $display("  after the return: %0d, %0d and %0d bytes", window_bytes(runner), window_bytes(
             sleeper), window_bytes(other_class));
    check_gaps(flows, 3000);
    check_pair(runner, sleeper, 1, 1, "source");
    check_sums(window_bytes(runner) + window_bytes(sleeper), 1, window_bytes(other_class), 1, 16384,
               "class");
  endtask

  // Ports share the root in rotation
  task automatic test_ports();
    longint unsigned total = 0;
    regs.root_rate = 16'd15059;
    for (int port = 0; port < 4; port++) begin
      start_flow(flow_id(0, port, 0), 2048, 0);
      start_flow(flow_id(1, port, 3), 2048, 0);
    end
    run_cycles(3000);
    open_window();
    run_cycles(40000);
    for (int port = 0; port < 4; port++) begin
      total += port_bytes(port);
      check_rate_limit(port_bytes(port), regs.port_rate, $sformatf("port %0d", port));
    end
    check_rate_limit(total, regs.root_rate, "root");
    $display("  root filled to %0.4f", real'(total) / (rate_bytes(regs.root_rate
             ) * real'(cycle - window_start)));
    if (real'(total) < 0.95 * rate_bytes(regs.root_rate) * real'(cycle - window_start)) begin
      fail("root not filled");
    end
    for (int port = 0; port < 4; port++) begin
      if (real'(port_bytes(port)) < 0.2 * real'(total))
        fail($sformatf("port %0d underserved", port));
    end
  endtask

  // Claims
  // A grant holds the pool for the round trip and delivery, and a claimant is
  // decided at most 40 cycles after the room covers it: 16 from the room to
  // the decision and one lock time of its port (21) for a refused pick of
  // that port already in flight. The claimant's report needs the turnaround
  // on top when it was the last flow granted.
  localparam int unsigned ClaimLatency = 40;

  function automatic longint unsigned claim_turn();
    return longint'(round_trip + delivery + ClaimLatency + turnaround);
  endfunction

  // Runs with every flow backlogged and fails if the unit goes longer than
  // one claim turn without a grant
  task automatic run_claimed(input int unsigned cycles);
    longint unsigned last_any;
    longint unsigned longest_any = 0;
    longint unsigned grants_before;
    last_any = cycle;
    repeat (cycles) begin
      grants_before = grants_total;
      @(negedge clk);
      if (grants_total != grants_before) begin
        if (cycle - last_any > longest_any) longest_any = cycle - last_any;
        last_any = cycle;
      end
    end
    if (cycle - last_any > longest_any) longest_any = cycle - last_any;
    $display("  %0d grants, longest time without a grant %0d cycles, limit %0d", grants_total,
             longest_any, claim_turn());
    if (longest_any > claim_turn()) fail("grants stopped");
  endtask

  function automatic void check_claim_flows(input int flows[$], input int unsigned least_grants);
    foreach (flows[index]) begin
      longint unsigned grants;
      grants = grant_count[flows[index]] - base_grants[flows[index]];
      $display("  flow %0d: %0d grants", flows[index], grants);
      if (grants < least_grants) begin
        fail($sformatf("flow %0d got %0d grants, fewer than %0d", flows[index], grants, least_grants
             ));
      end
    end
  endfunction

  // Two sources of one row with 9,216-byte grants and room for one. After
  // a grant each, the tags tie and the lower source wins the row, while the
  // other may hold the claim. Each gets half the grants less the share bound
  // of four grants.
  task automatic test_claim_tie();
    int flows[$];
    regs.need_cap   = 24'd9216;
    regs.pool_bytes = 24'd16384;
    flows.push_back(flow_id(0, 9, 7));
    flows.push_back(flow_id(1, 9, 7));
    foreach (flows[index]) start_flow(flows[index], 9216, 9216);
    run_cycles(2000);
    open_window();
    run_claimed(20000);
    check_pair(flows[0], flows[1], 1, 1, "source");
    check_claim_flows(flows, 20000 / (2 * claim_turn()) - 4);
  endtask

  // The same row, and from the window on a third source in class 6 of the
  // port, whose class key is smaller than that of the claimant's class.
  // Class 6 gets half the grants and each source of class 7 a quarter, less
  // the share bounds.
  task automatic test_claim_class();
    int flows[$];
    regs.need_cap   = 24'd9216;
    regs.pool_bytes = 24'd16384;
    flows.push_back(flow_id(0, 9, 7));
    flows.push_back(flow_id(1, 9, 7));
    foreach (flows[index]) start_flow(flows[index], 9216, 9216);
    run_cycles(2000);
    wait (claim_valid && claim_flow == flows[1]);
    flows.push_back(flow_id(2, 9, 6));
    start_flow(flows[2], 9216, 9216);
    open_window();
    run_claimed(24000);
    check_pair(flows[0], flows[1], 1, 1, "source");
    check_sums(window_bytes(flows[0]) + window_bytes(flows[1]), 1, window_bytes(flows[2]), 1, 9216,
               "class");
    check_claim_flows(flows, 24000 / (4 * claim_turn()) - 6);
  endtask

  // Flows of several sources, ports and classes with needs up to NEED_CAP
  // and the smallest legal pool, so nearly every grant waits for a claim
  task automatic test_claim_random();
    int flows[$];
    regs.need_cap   = 24'd9216;
    regs.pool_bytes = 24'd9216 + 24'd512;
    regs.port_rate  = 16'hFFFF;
    regs.root_rate  = 16'hFFFF;
    for (int index = 0; index < 24; index++) begin
      int flow;
      flow = flow_id(int'(random_range(0, 7)), int'(random_range(0, 3)), int'(random_range(0, 7)));
      if (!active[flow]) begin
        start_flow(flow, random_range(1, 18) * 512, 0);
        flows.push_back(flow);
      end
    end
    run_cycles(2000);
    open_window();
    run_claimed(60000);
    $display("  %0d flows", flows.size());
    check_claim_flows(flows, 1);
  endtask

  // Many flows, random weights and rates, backpressure and session changes
  // A pick that waits for pick_ready longer than the lock limit keeps its
  // port locked, because the lock only ages once its pick is taken
  task automatic test_pick_hold();
    int unsigned held = 0;
    int unsigned longest = 0;
    for (int source = 0; source < 4; source++) begin
      start_flow(flow_id(source, 0, 0), 1024, 0);
    end
    pick_hold_period = 600;
    pick_hold_cycles = 150;
    repeat (20000) begin
      @(negedge clk);
      if (pick_valid && !pick_ready) held++;
      else held = 0;
      if (held > longest) longest = held;
    end
    $display("  longest wait of a pick %0d cycles", longest);
    if (longest < 100)
      fail($sformatf("longest wait of a pick %0d cycles, want 100 or more", longest));
  endtask

  task automatic test_random();
    int flows[$];
    longint unsigned root_total;
    pick_stall_per_mille = 300;
    regs.port_rate = 16'(random_range(3000, 12000));
    for (int port = 0; port < NumPorts; port++) begin
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        regs.class_weight[port][tclass] = 8'(random_range(0, 4));
      end
    end
    for (int card = 0; card < NumCards; card++) regs.source_weight[card] = 8'(random_range(1, 4));
    for (int index = 0; index < 300; index++) begin
      int flow = int'(random_range(0, Flows - 1));
      if (!active[flow]) begin
        start_flow(flow, random_range(1, 8) * 512, chance(500) ? 0 : random_range(64, 1500));
        flows.push_back(flow);
      end
    end
    run_cycles(2000);
    open_window();
    for (int round = 0; round < 12; round++) begin
      int source = int'(random_range(0, Sources - 1));
      run_cycles(random_range(3000, 9000));
      clear_request = source;
      queue_room[random_range(0, Sources-1)] = 1'b0;
      run_cycles(random_range(2, 600));
      queue_room = '1;
      enable[source] = 1'b1;
      for (int row = 0; row < Rows; row++) begin
        if (active[source*Rows+row]) begin
          source_events.push_back('{due: cycle, flow : source * Rows + row, refund_bytes: 0,
                                  report: 1'b1});
        end
      end
      if (round % 4 == 3) regs.class_strict[random_range(0, NumPorts-1)] = 8'(random32());
    end
    run_cycles(5000);
    root_total = 0;
    for (int port = 0; port < NumPorts; port++) begin
      check_rate_limit(port_bytes(port), regs.port_rate, $sformatf("port %0d", port));
      root_total += port_bytes(port);
    end
    check_rate_limit(root_total, regs.root_rate, "root");
    $display("  %0d flows, %0d grants, %0d picks", flows.size(), grants_total, picks_taken);
    foreach (flows[index]) begin
      if (regs.class_strict[port_of(flows[index])] == '0 && window_bytes(flows[index]) == 0) begin
        fail($sformatf("flow %0d never granted", flows[index]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "csched_wfq_weights_255";
    // A named seed other than the test name, for sweeps
    if ($value$plusargs("seed=%s", seed_name)) random_state = seed_of(seed_name);
    else random_state = seed_of(test_name);
    regs   = default_regs();
    enable = '1;
    for (int flow = 0; flow < Flows; flow ++) begin
      active[flow] = 1'b0;
      need_bytes[flow] = 0;
      packet_bytes[flow] = 0;
      model_eligible[flow] = 1'b0;
      granted_bytes[flow] = 0;
      refunded_bytes[flow] = 0;
      grant_count[flow] = 0;
      last_grant_cycle[flow] = 0;
      longest_gap[flow] = 0;
      base_charged[flow] = 0;
      base_grants[flow] = 0;
    end
    reset_dut();
    setup_done = 1'b1;
  end

  // Each test runs in its own process, which keeps the generated code of
  // every process little_flow
  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_weights_255") begin
      test_weights_255();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_weights_1to4") begin
      test_weights_1to4();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_strict") begin
      test_strict();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_class_shares") begin
      test_class_shares();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_class_backlog") begin
      test_class_backlog();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_mark_window") begin
      test_mark_window();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_weight_change") begin
      test_weight_change();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_starve") begin
      test_starve();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_refund") begin
      test_refund();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_refund_shares") begin
      test_refund_shares();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_queue_full") begin
      test_queue_full();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_wrap") begin
      watchdog_limit = 1000000;
      test_wrap();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_ports") begin
      test_ports();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_pick_hold") begin
      test_pick_hold();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_random") begin
      test_random();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_claim_tie") begin
      test_claim_tie();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_claim_class") begin
      test_claim_class();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    if (test_name == "csched_wfq_claim_random") begin
      test_claim_random();
      finish_test();
    end
  end

  initial begin
    wait (setup_done);
    #1;
    if (!(test_name inside {"csched_wfq_weights_255", "csched_wfq_weights_1to4", "csched_wfq_strict",
                            "csched_wfq_class_shares", "csched_wfq_class_backlog",
                            "csched_wfq_mark_window", "csched_wfq_weight_change",
                            "csched_wfq_starve", "csched_wfq_refund", "csched_wfq_refund_shares",
                            "csched_wfq_queue_full", "csched_wfq_wrap",
                            "csched_wfq_ports", "csched_wfq_pick_hold",
                            "csched_wfq_random", "csched_wfq_claim_tie",
                            "csched_wfq_claim_class", "csched_wfq_claim_random"}))
      fail("unknown test");
  end

endmodule
