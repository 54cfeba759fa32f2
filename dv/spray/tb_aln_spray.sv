// Spray testbench: link rings modelled here, cells tracked by tag until acked
module tb_aln_spray;
  import aln_pkg::*;

  localparam int unsigned SeedBalance = 32'h5b4a_0001;
  localparam int unsigned SeedFull = 32'h5b4a_0002;
  localparam int unsigned SeedUnreachable = 32'h5b4a_0003;
  localparam int unsigned SeedLinkDown = 32'h5b4a_0004;
  localparam int unsigned SeedThroughput = 32'h5b4a_0005;
  localparam int unsigned SeedUnsent = 32'h5b4a_0006;
  localparam int unsigned SeedCopyRandom = 32'h5b4a_0007;
  localparam longint unsigned WatchdogCycles = 200_000;
  localparam int unsigned Links = NumLinks;
  localparam int unsigned RingDepth = 64;
  localparam int unsigned FullMargin = 4;
  localparam longint unsigned AckDelay = 40;
  localparam longint unsigned LongAckDelay = 400;
  localparam int unsigned UnsentLimit = CellBytes;
  localparam int unsigned HeldLimit = RingDepth - FullMargin + 1;

  typedef enum int unsigned {
    KindData,
    KindVoqState,
    KindCredit,
    KindRescue
  } kind_e;

  typedef struct {
    int unsigned tag;
    int unsigned words;
    longint unsigned sent_cycle;
    aln_cell_t data;
  } ring_entry_t;

  typedef struct {
    kind_e kind;
    aln_card_t card;
    logic unreachable;
    logic lost;
    logic in_ring;
    logic acked;
    int unsigned rescues;
    aln_copy_tag_t copy;
    longint unsigned accepted_cycle;
    longint unsigned written_cycle;
    int unsigned writes;
    int unsigned link;
  } tag_info_t;

  typedef struct {
    aln_cell_t data;
    aln_copy_tag_t tag;
  } rescue_entry_t;

  logic clk;
  logic rst_n;
  aln_regs_t regs;
  aln_cell_req_t [1:0] data_cells;
  logic data_ready;
  logic voq_state_valid;
  logic voq_state_ready;
  aln_cell_t voq_state_cell;
  logic credit_valid;
  logic credit_ready;
  aln_cell_t credit_cell;
  logic rescue_valid;
  logic rescue_ready;
  aln_cell_t rescue_cell;
  aln_copy_tag_t rescue_tag;
  aln_link_mask_t [NumCards-1:0] dst_masks;
  aln_link_mask_t link_up;
  aln_tx_status_t [NumLinks-1:0] tx_status;
  aln_ring_write_t [SprayLanes-1:0] ring_write;
  aln_link_mask_t drained;
  aln_spray_events_t events;
  aln_spray_detail_t detail;

  aln_spray dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .regs_i            (regs),
      .data_cells_i      (data_cells),
      .data_cells_ready_o(data_ready),
      .voq_state_valid_i (voq_state_valid),
      .voq_state_ready_o (voq_state_ready),
      .voq_state_cell_i  (voq_state_cell),
      .credit_valid_i    (credit_valid),
      .credit_ready_o    (credit_ready),
      .credit_cell_i     (credit_cell),
      .rescue_valid_i    (rescue_valid),
      .rescue_ready_o    (rescue_ready),
      .rescue_cell_i     (rescue_cell),
      .rescue_tag_i      (rescue_tag),
      .dst_link_mask_i   (dst_masks),
      .link_up_i         (link_up),
      .tx_status_i       (tx_status),
      .ring_write_o      (ring_write),
      .drained_o         (drained),
      .events_o          (events),
      .detail_o          (detail)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint unsigned cycle;
  int unsigned errors;
  string test_name;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1);
    end
  end

  // Cells and tags

  tag_info_t tags[$];
  int unsigned expected_unreachable;

  function automatic aln_cell_t make_cell(int unsigned tag, kind_e kind, aln_card_t card,
                                          logic [LenWordsBits-1:0] words);
    aln_cell_t data;
    aln_cell_hdr_t header;
    for (int word = 0; word < CellWords; word++) begin
      data[word] = {$urandom, $urandom, $urandom, $urandom};
    end
    header = '0;
    case (kind)
      KindData, KindRescue: header.unit = UnitData;
      KindVoqState: header.unit = UnitVoqState;
      default: header.unit = UnitCredit;
    endcase
    header.len_words = words;
    header.dst_card = card;
    data[0][HeaderBits-1:0] = header;
    data[1][31:0] = tag;
    data[1][39:32] = 8'(kind);
    return data;
  endfunction

  function automatic int unsigned new_tag(kind_e kind, aln_card_t card);
    tag_info_t info;
    info.kind = kind;
    info.card = card;
    info.unreachable = dst_masks[card] == '0;
    info.in_ring = 1'b0;
    info.lost = 1'b0;
    info.acked = 1'b0;
    info.rescues = 0;
    info.copy = '0;
    info.accepted_cycle = 0;
    info.written_cycle = 0;
    info.writes = 0;
    info.link = 0;
    tags.push_back(info);
    if (info.unreachable) begin
      expected_unreachable++;
    end
    return tags.size() - 1;
  endfunction

  // Stimulus knobs

  int unsigned data_percent;
  int unsigned second_percent;
  int unsigned control_percent;
  int unsigned strobe_percent;
  int unsigned card_limit;
  int unsigned min_words;
  int unsigned max_words;
  logic rescue_hold;
  logic flush_inputs;
  logic [NumCards-1:0] card_allowed;
  logic data_enable;
  logic control_enable;
  int unsigned slow_link;
  int unsigned slow_percent;
  aln_link_mask_t xoff;
  aln_link_mask_t paused;

  // Data driver

  function automatic aln_card_t random_card();
    aln_card_t card;
    do begin
      card = aln_card_t'($urandom_range(card_limit - 1));
    end while (!card_allowed[card]);
    return card;
  endfunction

  initial begin
    aln_card_t card;
    logic [LenWordsBits-1:0] words;
    logic accepted;
    data_cells = '0;
    forever begin
      @(posedge clk);
      accepted = data_ready;
      @(negedge clk);
      if (data_cells[0].valid && !accepted && !flush_inputs) begin
        continue;
      end
      data_cells = '0;
      if (rst_n && data_enable && $urandom_range(99) < data_percent) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (lane == 1 && $urandom_range(99) >= second_percent) begin
            break;
          end
          card = random_card();
          words = LenWordsBits'($urandom_range(max_words, min_words));
          data_cells[lane].valid = 1'b1;
          data_cells[lane].data = make_cell(new_tag(KindData, card), KindData, card, words);
        end
      end
    end
  end

  // Control drivers

  initial begin
    aln_card_t card;
    voq_state_valid = 1'b0;
    voq_state_cell  = '0;
    forever begin
      logic accepted;
      @(posedge clk);
      accepted = voq_state_ready;
      @(negedge clk);
      if (voq_state_valid && !accepted && !flush_inputs) begin
        continue;
      end
      voq_state_valid = 1'b0;
      if (rst_n && control_enable && $urandom_range(99) < control_percent) begin
        card = random_card();
        voq_state_valid = 1'b1;
        voq_state_cell = make_cell(
            new_tag(
                KindVoqState, card
            ),
            KindVoqState,
            card,
            LenWordsBits'($urandom_range(
                max_words, min_words))
        );
      end
    end
  end

  initial begin
    aln_card_t card;
    credit_valid = 1'b0;
    credit_cell  = '0;
    forever begin
      logic accepted;
      @(posedge clk);
      accepted = credit_ready;
      @(negedge clk);
      if (credit_valid && !accepted && !flush_inputs) begin
        continue;
      end
      credit_valid = 1'b0;
      if (rst_n && control_enable && $urandom_range(99) < control_percent) begin
        card = random_card();
        credit_valid = 1'b1;
        credit_cell = make_cell(
            new_tag(
                KindCredit, card
            ),
            KindCredit,
            card,
            LenWordsBits'($urandom_range(
                max_words, min_words))
        );
      end
    end
  end

  // Rescue driver, fed by the ring model when a link fails

  rescue_entry_t rescue_queue[$];

  initial begin
    rescue_entry_t entry;
    rescue_valid = 1'b0;
    rescue_cell  = '0;
    rescue_tag   = '0;
    forever begin
      logic accepted;
      @(posedge clk);
      accepted = rescue_ready;
      @(negedge clk);
      if (rescue_valid && !accepted && !flush_inputs) begin
        continue;
      end
      rescue_valid = 1'b0;
      if (rst_n && !rescue_hold && rescue_queue.size() != 0) begin
        entry = rescue_queue.pop_front();
        rescue_valid = 1'b1;
        rescue_cell = entry.data;
        rescue_tag = entry.tag;
      end
    end
  end

  // Ring model and monitor
  // The model updates its own state in order within each edge, so it uses
  // blocking assignments on purpose.
  /* verilator lint_off BLKSEQ */

  ring_entry_t rings[Links][$];
  int unsigned sent_index[Links];
  int unsigned word_progress[Links];
  logic rescue_pending[Links];
  int unsigned unsent_now[Links];
  int unsigned near_limit_writes;
  int unsigned over_limit_writes;
  int unsigned near_held_writes;
  longint unsigned ack_delay;
  int unsigned writes_per_link[Links];
  int unsigned bytes_per_link[Links];
  int unsigned lane_writes[SprayLanes];
  int unsigned data_on_control_lane;
  int unsigned unreachable_events;
  int unsigned turned_events;
  int unsigned expected_turned;
  int unsigned expected_turned_data;
  int unsigned down_cycles[Links];
  longint unsigned xoff_cycles[Links];
  longint unsigned spread_sum;
  longint unsigned spread_samples;
  logic measure;

  always @(posedge clk) begin
    aln_tx_status_t [NumLinks-1:0] status_now;
    logic [Links-1:0] written_now;
    int unsigned tag;
    int unsigned bytes;
    int unsigned min_queued;
    int unsigned max_queued;
    if (rst_n) begin
      // Writes
      written_now = '0;
      for (int lane = 0; lane < SprayLanes; lane++) begin
        if (!ring_write[lane].valid) begin
          continue;
        end
        if (!$onehot(ring_write[lane].link_select)) begin
          fail($sformatf("lane %0d link select %h", lane, ring_write[lane].link_select));
          continue;
        end
        tag = ring_write[lane].data[1][31:0];
        for (int link = 0; link < Links; link++) begin
          if (!ring_write[lane].link_select[link]) begin
            continue;
          end
          if (written_now[link]) fail($sformatf("two writes to link %0d", link));
          written_now[link] = 1'b1;
          if (!link_up[link]) fail($sformatf("write to link %0d while down", link));
          if (drained[link]) fail($sformatf("write to drained link %0d", link));
          if (rescue_pending[link]) fail($sformatf("write to link %0d awaiting rescue", link));
          if (xoff_cycles[link] > 3) fail($sformatf("write to link %0d under xoff", link));
          if (rings[link].size() >= HeldLimit) begin
            over_limit_writes++;
            fail($sformatf("write to link %0d holding %0d cells", link, rings[link].size()));
          end else if (rings[link].size() + 4 >= HeldLimit) begin
            near_held_writes++;
          end
          if (unsent_now[link] >= UnsentLimit) begin
            over_limit_writes++;
            fail($sformatf(
                 "write to link %0d holding %0d bytes not yet sent", link, unsent_now[link]));
          end else if (unsent_now[link] > UnsentLimit / 2) begin
            near_limit_writes++;
          end
          if (tag >= tags.size()) begin
            fail("write of an unknown tag");
            continue;
          end
          if (!dst_masks[tags[tag].card][link] &&
              cycle - mask_changed[tags[tag].card] > MaskSettleCycles) begin
            fail($sformatf(
                 "tag %0d for card %0d written to link %0d outside its mask",
                 tag,
                 tags[tag].card,
                 link
                 ));
          end
          if (tags[tag].acked || tags[tag].in_ring) begin
            fail($sformatf("tag %0d written again", tag));
          end
          if (lane < 2 && tags[tag].kind != KindData) begin
            fail($sformatf("control cell on data lane %0d", lane));
          end
          if (lane == 2 && tags[tag].kind == KindData) begin
            if (tags[tag].rescues != 0) begin
              tags[tag].rescues--;
            end else begin
              data_on_control_lane++;
            end
          end
          if (tags[tag].copy.valid && link == int'(tags[tag].copy.link)) begin
            check_own_link(tag);
          end else if (tags[tag].copy.valid) begin
            copy_writes_other++;
          end
          tags[tag].in_ring = 1'b1;
          tags[tag].writes++;
          tags[tag].written_cycle = cycle;
          tags[tag].link = link;
          rings[link].push_back('{tag: tag,
                                words: int'(cell_header(ring_write[lane].data[0]).len_words),
                                sent_cycle: 0, data: ring_write[lane].data});
          if (rings[link].size() > RingDepth) fail($sformatf("ring %0d overflow", link));
          writes_per_link[link]++;
          bytes_per_link[link] += 16 * rings[link][$].words;
          lane_writes[lane]++;
        end
      end

      // Intake of rescued and copied cells
      if (rescue_valid && rescue_ready) begin
        tag = rescue_cell[1][31:0];
        if (tag < tags.size()) tags[tag].accepted_cycle = cycle;
      end

      // Sending, acks and rescue
      for (int link = 0; link < Links; link++) begin
        if (link_up[link] && !xoff[link] && !paused[link] &&
            sent_index[link] < rings[link].size() && $urandom_range(
                99
            ) < ((link == slow_link) ? slow_percent : strobe_percent)) begin
          word_progress[link]++;
          if (word_progress[link] == rings[link][sent_index[link]].words) begin
            rings[link][sent_index[link]].sent_cycle = cycle;
            sent_index[link]++;
            word_progress[link] = 0;
          end
        end
        while (sent_index[link] != 0 && cycle - rings[link][0].sent_cycle >= ack_delay) begin
          tags[rings[link][0].tag].acked   = 1'b1;
          tags[rings[link][0].tag].in_ring = 1'b0;
          void'(rings[link].pop_front());
          sent_index[link]--;
        end
        if (rescue_pending[link] && drained[link]) begin
          for (int entry = 0; entry < rings[link].size(); entry++) begin
            rescue_queue.push_back('{data: rings[link][entry].data, tag: '0});
            tags[rings[link][entry].tag].in_ring = 1'b0;
            tags[rings[link][entry].tag].copy = '0;
            tags[rings[link][entry].tag].rescues++;
          end
          rings[link].delete();
          sent_index[link] = 0;
          word_progress[link] = 0;
          rescue_pending[link] = 1'b0;
        end
        if (!link_up[link]) begin
          down_cycles[link]++;
          if (down_cycles[link] > 2 && !drained[link]) begin
            fail($sformatf("link %0d down for %0d cycles but not drained", link, down_cycles[link]
                 ));
          end
        end else begin
          down_cycles[link] = 0;
        end
        xoff_cycles[link] = xoff[link] ? xoff_cycles[link] + 1 : 0;
      end

      // Status as aln_ltx registers it: a cell counts as unsent until its
      // first word leaves, and the spray sees the status in the next cycle
      min_queued = '1;
      max_queued = 0;
      for (int link = 0; link < Links; link++) begin
        bytes = 0;
        for (
            int entry = sent_index[link] + (word_progress[link] != 0 ? 1 : 0);
            entry < rings[link].size();
            entry++
        ) begin
          bytes += 16 * rings[link][entry].words;
        end
        unsent_now[link] = bytes;
        status_now[link].queued_bytes = 16'(bytes);
        status_now[link].held_cells = RingCountBits'(rings[link].size());
        status_now[link].full = RingDepth - rings[link].size() < FullMargin || bytes >= UnsentLimit;
        status_now[link].xoff = xoff[link];
        if (bytes < min_queued) min_queued = bytes;
        if (bytes > max_queued) max_queued = bytes;
      end
      if (measure) begin
        spread_sum += 64'(max_queued) - 64'(min_queued);
        spread_samples++;
      end
      tx_status <= status_now;

      // Events
      if (events.unreachable_drop) begin
        unreachable_events++;
        if (detail.link != '0 || dst_masks[detail.dst_card] != '0)
          fail($sformatf(
               "unreachable drop detail names link %0d and card %0d with mask %h",
               detail.link,
               detail.dst_card,
               dst_masks[detail.dst_card]
               ));
      end
      if (events.turned_back) turned_events++;
    end
  end

  // A destination mask takes effect for writes two cycles after it changes
  localparam longint unsigned MaskSettleCycles = 3;

  aln_link_mask_t [NumCards-1:0] masks_seen;
  longint unsigned mask_changed[NumCards];

  always @(posedge clk) begin
    for (int card = 0; card < NumCards; card++) begin
      if (dst_masks[card] != masks_seen[card]) begin
        mask_changed[card] = cycle;
      end
    end
    masks_seen <= dst_masks;
  end

  // Copied cells on their own link
  // A copied cell may go back to its own link only when its mask has no other
  // link, or once it has waited out the spray's limit in the decision slot.
  // Its wait is counted here from its intake, which can only make it look
  // longer, so the check is loose for a cell that queued behind another.
  localparam longint unsigned CopyOwnCycles = 18;

  int unsigned copy_writes_other;
  int unsigned copy_writes_own_only;
  int unsigned copy_writes_own_late;

  task automatic check_own_link(int unsigned tag);
    aln_card_t card;
    aln_link_mask_t others;
    card   = tags[tag].card;
    others = dst_masks[card] & ~(aln_link_mask_t'(1) << tags[tag].copy.link);
    if (others == '0) begin
      copy_writes_own_only++;
    end else if (cycle - tags[tag].accepted_cycle >= CopyOwnCycles) begin
      copy_writes_own_late++;
    end else if (cycle - mask_changed[card] > MaskSettleCycles) begin
      fail($sformatf(
           "copied cell tag %0d back on its own link %0d %0d cycles after intake",
           tag,
           tags[tag].copy.link,
           cycle - tags[tag].accepted_cycle
           ));
    end
  endtask

  /* verilator lint_on BLKSEQ */

  // Helpers

  function automatic logic all_done();
    for (int tag = 0; tag < tags.size(); tag++) begin
      if (!tags[tag].acked && !tags[tag].unreachable && !tags[tag].lost) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic settle();
    int unsigned waited;
    data_enable = 1'b0;
    control_enable = 1'b0;
    waited = 0;
    while (!all_done() || rescue_queue.size() != 0 || data_cells[0].valid || voq_state_valid ||
           credit_valid || rescue_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("cells left over after the phase");
        break;
      end
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic clear_counts();
    for (int link = 0; link < Links; link++) begin
      writes_per_link[link] = 0;
      bytes_per_link[link]  = 0;
    end
    for (int lane = 0; lane < SprayLanes; lane++) begin
      lane_writes[lane] = 0;
    end
    spread_sum = 0;
    spread_samples = 0;
  endtask

  // Called just before link_up drops, in the second half of a cycle: a write
  // shown now to one of those links will be turned back at the next edge.
  task automatic note_turned(aln_link_mask_t links);
    for (int lane = 0; lane < SprayLanes; lane++) begin
      if (ring_write[lane].valid && (ring_write[lane].link_select & links) != '0) begin
        expected_turned++;
        if (lane < 2) begin
          expected_turned_data++;
        end
      end
    end
  endtask

  task automatic take_down(aln_link_mask_t links);
    @(negedge clk);
    note_turned(links);
    link_up = link_up & ~links;
    for (int link = 0; link < Links; link++) begin
      if (links[link]) begin
        rescue_pending[link] = 1'b1;
      end
    end
  endtask

  task automatic wait_write(logic [LinkIndexBits-1:0] link);
    logic seen;
    seen = 1'b0;
    while (!seen) begin
      @(posedge clk);
      for (int lane = 0; lane < SprayLanes; lane++) begin
        seen |= ring_write[lane].valid && ring_write[lane].link_select[link];
      end
    end
  endtask

  task automatic bring_up(aln_link_mask_t links);
    while (1) begin
      logic busy;
      busy = 1'b0;
      for (int link = 0; link < Links; link++) begin
        busy |= links[link] && rescue_pending[link];
      end
      if (!busy) break;
      @(posedge clk);
    end
    @(negedge clk);
    link_up = link_up | links;
  endtask

  // Phases

  initial begin
    int unsigned total;
    int unsigned low;
    int unsigned high;
    longint unsigned start;
    int unsigned data_accepted;
    int unsigned control_accepted;
    regs = '0;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    expected_unreachable = 0;
    data_on_control_lane = 0;
    unreachable_events = 0;
    turned_events = 0;
    expected_turned = 0;
    expected_turned_data = 0;
    data_enable = 1'b0;
    control_enable = 1'b0;
    data_percent = 0;
    second_percent = 0;
    control_percent = 0;
    strobe_percent = 92;
    card_limit = NumCards;
    card_allowed = '1;
    min_words = 4;
    max_words = 16;
    rescue_hold = 1'b0;
    flush_inputs = 1'b0;
    slow_link = Links;
    slow_percent = 0;
    xoff = '0;
    paused = '0;
    copy_writes_other = 0;
    copy_writes_own_only = 0;
    copy_writes_own_late = 0;
    measure = 1'b0;
    ack_delay = AckDelay;
    link_up = '1;
    tx_status = '0;
    near_limit_writes = 0;
    over_limit_writes = 0;
    near_held_writes = 0;
    ack_delay = AckDelay;
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = '1;
      mask_changed[card] = 0;
    end
    masks_seen = dst_masks;
    for (int link = 0; link < Links; link++) begin
      sent_index[link] = 0;
      word_progress[link] = 0;
      rescue_pending[link] = 1'b0;
      down_cycles[link] = 0;
      xoff_cycles[link] = 0;
      unsent_now[link] = 0;
    end
    clear_counts();
    if ($test$plusargs("unsent")) begin
      test_name = "spray_unsent";
    end else if ($test$plusargs("copy")) begin
      test_name = "spray_copy";
    end else begin
      test_name = "spray_basic";
    end

    repeat (4) begin
      @(posedge clk);
      if (data_ready || voq_state_ready || credit_ready || rescue_ready) begin
        fail("ready during reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if (test_name == "spray_unsent") begin
      unsent_bursts();
      finish_test();
    end

    if (test_name == "spray_copy") begin
      copy_cases();
      copy_random();
      finish_test();
    end

    // Balance: every link up, one link drains at half rate
    void'($urandom(SeedBalance));
    data_percent = 70;
    second_percent = 60;
    control_percent = 10;
    slow_link = 5;
    slow_percent = 46;
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (500) @(posedge clk);
    clear_counts();
    measure = 1'b1;
    repeat (6000) @(posedge clk);
    measure = 1'b0;
    total = 0;
    low = '1;
    high = 0;
    for (int link = 0; link < Links; link++) begin
      total += bytes_per_link[link];
      if (link != slow_link && bytes_per_link[link] < low) low = bytes_per_link[link];
      if (link != slow_link && bytes_per_link[link] > high) high = bytes_per_link[link];
    end
    $display("balance: %0d bytes written, per link %0d..%0d, slow link %0d, mean spread %0d bytes",
             total, low, high, bytes_per_link[slow_link], spread_sum / spread_samples);
    // The spray balances the bytes not yet sent, not the bytes written, so
    // over the window equal links differ by chance. The first check only
    // catches a link left out or chosen far more often than the others.
    if (high - low > total / Links / 4) fail("bytes uneven across equal links");
    if (bytes_per_link[slow_link] >= low) fail("slow link not avoided");
    if (spread_sum / spread_samples > 2 * CellBytes) fail("queued bytes spread too wide");
    settle();
    slow_link = Links;

    // Links full: card 7 reaches only links 3 and 17, which drain slowly
    void'($urandom(SeedFull));
    dst_masks[7] = '0;
    dst_masks[7][3] = 1'b1;
    dst_masks[7][17] = 1'b1;
    card_limit = 8;
    card_allowed = '0;
    card_allowed[7] = 1'b1;
    strobe_percent = 30;
    data_percent = 60;
    control_percent = 20;
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (3000) @(posedge clk);
    settle();
    $display("links full: link 3 took %0d, link 17 took %0d", writes_per_link[3],
             writes_per_link[17]);
    dst_masks[7] = '1;
    strobe_percent = 92;
    card_limit = NumCards;
    card_allowed = '1;

    // XOFF on a third of the links
    xoff = 24'h0f_00f0;
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (1000) @(posedge clk);
    @(negedge clk);
    xoff = '0;
    settle();

    // Unreachable destinations mixed with reachable ones
    void'($urandom(SeedUnreachable));
    dst_masks[9] = '0;
    dst_masks[40] = '0;
    card_limit = 48;
    repeat (5) @(posedge clk);
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (1500) @(posedge clk);
    settle();
    $display("unreachable: %0d expected drops, %0d counted", expected_unreachable,
             unreachable_events);
    dst_masks[9] = '1;
    dst_masks[40] = '1;
    card_limit = NumCards;

    // Links leaving UP at every offset, data only so every cell on lane 2
    // was turned back
    void'($urandom(SeedLinkDown));
    data_on_control_lane = 0;
    turned_events = 0;
    expected_turned = 0;
    expected_turned_data = 0;
    data_percent = 90;
    second_percent = 80;
    rescue_hold = 1'b1;
    data_enable = 1'b1;
    control_enable = 1'b0;
    repeat (200) @(posedge clk);
    for (int offset = 0; offset < 24; offset++) begin
      aln_link_mask_t links;
      repeat (offset % 7) @(posedge clk);
      links = '0;
      links[offset] = 1'b1;
      if (offset % 4 == 3) begin
        links[(offset+5)%Links]  = 1'b1;
        links[(offset+11)%Links] = 1'b1;
      end
      take_down(links);
      repeat ($urandom_range(40, 5)) @(posedge clk);
      bring_up(links);
      repeat ($urandom_range(20, 3)) @(posedge clk);
    end

    // Then only four links per destination, so the output stage nearly
    // always holds a write to the link that goes down. The link goes down
    // 0 to 7 cycles after a write to it was seen.
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = 24'h00_000f;
    end
    data_percent = 100;
    second_percent = 100;
    max_words = 4;
    strobe_percent = 100;
    for (int offset = 0; offset < 8; offset++) begin
      for (int link = 0; link < 4; link++) begin
        aln_link_mask_t links;
        links = '0;
        links[link] = 1'b1;
        wait_write(LinkIndexBits'(link));
        repeat (offset) @(posedge clk);
        take_down(links);
        repeat ($urandom_range(12, 2)) @(posedge clk);
        bring_up(links);
      end
    end
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = '1;
    end

    // Finally links are taken down in the very cycle a write to them goes
    // out, up to three at once, while earlier ones are still down
    for (int round = 0; round < 40; round++) begin
      aln_link_mask_t links;
      links = '0;
      while (links == '0) begin
        @(negedge clk);
        for (int lane = 0; lane < SprayLanes; lane++) begin
          if (ring_write[lane].valid) begin
            links |= ring_write[lane].link_select;
          end
        end
      end
      note_turned(links);
      link_up = link_up & ~links;
      for (int link = 0; link < Links; link++) begin
        if (links[link]) begin
          rescue_pending[link] = 1'b1;
        end
      end
      fork
        automatic aln_link_mask_t held = links;
        begin
          repeat ($urandom_range(30, 8)) @(posedge clk);
          bring_up(held);
        end
      join_none
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
    wait fork;
    data_enable = 1'b0;
    repeat (100) @(posedge clk);
    max_words = 16;
    strobe_percent = 92;
    $display(
        "link down: %0d turned-back events (%0d expected, %0d from data lanes), %0d data cells on lane 2, %0d held for rescue",
        turned_events, expected_turned, expected_turned_data, data_on_control_lane,
        rescue_queue.size());
    if (expected_turned_data < 8) fail("too few writes turned back to cover the case");
    if (turned_events != expected_turned) fail("turned-back events differ from the model");
    if (data_on_control_lane != expected_turned_data) begin
      fail("turned-back data cells and data cells on lane 2 differ");
    end
    rescue_hold = 1'b0;
    settle();

    // Link failures with control and rescue traffic together
    data_percent = 70;
    control_percent = 40;
    data_enable = 1'b1;
    control_enable = 1'b1;
    for (int round = 0; round < 10; round++) begin
      aln_link_mask_t links;
      links = '0;
      links[$urandom_range(Links-1)] = 1'b1;
      links[$urandom_range(Links-1)] = 1'b1;
      repeat ($urandom_range(30, 1)) @(posedge clk);
      take_down(links);
      repeat ($urandom_range(60, 5)) @(posedge clk);
      bring_up(links);
    end
    settle();

    // Throughput: short cells drain fast enough for three writes a cycle
    void'($urandom(SeedThroughput));
    min_words = 4;
    data_percent = 100;
    second_percent = 100;
    control_percent = 100;
    strobe_percent = 100;
    data_enable = 1'b1;
    control_enable = 1'b1;
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = '1;
    end
    max_words = 4;
    repeat (100) @(posedge clk);
    clear_counts();
    start = cycle;
    repeat (2000) @(posedge clk);
    data_accepted = lane_writes[0] + lane_writes[1];
    control_accepted = lane_writes[2];
    $display("throughput: %0d data and %0d control writes in %0d cycles", data_accepted,
             control_accepted, cycle - start);
    if (data_accepted < 2 * 2000 * 98 / 100) fail("data lanes below two cells a cycle");
    if (control_accepted < 2000 * 98 / 100) fail("control lane below one cell a cycle");
    settle();
    max_words = 16;

    // Reset in mid-traffic: what is in flight is lost, nothing is accepted
    // in reset, and traffic afterwards is delivered in full
    data_percent = 80;
    control_percent = 30;
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    flush_inputs = 1'b1;
    data_enable = 1'b0;
    control_enable = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (data_ready || voq_state_ready || credit_ready || rescue_ready) fail("ready during reset");
      for (int lane = 0; lane < SprayLanes; lane++) begin
        if (ring_write[lane].valid) fail("ring write during reset");
      end
      if (drained != '1) fail("links not drained during reset");
    end
    for (int tag = 0; tag < tags.size(); tag++) begin
      if (!tags[tag].acked) begin
        tags[tag].lost = 1'b1;
      end
    end
    for (int link = 0; link < Links; link++) begin
      rings[link].delete();
      sent_index[link] = 0;
      word_progress[link] = 0;
    end
    rescue_queue.delete();
    @(negedge clk);
    flush_inputs = 1'b0;
    rst_n = 1'b1;
    data_enable = 1'b1;
    control_enable = 1'b1;
    @(posedge clk);
    if (data_ready || voq_state_ready || credit_ready) fail("ready in the first cycle after reset");
    repeat (1000) @(posedge clk);
    settle();

    if (expected_unreachable != unreachable_events) begin
      fail($sformatf(
           "%0d unreachable drops counted, %0d expected", unreachable_events, expected_unreachable
           ));
    end
    finish_test();
  end

  // Copied cells
  // Links and cards of the directed cases. A copied cell toward CopyCard was
  // copied from OwnLink, and each link has a card of its own through which
  // the cases queue bytes on it.
  localparam int unsigned OwnLink = 6;
  localparam int unsigned OtherLink = 11;
  localparam int unsigned ThirdLink = 17;
  localparam int unsigned OutsideLink = 20;
  localparam aln_card_t CopyCard = 6'd30;
  localparam aln_card_t OwnOnlyCard = 6'd31;
  localparam aln_card_t ControlCard = 6'd32;
  localparam aln_card_t LinkCardBase = 6'd36;
  // From intake to the write of a copied cell that goes at once, and the
  // window of one that waited out the spray's limit in the decision slot
  localparam longint unsigned CopyAtOnceCycles = 6;
  localparam longint unsigned CopyLateMin = CopyOwnCycles;
  localparam longint unsigned CopyLateMax = CopyOwnCycles + 6;
  // From the turn-back to the write of a copy that waited out the limit at
  // the head of the turn-back queue
  localparam longint unsigned TurnLateMin = 18;
  localparam longint unsigned TurnLateMax = 24;

  function automatic aln_link_mask_t link_bit(int unsigned link);
    return aln_link_mask_t'(1) << link;
  endfunction

  function automatic int unsigned offer_rescue(aln_card_t card, int unsigned words, logic copied,
                                               int unsigned from);
    int unsigned   tag;
    aln_copy_tag_t copy;
    copy = '{valid: copied, link: LinkIndexBits'(from)};
    tag = new_tag(KindRescue, card);
    tags[tag].copy = copy;
    rescue_queue.push_back('{data: make_cell(tag, KindRescue, card, LenWordsBits'(words)),
                           tag: copy});
    return tag;
  endfunction

  task automatic wait_written(int unsigned tag, string what);
    int unsigned waited;
    waited = 0;
    while (tags[tag].writes == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("%s: tag %0d never written", what, tag));
        return;
      end
    end
    @(negedge clk);
  endtask

  // Queues bytes on a paused link through its own card
  task automatic queue_on(int unsigned link, int unsigned words);
    int unsigned tag;
    tag = offer_rescue(LinkCardBase + aln_card_t'(link), words, 1'b0, 0);
    wait_written(tag, "queued cell");
  endtask

  task automatic expect_link(int unsigned tag, string what, int unsigned link);
    if (tags[tag].writes != 0 && tags[tag].link != link) begin
      fail($sformatf(
           "%s: tag %0d written to link %0d, expected %0d", what, tag, tags[tag].link, link));
    end
  endtask

  function automatic longint unsigned waited_of(int unsigned tag);
    return tags[tag].written_cycle - tags[tag].accepted_cycle;
  endfunction

  // Turned back: the copy's first link leaves UP as the write goes out, and
  // its own link, the least loaded, opens just then. The copy goes on to the
  // third link, or, with that one under XOFF from then on, waits out the
  // limit at the head of the turn-back queue and takes its own.
  task automatic turn_back_case(logic third_blocked);
    int unsigned tag;
    aln_link_mask_t seen;
    logic turned_once;
    longint unsigned turned_cycle;
    string what;
    what = third_blocked ? "turned-back copy, third link under XOFF" : "turned-back copy";
    @(negedge clk);
    paused = link_bit(OtherLink) | link_bit(ThirdLink);
    queue_on(OtherLink, 4);
    queue_on(ThirdLink, 8);
    @(negedge clk);
    xoff = link_bit(OwnLink);
    repeat (5) @(posedge clk);
    tag = offer_rescue(CopyCard, 4, 1'b1, OwnLink);
    seen = '0;
    turned_once = 1'b0;
    turned_cycle = 0;
    for (int waited = 0; waited < 200 && !turned_once; waited++) begin
      @(negedge clk);
      if (ring_write[2].valid && ring_write[2].data[1][31:0] == tag) begin
        seen = ring_write[2].link_select;
        if (seen[OwnLink]) fail($sformatf("%s: chosen for its own link under XOFF", what));
        note_turned(seen);
        link_up = link_up & ~seen;
        for (int link = 0; link < Links; link++) begin
          if (seen[link]) rescue_pending[link] = 1'b1;
        end
        xoff = third_blocked ? link_bit(ThirdLink) : '0;
        turned_cycle = cycle;
        turned_once = 1'b1;
      end
    end
    if (!turned_once) fail($sformatf("%s: first write never seen", what));
    wait_written(tag, what);
    if (third_blocked) begin
      expect_link(tag, what, OwnLink);
      if (tags[tag].written_cycle - turned_cycle < TurnLateMin ||
          tags[tag].written_cycle - turned_cycle > TurnLateMax) begin
        fail($sformatf(
             "%s: written %0d cycles after the turn-back",
             what,
             tags[tag].written_cycle - turned_cycle
             ));
      end
    end else begin
      expect_link(tag, what, ThirdLink);
    end
    $display("%s: written to link %0d %0d cycles after the turn-back", what, tags[tag].link,
             tags[tag].written_cycle - turned_cycle);
    @(negedge clk);
    xoff = '0;
    bring_up(seen);
    @(negedge clk);
    paused = '0;
    settle();
  endtask

  task automatic copy_cases();
    int unsigned tag;
    int unsigned control_before;
    card_limit = NumCards;
    card_allowed = '0;
    card_allowed[ControlCard] = 1'b1;
    data_enable = 1'b0;
    control_enable = 1'b0;
    control_percent = 100;
    for (int link = 0; link < Links; link++) begin
      dst_masks[LinkCardBase+link] = link_bit(link);
    end
    dst_masks[CopyCard] = link_bit(OwnLink) | link_bit(OtherLink) | link_bit(ThirdLink);
    dst_masks[OwnOnlyCard] = link_bit(OwnLink);
    repeat (10) @(posedge clk);

    // The least-loaded link of the mask is the copy's own
    @(negedge clk);
    paused = link_bit(OtherLink) | link_bit(ThirdLink);
    queue_on(OtherLink, 4);
    queue_on(ThirdLink, 4);
    repeat (10) @(posedge clk);
    tag = offer_rescue(CopyCard, 4, 1'b1, OwnLink);
    wait_written(tag, "copy, own link least loaded");
    if (tags[tag].link == OwnLink) begin
      fail($sformatf(
           "copy went back to its own link %0d with links %0d and %0d open",
           OwnLink,
           OtherLink,
           ThirdLink
           ));
    end
    $display("copy, own link least loaded: written to link %0d after %0d cycles", tags[tag].link,
             waited_of(tag));

    // A rescued cell, and a copy from a link outside the mask, take the
    // least-loaded link
    repeat (30) @(posedge clk);
    tag = offer_rescue(CopyCard, 4, 1'b0, 0);
    wait_written(tag, "rescued cell");
    expect_link(tag, "rescued cell", OwnLink);
    repeat (30) @(posedge clk);
    tag = offer_rescue(CopyCard, 4, 1'b1, OutsideLink);
    wait_written(tag, "copy from outside the mask");
    expect_link(tag, "copy from outside the mask", OwnLink);
    @(negedge clk);
    paused = '0;
    settle();

    // The own link is the only link of the destination
    tag = offer_rescue(OwnOnlyCard, 4, 1'b1, OwnLink);
    wait_written(tag, "copy, own link only");
    expect_link(tag, "copy, own link only", OwnLink);
    if (waited_of(tag) > CopyAtOnceCycles) begin
      fail($sformatf("copy with only its own link waited %0d cycles", waited_of(tag)));
    end
    $display("copy, own link only: written after %0d cycles", waited_of(tag));
    settle();

    // The other links are under XOFF. The copy waits out the limit, and the
    // control cells behind it follow at once.
    @(negedge clk);
    xoff = link_bit(OtherLink) | link_bit(ThirdLink);
    repeat (5) @(posedge clk);
    tag = offer_rescue(CopyCard, 4, 1'b1, OwnLink);
    control_enable = 1'b1;
    wait_written(tag, "copy, other links under XOFF");
    expect_link(tag, "copy, other links under XOFF", OwnLink);
    if (waited_of(tag) < CopyLateMin || waited_of(tag) > CopyLateMax) begin
      fail($sformatf("copy with its other links under XOFF written after %0d cycles", waited_of(tag)
           ));
    end
    $display("copy, other links under XOFF: written after %0d cycles", waited_of(tag));
    control_before = lane_writes[2];
    repeat (20) @(posedge clk);
    if (lane_writes[2] - control_before < 16) begin
      fail($sformatf(
           "%0d control cells written in the 20 cycles after the copy",
           lane_writes[2] - control_before
           ));
    end
    control_enable = 1'b0;
    @(negedge clk);
    xoff = '0;
    settle();

    // The other links are full
    @(negedge clk);
    paused = link_bit(OtherLink) | link_bit(ThirdLink);
    queue_on(OtherLink, 16);
    queue_on(ThirdLink, 16);
    repeat (10) @(posedge clk);
    tag = offer_rescue(CopyCard, 4, 1'b1, OwnLink);
    wait_written(tag, "copy, other links full");
    expect_link(tag, "copy, other links full", OwnLink);
    if (waited_of(tag) < CopyLateMin || waited_of(tag) > CopyLateMax) begin
      fail($sformatf("copy with its other links full written after %0d cycles", waited_of(tag)));
    end
    $display("copy, other links full: written after %0d cycles", waited_of(tag));
    @(negedge clk);
    paused = '0;
    settle();

    turn_back_case(1'b0);
    turn_back_case(1'b1);

    for (int link = 0; link < Links; link++) begin
      dst_masks[LinkCardBase+link] = '1;
    end
    dst_masks[CopyCard] = '1;
    dst_masks[OwnOnlyCard] = '1;
    card_allowed = '1;
  endtask

  // Random copies among data, control cells, rescues, XOFF and failures.
  // Most cards reach four links and every eighth only one. A copy names a
  // link of its mask or, now and then, one outside it. The write check above
  // judges each copy. A rescue of a link that went down hands its cells back
  // without a tag, as the link manager does for a FAILED link.
  logic copy_enable;
  int unsigned copy_percent;

  initial begin
    aln_card_t   card;
    int unsigned from;
    copy_enable  = 1'b0;
    copy_percent = 0;
    forever begin
      @(negedge clk);
      if (rst_n && copy_enable && rescue_queue.size() < 4 && $urandom_range(
              99
          ) < copy_percent) begin
        card = random_card();
        do begin
          from = $urandom_range(Links - 1);
        end while (!dst_masks[card][from] && $urandom_range(
            7
        ) != 0);
        void'(offer_rescue(card, $urandom_range(max_words, min_words), 1'b1, from));
      end
    end
  end

  task automatic copy_random();
    void'($urandom(SeedCopyRandom));
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = 24'h00_000f << (4 * (card % 6));
      if (card % 8 == 7) begin
        dst_masks[card] = 24'h00_0001 << (4 * (card % 6));
      end
    end
    card_limit = NumCards;
    card_allowed = '1;
    min_words = 4;
    max_words = 16;
    strobe_percent = 92;
    data_percent = 50;
    second_percent = 50;
    control_percent = 20;
    copy_percent = 30;
    data_enable = 1'b1;
    control_enable = 1'b1;
    copy_enable = 1'b1;
    for (int round = 0; round < 120; round++) begin
      repeat ($urandom_range(80, 20)) @(posedge clk);
      @(negedge clk);
      case (round % 4)
        0: xoff = 24'hee_eeee;
        1: xoff = '0;
        2: begin
          aln_link_mask_t links;
          links = link_bit($urandom_range(Links - 1));
          take_down(links);
          repeat ($urandom_range(30, 5)) @(posedge clk);
          bring_up(links);
        end
        default: xoff = aln_link_mask_t'($urandom) & 24'h55_5555;
      endcase
    end
    @(negedge clk);
    xoff = '0;
    copy_enable = 1'b0;
    settle();
    $display(
        "random copies: %0d written to another link, %0d to their own as the only one, %0d to their own after the limit",
        copy_writes_other, copy_writes_own_only, copy_writes_own_late);
    if (copy_writes_other < 500) fail("too few copies written to cover the case");
    if (copy_writes_own_only < 20) fail("too few copies with only their own link");
    if (copy_writes_own_late < 10) fail("too few copies that waited out the limit");
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = '1;
    end
  endtask

  task automatic finish_test();
    for (int tag = 0; tag < tags.size(); tag++) begin
      if (!tags[tag].unreachable && !tags[tag].acked && !tags[tag].lost) begin
        fail($sformatf("tag %0d never delivered", tag));
        break;
      end
    end
    $display("%0d cells, %0d errors", tags.size(), errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish(0);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  endtask

  // Unsent limit: bursts of large packets toward destinations that reach
  // only four links, so three writes a cycle meet links near 256 unsent
  // bytes. Control cells and, after link failures, rescued cells take full
  // cells on lane 2 as well.
  task automatic unsent_bursts();
    int unsigned writes;
    void'($urandom(SeedUnsent));
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = 24'h00_000f << (4 * (card % 6));
      mask_changed[card] = cycle;
    end
    min_words = 16;
    max_words = 16;
    strobe_percent = 92;
    second_percent = 100;
    control_percent = 40;
    near_limit_writes = 0;
    over_limit_writes = 0;
    clear_counts();
    for (int burst = 0; burst < 60; burst++) begin
      data_percent = 100;
      data_enable = 1'b1;
      control_enable = 1'b1;
      repeat ($urandom_range(120, 20)) @(posedge clk);
      if (burst % 5 == 4) begin
        aln_link_mask_t links;
        links = '0;
        links[$urandom_range(Links-1)] = 1'b1;
        take_down(links);
        repeat ($urandom_range(30, 5)) @(posedge clk);
        bring_up(links);
      end
      data_percent   = $urandom_range(30);
      control_enable = $urandom_range(1) == 1;
      repeat ($urandom_range(60, 5)) @(posedge clk);
    end
    // The end: every card's four links again, 64-byte cells mixed in
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = 24'h00_000f;
      mask_changed[card] = cycle;
    end
    min_words = 4;
    data_percent = 100;
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (2000) @(posedge clk);
    settle();

    // Slots: 64-byte cells only and Acks after 400 cycles, so the rings
    // fill up to their four last free slots long before the byte limit
    ack_delay = LongAckDelay;
    max_words = 4;
    data_enable = 1'b1;
    control_enable = 1'b1;
    repeat (3000) @(posedge clk);
    settle();
    ack_delay = AckDelay;
    max_words = 16;
    writes = 0;
    for (int lane = 0; lane < SprayLanes; lane++) begin
      writes += lane_writes[lane];
    end
    $display(
        "unsent: %0d writes, %0d on lane 2, %0d near the byte limit, %0d near the held limit, %0d at or above either",
        writes, lane_writes[2], near_limit_writes, near_held_writes, over_limit_writes);
    if (near_limit_writes < 100) fail("too few writes near the unsent limit to cover the case");
    if (near_held_writes < 100) fail("too few writes near the held limit to cover the case");
    if (lane_writes[2] < 1000) fail("too few lane 2 writes to cover the case");
    for (int card = 0; card < NumCards; card++) begin
      dst_masks[card] = '1;
      mask_changed[card] = cycle;
    end
  endtask

endmodule
