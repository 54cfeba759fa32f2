// Link testbench: cycle loop, traffic and live invariants
#include "link_bench.h"

#include <cstdio>
#include <cstdlib>
#include <string>

#include "Vtb_link_wrap.h"
#include "verilated.h"

namespace linktb {

namespace {

void fill_payload(Rng& rng, WireCell& cell, int payload_bytes) {
  for (int i = 0; i < payload_bytes; ++i) cell.bytes[12 + i] = static_cast<uint8_t>(rng.next());
}

}  // namespace

// Cells as the spray would write them. The link sequence holds junk and the
// CRC is zero, because the transmitter fills in both.
SentCell make_cell(Rng& rng, int src, int dst, const CellMix& mix, uint64_t uid) {
  SentCell sent;
  sent.uid = uid;
  WireCell& cell = sent.image;
  aln::CellHeader header;
  header.link_seq = rng.range(0, 4095);
  header.session = rng.range(0, 15);
  header.src_card = src;
  header.dst_card = dst;

  double pick = rng.uniform();
  double total = mix.data + mix.credit + mix.voq_state + mix.reach + mix.null_cell + mix.malformed;
  pick *= total;
  if (mix.small_only) {
    header.unit = aln::kUnitData;
    header.eop = true;
    header.sop = rng.chance(0.5);
    header.payload_bytes = rng.range(1, 48);
    header.dst_port = rng.range(0, 15);
    header.tclass = rng.range(0, 7);
    header.ctx_seq = rng.range(0, 0x3fff);
  } else if (mix.full_only || pick < mix.data) {
    header.unit = aln::kUnitData;
    header.eop = rng.chance(0.5);
    header.sop = rng.chance(0.5);
    header.payload_bytes = (header.eop && !mix.full_only) ? rng.range(1, 240) : 240;
    header.dst_port = rng.range(0, 15);
    header.tclass = rng.range(0, 7);
    header.ctx_seq = rng.range(0, 0x3fff);
  } else if ((pick -= mix.data) < mix.credit) {
    header.unit = aln::kUnitCredit;
    header.payload_bytes = 20 + 4 * rng.range(0, 52);
  } else if ((pick -= mix.credit) < mix.voq_state) {
    header.unit = aln::kUnitVoqState;
    header.payload_bytes = 4 + 16 * rng.range(0, 14);
  } else if ((pick -= mix.voq_state) < mix.reach) {
    header.unit = aln::kUnitReach;
    header.session = 0;
    header.src_card = rng.range(0, 11);
    header.payload_bytes = 12;
  } else if ((pick -= mix.reach) < mix.null_cell) {
    header.unit = aln::kUnitNull;
    header.session = 0;
    header.dst_card = 0;
    header.payload_bytes = 0;
    sent.skip = true;
    sent.rescue_drop = true;
  } else {
    header.unit = aln::kUnitData;
    header.eop = true;
    header.payload_bytes = rng.range(1, 240);
    header.dst_port = rng.range(0, 15);
    header.tclass = rng.range(0, 7);
    sent.skip = true;
  }
  header.len_words = header.unit == aln::kUnitNull ? rng.range(4, 16) : aln::cell_words(header.payload_bytes);

  // Malformed variants of a data cell, each still framed and with a good CRC
  if (sent.skip && header.unit == aln::kUnitData) {
    switch (rng.range(0, 4)) {
      case 0:
        header.dst_card = (dst + rng.range(1, 63)) & 0x3f;
        break;
      case 1:
        header.unit = rng.chance(0.2) ? 0x10 : rng.range(0x16, 0x1f);
        break;
      case 2:
        header.len_words = header.len_words < 16 ? header.len_words + 1 : 15;
        break;
      case 3:
        header.payload_bytes = 0;
        header.len_words = 4;
        break;
      default:
        header.eop = false;
        header.payload_bytes = rng.range(1, 239);
        header.len_words = aln::cell_words(header.payload_bytes);
        break;
    }
  }

  cell.len_words = header.len_words;
  aln::encode_header(cell, header);
  if (header.unit != aln::kUnitNull) {
    int room = 16 * cell.len_words - 16;
    fill_payload(rng, cell, header.payload_bytes < room ? header.payload_bytes : room);
  }
  return sent;
}

bool Source::take(Rng& rng, SentCell& cell) {
  if (!rescued.empty()) {
    cell = rescued.front();
    rescued.pop_front();
    return true;
  }
  if (!queued.empty()) {
    cell = queued.front();
    queued.pop_front();
    return true;
  }
  if (!generate) return false;
  cell = make_cell(rng, src, dst, mix, next_uid++);
  return true;
}

Bench::Bench(const BenchConfig& bench_config)
    : config(bench_config),
      rng(seed_from_name(bench_config.seed_name)),
      context(new VerilatedContext),
      a_to_far("a_to_far", seed_from_name(bench_config.seed_name + "/a_to_far")),
      far_to_a("far_to_a", seed_from_name(bench_config.seed_name + "/far_to_a")),
      a_sent("A to far end"),
      far_sent("far end to A") {
  context->fatalOnError(false);
  context->fatalOnVpiError(false);
  EndConfig a_config;
  a_config.card = 5;
  a_config.timers = config.timers;
  a_config.damp = config.damp;
  a.reset(new RtlEnd(context.get(), "a", a_config));
  if (config.far_is_rtl) {
    EndConfig b_config;
    b_config.card = 9;
    b_config.timers = config.timers;
    b_config.damp = config.damp;
    b.reset(new RtlEnd(context.get(), "b", b_config));
  } else {
    endpoint.reset(new aln::LinkEndpoint(9, 3, config.timers));
    endpoint->pull_cell = [this](WireCell& cell) {
      SentCell sent;
      if (!far_source.rescued.empty() || rng.chance(write_rate_[1])) {
        if (!far_source.take(rng, sent)) return false;
      } else {
        return false;
      }
      far_sent.write(sent);
      cell = sent.image;
      return true;
    };
    endpoint->deliver = [this](const WireCell& cell) {
      words_delivered_far += static_cast<uint64_t>(cell.len_words);
      a_sent.deliver(cell);
    };
    endpoint->rescue = [this](std::vector<WireCell>& cells) {
      for (const WireCell& cell : cells) {
        SentCell again;
        if (far_sent.rescue(cell, again)) far_source.rescued.push_back(again);
      }
    };
  }
  a_to_far.latency = config.latency;
  far_to_a.latency = config.latency;
  a_to_far.unit_error_rate = config.error_rate;
  far_to_a.unit_error_rate = config.error_rate;
  a_source.src = 5;
  a_source.dst = 9;
  far_source.src = 9;
  far_source.dst = 5;
  a_sent.error = [this](const std::string& text) { fail(text); };
  far_sent.error = a_sent.error;
  a->error = a_sent.error;
  if (b) b->error = a_sent.error;

  // A new cell may still start up to 16 cycles after XOFF arrives (receive
  // and transmit pipelines) and right after XON
  constexpr uint64_t kXoffSlack = 16;
  for (int index = 0; index < 2; ++index) {
    RtlEnd* end = index == 0 ? a.get() : b.get();
    if (!end) continue;
    end->peer_xoff_at = [this, index](uint64_t at) {
      if (!check_xoff) return false;
      const FlowTracker& flow = flow_[index];
      if (flow.xoff && at > flow.xoff_since + kXoffSlack) return true;
      for (const auto& span : flow.xoff_spans) {
        if (at > span.first + kXoffSlack && at < span.second) return true;
      }
      return false;
    };
  }

  // Reset for a few cycles
  reset_a = true;
  reset_b = true;
  for (int i = 0; i < 5; ++i) step();
  reset_a = false;
  reset_b = false;
}

Bench::~Bench() {
#if VM_COVERAGE
  // A test may run several benches, so each writes a file of its own
  static int written = 0;
  context->coveragep()->write("coverage_" + std::to_string(written++) + ".dat");
#endif
}

void Bench::fail(const std::string& text) {
  if (failures_.size() < 20) {
    printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
    fflush(stdout);
  }
  failures_.push_back(text);
}

bool Bench::pop_now(PopPattern& pattern) {
  if (pattern.hold) return false;
  if (pattern.stalls && cycle >= pattern.phase_end) {
    pattern.stalled = !pattern.stalled;
    int length = pattern.stalled ? rng.range(pattern.stall_min, pattern.stall_max)
                                 : rng.range(pattern.run_min, pattern.run_max);
    pattern.phase_end = cycle + static_cast<uint64_t>(length);
  }
  if (pattern.stalled) return false;
  return rng.chance(pattern.rate);
}

void Bench::step_end(int index) {
  RtlEnd* end = index == 0 ? a.get() : b.get();
  Channel& in = index == 0 ? far_to_a : a_to_far;
  Channel& out = index == 0 ? a_to_far : far_to_a;
  Scoreboard& sent = index == 0 ? a_sent : far_sent;
  Scoreboard& received = index == 0 ? far_sent : a_sent;
  Source& source = index == 0 ? a_source : far_source;
  PopPattern& pop_pattern = index == 0 ? a_pop : far_pop;
  bool reset = index == 0 ? reset_a : reset_b;

  Word rx_word{};
  bool rx_valid = in.receive(cycle, rx_word);
  if (rx_valid && on_rx) on_rx(index, cycle, rx_word);
  if (rx_valid && check_xoff) track_flow(index, rx_word);
  // After a reset the end takes its peer as XOFF until the first flow word
  if (reset) {
    flow_[index] = FlowTracker{};
    flow_[index].xoff = true;
    flow_[index].xoff_since = cycle;
  }
  bool strobe = rng.chance(config.strobe_rate);
  bool pop = pop_now(pop_pattern);
  end->top()->spray_drained_i = since_write_[index] >= 3;
  end->drive(reset, strobe, rx_valid, rx_word, pop, rng.chance(config.rescue_ready_rate));
  end->settle();

  // Spray lane write, with another lane carrying a cell for another link
  update_write_rate(index);
  bool wrote = false;
  if (!reset && end->can_write() && rng.chance(write_rate_[index])) {
    SentCell cell;
    if (source.take(rng, cell)) {
      int lane = rng.range(0, 2);
      end->write(cell.image, lane);
      sent.write(cell);
      wrote = true;
      ++writes_in_life_[index];
      if (getenv("LINK_TB_TRACE_WRITES")) {
        printf("%llu %s write #%llu nts %d ackd %d full %d lane %d\n", (unsigned long long)cycle, end->name().c_str(),
               (unsigned long long)writes_in_life_[index], end->next_transmit_seq(), end->acked_seq(), end->full(), lane);
      }
    }
  }
  if (rng.chance(0.3)) {
    int lane = rng.range(0, 2);
    if (!((end->top()->lane_valid_i >> lane) & 1)) {
      SentCell other = make_cell(rng, 1, 2, CellMix{}, 0);
      end->write(other.image, lane);
      end->top()->lane_to_us_i &= static_cast<uint8_t>(~(1u << lane));
    }
  }
  // Pop only an offered cell, as the merge does
  end->top()->cell_pop_i = pop && end->top()->cell_valid_o;
  end->settle();
  since_write_[index] = wrote ? 0 : since_write_[index] + 1;

  end->sample(cycle);
  if (end->tx_taken) {
    out.send(cycle, end->tx_word);
    if (index == 0) ++strobes_a;
  }
  if (end->cell_taken) {
    if (index == 1) {
      words_delivered_far += static_cast<uint64_t>(end->cell_out.len_words);
    }
    received.deliver(end->cell_out);
  }
  // A rescued cell is written again, because its link gave it up. A copy is
  // kept until the link fails, because the link still delivers the cell, and
  // on the one link of this bench the copy would only come back to its ring.
  if (end->rescue_taken) {
    SentCell again;
    bool rescued = end->state() == kFailed || end->state() == kDown;
    if (sent.rescue(end->rescue_out, again)) {
      if (rescued) {
        source.rescued.push_back(again);
      } else {
        copies_[index].push_back(again);
      }
    }
  }

  // Life changes: a fresh start at every entry to DOWN
  int state = end->state();
  if (state == kDown && prev_state_[index] != kDown) {
    // The peer's flow state outlives the failure, only the parser resyncs
    flow_[index].synced = false;
    flow_[index].remaining = 0;
    // Copied cells go out again ahead of the rescued ones, which are younger
    source.rescued.insert(source.rescued.begin(), copies_[index].begin(), copies_[index].end());
    copies_[index].clear();
    sent.sender_fresh(reset);
    received.receiver_fresh(reset);
    writes_in_life_[index] = 0;
    turnback_check_[index] = -1;
  }
  if (state != kUp && prev_state_[index] == kUp && !reset) turnback_check_[index] = static_cast<int64_t>(cycle) + 4;
  prev_state_[index] = state;

  end->rising_edge();
  if (context->gotError()) {
    fail(end->name() + ": RTL assertion failed");
    context->gotError(false);
  }
  check_end(index);
}

// Live ring invariants of one RTL end
void Bench::check_end(int index) {
  RtlEnd* end = index == 0 ? a.get() : b.get();
  Scoreboard& sent = index == 0 ? a_sent : far_sent;
  Source& source = index == 0 ? a_source : far_source;
  int acked = end->acked_seq();
  int nts = end->next_transmit_seq();

  // A write in the cycle the link left UP may have been turned back
  if (turnback_check_[index] >= 0 && static_cast<int64_t>(cycle) >= turnback_check_[index]) {
    turnback_check_[index] = -1;
    if (end->state() != kDown) {
      int lag = seq_diff(static_cast<int>(writes_in_life_[index] & kSeqMask), nts);
      if (lag > 0 && lag <= 2) {
        turned_back += static_cast<uint64_t>(lag);
        std::vector<SentCell> returned;
        sent.unwrite(lag, returned);
        for (auto it = returned.rbegin(); it != returned.rend(); ++it) source.rescued.push_front(*it);
        writes_in_life_[index] -= static_cast<uint64_t>(lag);
      } else if (lag != 0) {
        fail(end->name() + ": NEXT_TRANSMIT_SEQ " + std::to_string(nts) + " after " +
             std::to_string(writes_in_life_[index]) + " writes");
      }
    }
  }

  if (!end->up()) return;
  if (since_write_[index] >= 4 && nts != static_cast<int>(writes_in_life_[index] & kSeqMask)) {
    fail(end->name() + ": NEXT_TRANSMIT_SEQ " + std::to_string(nts) + " after " +
         std::to_string(writes_in_life_[index]) + " writes in this life");
    writes_in_life_[index] = static_cast<uint64_t>(nts);
  }
  int occupancy = seq_diff(nts, acked + 1);
  if (occupancy > max_occupancy[index]) max_occupancy[index] = occupancy;
  if (end->full()) ++full_cycles[index];
  if (occupancy > kRingSlots) {
    fail(end->name() + ": ring holds " + std::to_string(occupancy) + " cells (ACKD_SEQ " + std::to_string(acked) +
         ", NTS " + std::to_string(nts) + ")");
  }
  int highest = end->highest_seq;
  if (highest >= 0) {
    int ahead = seq_diff(acked, highest);
    if (ahead >= 1 && ahead < 2048) {
      fail(end->name() + ": ACKD_SEQ " + std::to_string(acked) + " is beyond the highest cell sent " +
           std::to_string(highest));
    }
    ahead = seq_diff(highest, (nts - 1) & kSeqMask);
    if (ahead >= 1 && ahead < 2048) {
      fail(end->name() + ": cell " + std::to_string(highest) + " sent but NTS is " + std::to_string(nts));
    }
  }

  // Freed only once the far end has the cell: ACKD_SEQ may not pass what the
  // far receiver has accepted (passed up, held in its four cell slots, or
  // waiting in its FIFO of 256 words, at most 64 cells of four words).
  if (check_ack_limit) {
    long limit = sent.acked_limit();
    if (limit >= 0) {
      int slack = (index == 0 && endpoint) ? 0 : 4 + 64;
      int allowed = static_cast<int>((limit - 1 + slack) & kSeqMask);
      int ahead = seq_diff(acked, allowed);
      if (ahead >= 1 && ahead < 2048) {
        fail(end->name() + ": ACKD_SEQ " + std::to_string(acked) + " frees cells the far end has not accepted (" +
             std::to_string(limit) + " cells of this life passed up)");
        check_ack_limit = false;
      }
    }
  }
}

void Bench::track_flow(int index, const Word& word) {
  FlowTracker& flow = flow_[index];
  if (flow.remaining > 0) {
    --flow.remaining;
    return;
  }
  if (aln::is_align_word(word)) {
    flow.synced = true;
    return;
  }
  if (!flow.synced || word[0] == aln::kUnitIdle) return;
  if (unit_is_cell(word)) {
    flow.remaining = unit_length(word) - 1;
  } else if (word[0] == aln::kUnitFlow && crc16_ok(word)) {
    bool xoff = (word[1] & 1) != 0;
    if (xoff && !flow.xoff) flow.xoff_since = cycle;
    if (!xoff && flow.xoff) {
      flow.xoff_spans.emplace_back(flow.xoff_since, cycle);
      if (flow.xoff_spans.size() > 8) flow.xoff_spans.pop_front();
    }
    flow.xoff = xoff;
  } else if (word[0] != aln::kUnitAck && word[0] != aln::kUnitNak && word[0] != aln::kUnitLinkMgmt) {
    flow.synced = false;
  }
}

void Bench::update_write_rate(int index) {
  if (!config.write_phases) {
    write_rate_[index] = config.write_rate;
  } else if (cycle >= write_phase_end_[index]) {
    static const double kRates[] = {0.005, 0.03, 0.1, 0.3, 1.0};
    write_rate_[index] = kRates[rng.range(0, 4)];
    write_phase_end_[index] = cycle + static_cast<uint64_t>(rng.range(500, 5000));
  }
}

void Bench::step() {
  step_end(0);
  if (b) step_end(1);
  if (endpoint) {
    update_write_rate(1);
    endpoint->tick(cycle);
    Word word;
    if (a_to_far.receive(cycle, word)) endpoint->receive(word);
    if (rng.chance(config.strobe_rate)) far_to_a.send(cycle, endpoint->transmit());
    if (endpoint->counters().failures != endpoint_failures_) {
      endpoint_failures_ = endpoint->counters().failures;
      far_sent.sender_fresh(false);
      a_sent.receiver_fresh(false);
    }
  }
  if (after_step) after_step();
  context->timeInc(1);
  ++cycle;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && failures_.size() < 20; ++i) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t end = cycle + limit;
  while (!done()) {
    if (cycle >= end) {
      fail("watchdog: " + what + " did not happen within " + std::to_string(limit) + " cycles");
      return false;
    }
    if (failures_.size() >= 20) return false;
    step();
  }
  return true;
}

bool Bench::both_up() const {
  bool far_up = b ? b->up() : endpoint->up();
  return a->up() && far_up;
}

bool Bench::drain(uint64_t limit) {
  a_source.generate = false;
  far_source.generate = false;
  for (PopPattern* pattern : {&a_pop, &far_pop}) {
    pattern->stalls = false;
    pattern->stalled = false;
    pattern->hold = false;
    pattern->rate = 1.0;
  }
  bool ok = run_until(
      [this]() {
        bool ring_a = seq_diff(a->next_transmit_seq(), a->acked_seq() + 1) == 0;
        bool ring_b = !b || seq_diff(b->next_transmit_seq(), b->acked_seq() + 1) == 0;
        bool ring_ep = !endpoint || endpoint->unacked() == 0;
        return both_up() && a_source.empty() && far_source.empty() && a_sent.outstanding() == 0 &&
               far_sent.outstanding() == 0 && ring_a && ring_b && ring_ep;
      },
      limit, "drain");
  a_sent.check_drained(ok);
  far_sent.check_drained(ok);
  return ok && !failed();
}

std::string Bench::summary() const {
  char text[512];
  snprintf(text, sizeof(text),
           "cycles %llu, A to far %llu cells written, %llu delivered, %llu rescued; far to A %llu written, %llu "
           "delivered, %llu rescued; channel faults %llu and %llu; writes turned back %llu",
           static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(a_sent.written()),
           static_cast<unsigned long long>(a_sent.delivered()), static_cast<unsigned long long>(a_sent.rescued()),
           static_cast<unsigned long long>(far_sent.written()), static_cast<unsigned long long>(far_sent.delivered()),
           static_cast<unsigned long long>(far_sent.rescued()), static_cast<unsigned long long>(a_to_far.faults),
           static_cast<unsigned long long>(far_to_a.faults), static_cast<unsigned long long>(turned_back));
  std::string line = text;
  snprintf(text, sizeof(text), "; ring peak A %d, far %d; cycles full A %llu, far %llu", max_occupancy[0],
           max_occupancy[1], static_cast<unsigned long long>(full_cycles[0]),
           static_cast<unsigned long long>(full_cycles[1]));
  return line + text;
}

}  // namespace linktb
