// Link-layer test cases
#include "link_tests.h"

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>

#include "Vtb_link_wrap.h"
#include "link_bench.h"

namespace linktb {

RunOptions& run_options() {
  static RunOptions options;
  return options;
}

namespace {

Result finish(Bench& bench, const std::string& extra = "") {
  printf("%s\n", bench.summary().c_str());
  printf("%s\n", bench.a->event_summary().c_str());
  if (bench.b) printf("%s\n", bench.b->event_summary().c_str());
  Result result;
  if (bench.failed()) {
    result.pass = false;
    result.reason = bench.failures().front();
    size_t newline = result.reason.find('\n');
    if (newline != std::string::npos) result.reason.resize(newline);
  } else if (!extra.empty()) {
    result.pass = false;
    result.reason = extra;
  }
  return result;
}

BenchConfig base_config(const std::string& test, const std::string& seed, bool far_is_rtl) {
  BenchConfig config;
  config.test = test;
  config.seed_name = seed;
  config.far_is_rtl = far_is_rtl;
  // Several tests fail a link more often than damping allows, so it is off
  // except where it is the subject
  config.damp.penalty = 0;
  return config;
}

// Clean channels let the harness follow XOFF at every RTL end
void follow_xoff(Bench& bench) { bench.check_xoff = bench.config.error_rate == 0.0; }

void expect(Bench& bench, bool condition, const std::string& text) {
  if (!condition) bench.fail("expected " + text);
}

// Bring-up

Result bring_up(const std::string& seed) {
  // Both RTL ends out of reset together
  {
    Bench bench(base_config("bringup", seed, true));
    follow_xoff(bench);
    if (bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up of both ends")) {
      for (RtlEnd* end : {bench.a.get(), bench.b.get()}) {
        expect(bench, end->lmgr_event(kMgrLinkUp) == 1, end->name() + " to count one link_up");
        expect(bench, end->lmgr_event(kMgrLinkFailed) == 0, end->name() + " not to fail");
        expect(bench, end->fresh_training_words > 0, end->name() + " to send fresh training words");
      }
      printf("both ends up at cycle %llu\n", static_cast<unsigned long long>(bench.cycle));
      bench.run(3000);
      bench.drain(5000);
    }
    if (bench.failed()) return finish(bench);
  }
  // B held in reset while A trains, then released
  {
    Bench bench(base_config("bringup", seed + "/late", true));
    follow_xoff(bench);
    bench.reset_b = true;
    bench.run(1500);
    expect(bench, !bench.a->up(), "A to wait for its peer");
    bench.reset_b = false;
    if (bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up after a late reset release")) {
      bench.run(2000);
      bench.drain(5000);
    }
    if (bench.failed()) return finish(bench);
  }
  // RTL end against the C++ endpoint
  Bench bench(base_config("bringup", seed + "/endpoint", false));
  follow_xoff(bench);
  if (bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up against the endpoint")) {
    bench.run(3000);
    bench.drain(5000);
  }
  return finish(bench);
}

// Random traffic with channel faults and receive backpressure

Result random_run(const std::string& seed, bool far_is_rtl, double error_rate, uint64_t cycles) {
  BenchConfig config = base_config("random", seed, far_is_rtl);
  config.error_rate = error_rate;
  config.write_phases = true;
  if (run_options().latency > 0) config.latency = run_options().latency;
  if (run_options().cycles > 0) cycles = run_options().cycles;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_pop.rate = 0.85;
  bench.a_pop.stalls = true;
  bench.far_pop.rate = 0.85;
  bench.far_pop.stalls = true;
  if (!far_is_rtl) {
    bench.far_source.mix.reach = 0.04;
    bench.far_source.mix.null_cell = 0.01;
    bench.far_source.mix.malformed = 0.02;
  }
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(cycles);
  bench.drain(30000);
  if (!far_is_rtl) {
    const aln::EndpointCounters& counters = bench.endpoint->counters();
    printf("endpoint: sent %llu replayed %llu received %llu crc32 %llu crc16 %llu framing %llu gaps %llu dup %llu "
           "naks %llu/%llu retrains %llu failures %llu\n",
           (unsigned long long)counters.cells_sent, (unsigned long long)counters.cells_replayed,
           (unsigned long long)counters.cells_received, (unsigned long long)counters.crc32_errors,
           (unsigned long long)counters.crc16_errors, (unsigned long long)counters.framing_errors,
           (unsigned long long)counters.gaps, (unsigned long long)counters.duplicates,
           (unsigned long long)counters.naks_sent, (unsigned long long)counters.naks_received,
           (unsigned long long)counters.retrains, (unsigned long long)counters.failures);
    expect(bench, bench.a->lrx_event(kRxMalformed) > 0, "malformed cells to be counted");
    expect(bench, bench.a->lrx_event(kRxNullCell) > 0, "null cells to be counted");
  }
  if (error_rate >= 1e-3) {
    expect(bench, bench.a->lrx_event(kRxCrc32Error) + bench.a->lrx_event(kRxFramingError) > 0,
           "received errors at A");
    expect(bench, bench.a->ltx_event(kTxReplayStarted) > 0, "replays at A");
  }
  return finish(bench);
}

// Throughput with full cells and no errors, both directions loaded

Result throughput(const std::string& seed) {
  BenchConfig config = base_config("throughput", seed, true);
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.mix.full_only = true;
  bench.far_source.mix.full_only = true;
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(2000);
  uint64_t strobes = bench.strobes_a;
  uint64_t words = bench.words_delivered_far;
  bench.run(20000);
  strobes = bench.strobes_a - strobes;
  words = bench.words_delivered_far - words;
  int interval = config.timers.align_interval;
  double capacity = static_cast<double>(strobes) * interval / (interval + 1);
  double ratio = static_cast<double>(words) / capacity;
  printf("throughput: %llu cell words over %llu strobes, %.4f of the strobe rate minus alignment\n",
         static_cast<unsigned long long>(words), static_cast<unsigned long long>(strobes), ratio);
  bench.drain(5000);
  char reason[96];
  snprintf(reason, sizeof(reason), "carried %.4f of the strobe rate minus alignment, below 0.99", ratio);
  return finish(bench, ratio >= 0.99 ? "" : reason);
}

// Word counters

// Every strobe is a word sent and every receive valid a word received, idle
// words and cell words that begin with a zero byte included. The counts from
// each RTL end are compared with the words the bench took from it and handed
// to it, over an idle phase, a phase with the strobe always high, and cells
// of four words whose payload is all zero.
Result word_counts(const std::string& seed) {
  Bench bench(base_config("word_counts", seed, true));
  follow_xoff(bench);
  RtlEnd* ends[2] = {bench.a.get(), bench.b.get()};

  // Nothing has reached either receiver during the reset cycles of the
  // bench, since the channel delay is longer, so received words count from
  // zero. Sent words are counted in the cycle of their strobe.
  uint64_t handed[2] = {0, 0};
  uint64_t taken[2] = {0, 0};
  uint64_t sent_before[2];
  for (int end = 0; end < 2; ++end) {
    expect(bench, ends[end]->lrx_event(kRxWordReceived) == 0, ends[end]->name() + " to have received no word yet");
    sent_before[end] = ends[end]->ltx_event(kTxWordSent);
  }
  bench.on_rx = [&handed](int end, uint64_t, const Word&) { ++handed[end]; };
  bench.after_step = [&]() {
    for (int end = 0; end < 2; ++end) taken[end] += ends[end]->tx_taken ? 1 : 0;
  };

  // Idle link
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(2000);

  // Strobe high in every cycle
  bench.config.strobe_rate = 1.0;
  bench.run(1000);
  bench.config.strobe_rate = 0.92;

  // Forty cells of four words each way, every word after the first beginning
  // with a zero byte
  CellMix small;
  small.small_only = true;
  for (Source* source : {&bench.a_source, &bench.far_source}) {
    for (int count = 0; count < 40; ++count) {
      SentCell cell = make_cell(bench.rng, source->src, source->dst, small, source->next_uid++);
      for (size_t byte = 12; byte < cell.image.bytes.size(); ++byte) cell.image.bytes[byte] = 0;
      source->queued.push_back(cell);
    }
  }
  bench.drain(10000);
  expect(bench, bench.a_sent.delivered() == 40 && bench.far_sent.delivered() == 40, "forty cells each way");

  // Both directions go dark, and the last words in flight land before the
  // counts are compared
  bench.a_to_far.blackout = true;
  bench.far_to_a.blackout = true;
  bench.run(static_cast<uint64_t>(bench.config.latency) + 8);
  for (int end = 0; end < 2; ++end) {
    RtlEnd* rtl = ends[end];
    uint64_t sent = rtl->ltx_event(kTxWordSent) - sent_before[end];
    uint64_t received = rtl->lrx_event(kRxWordReceived);
    printf("%s: %llu words taken, WORDS_SENT %llu; %llu words handed over, WORDS_RECEIVED %llu\n",
           rtl->name().c_str(), static_cast<unsigned long long>(taken[end]), static_cast<unsigned long long>(sent),
           static_cast<unsigned long long>(handed[end]), static_cast<unsigned long long>(received));
    expect(bench, sent == taken[end], rtl->name() + " to count every word the PCS took");
    expect(bench, received == handed[end], rtl->name() + " to count every word it received");
  }
  return finish(bench);
}

// Directed stimulus

Word ack_word(int seq) { return control_word(aln::kUnitAck, static_cast<uint32_t>(seq & kSeqMask)); }
Word nak_word(int seq) { return control_word(aln::kUnitNak, static_cast<uint32_t>(seq & kSeqMask)); }
Word flow_word(bool xoff) { return control_word(aln::kUnitFlow, xoff ? 1 : 0); }

Word flip_bit(Word word, int bit) {
  word[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
  return word;
}

std::vector<Word> cell_words_of(const WireCell& cell) {
  std::vector<Word> words(static_cast<size_t>(cell.len_words));
  for (int w = 0; w < cell.len_words; ++w) {
    for (int b = 0; b < 16; ++b) words[static_cast<size_t>(w)][static_cast<size_t>(b)] = cell.bytes[16 * w + b];
  }
  return words;
}

// Drops every unit of the given types
std::function<UnitFault(const Word&, int)> drop_types(std::vector<uint8_t> types) {
  return [types](const Word& first, int) {
    UnitFault fault;
    for (uint8_t type : types) {
      if (first[0] == type && !unit_is_cell(first)) fault.fault = Fault::kDropUnit;
    }
    return fault;
  };
}

void inject_to_a(Bench& bench, const Word& word) { bench.far_to_a.inject(word, bench.cycle); }

void queue_cells(Bench& bench, Source& source, int count, const CellMix& mix) {
  for (int i = 0; i < count; ++i) source.queued.push_back(make_cell(bench.rng, source.src, source.dst, mix, source.next_uid++));
}

// Units A has sent since the log was cleared
struct UnitLog {
  std::vector<TxUnit> units;
  void attach(RtlEnd& end) {
    end.on_unit = [this](const TxUnit& unit) { units.push_back(unit); };
  }
  int count(uint8_t type, int seq = -1) const {
    int found = 0;
    for (const TxUnit& unit : units) {
      if (unit.type == type && (seq < 0 || unit.seq == seq)) ++found;
    }
    return found;
  }
  const TxUnit* first_cell_after(uint64_t cycle) const {
    for (const TxUnit& unit : units) {
      if (unit_is_cell(unit.first) && unit.cycle > cycle) return &unit;
    }
    return nullptr;
  }
};

// Sequence wrap from 4095 to 0 in both directions

Result sequence_wrap(const std::string& seed) {
  BenchConfig config = base_config("wrap", seed, false);
  config.latency = 10;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix small;
  small.small_only = true;
  queue_cells(bench, bench.a_source, 4091, small);
  queue_cells(bench, bench.far_source, 4096, small);
  UnitLog log;
  log.attach(*bench.a);
  if (!bench.run_until(
          [&]() {
            return bench.a_sent.delivered() == 4091 && bench.far_sent.delivered() == 4096 &&
                   bench.a->acked_seq() == 4090;
          },
          60000, "4,091 cells from A and 4,096 to A")) {
    return finish(bench);
  }
  expect(bench, bench.a->next_rcv_seq() == 0, "NEXT_RCV_SEQ 0 after 4,096 cells");

  // A duplicate just inside the window is re-acknowledged at once
  log.units.clear();
  uint64_t duplicates = bench.a->lrx_event(kRxDuplicate);
  bench.far_to_a.inject(cell_words_of(bench.far_sent.life_cells()[2048].image), bench.cycle);
  bench.run_until([&]() { return log.count(aln::kUnitAck, 4095) > 0; }, 80, "Ack(4095) for a duplicate of 2048");
  expect(bench, bench.a->lrx_event(kRxDuplicate) == duplicates + 1, "one duplicate counted for 2048");

  // Just outside the window it is a gap and gets a Nak
  log.units.clear();
  uint64_t gaps = bench.a->lrx_event(kRxSequenceGap);
  bench.far_to_a.inject(cell_words_of(bench.far_sent.life_cells()[2047].image), bench.cycle);
  bench.run_until([&]() { return log.count(aln::kUnitNak, 4095) > 0; }, 80, "Nak(4095) for a cell 2047");
  expect(bench, bench.a->lrx_event(kRxSequenceGap) == gaps + 1, "one sequence gap counted for 2047");

  // While NAK_SCHEDULED is set another gap gets no Nak
  log.units.clear();
  bench.far_to_a.inject(cell_words_of(bench.far_sent.life_cells()[100].image), bench.cycle);
  bench.run(300);
  expect(bench, log.count(aln::kUnitNak) == 0, "no second Nak while NAK_SCHEDULED is set");
  expect(bench, bench.a->lrx_event(kRxSequenceGap) == gaps + 2, "the second gap counted");

  // Sender: Ack(4095) with ACKD_SEQ = 4090 and cells up to 2 sent frees 4091 to 4095
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  queue_cells(bench, bench.a_source, 8, small);
  bench.run_until([&]() { return bench.a->highest_seq == 2 && log.count(0x11, 2) > 0; }, 600, "cells 4091 to 2 sent");
  bench.run(12);
  expect(bench, bench.a->acked_seq() == 4090, "ACKD_SEQ 4090 while Acks are held back");
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);
  inject_to_a(bench, ack_word(4095));
  bench.run_until([&]() { return bench.a->acked_seq() == 4095; }, 60, "ACKD_SEQ 4095 after Ack(4095)");
  expect(bench, seq_diff(bench.a->next_transmit_seq(), bench.a->acked_seq() + 1) == 3, "cells 0 to 2 left in the ring");
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays, "no replay around the Ack");
  bench.far_to_a.filter = nullptr;

  queue_cells(bench, bench.a_source, 50, small);
  queue_cells(bench, bench.far_source, 50, small);
  bench.drain(20000);
  return finish(bench);
}

// Nak during a replay

Result nak_during_replay(const std::string& seed) {
  BenchConfig config = base_config("nak_replay", seed, false);
  config.latency = 8;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  UnitLog log;
  log.attach(*bench.a);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, full);
  bench.drain(5000);
  int base = (bench.a->acked_seq() + 1) & kSeqMask;

  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  queue_cells(bench, bench.a_source, 30, full);
  int last = (base + 29) & kSeqMask;
  bench.run_until([&]() { return log.count(0x11, last) > 0; }, 1500, "30 cells sent");
  bench.run(20);
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);

  // First replay from base, asked by a Nak without progress
  log.units.clear();
  inject_to_a(bench, nak_word(base - 1));
  int third = (base + 3) & kSeqMask;
  bench.run_until([&]() { return log.count(0x11, third) > 0; }, 400, "replay reaching base + 3");
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays + 1, "one replay for the first Nak");
  const TxUnit* start = log.first_cell_after(0);
  expect(bench, start && start->seq == base && start->replay_start, "the replay to start at ACKD_SEQ + 1");

  // Nak(base + 5) while base + 3 is on the wire
  bench.run(4);
  uint64_t arrival = bench.cycle + 1;
  int nak_seq = (base + 5) & kSeqMask;
  inject_to_a(bench, nak_word(nak_seq));
  bench.run_until([&]() { return bench.a->acked_seq() == nak_seq; }, 60, "ACKD_SEQ to follow the Nak");
  bench.run(200);
  const TxUnit* restart = log.first_cell_after(arrival + 6);
  int restart_seq = (base + 6) & kSeqMask;
  if (!restart) {
    bench.fail("no cell after the Nak during the replay");
  } else {
    expect(bench, restart->seq == restart_seq,
           "the replay to restart at " + std::to_string(restart_seq) + ", first cell after the Nak was " +
               std::to_string(restart->seq));
    expect(bench, restart->after_align, "an alignment word before the restarted replay");
  }
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays + 2, "one more replay for the Nak during the replay");

  // The Nak with progress left REPLAY_NUM at 1: two more Naks without
  // progress replay, the third rolls it over
  uint64_t retrains = bench.a->ltx_event(kTxRetrainRequest);
  uint64_t before = bench.a->ltx_event(kTxReplayStarted);
  uint64_t replays_before_rollover = 0;
  for (int i = 0; i < 3 && !bench.failed() && bench.a->ltx_event(kTxRetrainRequest) == retrains; ++i) {
    uint64_t seen = bench.a->ltx_event(kTxReplayStarted) + bench.a->ltx_event(kTxRetrainRequest);
    inject_to_a(bench, nak_word(nak_seq));
    bench.run_until([&]() { return bench.a->ltx_event(kTxReplayStarted) + bench.a->ltx_event(kTxRetrainRequest) > seen; },
                    200, "reaction to a Nak without progress");
    replays_before_rollover = bench.a->ltx_event(kTxReplayStarted) - before;
    bench.run(40);
  }
  expect(bench, replays_before_rollover == 2 && bench.a->ltx_event(kTxRetrainRequest) == retrains + 1,
         "two replays and then a rollover, so REPLAY_NUM was 1 after the Nak with progress (saw " +
             std::to_string(replays_before_rollover) + " replays)");
  bench.far_to_a.filter = nullptr;
  bench.run_until([&]() { return bench.both_up(); }, 9000, "UP after the retrain");

  bench.far_to_a.filter = nullptr;
  bench.drain(10000);
  return finish(bench);
}

// REPLAY_NUM rollover in the middle of a cell

Result replay_rollover(const std::string& seed) {
  BenchConfig config = base_config("rollover", seed, false);
  config.latency = 8;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  UnitLog log;
  log.attach(*bench.a);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, full);
  bench.drain(5000);
  int base = (bench.a->acked_seq() + 1) & kSeqMask;

  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  queue_cells(bench, bench.a_source, 20, full);
  int last = (base + 19) & kSeqMask;
  bench.run_until([&]() { return log.count(0x11, last) > 0; }, 1500, "20 cells sent");
  bench.run(20);
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);
  uint64_t retrain_requests = bench.a->ltx_event(kTxRetrainRequest);

  // Three Naks without progress, each during the replay of the one before
  for (int i = 0; i < 3; ++i) {
    log.units.clear();
    inject_to_a(bench, nak_word(base - 1));
    int second = (base + 1) & kSeqMask;
    bench.run_until([&]() { return log.count(0x11, second) > 0; }, 400, "replay " + std::to_string(i + 1));
  }
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays + 3, "three replays");

  // The fourth arrives a few words into a cell
  bench.run_until([&]() { return bench.a->cell_words_sent() == 2; }, 200, "a cell in progress");
  inject_to_a(bench, nak_word(base - 1));
  uint64_t nak_cycle = bench.cycle;
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 100, "RETRAIN after the fourth Nak");
  expect(bench, bench.a->ltx_event(kTxRetrainRequest) == retrain_requests + 1, "one retrain request");
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays + 3, "no fourth replay");
  const TxUnit* after = log.first_cell_after(nak_cycle + 8);
  expect(bench, after == nullptr, "no cell started in the retrain");

  // An Ack that arrives in RETRAIN is ignored
  inject_to_a(bench, ack_word(last));
  bench.run(30);
  expect(bench, bench.a->state() != kRetrain || bench.a->acked_seq() == ((base - 1) & kSeqMask),
         "an Ack in RETRAIN to be ignored");

  // The endpoint joins, both come back, and the replay follows the retrain
  bench.far_to_a.filter = nullptr;
  bench.run_until([&]() { return bench.a->up(); }, 9000, "A in UP after the retrain");
  uint64_t up_cycle = bench.cycle;
  bench.run_until([&]() { return bench.both_up(); }, 9000, "both in UP after the retrain");
  bench.run(300);
  const TxUnit* replay = log.first_cell_after(up_cycle);
  if (!replay) {
    bench.fail("no replay after the retrain");
  } else {
    expect(bench, replay->seq == base, "the replay after the retrain to start at ACKD_SEQ + 1");
    expect(bench, replay->after_align, "an alignment word before the replay after the retrain");
  }
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "no link failure");
  bench.drain(10000);
  return finish(bench);
}

// Replay timeout in the same cycle as the late Ack. The Ack's arrival is
// swept across the expiry, so one of the trials lands in the same cycle.
// After every trial REPLAY_NUM must be 0 again, which we see by counting
// the replays before the next rollover.

Result timeout_vs_ack(const std::string& seed) {
  BenchConfig config = base_config("timeout_ack", seed, false);
  config.latency = 8;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  UnitLog log;
  log.attach(*bench.a);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 2, full);
  bench.drain(5000);
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});

  auto send_one = [&](int& seq, uint64_t& first_word) {
    seq = (bench.a->acked_seq() + 1) & kSeqMask;
    log.units.clear();
    queue_cells(bench, bench.a_source, 1, full);
    int wanted = seq;
    bench.run_until([&]() { return log.count(0x11, wanted) > 0; }, 400, "cell " + std::to_string(seq) + " sent");
    first_word = log.units.empty() ? bench.cycle : log.units.back().cycle;
  };

  // Calibration: when does the replay start after a cell leaves
  int seq = 0;
  uint64_t first_word = 0;
  send_one(seq, first_word);
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);
  bench.run_until([&]() { return bench.a->ltx_event(kTxReplayStarted) > replays; }, 1500, "calibration replay");
  uint64_t delay = bench.cycle - first_word;
  printf("replay starts %llu cycles after the first word of the cell\n", static_cast<unsigned long long>(delay));
  bench.run(60);
  inject_to_a(bench, ack_word(seq));
  bench.run_until([&]() { return bench.a->acked_seq() == seq; }, 100, "calibration Ack");

  int replayed_trials = 0;
  int clean_trials = 0;
  for (int offset = -10; offset <= 4 && !bench.failed(); ++offset) {
    send_one(seq, first_word);
    replays = bench.a->ltx_event(kTxReplayStarted);
    uint64_t arrival = first_word + delay + static_cast<uint64_t>(offset + 20) - 20;
    bench.far_to_a.inject(ack_word(seq), arrival);
    uint64_t freed_at = 0;
    bench.run_until([&]() { return bench.a->acked_seq() == seq; }, delay + 200, "ACKD_SEQ after the late Ack");
    freed_at = bench.cycle;
    bench.run(120);
    bool replayed = bench.a->ltx_event(kTxReplayStarted) > replays;
    (replayed ? replayed_trials : clean_trials)++;
    for (const TxUnit& unit : log.units) {
      // A cell the transmitter had already committed to its output pipeline
      // may still appear a few cycles after ACKD_SEQ moved
      if (unit_is_cell(unit.first) && unit.seq == seq && unit.cycle > freed_at + 8) {
        bench.fail("cell " + std::to_string(seq) + " replayed after the Ack freed it (offset " +
                   std::to_string(offset) + ")");
      }
    }
    printf("offset %+d: Ack arrives %llu, %s\n", offset, static_cast<unsigned long long>(arrival),
           replayed ? "replay started" : "no replay");

    // REPLAY_NUM probe: three replays without progress, then the retrain
    uint64_t probe_replays = bench.a->ltx_event(kTxReplayStarted);
    uint64_t retrains = bench.a->ltx_event(kTxRetrainRequest);
    int probe_seq = 0;
    send_one(probe_seq, first_word);
    bench.run_until([&]() { return bench.a->ltx_event(kTxRetrainRequest) > retrains; }, 4000, "rollover of the probe");
    uint64_t counted = bench.a->ltx_event(kTxReplayStarted) - probe_replays;
    if (counted != 3) {
      bench.fail("after the trial at offset " + std::to_string(offset) + " the rollover came after " +
                 std::to_string(counted) + " replays instead of 3, so REPLAY_NUM was not cleared");
    }
    bench.far_to_a.filter = nullptr;
    bench.run_until([&]() { return bench.both_up() && bench.a->acked_seq() == probe_seq; }, 9000,
                    "recovery after the probe");
    bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  }
  expect(bench, replayed_trials > 0 && clean_trials > 0, "the sweep to straddle the expiry");

  // A Nak without progress swept across the expiry. Whatever the order,
  // replays without progress count once each, so exactly three replays
  // come before the rollover.
  for (int offset = -4; offset <= 2 && !bench.failed(); ++offset) {
    send_one(seq, first_word);
    uint64_t before = bench.a->ltx_event(kTxReplayStarted);
    uint64_t retrains = bench.a->ltx_event(kTxRetrainRequest);
    bench.far_to_a.inject(nak_word(seq - 1), first_word + delay + static_cast<uint64_t>(offset + 20) - 20);
    bench.run_until([&]() { return bench.a->ltx_event(kTxRetrainRequest) > retrains; }, 4000,
                    "rollover after the Nak at offset " + std::to_string(offset));
    uint64_t counted = bench.a->ltx_event(kTxReplayStarted) - before;
    printf("Nak at offset %+d: %llu replays before the rollover\n", offset, static_cast<unsigned long long>(counted));
    if (counted != 3) {
      bench.fail("Nak at offset " + std::to_string(offset) + " from the expiry: " + std::to_string(counted) +
                 " replays before the rollover instead of 3");
    }
    bench.far_to_a.filter = nullptr;
    bench.run_until([&]() { return bench.both_up() && bench.a->acked_seq() == seq; }, 9000, "recovery after the Nak trial");
    bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  }

  // An Ack without progress does not stop the replay
  send_one(seq, first_word);
  replays = bench.a->ltx_event(kTxReplayStarted);
  bench.far_to_a.inject(ack_word(seq - 1), first_word + delay);
  bench.run(delay + 100);
  expect(bench, bench.a->ltx_event(kTxReplayStarted) > replays, "a replay although an Ack without progress came");
  inject_to_a(bench, ack_word(seq));
  bench.run_until([&]() { return bench.a->acked_seq() == seq; }, 200, "final Ack");
  bench.far_to_a.filter = nullptr;
  bench.drain(10000);
  return finish(bench);
}

// Corrupted Ack, Nak and flow-control words, then XOFF and XON

Result corrupted_control(const std::string& seed) {
  BenchConfig config = base_config("bad_ctrl", seed, false);
  config.latency = 8;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  UnitLog log;
  log.attach(*bench.a);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 2, full);
  bench.drain(5000);
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak, aln::kUnitFlow});

  auto send_cells = [&](int count) {
    int last = (bench.a->next_transmit_seq() + count - 1) & kSeqMask;
    queue_cells(bench, bench.a_source, count, full);
    bench.run_until([&]() { return log.count(0x11, last) > 0; }, 800, "cells up to " + std::to_string(last) + " sent");
    return last;
  };
  auto clear_nak_scheduled = [&]() {
    uint64_t delivered = bench.far_sent.delivered();
    queue_cells(bench, bench.far_source, 1, full);
    bench.run_until([&]() { return bench.far_sent.delivered() > delivered; }, 300, "a good cell at A");
  };
  auto free_all = [&](int last) {
    bench.run_until([&]() { return bench.a_sent.outstanding() == 0; }, 400, "the endpoint to receive every cell");
    inject_to_a(bench, ack_word(last));
    bench.run_until([&]() { return bench.a->acked_seq() == last; }, 100, "Ack of everything");
  };
  uint64_t crc16 = bench.a->lrx_event(kRxCrc16Error);

  // Corrupted Ack: dropped, counted, answered with a Nak
  int last = send_cells(5);
  int acked = bench.a->acked_seq();
  log.units.clear();
  inject_to_a(bench, flip_bit(ack_word(last), 17));
  bench.run(80);
  expect(bench, bench.a->lrx_event(kRxCrc16Error) == crc16 + 1, "the corrupted Ack counted as a CRC-16 error");
  expect(bench, bench.a->acked_seq() == acked, "ACKD_SEQ kept after a corrupted Ack");
  expect(bench, log.count(aln::kUnitNak) == 1, "one Nak for the corrupted Ack");
  free_all(last);

  // Corrupted Nak: no replay
  clear_nak_scheduled();
  last = send_cells(3);
  acked = bench.a->acked_seq();
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);
  log.units.clear();
  inject_to_a(bench, flip_bit(nak_word(acked), 90));
  bench.run(80);
  expect(bench, bench.a->lrx_event(kRxCrc16Error) == crc16 + 2, "the corrupted Nak counted as a CRC-16 error");
  expect(bench, bench.a->acked_seq() == acked, "ACKD_SEQ kept after a corrupted Nak");
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays, "no replay for a corrupted Nak");
  expect(bench, log.count(aln::kUnitNak) == 1, "one Nak for the corrupted Nak");
  free_all(last);

  // Corrupted XOFF: not applied
  clear_nak_scheduled();
  log.units.clear();
  inject_to_a(bench, flip_bit(flow_word(true), 60));
  bench.run(80);
  expect(bench, bench.a->lrx_event(kRxCrc16Error) == crc16 + 3, "the corrupted XOFF counted as a CRC-16 error");
  expect(bench, log.count(aln::kUnitNak) == 1, "one Nak for the corrupted XOFF");
  expect(bench, !bench.a->xoff(), "no XOFF from a corrupted flow-control word");
  last = send_cells(3);
  free_all(last);

  // Acks outside the sent range are ignored and counted
  last = send_cells(3);
  bench.run_until([&]() { return bench.a_sent.outstanding() == 0; }, 400, "the endpoint to receive every cell");
  acked = bench.a->acked_seq();
  uint64_t out_of_range = bench.a->ltx_event(kTxAckOutOfRange);
  inject_to_a(bench, ack_word(last + 5));
  bench.run(40);
  inject_to_a(bench, ack_word(acked - 10));
  bench.run(40);
  inject_to_a(bench, nak_word(last + 1));
  bench.run(40);
  expect(bench, bench.a->acked_seq() == acked, "ACKD_SEQ kept after Acks outside the sent range");
  expect(bench, bench.a->ltx_event(kTxAckOutOfRange) == out_of_range + 3, "three Acks or Naks out of range counted");

  // A Nak that acknowledges everything sent starts no replay
  replays = bench.a->ltx_event(kTxReplayStarted);
  inject_to_a(bench, nak_word(last));
  bench.run_until([&]() { return bench.a->acked_seq() == last; }, 60, "ACKD_SEQ after a Nak of everything");
  bench.run(100);
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays, "no replay when a Nak leaves nothing unacknowledged");

  // XOFF holds new cells and a replay alike, XON lets them go
  last = send_cells(3);
  inject_to_a(bench, flow_word(true));
  bench.run_until([&]() { return bench.a->xoff(); }, 40, "XOFF seen by the transmitter");
  uint64_t xoff_cycle = bench.cycle;
  int highest = bench.a->highest_seq;
  log.units.clear();
  queue_cells(bench, bench.a_source, 5, full);
  bench.run(150);
  inject_to_a(bench, nak_word(bench.a->acked_seq()));
  bench.run(250);
  for (const TxUnit& unit : log.units) {
    if (unit_is_cell(unit.first) && unit.cycle > xoff_cycle + 4) {
      bench.fail("cell " + std::to_string(unit.seq) + " started under XOFF");
      break;
    }
  }
  log.units.clear();
  inject_to_a(bench, flow_word(false));
  bench.run_until([&]() { return !bench.a->xoff(); }, 40, "XON seen by the transmitter");
  int newest = (highest + 5) & kSeqMask;
  bench.run_until([&]() { return log.count(0x11, newest) > 0; }, 600, "new cells after XON");
  const TxUnit* resumed = log.first_cell_after(0);
  int replay_from = (highest + 1 - 3) & kSeqMask;
  expect(bench, resumed && resumed->seq == replay_from && resumed->after_align,
         "the replay from " + std::to_string(replay_from) + " after an alignment word to go first after XON");
  free_all(newest);

  bench.far_to_a.filter = nullptr;
  bench.drain(10000);
  return finish(bench);
}

// Framing errors, relock on alignment, and loss of alignment

Result framing(const std::string& seed) {
  BenchConfig config = base_config("framing", seed, false);
  config.latency = 10;
  Bench bench(config);
  UnitLog log;
  log.attach(*bench.a);
  uint64_t last_align_at_a = 0;
  bool watch = false;
  Word marker{};
  uint64_t marker_at = 0;
  bench.on_rx = [&](int end, uint64_t cycle, const Word& word) {
    if (end != 0) return;
    if (aln::is_align_word(word)) last_align_at_a = cycle;
    if (watch && word == marker && marker_at == 0) marker_at = cycle;
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(2000);

  // A word that starts no unit: Nak, then nothing is taken before the next alignment word
  uint64_t framing = bench.a->lrx_event(kRxFramingError);
  marker.fill(0x5a);
  marker[0] = 0x37;
  watch = true;
  log.units.clear();
  inject_to_a(bench, marker);
  bench.run_until([&]() { return marker_at != 0; }, 200, "the bad word to arrive");
  uint64_t align_before = last_align_at_a;
  int nrs = bench.a->next_rcv_seq();
  uint64_t cells_between = 0;
  bench.run(4);
  while (last_align_at_a == align_before && !bench.failed() && bench.cycle < marker_at + 400) {
    if (bench.a->next_rcv_seq() != nrs) {
      bench.fail("a cell was accepted after the framing error and before the next alignment word");
      break;
    }
    ++cells_between;
    bench.step();
  }
  watch = false;
  bench.run(100);
  expect(bench, bench.a->lrx_event(kRxFramingError) == framing + 1, "one framing error");
  expect(bench, log.count(aln::kUnitNak) >= 1, "a Nak for the framing error");
  printf("framing error at %llu, next alignment word at %llu\n", static_cast<unsigned long long>(marker_at),
         static_cast<unsigned long long>(last_align_at_a));
  bench.run(2000);

  // Other words that start no unit, each followed by a relock, and an idle
  // word with junk after byte 0, which is skipped
  std::vector<Word> bad_words;
  Word bad = aln::make_align_word();
  bad[9] ^= 0x10;
  bad_words.push_back(bad);
  bad = Word{};
  bad[0] = 0x11;
  bad[1] = 3;
  bad_words.push_back(bad);
  bad[1] = 17;
  bad_words.push_back(bad);
  bad = control_word(0x26, 0);
  bad_words.push_back(bad);
  bad = lm_word(0, false, 9, 3, 0, 1, 0);
  bad[0] = 0x20;
  bad_words.push_back(bad);
  for (const Word& word : bad_words) {
    framing = bench.a->lrx_event(kRxFramingError);
    inject_to_a(bench, word);
    bench.run(400);
    expect(bench, bench.a->lrx_event(kRxFramingError) == framing + 1, "a framing error for " + hex_word(word));
  }
  Word junk_idle{};
  junk_idle[5] = 0x77;
  framing = bench.a->lrx_event(kRxFramingError);
  inject_to_a(bench, junk_idle);
  bench.run(400);
  expect(bench, bench.a->lrx_event(kRxFramingError) == framing, "an idle word with junk to be skipped");

  // A word dropped from a cell
  uint64_t errors = bench.a->lrx_event(kRxCrc32Error) + bench.a->lrx_event(kRxFramingError);
  bool done = false;
  bench.far_to_a.filter = [&done](const Word& first, int length) {
    UnitFault fault;
    if (!done && unit_is_cell(first) && length == 16) {
      fault.fault = Fault::kDrop;
      fault.word = 5;
      done = true;
    }
    return fault;
  };
  bench.run(2000);
  bench.far_to_a.filter = nullptr;
  expect(bench, done, "a cell to lose a word");
  expect(bench, bench.a->lrx_event(kRxCrc32Error) + bench.a->lrx_event(kRxFramingError) > errors,
         "the shortened cell to be dropped");

  // Alignment lost while every other word still arrives: the link fails,
  // rescues and both ends come up fresh
  uint64_t fresh_words = bench.a->fresh_training_words;
  uint64_t endpoint_failures = bench.endpoint->counters().failures;
  bench.far_to_a.filter = drop_types({aln::kUnitAlign});
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrAlignmentLost) > 0; }, 1200, "alignment loss");
  uint64_t silent = bench.cycle - last_align_at_a;
  printf("alignment lost %llu cycles after the last alignment word\n", static_cast<unsigned long long>(silent));
  int loss = config.timers.align_loss;
  expect(bench, silent + 2 >= static_cast<uint64_t>(loss) && silent <= static_cast<uint64_t>(loss) + 16,
         "alignment loss " + std::to_string(loss) + " cycles after the last alignment word, seen after " +
             std::to_string(silent));
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 1, "the link to fail");
  bench.far_to_a.filter = nullptr;
  bench.run_until([&]() { return bench.a->state() == kDown; }, 500, "A to reach DOWN");
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the failure");
  expect(bench, bench.a->fresh_training_words > fresh_words, "A to come up fresh");
  expect(bench, bench.endpoint->counters().failures > endpoint_failures, "the endpoint to fail too");
  bench.run(3000);
  bench.drain(20000);
  return finish(bench);
}

// One direction goes dark. The end that stops receiving fails DARK_LIMIT
// cycles after its last word, long before ALIGN_LOSS, and its fresh training
// words in FAILED fail the other end one trip later.

Result dark_direction(const std::string& seed, bool far_is_rtl) {
  constexpr uint64_t kDarkLimit = 64;
  constexpr uint64_t kSlack = 16;
  BenchConfig config = base_config("dark", seed, far_is_rtl);
  Bench bench(config);
  follow_xoff(bench);
  const uint64_t latency = static_cast<uint64_t>(config.latency);
  uint64_t last_word_at_a = 0;
  bench.on_rx = [&](int end, uint64_t cycle, const Word&) {
    if (end == 0) last_word_at_a = cycle;
  };
  auto far_failures = [&]() -> uint64_t {
    return far_is_rtl ? bench.b->lmgr_event(kMgrLinkFailed) : bench.endpoint->counters().failures;
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(3000);

  // Dark toward A
  uint64_t a_failures = bench.a->lmgr_event(kMgrLinkFailed);
  uint64_t far_before = far_failures();
  bench.far_to_a.blackout = true;
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > a_failures; }, 400, "A to fail on the dark link");
  uint64_t a_failed_at = bench.cycle;
  uint64_t silent = a_failed_at - last_word_at_a;
  printf("A failed %llu cycles after its last word\n", static_cast<unsigned long long>(silent));
  expect(bench, silent + 2 >= kDarkLimit && silent <= kDarkLimit + kSlack,
         "A to fail " + std::to_string(kDarkLimit) + " cycles after its last word, seen after " + std::to_string(silent));
  expect(bench, (bench.a->failure_detail & 0xf) == 1 && ((bench.a->failure_detail >> 4) & 0xf) == kUp,
         "the failure detail to give alignment loss in UP");
  bench.run_until([&]() { return far_failures() > far_before; }, 200, "the far end to fail on A's training words");
  uint64_t gap = bench.cycle - a_failed_at;
  printf("far end failed %llu cycles after A\n", static_cast<unsigned long long>(gap));
  expect(bench, gap <= latency + 21 + kSlack,
         "the far end to fail within " + std::to_string(latency + 21 + kSlack) + " cycles of A, seen after " +
             std::to_string(gap));
  bench.far_to_a.blackout = false;
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the dark link");
  bench.run(3000);

  // Dark toward the far end
  a_failures = bench.a->lmgr_event(kMgrLinkFailed);
  far_before = far_failures();
  uint64_t dark_at = bench.cycle;
  bench.a_to_far.blackout = true;
  bench.run_until([&]() { return far_failures() > far_before; }, 400, "the far end to fail on the dark link");
  uint64_t far_failed_at = bench.cycle;
  expect(bench, far_failed_at - dark_at <= latency + kDarkLimit + kSlack,
         "the far end to fail within " + std::to_string(latency + kDarkLimit + kSlack) +
             " cycles of the dark start, seen after " + std::to_string(far_failed_at - dark_at));
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > a_failures; }, 200,
                  "A to fail on the far end's training words");
  gap = bench.cycle - far_failed_at;
  printf("A failed %llu cycles after the far end\n", static_cast<unsigned long long>(gap));
  expect(bench, gap <= latency + 21 + kSlack,
         "A to fail within " + std::to_string(latency + 21 + kSlack) + " cycles of the far end, seen after " +
             std::to_string(gap));
  expect(bench, bench.a->lmgr_event(kMgrAlignmentLost) == 1, "A to count one alignment loss, on the first darkness");
  bench.a_to_far.blackout = false;
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the second dark link");
  bench.run(2000);
  bench.drain(20000);
  return finish(bench);
}

Result dark_both(const std::string& seed) {
  Result result = dark_direction(seed, false);
  if (!result.pass) return result;
  return dark_direction(seed + "/rtl", true);
}

// Receive overrun: the far end ignores XOFF while A holds its cells

Result overrun(const std::string& seed) {
  BenchConfig config = base_config("overrun", seed, false);
  config.latency = 20;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.mix.small_only = true;
  bench.a->on_unit = nullptr;
  int xoff_words = 0;
  int xon_words = 0;
  bench.a->on_unit = [&](const TxUnit& unit) {
    if (unit.type == aln::kUnitFlow) (unit.first[1] & 1 ? xoff_words : xon_words)++;
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(1000);
  bench.a_to_far.filter = drop_types({aln::kUnitFlow});
  bench.a_pop.hold = true;
  bench.run(1500);
  expect(bench, bench.a->lrx_event(kRxOverrun) > 0, "overruns while A holds its cells");
  expect(bench, xoff_words > 0, "A to send XOFF");
  int xon_before = xon_words;
  bench.a_pop.hold = false;
  bench.run(1500);
  expect(bench, xon_words > xon_before, "A to send XON again");
  bench.a_to_far.filter = nullptr;
  bench.run(1000);
  bench.drain(20000);

  // With the four slots and the 256-word FIFO full a malformed or null cell in
  // sequence is still taken, because it needs no room, and the good cell
  // behind it overruns
  bench.far_source.generate = false;
  bench.a_source.generate = false;
  bench.a_pop.hold = true;
  bench.a_to_far.filter = drop_types({aln::kUnitFlow});
  CellMix good;
  good.small_only = true;
  CellMix malformed;
  malformed.data = 0.0;
  malformed.credit = 0.0;
  malformed.voq_state = 0.0;
  malformed.malformed = 1.0;
  CellMix null_only = malformed;
  null_only.malformed = 0.0;
  null_only.null_cell = 1.0;
  int nrs = bench.a->next_rcv_seq();
  uint64_t malformed_count = bench.a->lrx_event(kRxMalformed);
  uint64_t null_count = bench.a->lrx_event(kRxNullCell);
  uint64_t overruns = bench.a->lrx_event(kRxOverrun);
  queue_cells(bench, bench.far_source, 4 + 64, good);
  queue_cells(bench, bench.far_source, 1, malformed);
  queue_cells(bench, bench.far_source, 1, null_only);
  queue_cells(bench, bench.far_source, 1, good);
  bench.run(1200);
  expect(bench, bench.a->lrx_event(kRxMalformed) == malformed_count + 1, "the malformed cell taken with full buffers");
  expect(bench, bench.a->lrx_event(kRxNullCell) == null_count + 1, "the null cell taken with full buffers");
  expect(bench, bench.a->next_rcv_seq() == ((nrs + 4 + 64 + 2) & kSeqMask),
         "NEXT_RCV_SEQ past the four held cells, the 64 in the FIFO and both dropped ones");
  expect(bench, bench.a->lrx_event(kRxOverrun) > overruns, "the good cell behind them to overrun");
  bench.a_pop.hold = false;
  bench.a_to_far.filter = nullptr;
  bench.drain(20000);
  return finish(bench);
}

// Short cells at the full link rate while A's head is held. The receive FIFO
// covers the XOFF round trip up to the largest fabric latency of the
// specification, so a far end that honours XOFF never overruns it.

// Words of cells A has accepted and not yet passed up, beyond the four held
// ones, followed from NEXT_RCV_SEQ and the cells delivered
struct WaitingWords {
  std::deque<int> lengths;
  int last_nrs = 0;
  size_t accepted = 0;
  uint64_t delivered = 0;
  int peak = 0;
  void start(Bench& bench) {
    const std::vector<SentCell>& cells = bench.far_sent.life_cells();
    lengths.clear();
    last_nrs = bench.a->next_rcv_seq();
    accepted = cells.size() - static_cast<size_t>(seq_diff(static_cast<int>(cells.size()), last_nrs));
    long first = bench.far_sent.acked_limit();
    for (size_t index = first < 0 ? accepted : static_cast<size_t>(first); index < accepted; ++index) {
      if (!cells[index].skip) lengths.push_back(cells[index].image.len_words);
    }
    delivered = bench.far_sent.delivered();
  }
  void update(Bench& bench) {
    int nrs = bench.a->next_rcv_seq();
    const std::vector<SentCell>& cells = bench.far_sent.life_cells();
    for (int step = seq_diff(nrs, last_nrs); step > 0; --step, ++accepted) {
      if (accepted < cells.size() && !cells[accepted].skip) lengths.push_back(cells[accepted].image.len_words);
    }
    last_nrs = nrs;
    for (; delivered < bench.far_sent.delivered(); ++delivered) {
      if (!lengths.empty()) lengths.pop_front();
    }
    int words = 0;
    for (size_t index = 4; index < lengths.size(); ++index) words += lengths[index];
    peak = std::max(peak, words);
  }
};

Result xoff_round_trip(const std::string& seed, int fabric_latency, bool far_is_rtl) {
  BenchConfig config = base_config("xoff_round_trip", seed, far_is_rtl);
  config.latency = fabric_latency / 2;
  Bench bench(config);
  // A fabric element may start a cell up to 16 cycles after our XOFF word
  // reached it, which a later arrival of every word from A stands for
  bench.a_to_far.latency = config.latency + 16;
  follow_xoff(bench);
  bench.far_source.mix = CellMix{};
  bench.far_source.mix.small_only = true;
  bench.a_source.mix = CellMix{};
  bench.a_source.mix.full_only = true;
  int xoff_words = 0;
  bench.a->on_unit = [&](const TxUnit& unit) {
    if (unit.type == aln::kUnitFlow && (unit.first[1] & 1)) ++xoff_words;
  };
  if (!bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up")) return finish(bench);
  bench.run(500);

  WaitingWords waiting;
  waiting.start(bench);
  auto run = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !bench.failed(); ++i) {
      bench.step();
      waiting.update(bench);
    }
  };
  auto counts = [&]() {
    uint64_t far_naks = far_is_rtl ? bench.b->lrx_event(kRxNakSent) : bench.endpoint->counters().naks_sent;
    return bench.a->lrx_event(kRxOverrun) + bench.a->lrx_event(kRxNakSent) + far_naks;
  };

  // Long holds of A's head, short cells from the far end
  for (int round = 0; round < 4; ++round) {
    bench.a_pop.hold = true;
    run(3000);
    bench.a_pop.hold = false;
    run(1500);
  }
  int short_peak = waiting.peak;

  // A merge slower than the arrivals: the FIFO swings between XON and XOFF
  bench.a_pop.rate = 0.05;
  run(8000);
  bench.a_pop.rate = 1.0;

  // Full cells from the far end, so the unit in progress there is long. A
  // full ring of them already waits about 1,100 cycles at the link rate, so
  // these holds are shorter to stay clear of the cell age limit.
  bench.far_source.mix.small_only = false;
  bench.far_source.mix.full_only = true;
  for (int round = 0; round < 2; ++round) {
    bench.a_pop.hold = true;
    run(2000);
    bench.a_pop.hold = false;
    run(1500);
  }

  // At F = 100 the FIFO also covers one lost XOFF word, which the repeat
  // under XOFF replaces
  int dropped_xoff = 0;
  if (fabric_latency <= 100) {
    bench.far_source.mix.full_only = false;
    bench.far_source.mix.small_only = true;
    for (int round = 0; round < 3; ++round) {
      bool armed = true;
      bench.a_to_far.filter = [&armed, &dropped_xoff](const Word& first, int) {
        UnitFault fault;
        if (armed && first[0] == aln::kUnitFlow && (first[1] & 1)) {
          fault.fault = Fault::kDropUnit;
          armed = false;
          ++dropped_xoff;
        }
        return fault;
      };
      bench.a_pop.hold = true;
      run(3000);
      bench.a_to_far.filter = nullptr;
      bench.a_pop.hold = false;
      run(1500);
    }
  }

  printf("F = %d: %d XOFF words, %d of them dropped, waiting words peak %d with short cells, %d overall, of 256\n",
         fabric_latency, xoff_words, dropped_xoff, short_peak, waiting.peak);
  expect(bench, xoff_words >= 8, "XOFF at every hold, seen " + std::to_string(xoff_words));
  expect(bench, bench.a->lrx_event(kRxOverrun) == 0,
         "no overrun, counted " + std::to_string(bench.a->lrx_event(kRxOverrun)));
  expect(bench, counts() == 0, "no Nak in either direction");
  expect(bench, bench.a->lmgr_event(kMgrRetrain) == 0 && bench.a->lmgr_event(kMgrLinkFailed) == 0,
         "no retrain and no failure");
  if (!bench.drain(30000)) return finish(bench);

  // The link goes dark in the middle of a cell while the FIFO is in use. The
  // cell still arriving is taken back when A restarts, and every accepted
  // cell still leaves once the head is released.
  bench.a_pop.hold = true;
  bench.far_source.generate = true;
  bench.a_source.generate = true;
  run(400);
  bench.far_to_a.blackout = true;
  run(50);
  bench.a_pop.hold = false;
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > 0; }, 2000, "A to fail on the dark link");
  bench.far_to_a.blackout = false;
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the dark link");
  bench.run(2000);
  bench.drain(30000);
  return finish(bench);
}

Result xoff_round_trip_both(const std::string& seed, int fabric_latency) {
  Result result = xoff_round_trip(seed, fabric_latency, false);
  if (!result.pass) return result;
  return xoff_round_trip(seed + "/rtl", fabric_latency, true);
}

// Double-bit ECC errors in each word of a leaving cell

Result ring_ecc(const std::string& seed) {
  BenchConfig config = base_config("ecc", seed, false);
  config.latency = 8;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  CellMix small;
  small.small_only = true;
  UnitLog log;
  log.attach(*bench.a);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 2, full);
  bench.drain(5000);
  bench.far_to_a.filter = drop_types({aln::kUnitFlow});
  bench.run(2 * config.latency + 20);

  // Holds a cell in the ring under XOFF and flips bits of one of its words.
  // Rescued cells written again go out first, because a ring with a full
  // cell or more unsent shows full and takes no further write. For the same
  // reason the short cell queued behind is written only once the full one
  // starts to leave.
  auto hold_and_flip = [&](int word, int bits, bool skip) {
    bench.run_until([&]() { return bench.a_source.rescued.empty() && bench.a_source.queued.empty(); }, 2000,
                    "the rescued cells written again");
    bench.run(40);
    inject_to_a(bench, flow_word(true));
    bench.run_until([&]() { return bench.a->xoff(); }, 40, "XOFF");
    size_t before = bench.a_sent.life_cells().size();
    queue_cells(bench, bench.a_source, 1, full);
    queue_cells(bench, bench.a_source, 1, small);
    bench.run_until([&]() { return bench.a_sent.life_cells().size() == before + 1; }, 50, "the full cell written");
    bench.run(6);
    expect(bench, bench.a->xoff(), "XOFF to hold the cell in the ring");
    expect(bench, bench.a_sent.life_cells().size() == before + 1, "the short cell held back while the ring is full");
    int seq = static_cast<int>(before & kSeqMask);
    uint8_t mask[17] = {};
    int low = word == 0 ? 40 : 0;
    int first = bench.rng.range(low, 95);
    int second = first;
    while (second == first) second = bench.rng.range(low, 95);
    mask[first / 8] ^= static_cast<uint8_t>(1u << (first % 8));
    if (bits == 2) mask[second / 8] ^= static_cast<uint8_t>(1u << (second % 8));
    bench.a->ring_flip(seq % kRingSlots, word, mask);
    if (skip) bench.a_sent.mark_skip(static_cast<int>(bench.a_sent.life()), seq);
    return seq;
  };

  for (int word = 0; word < 16 && !bench.failed(); ++word) {
    uint64_t uncorrectable = bench.a->ltx_event(kTxEccUncorrectable);
    uint64_t naks = bench.a->ltx_event(kTxNakReceived);
    uint64_t delivered = bench.a_sent.delivered();
    log.units.clear();
    int seq = hold_and_flip(word, 2, true);
    inject_to_a(bench, flow_word(false));
    bench.run_until([&]() { return bench.a_sent.delivered() == delivered + 1; }, 800,
                    "the cell after the damaged one, word " + std::to_string(word));
    bool stomped = false;
    bool null_cell = false;
    for (const TxUnit& unit : log.units) {
      if (unit.seq != seq || !unit_is_cell(unit.first)) continue;
      if (unit.type == aln::kUnitData && unit.stomped) stomped = true;
      if (unit.type == aln::kUnitNull && unit.crc_good && unit.length == 16) null_cell = true;
    }
    std::string where = " (word " + std::to_string(word) + ")";
    expect(bench, stomped, "the damaged cell to leave with its CRC-32 inverted" + where);
    expect(bench, null_cell, "a null cell of 16 words in its place on the replay" + where);
    expect(bench, bench.a->ltx_event(kTxEccUncorrectable) > uncorrectable, "an uncorrectable error counted" + where);
    expect(bench, bench.a->ltx_event(kTxNakReceived) > naks, "a Nak for the inverted CRC" + where);
    uint32_t detail = bench.a->ring_ecc_detail;
    expect(bench, static_cast<int>((detail >> 16) & 0xfff) == seq % kRingSlots && static_cast<int>((detail >> 12) & 0xf) == word &&
                      (detail & 0x1ff) != 0,
           "the ECC detail to name the slot and word with a syndrome" + where);
  }

  // A single-bit error is corrected
  uint64_t corrected = bench.a->ltx_event(kTxEccCorrected);
  uint64_t delivered = bench.a_sent.delivered();
  hold_and_flip(7, 1, false);
  inject_to_a(bench, flow_word(false));
  bench.run_until([&]() { return bench.a_sent.delivered() == delivered + 2; }, 800, "both cells after a corrected error");
  expect(bench, bench.a->ltx_event(kTxEccCorrected) > corrected, "a corrected error counted");

  // A null cell that replaced a damaged one is dropped at rescue without
  // being counted as an ECC drop
  uint64_t rescue_drops = bench.a->lmgr_event(kMgrRescueEccDrop);
  delivered = bench.a_sent.delivered();
  int null_seq = hold_and_flip(11, 2, true);
  bench.far_to_a.filter = drop_types({aln::kUnitFlow, aln::kUnitAck, aln::kUnitNak});
  log.units.clear();
  inject_to_a(bench, flow_word(false));
  bench.run_until([&]() { return log.count(aln::kUnitData, null_seq) > 0; }, 400, "the damaged cell to leave");
  bench.far_to_a.blackout = true;
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > 0; }, 1200, "failure by alignment loss");
  bench.far_to_a.filter = drop_types({aln::kUnitFlow});
  bench.far_to_a.blackout = false;
  bench.run_until([&]() { return bench.a->state() == kDown; }, 500, "A to reach DOWN");
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the failure");
  expect(bench, bench.a->lmgr_event(kMgrRescueEccDrop) == rescue_drops, "no ECC drop for a null cell at rescue");
  bench.run_until([&]() { return bench.a_sent.delivered() == delivered + 1; }, 2000, "the cell after the null cell");

  // A damaged cell found at rescue is dropped
  int damaged_seq = hold_and_flip(3, 2, true);
  bench.far_to_a.blackout = true;
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > 1; }, 1200, "failure by alignment loss");
  bench.far_to_a.filter = nullptr;
  bench.far_to_a.blackout = false;
  bench.run_until([&]() { return bench.a->state() == kDown; }, 500, "A to reach DOWN");
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the failure");
  expect(bench, bench.a->lmgr_event(kMgrRescueEccDrop) == rescue_drops + 1, "the damaged cell dropped at rescue");
  expect(bench, static_cast<int>((bench.a->rescue_ecc_detail >> 16) & 0xfff) == damaged_seq % kRingSlots &&
                    ((bench.a->rescue_ecc_detail >> 12) & 0xf) == 3,
         "the rescue ECC detail to name the slot and word 3");
  expect(bench, (bench.a->failure_detail & 0xf) == 1 && ((bench.a->failure_detail >> 4) & 0xf) == kUp,
         "the failure detail to give alignment loss in UP");
  bench.drain(10000);
  return finish(bench);
}

// One end reset in mid-traffic

Result one_end_reset(const std::string& seed) {
  BenchConfig config = base_config("reset", seed, true);
  Bench bench(config);
  follow_xoff(bench);
  bench.a_pop.rate = 0.9;
  bench.far_pop.rate = 0.9;
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(3000);
  for (int round = 0; round < 2 && !bench.failed(); ++round) {
    RtlEnd& reset_end = round == 0 ? *bench.a : *bench.b;
    RtlEnd& other = round == 0 ? *bench.b : *bench.a;
    uint64_t failures = other.lmgr_event(kMgrLinkFailed);
    uint64_t fresh = other.fresh_training_words;
    uint64_t rescued = other.lmgr_event(kMgrRescuedCell);
    bool& reset = round == 0 ? bench.reset_a : bench.reset_b;
    reset = true;
    bench.run(10);
    reset = false;
    bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after resetting " + reset_end.name());
    expect(bench, other.lmgr_event(kMgrLinkFailed) == failures + 1, other.name() + " to fail once");
    expect(bench, other.fresh_training_words > fresh, other.name() + " to come up fresh");
    printf("after resetting %s: %s rescued %llu cells\n", reset_end.name().c_str(), other.name().c_str(),
           static_cast<unsigned long long>(other.lmgr_event(kMgrRescuedCell) - rescued));
    bench.run(3000);
  }
  bench.drain(20000);
  return finish(bench);
}

// A retrain started by one end and joined by the other, then a retrain
// that the other end never answers

Result retrain_join(const std::string& seed) {
  BenchConfig config = base_config("retrain_join", seed, true);
  Bench bench(config);
  follow_xoff(bench);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(2000);
  uint64_t fresh_a = bench.a->fresh_training_words;
  uint64_t fresh_b = bench.b->fresh_training_words;
  uint64_t retrains_b = bench.b->lmgr_event(kMgrRetrain);

  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 5000, "A to retrain on REPLAY_NUM rollover");
  bench.far_to_a.filter = nullptr;
  bench.run_until([&]() { return bench.b->state() == kRetrain; }, 500, "B to join the retrain");
  bench.run_until([&]() { return bench.both_up(); }, 9000, "both ends back in UP");
  expect(bench, bench.b->lmgr_event(kMgrRetrain) == retrains_b + 1, "B to count the retrain it joined");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0 && bench.b->lmgr_event(kMgrLinkFailed) == 0,
         "no failure in a joined retrain");
  expect(bench, bench.a->fresh_training_words == fresh_a && bench.b->fresh_training_words == fresh_b,
         "no fresh training words in a retrain");
  expect(bench, bench.a_sent.life() == 0 && bench.far_sent.life() == 0, "the sequence state kept");
  bench.run(2000);

  // B's training words never reach A: both ends fail and come up fresh
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 5000, "A to retrain again");
  uint64_t retrain_start = bench.cycle;
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak, aln::kUnitLinkMgmt});
  int timeout = config.timers.handshake_timeout;
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > 0; }, static_cast<uint64_t>(timeout) + 2000,
                  "A to give up the retrain");
  uint64_t took = bench.cycle - retrain_start;
  printf("one-sided retrain failed after %llu cycles\n", static_cast<unsigned long long>(took));
  expect(bench, took + 4 >= static_cast<uint64_t>(timeout) && took <= static_cast<uint64_t>(timeout) + 40,
         "the retrain to fail after HANDSHAKE_TIMEOUT, took " + std::to_string(took));
  bench.far_to_a.filter = nullptr;
  bench.run_until([&]() { return bench.both_up(); }, 9000, "both ends up after the failed retrain");
  expect(bench, bench.b->lmgr_event(kMgrLinkFailed) >= 1, "B to fail as well");
  expect(bench, bench.a->fresh_training_words > fresh_a && bench.b->fresh_training_words > fresh_b,
         "both ends to come up fresh");
  bench.run(2000);
  bench.drain(20000);
  return finish(bench);
}

// Alignment words exactly every ALIGN_INTERVAL words, loaded and idle

Result align_interval(const std::string& seed) {
  BenchConfig config = base_config("align", seed, true);
  Bench bench(config);
  follow_xoff(bench);
  bench.a_pop.rate = 0.9;
  bench.far_pop.rate = 0.9;
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(8000);
  bench.drain(5000);
  bench.run(3000);
  printf("alignment words late: A %llu of %llu, B %llu of %llu\n", static_cast<unsigned long long>(bench.a->align_late),
         static_cast<unsigned long long>(bench.a->align_words), static_cast<unsigned long long>(bench.b->align_late),
         static_cast<unsigned long long>(bench.b->align_words));
  std::string late;
  if (bench.a->align_late + bench.b->align_late > 0) {
    late = "alignment word not sent at " + std::to_string(bench.a->align_late + bench.b->align_late) +
           " boundaries where one was due";
  }
  return finish(bench, late);
}

// A link that fails while a cell is leaving still finishes the cell

Result fail_mid_cell(const std::string& seed) {
  BenchConfig config = base_config("fail_mid_cell", seed, true);
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.mix.full_only = true;
  bench.far_source.mix.full_only = true;
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  for (int round = 0; round < 4 && !bench.failed(); ++round) {
    bench.run(1500);
    uint64_t failures = bench.b->lmgr_event(kMgrLinkFailed);
    bench.reset_a = true;
    bench.run(10);
    bench.reset_a = false;
    bench.run_until([&]() { return bench.b->lmgr_event(kMgrLinkFailed) > failures; }, 2000, "B to fail");
    bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the reset");
  }
  printf("cells cut short when B failed: %llu\n", static_cast<unsigned long long>(bench.b->cells_cut));
  bench.drain(20000);
  std::string cut;
  if (bench.b->cells_cut > 0) cut = std::to_string(bench.b->cells_cut) + " cells cut short when the link failed";
  return finish(bench, cut);
}

// LINK_ENABLE cleared in mid-traffic: the link fails, rescues and stays
// DOWN until the bit is set again

Result link_enable(const std::string& seed) {
  BenchConfig config = base_config("enable", seed, false);
  Bench bench(config);
  follow_xoff(bench);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(2000);
  uint64_t endpoint_failures = bench.endpoint->counters().failures;
  bench.a->set_link_enable(false);
  bench.run_until([&]() { return bench.a->state() == kDown; }, 400, "A to reach DOWN");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 1, "the link to fail when LINK_ENABLE is cleared");
  // The training words of FAILED still in the transmit pipeline leave first
  bench.run(16);
  uint64_t words = bench.a->words_sent;
  uint64_t units = bench.a->units_sent;
  bench.run(3000);
  expect(bench, bench.a->state() == kDown, "A to stay DOWN while LINK_ENABLE is clear");
  expect(bench, bench.a->words_sent > words + 2000 && bench.a->units_sent == units, "only idle words in DOWN");
  expect(bench, bench.endpoint->counters().failures > endpoint_failures, "the endpoint to lose the link");
  bench.a->set_link_enable(true);
  bench.run_until([&]() { return bench.both_up(); }, 6000, "bring-up after LINK_ENABLE is set again");
  bench.run(2000);
  bench.drain(20000);
  return finish(bench);
}

// A failure just after a replay was asked for. FAILED sends no alignment
// word, neither the one owed to the replay nor one already queued, because a
// far end that has restarted would take it as the start of its handshake.

enum class ReplayFailCause { kLinkEnable, kDark };

struct ReplayFailTrial {
  bool owed = false;  // the replay's alignment word had not left when the link left UP
  long after_replay = 0;
};

Result replay_then_fail(const std::string& seed, ReplayFailCause cause, int offset, ReplayFailTrial& trial) {
  constexpr uint64_t kDarkLimit = 64;
  BenchConfig config = base_config("replay_fail", seed, false);
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.mix.full_only = true;
  bench.far_source.mix.full_only = true;

  // Alignment words of A with the state they left in, replays and the exit from UP
  std::vector<std::pair<uint64_t, int>> aligns;
  std::vector<uint64_t> replays;
  uint64_t replay_count = 0;
  uint64_t left_up = 0;
  bool armed = false;
  bench.a->on_unit = [&](const TxUnit& unit) {
    if (unit.type == aln::kUnitAlign) aligns.emplace_back(unit.cycle, unit.state);
  };
  bench.after_step = [&]() {
    if (bench.a->ltx_event(kTxReplayStarted) != replay_count) {
      replay_count = bench.a->ltx_event(kTxReplayStarted);
      replays.push_back(bench.cycle);
    }
    if (armed && left_up == 0 && !bench.a->up()) left_up = bench.cycle;
  };

  if (!bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up")) return finish(bench);
  bench.run(500);

  // Acks and Naks toward A are dropped, so its cells stay unacknowledged
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  bench.run(60);
  armed = true;
  size_t seen = replays.size();
  if (cause == ReplayFailCause::kLinkEnable) {
    // A Nak without progress reaches A two words into a cell, and
    // LINK_ENABLE is cleared offset cycles after the replay starts
    bench.run_until([&]() { return bench.a->cell_words_sent() == 2; }, 200, "a cell in progress");
    inject_to_a(bench, nak_word(bench.a->acked_seq()));
    bench.run_until([&]() { return replays.size() > seen; }, 100, "the replay for the Nak");
    bench.run(static_cast<uint64_t>(offset));
    bench.a->set_link_enable(false);
  } else {
    // A Nak starts REPLAY_TIMER again, and the link goes dark toward A so
    // that A fails around the next expiry, offset cycles from it
    inject_to_a(bench, nak_word(bench.a->acked_seq()));
    bench.run_until([&]() { return replays.size() > seen; }, 100, "the replay for the Nak");
    uint64_t expiry = replays.back() + static_cast<uint64_t>(config.timers.replay_timeout) + 1;
    uint64_t dark_at = expiry + static_cast<uint64_t>(offset) - static_cast<uint64_t>(config.latency) - kDarkLimit;
    if (dark_at > bench.cycle) bench.run(dark_at - bench.cycle);
    bench.far_to_a.blackout = true;
  }
  bench.run_until([&]() { return bench.a->state() == kDown; }, 600, "A to fail and reach DOWN");
  bench.run(20);
  bench.far_to_a.blackout = false;
  bench.far_to_a.filter = nullptr;
  bench.a->set_link_enable(true);
  if (bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the failure")) bench.drain(20000);

  // Alignment words between the replay and the exit from UP show that the
  // replay's own word had left
  for (auto it = replays.rbegin(); it != replays.rend(); ++it) {
    if (*it >= left_up) continue;
    trial.owed = true;
    trial.after_replay = static_cast<long>(left_up - *it);
    for (const auto& align : aligns) {
      if (align.first >= *it && align.first < left_up) trial.owed = false;
    }
    break;
  }
  for (const auto& align : aligns) {
    if (align.second == kFailed || align.second == kDown) {
      bench.fail("alignment word sent in " + std::string(state_name(align.second)) + " at cycle " +
                 std::to_string(align.first) + ", " + std::to_string(static_cast<long>(align.first - left_up)) +
                 " cycles after the link left UP");
    }
  }
  if (!bench.failed()) return Result{};
  return finish(bench);
}

Result fail_before_replay_align(const std::string& seed) {
  // Trials whose failure found the replay's alignment word still owed
  constexpr int kMinOwed = 4;
  struct Sweep {
    ReplayFailCause cause;
    const char* name;
    int first;
    int last;
  };
  const Sweep sweeps[] = {{ReplayFailCause::kLinkEnable, "LINK_ENABLE", 0, 19},
                          {ReplayFailCause::kDark, "dark", -4, 19}};
  std::string short_of;
  for (const Sweep& sweep : sweeps) {
    int owed = 0;
    for (int offset = sweep.first; offset <= sweep.last; ++offset) {
      ReplayFailTrial trial;
      std::string trial_seed = seed + "/" + sweep.name + "/" + std::to_string(offset);
      Result result = replay_then_fail(trial_seed, sweep.cause, offset, trial);
      printf("%s %+d: left UP %ld cycles after the replay, alignment word %s\n", sweep.name, offset,
             trial.after_replay, trial.owed ? "owed" : "sent");
      if (!result.pass) {
        result.reason = std::string(sweep.name) + " at offset " + std::to_string(offset) + ": " + result.reason;
        return result;
      }
      if (trial.owed) ++owed;
    }
    printf("%s: %d failures with the replay's alignment word owed\n", sweep.name, owed);
    if (owed < kMinOwed && short_of.empty()) {
      short_of = std::string(sweep.name) + ": only " + std::to_string(owed) +
                 " failures found the replay's alignment word owed";
    }
  }
  Result result;
  if (!short_of.empty()) {
    result.pass = false;
    result.reason = short_of;
  }
  return result;
}

// Training words that reach an end in UP

Result training_words(const std::string& seed) {
  BenchConfig config = base_config("training", seed, false);
  Bench bench(config);
  follow_xoff(bench);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(1000);

  // LmStatus is ignored, and so is an LmConfirm in UP
  inject_to_a(bench, lm_word(3, false, 9, 3, 0, 7, 0));
  inject_to_a(bench, lm_word(2, false, 9, 3, 0, 7, 9));
  bench.run(500);
  expect(bench, bench.a->state() == kUp && bench.a->lmgr_event(kMgrLinkFailed) == 0 &&
                    bench.a->lmgr_event(kMgrRetrain) == 0,
         "LmStatus and a stray LmConfirm to be ignored in UP");

  // An LmTrain without fresh and with a NEXT_RCV_SEQ in our range starts a
  // retrain that A joins. The endpoint then joins it as well.
  int in_range = (bench.a->acked_seq() + 1) & kSeqMask;
  inject_to_a(bench, lm_word(0, false, 9, 3, in_range, 200, 0));
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 60, "A to join a retrain");
  bench.run_until([&]() { return bench.both_up(); }, 9000, "UP after the joined retrain");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "no failure in the joined retrain");
  bench.run(1000);

  // NEXT_RCV_SEQ outside our range fails the link
  int outside = (bench.a->next_transmit_seq() + 100) & kSeqMask;
  inject_to_a(bench, lm_word(0, false, 9, 3, outside, 201, 0));
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) == 1; }, 60,
                  "failure on a training word outside our range");
  bench.run_until([&]() { return bench.a->state() == kDown; }, 500, "A to reach DOWN");
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the failure");
  bench.run(1000);

  // A fresh training word in UP fails the link
  inject_to_a(bench, lm_word(0, true, 9, 3, 0, 202, 0));
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) == 2; }, 60, "failure on a fresh training word");
  bench.run_until([&]() { return bench.a->state() == kDown; }, 500, "A to reach DOWN");
  bench.run_until([&]() { return bench.both_up(); }, 8000, "bring-up after the failure");
  bench.run(1000);
  bench.drain(20000);
  return finish(bench);
}


// A long XOFF with cells unacknowledged and a replay pending. REPLAY_TIMER
// holds under XOFF, so nothing is replayed or retrained, and the replay goes
// out after XON. Only the age limit of the oldest cell (8 x REPLAY_TIMEOUT
// from its write, XOFF included) ends the wait, by failing the link.

Result xoff_hold(const std::string& seed) {
  BenchConfig config = base_config("xoff_hold", seed, false);
  config.latency = 20;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  UnitLog log;
  log.attach(*bench.a);
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, full);
  bench.drain(5000);
  const uint64_t timeout = static_cast<uint64_t>(config.timers.replay_timeout);
  constexpr uint64_t kSlack = 40;
  // Issue runs up to a FIFO and two stages ahead of the wire, so a cell
  // started just before XOFF can show its first word a few cycles after it
  constexpr uint64_t kIssueAhead = 8;

  // Ten cells out, no Ack or Nak comes back, then XOFF
  auto send_ten_and_hold = [&](uint64_t& first_sent) {
    bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
    log.units.clear();
    int first = (bench.a->acked_seq() + 1) & kSeqMask;
    int last = (first + 9) & kSeqMask;
    queue_cells(bench, bench.a_source, 10, full);
    bench.run_until([&]() { return log.count(aln::kUnitData, first) > 0; }, 200, "the first cell sent");
    first_sent = log.units.empty() ? bench.cycle : log.units.back().cycle;
    bench.run_until([&]() { return log.count(aln::kUnitData, last) > 0; }, 600, "ten cells sent");
    bench.endpoint->hold_receive(true);
    bench.run_until([&]() { return bench.a->xoff(); }, 200, "XOFF at A");
    return first;
  };
  uint64_t first_sent = 0;
  int first = send_ten_and_hold(first_sent);
  uint64_t held_after = bench.cycle - first_sent;
  expect(bench, held_after + 2 * kSlack < timeout, "XOFF before the replay timer ran out");

  // Three replay timeouts of XOFF
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);
  uint64_t retrains = bench.a->lmgr_event(kMgrRetrain);
  uint64_t held = bench.cycle;
  log.units.clear();
  bench.run(3 * timeout);
  expect(bench, bench.a->ltx_event(kTxReplayStarted) == replays, "no replay under XOFF");
  expect(bench, bench.a->lmgr_event(kMgrRetrain) == retrains && bench.a->up(), "A to stay UP under XOFF");
  expect(bench, log.first_cell_after(held + kIssueAhead) == nullptr, "no cell under XOFF");

  // XON: the timer goes on from where it stopped
  log.units.clear();
  bench.endpoint->hold_receive(false);
  bench.run_until([&]() { return !bench.a->xoff(); }, 200, "XON at A");
  uint64_t xon = bench.cycle;
  bench.run_until([&]() { return bench.a->ltx_event(kTxReplayStarted) > replays; }, 2 * timeout, "replay after XON");
  uint64_t waited = bench.cycle - xon;
  uint64_t left = timeout - held_after;
  expect(bench, waited + kSlack >= left && waited <= left + kSlack,
         "the replay timer to resume with " + std::to_string(left) + " cycles left, replay came after " +
             std::to_string(waited));

  // A Nak under XOFF asks for a replay that waits for XON
  bench.run(100);
  bench.endpoint->hold_receive(true);
  bench.run_until([&]() { return bench.a->xoff(); }, 200, "XOFF at A again");
  held = bench.cycle;
  log.units.clear();
  bench.run(100);
  inject_to_a(bench, nak_word(bench.a->acked_seq()));
  bench.run(1000);
  // A cell that started just before XOFF is logged when its last word leaves
  const TxUnit* early = log.first_cell_after(held);
  expect(bench, log.first_cell_after(held + kIssueAhead) == nullptr,
         "no cell while the replay waits for XON, one started " +
             std::to_string(early ? early->cycle - held : 0) + " cycles after XOFF");
  expect(bench, bench.a->up() && bench.a->lmgr_event(kMgrRetrain) == retrains, "A still UP with a replay pending");
  log.units.clear();
  bench.far_to_a.filter = nullptr;
  bench.endpoint->hold_receive(false);
  bench.run_until([&]() { return !bench.a->xoff(); }, 200, "XON at A again");
  bench.run_until([&]() { return log.first_cell_after(0) != nullptr; }, 200, "the pending replay after XON");
  const TxUnit* replay = log.first_cell_after(0);
  if (replay) {
    expect(bench, replay->seq == first && replay->after_align,
           "the pending replay to start at ACKD_SEQ + 1 after an alignment word");
  }
  bench.drain(10000);
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0 && bench.a->lmgr_event(kMgrRetrain) == retrains,
         "no failure and no retrain so far");

  // XOFF that outlasts the age limit of the oldest cell fails the link
  send_ten_and_hold(first_sent);
  uint64_t failures = bench.a->lmgr_event(kMgrLinkFailed);
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > failures; }, 9 * timeout,
                  "a failure at the age limit under XOFF");
  uint64_t age = bench.cycle - first_sent;
  expect(bench, age + 64 + kSlack >= 8 * timeout && age <= 8 * timeout + 128 + kSlack,
         "the failure between 8 x REPLAY_TIMEOUT - 64 and + 128 cycles after the write, came after " +
             std::to_string(age));
  expect(bench, bench.a->ltx_event(kTxHoldExpired) == 1, "one hold_expired event");
  expect(bench, bench.a->lmgr_event(kMgrRetrain) == retrains, "no retrain on the way");
  bench.endpoint->hold_receive(false);
  bench.far_to_a.filter = nullptr;
  bench.run_until([&]() { return bench.both_up(); }, 6000, "UP after the failure");
  bench.drain(10000);
  return finish(bench);
}

// Flap damping, written from the specification: each failure adds
// DAMP_PENALTY up to DAMP_CEILING, a shared counter started at reset takes
// ceil(P / 16) off every DAMP_DECAY cycles, and a failure that takes P to
// DAMP_SUPPRESS keeps the link in DOWN until P is below DAMP_REUSE.

struct DampModel {
  DampConfig config;
  uint64_t phase = 0;
  int penalty = 0;
  uint64_t step_done = 0;  // decay steps applied so far
  bool suppressed = false;
  uint64_t release_at = 0;
  int suppress_count = 0;
  int release_count = 0;

  uint64_t steps_until(uint64_t cycle) const {
    if (config.decay_cycles == 0 || cycle < phase) return step_done;
    return (cycle - phase) / static_cast<uint64_t>(config.decay_cycles);
  }
  void advance(uint64_t cycle) {
    uint64_t steps = steps_until(cycle);
    for (; step_done < steps; ++step_done) {
      penalty -= (penalty + 15) / 16;
      if (suppressed && penalty < config.reuse) {
        suppressed = false;
        release_at = phase + (step_done + 1) * static_cast<uint64_t>(config.decay_cycles);
        ++release_count;
      }
    }
  }
  void failure(uint64_t cycle) {
    advance(cycle);
    if (config.penalty == 0) return;
    penalty = std::min(penalty + config.penalty, config.ceiling);
    if (penalty >= config.suppress && !suppressed) {
      suppressed = true;
      ++suppress_count;
    }
  }
  // Cycle of the decay step that ends the current suppression
  uint64_t predicted_release() const {
    int p = penalty;
    uint64_t step = step_done;
    while (p >= config.reuse) {
      p -= (p + 15) / 16;
      ++step;
    }
    return phase + step * static_cast<uint64_t>(config.decay_cycles);
  }
  bool near_step(uint64_t cycle, uint64_t margin) const {
    if (config.decay_cycles == 0 || cycle < phase) return false;
    uint64_t offset = (cycle - phase) % static_cast<uint64_t>(config.decay_cycles);
    return offset < margin || offset + margin > static_cast<uint64_t>(config.decay_cycles);
  }
};

Result flap_damping(const std::string& seed) {
  BenchConfig config = base_config("damping", seed, false);
  config.latency = 20;
  Bench bench(config);
  follow_xoff(bench);
  DampConfig damp;
  damp.penalty = 1000;
  damp.suppress = 2000;
  damp.reuse = 750;
  damp.decay_cycles = 512;
  damp.ceiling = 2500;
  bench.a->set_damping(damp);
  DampModel model;
  model.config = damp;
  // The bench releases reset after five cycles
  model.phase = 5;
  constexpr uint64_t kEdge = 24;

  uint64_t failures_seen = 0;
  auto wait_mid_step = [&]() {
    while (model.near_step(bench.cycle, 200) && !bench.failed()) bench.step();
  };
  // Fails A now, through a fresh LmTrain in UP or an inconsistent one in HANDSHAKE
  auto fail_a = [&](bool in_handshake) {
    wait_mid_step();
    inject_to_a(bench, lm_word(0, !in_handshake, 9, 3, 0, 77, 0));
    bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) > failures_seen; }, 100, "A to fail");
    failures_seen = bench.a->lmgr_event(kMgrLinkFailed);
    if (model.near_step(bench.cycle, 4)) bench.fail("failure too close to a decay step to predict");
    model.failure(bench.cycle);
    printf("failure at %llu: penalty %d%s\n", static_cast<unsigned long long>(bench.cycle), model.penalty,
           model.suppressed ? ", suppressed" : "");
  };
  // Runs until A has left DOWN, checking that it stays there while suppressed
  auto expect_release = [&]() {
    uint64_t release = model.suppressed ? model.predicted_release() : bench.cycle;
    bench.run_until([&]() { return bench.a->state() == kDown; }, 2000, "A in DOWN after the failure");
    while (!bench.failed() && bench.a->state() == kDown) {
      if (bench.cycle > release + 200) {
        bench.fail("A still in DOWN " + std::to_string(bench.cycle - release) + " cycles after the predicted release");
        break;
      }
      bench.step();
    }
    model.advance(bench.cycle);
    if (release > kEdge && bench.cycle + kEdge < release) {
      bench.fail("A left DOWN at " + std::to_string(bench.cycle) + ", suppressed until " + std::to_string(release));
    }
    printf("A leaves DOWN at %llu, predicted %llu\n", static_cast<unsigned long long>(bench.cycle),
           static_cast<unsigned long long>(release));
  };
  // A failure in UP, then one in the following HANDSHAKE, held there by
  // keeping the far end's training words away
  auto fail_twice = [&]() {
    fail_a(false);
    if (model.suppressed) return;
    bench.far_to_a.filter = drop_types({aln::kUnitLinkMgmt});
    bench.run_until([&]() { return bench.a->state() == kHandshake; }, 2000, "A in HANDSHAKE");
    fail_a(true);
    bench.far_to_a.filter = nullptr;
  };
  auto check_events = [&](const std::string& when) {
    expect(bench, bench.a->lmgr_event(kMgrDampSuppressed) == static_cast<uint64_t>(model.suppress_count) &&
                      bench.a->lmgr_event(kMgrDampReleased) == static_cast<uint64_t>(model.release_count),
           std::to_string(model.suppress_count) + " suppressions and " + std::to_string(model.release_count) +
               " releases " + when + ", counted " + std::to_string(bench.a->lmgr_event(kMgrDampSuppressed)) +
               " and " + std::to_string(bench.a->lmgr_event(kMgrDampReleased)));
  };

  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(1000);

  // One failure is free
  fail_a(false);
  expect(bench, !model.suppressed, "the model not to suppress on one failure");
  expect_release();
  bench.run_until([&]() { return bench.both_up(); }, 4000, "UP after the first failure");
  check_events("after one failure");

  // A second failure during the next bring-up suppresses the link
  bench.run_until([&]() { return bench.a->state() == kUp; }, 100, "A in UP");
  fail_twice();
  expect(bench, model.suppressed, "the model to suppress after failures in quick succession");
  expect_release();
  bench.run_until([&]() { return bench.both_up(); }, 4000, "UP after the suppression");
  check_events("after the first suppression");

  // Two more failures in a row: the ceiling caps the penalty, which sets the release
  bench.run(300);
  fail_twice();
  expect(bench, model.penalty == damp.ceiling, "the ceiling to be reached");
  expect_release();
  bench.run_until([&]() { return bench.both_up(); }, 4000, "UP after the ceiling");
  check_events("after the ceiling");

  // LINK_ENABLE cleared while suppressed clears the penalty
  bench.run(300);
  fail_twice();
  expect(bench, model.suppressed, "the model to suppress again");
  bench.run_until([&]() { return bench.a->state() == kDown; }, 2000, "A in DOWN");
  bench.run(200);
  bench.a->set_link_enable(false);
  bench.run(50);
  model.advance(bench.cycle);
  model.penalty = 0;
  model.suppressed = false;
  bench.a->set_link_enable(true);
  uint64_t enabled = bench.cycle;
  bench.run_until([&]() { return bench.a->state() != kDown; }, 200, "A to train at once after LINK_ENABLE");
  printf("A trains %llu cycles after LINK_ENABLE is set again\n",
         static_cast<unsigned long long>(bench.cycle - enabled));
  bench.run_until([&]() { return bench.both_up(); }, 4000, "UP after LINK_ENABLE");
  expect(bench, bench.a->lmgr_event(kMgrDampSuppressed) == static_cast<uint64_t>(model.suppress_count),
         "no new suppression after LINK_ENABLE");
  fail_a(false);
  expect(bench, !model.suppressed, "one failure after LINK_ENABLE to be free again");
  expect_release();
  bench.run_until([&]() { return bench.both_up(); }, 4000, "UP after the free failure");

  // DAMP_PENALTY 0 turns damping off
  damp.penalty = 0;
  bench.a->set_damping(damp);
  model.config = damp;
  for (int i = 0; i < 3 && !bench.failed(); ++i) {
    bench.run_until([&]() { return bench.a->state() == kUp; }, 4000, "A in UP");
    fail_a(false);
    expect_release();
  }
  expect(bench, !model.suppressed, "no suppression with DAMP_PENALTY 0");
  bench.run_until([&]() { return bench.both_up(); }, 4000, "UP with damping off");
  check_events("at the end");
  bench.run(1000);
  bench.drain(20000);
  return finish(bench);
}

// Retrain on the error rate: errors are bad cells, bad control words and
// framing errors at our receiver, and Naks without the overrun flag

Result error_rate(const std::string& seed) {
  BenchConfig config = base_config("error_rate", seed, false);
  config.latency = 20;
  Bench bench(config);
  follow_xoff(bench);
  DampConfig damp;
  damp.err_window = 1000;
  damp.err_threshold = 3;
  bench.a->set_damping(damp);
  uint64_t up_at = 0;
  auto wait_up = [&](const std::string& what) {
    bench.run_until([&]() { return bench.a->up(); }, 9000, what);
    up_at = bench.cycle;
    bench.run_until([&]() { return bench.both_up(); }, 9000, what);
  };
  auto at = [&](uint64_t offset) {
    if (up_at + offset > bench.cycle) bench.run(up_at + offset - bench.cycle);
  };
  auto bad_ack = [&]() { inject_to_a(bench, flip_bit(ack_word(bench.a->next_rcv_seq()), 40)); };
  auto error_retrains = [&]() { return bench.a->lmgr_event(kMgrRetrainErrorRate); };

  wait_up("bring-up");
  // One error in the first window and two in the second
  for (uint64_t offset : {900, 1100, 1900}) {
    at(offset);
    bad_ack();
  }
  at(2500);
  expect(bench, error_retrains() == 0 && bench.a->up(), "no retrain for errors spread over two windows");

  // Three errors in one window
  at(3100);
  bad_ack();
  at(3300);
  bad_ack();
  at(3500);
  uint64_t retrains = bench.a->lmgr_event(kMgrRetrain);
  expect(bench, error_retrains() == 0, "no retrain after two errors");
  bad_ack();
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 60, "RETRAIN on the third error of the window");
  expect(bench, error_retrains() == 1 && bench.a->lmgr_event(kMgrRetrain) == retrains + 1,
         "one retrain counted with the error-rate cause");
  wait_up("UP after the error-rate retrain");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "no failure");

  // Naks with the overrun flag are not errors, other Naks are. A whole window
  // passes first, so the crossing below retrains instead of failing.
  bench.run(1200);
  up_at = bench.cycle;
  for (int i = 0; i < 5; ++i) {
    Word nak = nak_word(bench.a->acked_seq());
    nak[2] |= 0x10;
    uint16_t crc = aln::crc16_ibm3740(nak.data(), 14);
    nak[14] = static_cast<uint8_t>(crc & 0xff);
    nak[15] = static_cast<uint8_t>(crc >> 8);
    inject_to_a(bench, nak);
    bench.run(60);
  }
  bench.run(100);
  expect(bench, error_retrains() == 1, "no retrain for Naks with the overrun flag");
  expect(bench, bench.a->ltx_event(kTxNakReceivedOverrun) >= 5, "overrun Naks counted apart");
  for (int i = 0; i < 3; ++i) {
    inject_to_a(bench, nak_word(bench.a->acked_seq()));
    bench.run(60);
  }
  bench.run_until([&]() { return error_retrains() == 2; }, 200, "a retrain on three error Naks");
  wait_up("UP after the retrain on Naks");

  // ERR_THRESHOLD 0 turns the check off
  damp.err_threshold = 0;
  bench.a->set_damping(damp);
  for (int i = 0; i < 6; ++i) {
    bad_ack();
    bench.run(80);
  }
  bench.run(500);
  expect(bench, error_retrains() == 2 && bench.a->up(), "no retrain with ERR_THRESHOLD 0");

  // A retrain stops REPLAY_TIMER, and the first cell of the replay after it
  // starts it again
  damp.err_threshold = 3;
  bench.a->set_damping(damp);
  bench.run(200);
  bench.a_source.generate = false;
  bench.drain(10000);
  CellMix full;
  full.full_only = true;
  queue_cells(bench, bench.a_source, 6, full);
  // A's cells vanish, so the far end neither acknowledges them nor learns
  // of them through its training words
  bench.a_to_far.filter = [](const Word& first, int) {
    UnitFault fault;
    if (unit_is_cell(first)) fault.fault = Fault::kDropUnit;
    return fault;
  };
  UnitLog log;
  log.attach(*bench.a);
  bench.run(400);
  for (int i = 0; i < 3; ++i) {
    bad_ack();
    bench.run(40);
  }
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 200, "a retrain with cells unacknowledged");
  bench.run_until([&]() { return bench.a->up(); }, 9000, "UP after that retrain");
  log.units.clear();
  bench.run_until([&]() { return log.first_cell_after(0) != nullptr; }, 200, "the replay after the retrain");
  uint64_t restarted = log.first_cell_after(0) ? log.first_cell_after(0)->cycle : bench.cycle;
  uint64_t replays = bench.a->ltx_event(kTxReplayStarted);
  const uint64_t timeout = static_cast<uint64_t>(config.timers.replay_timeout);
  bench.run_until([&]() { return bench.a->ltx_event(kTxReplayStarted) > replays; }, 2 * timeout,
                  "a replay-timer expiry after the retrain");
  uint64_t waited = bench.cycle - restarted;
  expect(bench, waited + 40 >= timeout && waited <= timeout + 40,
         "the first expiry a full REPLAY_TIMEOUT after the replay's first cell, came after " + std::to_string(waited));
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "a replay, not a failure");
  bench.a_to_far.filter = nullptr;
  bench.run(1000);
  bench.drain(20000);
  return finish(bench);
}

// A crossing of the error threshold within one window of the last retrain
// fails the link, and so does one right after the fresh bring-up that follows

Result error_rate_fail(const std::string& seed) {
  BenchConfig config = base_config("error_fail", seed, false);
  config.latency = 20;
  Bench bench(config);
  follow_xoff(bench);
  DampConfig damp;
  damp.penalty = 100;
  damp.err_window = 3000;
  damp.err_threshold = 3;
  bench.a->set_damping(damp);
  auto bad_ack = [&]() { inject_to_a(bench, flip_bit(ack_word(bench.a->next_rcv_seq()), 40)); };
  auto three_errors = [&]() {
    for (int i = 0; i < 3; ++i) {
      bad_ack();
      bench.run(40);
    }
  };
  auto cause = [&]() { return static_cast<int>(bench.a->failure_detail & 0xf); };

  bench.run_until([&]() { return bench.both_up(); }, 9000, "bring-up");
  bench.run(200);
  three_errors();
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrRetrainErrorRate) == 1; }, 200, "the first error-rate retrain");
  bench.run_until([&]() { return bench.both_up(); }, 9000, "UP after the retrain");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "a retrain, not a failure, on the first crossing");

  // Second crossing within the window of that retrain
  bench.run(300);
  three_errors();
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) == 1; }, 200, "a failure on the second crossing");
  expect(bench, bench.a->lmgr_event(kMgrRetrainErrorRate) == 1, "no second error-rate retrain");
  expect(bench, cause() == 8 && ((bench.a->failure_detail >> 4) & 0xf) == kUp,
         "failure cause 8 in UP, detail " + std::to_string(bench.a->failure_detail));
  expect(bench, (bench.a->failure_detail >> 16) == 100u, "the failure counted for damping");

  // Back fresh and still within the window of that failure. The threshold is
  // the same as before the failure, and its crossing fails the link again.
  bench.run_until([&]() { return bench.a->state() == kDown; }, 2000, "DOWN after the failure");
  bench.run_until([&]() { return bench.both_up(); }, 9000, "fresh bring-up");
  bench.run(100);
  bad_ack();
  bench.run(40);
  bad_ack();
  bench.run(100);
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 1 && bench.a->up(), "no failure below the threshold");
  bad_ack();
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) == 2; }, 200,
                  "a failure on the third error after the fresh bring-up");
  expect(bench, bench.a->lmgr_event(kMgrRetrainErrorRate) == 1 && cause() == 8, "again cause 8 without a retrain");

  // Once a whole window has passed, a crossing retrains again
  bench.run_until([&]() { return bench.both_up(); }, 9000, "bring-up after the second failure");
  bench.run(3200);
  three_errors();
  bench.run_until([&]() { return bench.a->lmgr_event(kMgrRetrainErrorRate) == 2; }, 200, "a retrain after the window");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 2, "no failure after the window");
  bench.run_until([&]() { return bench.both_up(); }, 9000, "UP after the last retrain");
  bench.drain(20000);
  return finish(bench);
}

// Hold limit and copies. HoldWatch follows every cell of one RTL end from its
// write to its Ack or to its hand-back by a copy or a rescue.

uint64_t hold_limit(const aln::LinkTimers& timers) {
  return static_cast<uint64_t>((timers.replay_timeout + timers.ack_latency) / 2 + 64);
}

// From the write to the start of the copy (8-cycle steps and the registers),
// the wait for the unit being sent, then 64 cells read one a cycle with the
// reader's pipeline
uint64_t hold_bound(const aln::LinkTimers& timers) { return hold_limit(timers) + 16 + 3 + 32 + 70; }

struct HoldWatch {
  Bench& bench;
  RtlEnd& end;
  uint64_t bound;
  std::map<int, uint64_t> waiting;  // uncopied and unacknowledged cells by sequence
  std::map<int, uint64_t> written;  // write cycle of every cell of the life
  int nts = 0;
  int acked = kSeqMask;
  int last_handed = -1;
  uint64_t last_handed_cycle = 0;
  std::vector<int> run_starts;
  std::vector<uint64_t> run_cycles;
  std::vector<int> handed;
  uint64_t worst = 0;
  uint64_t held_since = 0;  // first cycle in UP showing full to the spray
  uint64_t retrain_at = 0;  // last entry to RETRAIN
  int last_state = kDown;
  bool reported = false;

  HoldWatch(Bench& b, RtlEnd& e, uint64_t limit) : bench(b), end(e), bound(limit) {}

  void settle(int seq, uint64_t cycle) {
    auto it = waiting.find(seq);
    if (it == waiting.end()) return;
    worst = std::max(worst, cycle - it->second);
    waiting.erase(it);
  }
  uint64_t write_cycle(int seq) const {
    auto it = written.find(seq & kSeqMask);
    return it == written.end() ? 0 : it->second;
  }
  void step() {
    uint64_t cycle = bench.cycle;
    if (end.state() == kRetrain && last_state != kRetrain) retrain_at = cycle;
    last_state = end.state();
    if (end.rescue_taken) {
      int seq = static_cast<int>(aln::get_bits(end.rescue_out.bytes.data(), 16, 12));
      // A run ends at a gap in sequence or in time
      if (last_handed < 0 || seq != ((last_handed + 1) & kSeqMask) || cycle > last_handed_cycle + 64) {
        run_starts.push_back(seq);
        run_cycles.push_back(cycle);
      }
      last_handed = seq;
      last_handed_cycle = cycle;
      handed.push_back(seq);
      settle(seq, cycle);
    }
    if (end.state() == kDown) {
      // The rescue has read every cell of the life, and the last two may
      // still wait in the reader's output
      for (auto& entry : waiting) worst = std::max(worst, cycle - entry.second);
      waiting.clear();
      written.clear();
      nts = 0;
      acked = kSeqMask;
      last_handed = -1;
      return;
    }
    for (int n = end.next_transmit_seq(); nts != n; nts = (nts + 1) & kSeqMask) {
      waiting[nts] = cycle;
      written[nts] = cycle;
    }
    for (int a = end.acked_seq(); acked != a;) {
      acked = (acked + 1) & kSeqMask;
      settle(acked, cycle);
    }
    if (end.up() && end.full()) {
      if (held_since == 0) held_since = cycle;
    } else {
      held_since = 0;
    }
    for (const auto& entry : waiting) {
      if (cycle - entry.second > bound && !reported) {
        reported = true;
        bench.fail(end.name() + ": cell " + std::to_string(entry.first) + " written at cycle " +
                   std::to_string(entry.second) + " neither acknowledged nor handed back after " +
                   std::to_string(bound) + " cycles");
      }
    }
  }
};

// A cell left unacknowledged is copied at the hold limit while the link
// stays UP, and the next copy starts at the copy mark
Result hold_copy(const std::string& seed) {
  BenchConfig config = base_config("hold_copy", seed, false);
  config.latency = 20;
  config.rescue_ready_rate = 1.0;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  UnitLog log;
  log.attach(*bench.a);
  const uint64_t limit = hold_limit(config.timers);
  HoldWatch watch(bench, *bench.a, hold_bound(config.timers));
  uint64_t down_at = 0;
  bench.after_step = [&]() {
    watch.step();
    if (watch.held_since != 0 && down_at == 0) down_at = watch.held_since;
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, full);
  bench.drain(5000);
  uint64_t retrains = bench.a->lmgr_event(kMgrRetrain);
  uint64_t failures = bench.a->lmgr_event(kMgrLinkFailed);

  // Ten cells out and no Ack or Nak back
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  int first = (bench.a->acked_seq() + 1) & kSeqMask;
  int last = (first + 9) & kSeqMask;
  log.units.clear();
  queue_cells(bench, bench.a_source, 10, full);
  bench.run_until([&]() { return log.count(aln::kUnitData, last) > 0; }, 600, "ten cells sent");
  uint64_t written = watch.write_cycle(first);
  down_at = 0;
  bench.run_until([&]() { return watch.run_starts.size() >= 1; }, limit + 200, "the first copy");
  if (bench.failed()) return finish(bench);
  uint64_t handed = watch.run_cycles[0] - written;
  expect(bench, watch.run_starts[0] == first, "the copy to start at ACKD_SEQ + 1 (" + std::to_string(first) +
                                                  "), started at " + std::to_string(watch.run_starts[0]));
  expect(bench, down_at >= written + limit - 8 && down_at <= written + limit + 19,
         "the link full to the spray between HOLD_LIMIT - 8 and + 19 cycles after the write, came " +
             std::to_string(down_at - written) + " cycles after it");
  expect(bench, handed >= limit - 8 + 32 && handed <= limit + 19 + 32 + 6,
         "the first copied cell handed back 32 cycles after the hold, came " + std::to_string(handed) +
             " cycles after the write");
  uint64_t copy_start = watch.run_cycles[0];
  bench.run_until([&]() { return watch.handed.size() >= 10; }, 200, "ten cells copied");
  uint64_t copy_end = bench.cycle;
  for (int i = 0; i < 10 && i < static_cast<int>(watch.handed.size()); ++i) {
    expect(bench, watch.handed[static_cast<size_t>(i)] == ((first + i) & kSeqMask), "the copy in sequence order");
  }
  // The spray takes every copied cell at once here, so the read-out ends
  // with the last hand-back
  const TxUnit* early = log.first_cell_after(down_at + 8);
  expect(bench, early == nullptr || early->cycle + 3 >= copy_end,
         "no cell started while the copy was read, one started " +
             std::to_string(early ? static_cast<long long>(early->cycle) - static_cast<long long>(copy_start) : 0) +
             " cycles after the copy began");
  expect(bench, bench.a->up() && bench.a->lmgr_event(kMgrRetrain) == retrains, "A to stay UP without a retrain");

  // Five more cells, not acknowledged either. Only they are copied next,
  // from the copy mark on.
  int mark = (first + 10) & kSeqMask;
  queue_cells(bench, bench.a_source, 5, full);
  bench.run_until([&]() { return watch.run_starts.size() >= 2; }, limit + 400, "a second copy");
  if (!bench.failed()) {
    expect(bench, watch.run_starts[1] == mark, "the second copy to start at the copy mark " + std::to_string(mark) +
                                                   ", started at " + std::to_string(watch.run_starts[1]));
  }

  // A spray that takes no copied cell ends the copy early, and the link
  // starts cells again. At most the reader's output of two cells and one
  // read in flight leave once the spray takes cells again.
  bench.run_until([&]() { return !bench.a->full(); }, 400, "the second copy to end");
  bench.config.rescue_ready_rate = 0.0;
  int third = (mark + 5) & kSeqMask;
  queue_cells(bench, bench.a_source, 5, full);
  bench.run_until([&]() { return log.count(aln::kUnitData, (third + 4) & kSeqMask) > 0; }, 600, "five more cells sent");
  size_t handed_before = watch.handed.size();
  bench.run_until([&]() { return bench.a->full(); }, limit + 100, "a third copy");
  uint64_t stalled = bench.cycle;
  bench.run_until([&]() { return !bench.a->full(); }, 32 + 16 + 40, "the stalled copy to end early");
  expect(bench, watch.handed.size() == handed_before, "no hand-back while the spray takes none");
  printf("hold: a copy the spray did not take ended %llu cycles after it began\n",
         static_cast<unsigned long long>(bench.cycle - stalled));
  bench.config.rescue_ready_rate = 1.0;
  bench.run(20);
  expect(bench, watch.handed.size() - handed_before <= 3,
         "at most three cells of the early-ended copy handed back, saw " +
             std::to_string(watch.handed.size() - handed_before));
  bench.far_to_a.filter = nullptr;
  bench.drain(20000);
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == failures, "no failure");
  printf("hold: first copy %llu cycles after the write, longest wait of a cell %llu cycles\n",
         static_cast<unsigned long long>(handed), static_cast<unsigned long long>(watch.worst));
  return finish(bench);
}

// Every retrain copies the uncopied cells at once. A retrain that completes
// before its copy has been read keeps the cells held and the link out of the
// spray until the copy ends.
Result retrain_copy(const std::string& seed) {
  BenchConfig config = base_config("retrain_copy", seed, false);
  config.latency = 20;
  // Slow enough that the retrain completes first, and never 16 cycles without
  // a take, which would end the copy early
  config.rescue_ready_rate = 0.4;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  DampConfig damp;
  damp.err_window = 100000;
  damp.err_threshold = 3;
  bench.a->set_damping(damp);
  CellMix small;
  small.small_only = true;
  UnitLog log;
  log.attach(*bench.a);
  HoldWatch watch(bench, *bench.a, 100000);
  bench.after_step = [&]() { watch.step(); };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, small);
  bench.drain(5000);

  // Thirty short cells out without Acks, then three bad Acks retrain A for
  // the error rate well before the hold limit
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  int first = (bench.a->acked_seq() + 1) & kSeqMask;
  int last = (first + 29) & kSeqMask;
  log.units.clear();
  queue_cells(bench, bench.a_source, 30, small);
  bench.run_until([&]() { return log.count(aln::kUnitData, last) > 0; }, 600, "thirty cells sent");
  for (int i = 0; i < 3; ++i) {
    inject_to_a(bench, flip_bit(ack_word(bench.a->next_rcv_seq()), 40));
    bench.run(10);
  }
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 100, "the error-rate retrain");
  uint64_t entered = watch.retrain_at;
  expect(bench, entered - watch.write_cycle(first) < hold_limit(config.timers) - 8,
         "the retrain before the hold limit");
  bench.run_until([&]() { return watch.run_starts.size() >= 1; }, 400, "the copy of the retrain");
  if (bench.failed()) return finish(bench);
  expect(bench, watch.run_starts[0] == first, "the copy to start at ACKD_SEQ + 1");
  expect(bench, watch.run_cycles[0] >= entered + 32,
         "the copy read after the 32-cycle wait, read " + std::to_string(watch.run_cycles[0] - entered) +
             " cycles after the retrain");

  // The endpoint joins and the retrain completes while the copy is slow
  bench.run_until([&]() { return bench.a->up(); }, 3000, "A in UP after the retrain");
  uint64_t up_at = bench.cycle;
  expect(bench, watch.handed.size() < 30, "the retrain to complete before the copy ends");
  // The reader ends when it has read the last cell, and its output holds two
  // cells, so no cell may start before the 28th hand-back
  bench.run_until([&]() { return watch.handed.size() >= 28; }, 3000, "the copy to be read");
  uint64_t read_end = bench.cycle;
  bench.run_until([&]() { return watch.handed.size() >= 30; }, 3000, "the copy to end");
  const TxUnit* early = log.first_cell_after(entered + 8);
  expect(bench, early == nullptr || early->cycle + 3 >= read_end,
         "no cell started before the copy was read, one started " +
             std::to_string(early ? static_cast<long long>(read_end) - static_cast<long long>(early->cycle) : 0) +
             " cycles before its 28th cell was handed back");
  expect(bench, up_at < read_end, "A in UP while the copy is read");
  for (int i = 0; i < 30 && i < static_cast<int>(watch.handed.size()); ++i) {
    expect(bench, watch.handed[static_cast<size_t>(i)] == ((first + i) & kSeqMask), "the copy in sequence order");
  }

  // The replay after the retrain then sends the same cells again, and the
  // receiver takes them as the link's own
  bench.run_until([&]() { return log.first_cell_after(up_at) != nullptr; }, 400, "the replay after the copy");
  const TxUnit* replay = log.first_cell_after(up_at);
  if (replay) expect(bench, replay->seq == first, "the replay to start at ACKD_SEQ + 1");
  bench.far_to_a.filter = nullptr;
  bench.drain(20000);
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "no failure");
  return finish(bench);
}

// A retrain whose copy the spray takes nothing of ends it early, and the
// retrain then lasts longer than one more HOLD_LIMIT, because the far end's
// training words are lost. The hold limit starts no copy in RETRAIN, and on
// the return to UP the copy that fell due meanwhile shows full within three
// cycles.
Result retrain_backoff(const std::string& seed) {
  BenchConfig config = base_config("retrain_backoff", seed, false);
  config.latency = 20;
  config.rescue_ready_rate = 1.0;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  DampConfig damp;
  damp.err_window = 100000;
  damp.err_threshold = 3;
  bench.a->set_damping(damp);
  CellMix full;
  full.full_only = true;
  const uint64_t limit = hold_limit(config.timers);
  HoldWatch watch(bench, *bench.a, 100000);
  bench.after_step = [&]() { watch.step(); };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, full);
  bench.drain(5000);

  // Ten cells out without Acks, then three bad Acks retrain A while the
  // spray takes nothing and the far end's training words are lost
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak, aln::kUnitLinkMgmt});
  bench.config.rescue_ready_rate = 0.0;
  int first = (bench.a->acked_seq() + 1) & kSeqMask;
  int last = (first + 9) & kSeqMask;
  queue_cells(bench, bench.a_source, 10, full);
  bench.run_until([&]() { return bench.a->highest_seq == last; }, 600, "ten cells sent");
  for (int i = 0; i < 3; ++i) {
    inject_to_a(bench, flip_bit(ack_word(bench.a->next_rcv_seq()), 40));
    bench.run(10);
  }
  bench.run_until([&]() { return bench.a->state() == kRetrain; }, 100, "the error-rate retrain");
  uint64_t entered = watch.retrain_at;
  bench.run_until([&]() { return bench.a->full(); }, 100, "the copy of the retrain");
  bench.run_until([&]() { return !bench.a->full(); }, 32 + 16 + 40, "the copy to end early");
  if (bench.failed()) return finish(bench);
  uint64_t ended = bench.cycle;

  // One HOLD_LIMIT and more in RETRAIN with the cells past the limit
  bench.run(limit + 200);
  expect(bench, bench.a->state() == kRetrain, "A still in RETRAIN " + std::to_string(bench.cycle - entered) +
                                                  " cycles after the retrain started");
  expect(bench, !bench.a->full(), "no copy in RETRAIN after the early end");
  if (bench.failed()) return finish(bench);

  // The training words get through and the retrain completes
  bench.config.rescue_ready_rate = 1.0;
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  bench.run_until([&]() { return bench.a->up(); }, 1000, "A in UP after the retrain");
  if (bench.failed()) return finish(bench);
  uint64_t up_at = bench.cycle;
  bench.run_until([&]() { return bench.a->full(); }, 10, "the copy on the return to UP");
  uint64_t copy_at = bench.cycle;
  expect(bench, copy_at - up_at <= 3, "the copy within three cycles of UP, came after " +
                                          std::to_string(copy_at - up_at));
  bench.run_until([&]() { return watch.handed.size() >= 10; }, 400, "every cell copied");
  std::set<int> handed(watch.handed.begin(), watch.handed.end());
  for (int i = 0; i < 10; ++i) {
    int seq = (first + i) & kSeqMask;
    expect(bench, handed.count(seq) == 1, "cell " + std::to_string(seq) + " copied");
  }
  bench.far_to_a.filter = nullptr;
  bench.drain(20000);
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "no failure");
  printf("retrain early end: copy ended early %llu cycles into the retrain, UP after %llu, copy %llu cycles "
         "after UP\n",
         static_cast<unsigned long long>(ended - entered), static_cast<unsigned long long>(up_at - entered),
         static_cast<unsigned long long>(copy_at - up_at));
  return finish(bench);
}

// Two RTL ends through a burst that corrupts a fifth of the units both ways.
// Every cell of either end is acknowledged or handed back within the hold
// bound of its write, whether its link retrains, fails or keeps Nak'ing.
Result hold_burst(const std::string& seed) {
  BenchConfig config = base_config("hold_burst", seed, true);
  config.latency = 50;
  config.rescue_ready_rate = 1.0;
  Bench bench(config);
  DampConfig damp;
  damp.penalty = 0;
  damp.err_threshold = 16;
  bench.a->set_damping(damp);
  bench.b->set_damping(damp);
  const uint64_t bound = hold_bound(config.timers);
  HoldWatch watch_a(bench, *bench.a, bound);
  HoldWatch watch_b(bench, *bench.b, bound);
  bench.after_step = [&]() {
    watch_a.step();
    watch_b.step();
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(3000);
  bench.a_to_far.unit_error_rate = 0.2;
  bench.far_to_a.unit_error_rate = 0.2;
  bench.run(3000);
  bench.a_to_far.unit_error_rate = 0.0;
  bench.far_to_a.unit_error_rate = 0.0;
  bench.run_until([&]() { return bench.both_up(); }, 20000, "both ends UP after the burst");
  bench.run(2000);
  bench.drain(30000);
  printf("hold burst: longest wait of a cell %llu (A) and %llu (B) cycles against %llu, copies %zu and %zu\n",
         static_cast<unsigned long long>(watch_a.worst), static_cast<unsigned long long>(watch_b.worst),
         static_cast<unsigned long long>(bound), watch_a.run_starts.size(), watch_b.run_starts.size());
  return finish(bench);
}

// A copy that the spray takes nothing of ends early while the cells it left
// are at or past the hold limit. The hold limit then starts no copy for one
// more HOLD_LIMIT, and starts one as soon as that has passed. With lowered
// timers, these are written write_after cycles into that wait, and the new
// HOLD_LIMIT ends it. A write that comes after the new HOLD_LIMIT has passed
// ends the wait at once, and the copy shows full within three cycles of it.
Result hold_backoff_run(const std::string& seed, const aln::LinkTimers& timers,
                        const aln::LinkTimers* lowered = nullptr, uint64_t write_after = 100) {
  BenchConfig config = base_config("hold_backoff", seed, false);
  config.latency = 20;
  config.timers = timers;
  config.rescue_ready_rate = 1.0;
  Bench bench(config);
  follow_xoff(bench);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  CellMix full;
  full.full_only = true;
  const uint64_t limit = hold_limit(config.timers);
  const uint64_t longest = lowered ? std::max(limit, hold_limit(*lowered)) : limit;
  HoldWatch watch(bench, *bench.a, hold_bound(config.timers) + longest);
  bench.after_step = [&]() { watch.step(); };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  queue_cells(bench, bench.a_source, 4, full);
  bench.drain(5000);
  uint64_t retrains = bench.a->lmgr_event(kMgrRetrain);
  uint64_t failures = bench.a->lmgr_event(kMgrLinkFailed);

  // Ten cells out, no Ack or Nak back, and a spray that takes no copy
  bench.far_to_a.filter = drop_types({aln::kUnitAck, aln::kUnitNak});
  bench.config.rescue_ready_rate = 0.0;
  int first = (bench.a->acked_seq() + 1) & kSeqMask;
  int last = (first + 9) & kSeqMask;
  queue_cells(bench, bench.a_source, 10, full);
  bench.run_until([&]() { return bench.a->highest_seq == last; }, 600, "ten cells sent");
  bench.run_until([&]() { return bench.a->full(); }, limit + 100, "the first copy");
  bench.run_until([&]() { return !bench.a->full(); }, 32 + 16 + 40, "the copy to end early");
  if (bench.failed()) return finish(bench);
  uint64_t ended = bench.cycle;
  // The early copy read at most three cells, so the oldest uncopied cell is
  // one of the first four
  uint64_t oldest = ended - watch.write_cycle((first + 3) & kSeqMask);
  expect(bench, oldest > limit, "the oldest uncopied cell past the hold limit at the early end, its age " +
                                    std::to_string(oldest));

  // The spray takes cells again, and the next copy waits out the backoff
  bench.config.rescue_ready_rate = 1.0;
  uint64_t wait = limit;
  uint64_t written = 0;
  bool write_ends_wait = false;
  if (lowered) {
    bench.run(write_after);
    bench.a->top()->ack_latency_i = static_cast<uint16_t>(lowered->ack_latency);
    bench.a->top()->replay_timeout_i = static_cast<uint16_t>(lowered->replay_timeout);
    written = bench.cycle;
    wait = hold_limit(*lowered);
    write_ends_wait = write_after >= wait;
  }
  bench.run_until([&]() { return bench.a->full(); }, 2 * limit + 400, "the copy after the backoff");
  if (bench.failed()) return finish(bench);
  uint64_t again = bench.cycle - ended;
  if (write_ends_wait) {
    expect(bench, bench.cycle - written <= 3,
           "the next copy within three cycles of the timer write that ends the wait, came " +
               std::to_string(bench.cycle - written) + " cycles after the write");
  } else if (lowered && hold_limit(*lowered) > limit) {
    // Raised as the wait ends, the old or the new limit may end it
    uint64_t raised = hold_limit(*lowered);
    expect(bench, again >= limit && again <= raised + 19,
           "the next copy between the old HOLD_LIMIT and the new one + 19 cycles after the early end, came after " +
               std::to_string(again));
  } else {
    expect(bench, again >= wait && again <= wait + 19,
           "the next copy between HOLD_LIMIT and HOLD_LIMIT + 19 cycles after the early end (HOLD_LIMIT " +
               std::to_string(wait) + "), came after " + std::to_string(again));
  }
  bench.run_until([&]() { return watch.handed.size() >= 10; }, 200, "every cell copied");
  std::set<int> handed(watch.handed.begin(), watch.handed.end());
  for (int i = 0; i < 10; ++i) {
    int seq = (first + i) & kSeqMask;
    expect(bench, handed.count(seq) == 1, "cell " + std::to_string(seq) + " copied");
  }
  expect(bench, bench.a->up() && bench.a->lmgr_event(kMgrRetrain) == retrains, "A to stay UP without a retrain");
  bench.far_to_a.filter = nullptr;
  bench.drain(20000);
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == failures, "no failure");
  printf("hold backoff: HOLD_LIMIT %llu, oldest uncopied cell %llu cycles old at the early end, next copy %llu "
         "cycles after it%s\n",
         static_cast<unsigned long long>(wait), static_cast<unsigned long long>(oldest),
         static_cast<unsigned long long>(again),
         write_ends_wait ? (", " + std::to_string(ended + again - written) + " cycles after the timer write").c_str()
                         : "");
  return finish(bench);
}

// At the default timers, at timers whose HOLD_LIMIT lies 7 cycles above a
// whole number of 8-cycle steps, with the defaults lowered to ACK_LATENCY
// 100 and REPLAY_TIMEOUT 500 (HOLD_LIMIT 364) 100 and 400 cycles into the
// wait, and raised to ACK_LATENCY 400 and REPLAY_TIMEOUT 1000 (HOLD_LIMIT
// 764) in each cycle around the end of the wait
Result hold_backoff(const std::string& seed) {
  Result result = hold_backoff_run(seed, aln::LinkTimers{});
  if (!result.pass) return result;
  aln::LinkTimers uneven;
  uneven.replay_timeout = 649;
  result = hold_backoff_run(seed, uneven);
  if (!result.pass) return result;
  aln::LinkTimers lowered;
  lowered.ack_latency = 100;
  lowered.replay_timeout = 500;
  result = hold_backoff_run(seed, aln::LinkTimers{}, &lowered);
  if (!result.pass) return result;
  result = hold_backoff_run(seed, aln::LinkTimers{}, &lowered, 400);
  if (!result.pass) return result;
  aln::LinkTimers raised;
  raised.ack_latency = 400;
  raised.replay_timeout = 1000;
  const uint64_t limit = hold_limit(aln::LinkTimers{});
  for (uint64_t write_after = limit - 3; write_after <= limit + 1; ++write_after) {
    result = hold_backoff_run(seed, aln::LinkTimers{}, &raised, write_after);
    if (!result.pass) return result;
  }
  return result;
}

// Both ends carry traffic at ACK_LATENCY 700 and REPLAY_TIMEOUT 1000, so
// cells wait far longer than the HOLD_LIMIT of the timers written next
// (ACK_LATENCY 40, REPLAY_TIMEOUT 300). The new limit holds for every
// waiting cell at once, so each end starts a copy within three cycles of
// the write taking effect, and nothing is lost.
Result hold_timer_write(const std::string& seed) {
  BenchConfig config = base_config("hold_timer_write", seed, true);
  config.latency = 100;
  config.timers.ack_latency = 700;
  config.timers.replay_timeout = 1000;
  config.rescue_ready_rate = 1.0;
  Bench bench(config);
  follow_xoff(bench);
  aln::LinkTimers lowered = config.timers;
  lowered.ack_latency = 40;
  lowered.replay_timeout = 300;
  const uint64_t limit = hold_limit(lowered);
  HoldWatch watch_a(bench, *bench.a, hold_bound(config.timers));
  HoldWatch watch_b(bench, *bench.b, hold_bound(config.timers));
  bench.after_step = [&]() {
    watch_a.step();
    watch_b.step();
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(3000);
  if (bench.failed()) return finish(bench);

  uint64_t oldest[2] = {0, 0};
  HoldWatch* watches[2] = {&watch_a, &watch_b};
  for (int end = 0; end < 2; ++end) {
    for (const auto& entry : watches[end]->waiting) {
      oldest[end] = std::max(oldest[end], bench.cycle - entry.second);
    }
    expect(bench, oldest[end] > limit + 8, "a waiting cell past the new HOLD_LIMIT at each end");
  }
  size_t runs[2] = {watch_a.run_starts.size(), watch_b.run_starts.size()};
  for (RtlEnd* end : {bench.a.get(), bench.b.get()}) {
    end->top()->ack_latency_i = static_cast<uint16_t>(lowered.ack_latency);
    end->top()->replay_timeout_i = static_cast<uint16_t>(lowered.replay_timeout);
  }
  uint64_t written = bench.cycle;

  // The copy shows full within three cycles of the limit taking effect, and
  // its first cell is handed back after the 32-cycle wait and the reader
  bench.run_until([&]() { return watch_a.run_starts.size() > runs[0] && watch_b.run_starts.size() > runs[1]; },
                  1 + 3 + 32 + 6, "a copy at both ends");
  uint64_t copied = bench.cycle - written;
  bench.run(3000);
  bench.drain(30000);
  printf("hold timer write: oldest cells %llu and %llu cycles, new HOLD_LIMIT %llu, copies handed back %llu cycles "
         "after the write\n",
         static_cast<unsigned long long>(oldest[0]), static_cast<unsigned long long>(oldest[1]),
         static_cast<unsigned long long>(limit), static_cast<unsigned long long>(copied));
  return finish(bench);
}

// The transmitter shows full to the spray while it holds 256 bytes or more
// of cells not yet sent, so a single full cell waiting is enough
Result unsent_full(const std::string& seed) {
  BenchConfig config = base_config("unsent_full", seed, false);
  config.latency = 20;
  Bench bench(config);
  follow_xoff(bench);
  uint64_t at_limit = 0;
  uint64_t over_limit = 0;
  bench.after_step = [&]() {
    int queued = bench.a->top()->queued_bytes_o;
    if (queued == 256) ++at_limit;
    if (queued > 256) ++over_limit;
    if (queued >= 256 && !bench.a->full()) {
      bench.fail("A not full with " + std::to_string(queued) + " bytes not yet sent at cycle " +
                 std::to_string(bench.cycle));
    }
  };
  bench.run_until([&]() { return bench.both_up(); }, 4000, "bring-up");
  bench.run(20000);
  bench.drain(20000);
  expect(bench, at_limit > 100, "cycles with exactly 256 bytes not yet sent, saw " + std::to_string(at_limit));
  printf("unsent full: %llu cycles at 256 bytes not yet sent, %llu above\n",
         static_cast<unsigned long long>(at_limit), static_cast<unsigned long long>(over_limit));
  return finish(bench);
}

// Counterexamples of the link protocol models (link_model_*.txt), replayed
// against one RTL end. The far end B is played by hand: the endpoint and A
// hear nothing of each other until the script hands over to the endpoint.

struct ScriptedPeer {
  Bench& bench;
  UnitLog log;
  uint64_t next_align = 0;
  uint64_t next_idle = 0;

  explicit ScriptedPeer(Bench& b) : bench(b) {
    bench.far_to_a.blackout = true;
    bench.a_to_far.blackout = true;
    bench.far_to_a.clear();
    bench.a_to_far.clear();
    log.attach(*bench.a);
  }
  // B keeps A aligned while the script runs, and lit with idle words in
  // between, because a wire without words for DARK_LIMIT fails the link
  void step() {
    if (bench.cycle >= next_align) {
      inject_to_a(bench, aln::make_align_word());
      next_align = bench.cycle + 100;
    } else if (bench.cycle >= next_idle) {
      inject_to_a(bench, Word{});
      next_idle = bench.cycle + 16;
    }
    bench.step();
  }
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !bench.failed(); ++i) step();
  }
  bool until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    uint64_t end = bench.cycle + limit;
    while (!done()) {
      if (bench.cycle >= end) {
        bench.fail("watchdog: " + what + " did not happen within " + std::to_string(limit) + " cycles");
        return false;
      }
      if (bench.failed()) return false;
      step();
    }
    return true;
  }
  const TxUnit* last_training(int step) const {
    for (auto unit = log.units.rbegin(); unit != log.units.rend(); ++unit) {
      if (unit->type == aln::kUnitLinkMgmt && (unit->first[1] & 3) == step) return &*unit;
    }
    return nullptr;
  }
  void hand_over() {
    bench.far_to_a.blackout = false;
    bench.a_to_far.blackout = false;
  }
};

Word train_ack(bool fresh, int id, int echo) { return lm_word(1, fresh, 9, 3, 0, id, echo); }

Result model_stale_train_ack(const std::string& seed) {
  BenchConfig config = base_config("model_stale_ack", seed, false);
  config.latency = 20;
  Bench bench(config);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  DampConfig damp;
  damp.err_window = 1000000;
  damp.err_threshold = 1;
  bench.a->set_damping(damp);
  ScriptedPeer b(bench);
  constexpr int kPeerId = 40;

  // Steps 1 to 4: A's first attempt, answered by B
  b.until([&]() { return b.last_training(0) != nullptr; }, 500, "A's first LmTrain");
  if (bench.failed()) return finish(bench);
  int first_id = b.last_training(0)->first[6];
  inject_to_a(bench, aln::make_align_word());
  inject_to_a(bench, train_ack(true, kPeerId, first_id));
  b.until([&]() { return bench.a->up(); }, 200, "A in UP on B's LmTrainAck");
  b.until([&]() { return b.last_training(2) != nullptr; }, 100, "A's LmConfirm");
  // B enters UP on that LmConfirm and sends its flow state, which A waits
  // for after its reset
  inject_to_a(bench, flow_word(false));

  // Step 5: cell 0
  CellMix small;
  small.small_only = true;
  queue_cells(bench, bench.a_source, 1, small);
  b.until([&]() { return b.log.count(aln::kUnitData, 0) > 0; }, 200, "cell 0 sent");

  // Step 6: a retrain started by the error count (threshold 1)
  inject_to_a(bench, flip_bit(ack_word(0), 40));
  b.until([&]() { return bench.a->state() == kRetrain; }, 80, "A to retrain on its error count");
  b.run(40);

  // Step 7: B's second LmTrainAck of the first answer fails the retraining A
  inject_to_a(bench, train_ack(true, kPeerId, first_id));
  b.until([&]() { return bench.a->lmgr_event(kMgrLinkFailed) == 1; }, 80,
          "A to fail on a fresh LmTrainAck in RETRAIN");

  // Step 8: rescue and a fresh attempt
  b.until([&]() { return bench.a->state() == kAlign; }, 2000, "A's fresh bring-up");
  b.log.units.clear();
  b.until([&]() { return b.last_training(0) != nullptr; }, 300, "A's fresh LmTrain");
  if (bench.failed()) return finish(bench);
  int fresh_id = b.last_training(0)->first[6];
  expect(bench, fresh_id != first_id, "a new training id for the fresh attempt");
  b.until([&]() { return bench.a->state() == kHandshake; }, 200, "A in HANDSHAKE");

  // Steps 10 and 11: the stale LmTrainAck, which echoes the first attempt
  inject_to_a(bench, train_ack(true, kPeerId, first_id));
  b.run(300);
  expect(bench, bench.a->state() == kHandshake,
         std::string("A to stay in HANDSHAKE after an LmTrainAck that echoes an old attempt, it is in ") +
             state_name(bench.a->state()));
  expect(bench, bench.a->lmgr_event(kMgrLinkUp) == 1, "no second link_up on the stale word");

  // B fails on A's fresh training words and comes up fresh: the endpoint takes over
  b.hand_over();
  bench.run_until([&]() { return bench.both_up(); }, 6000, "both ends UP and fresh");
  bench.drain(10000);
  expect(bench, bench.a_sent.delivered() == 1 && bench.a_sent.rescued() == 1,
         "cell 0 rescued and passed up once on this link");
  return finish(bench);
}

Result model_id_after_reset(const std::string& seed) {
  BenchConfig config = base_config("model_id_reset", seed, false);
  config.latency = 20;
  Bench bench(config);
  bench.a_source.generate = false;
  bench.far_source.generate = false;
  ScriptedPeer b(bench);
  constexpr int kPeerId = 1;

  // Steps 1 to 3
  b.until([&]() { return b.last_training(0) != nullptr; }, 500, "A's first LmTrain");
  if (bench.failed()) return finish(bench);
  int first_id = b.last_training(0)->first[6];
  inject_to_a(bench, aln::make_align_word());
  inject_to_a(bench, train_ack(true, kPeerId, first_id));
  b.until([&]() { return bench.a->up(); }, 200, "A in UP on B's LmTrainAck");
  b.until([&]() { return b.last_training(2) != nullptr; }, 100, "A's LmConfirm");
  inject_to_a(bench, flow_word(false));
  CellMix small;
  small.small_only = true;
  queue_cells(bench, bench.a_source, 1, small);
  b.until([&]() { return b.log.count(aln::kUnitData, 0) > 0; }, 200, "cell 0 sent");

  // Steps 4 and 5: A reset for longer than two flight times, B's extra
  // LmTrainAck on its way meanwhile
  bench.reset_a = true;
  inject_to_a(bench, train_ack(true, kPeerId, first_id));
  b.run(2 * static_cast<uint64_t>(config.latency) + 20);
  bench.reset_a = false;

  // Steps 6 and 7: A comes up fresh and must wait for an answer to its own attempt
  b.log.units.clear();
  b.until([&]() { return b.last_training(0) != nullptr; }, 500, "A's LmTrain after the reset");
  if (bench.failed()) return finish(bench);
  int reset_id = b.last_training(0)->first[6];
  printf("training id %d before the reset, %d after it\n", first_id, reset_id);
  b.run(300);
  expect(bench, !bench.a->up(), "A not to enter UP on the LmTrainAck sent before its reset");
  // An answer to an attempt A never made does not bring it up either
  inject_to_a(bench, train_ack(true, kPeerId, (reset_id + 3) & 0xff));
  b.run(300);
  expect(bench, !bench.a->up(), "A not to enter UP on an LmTrainAck that echoes another attempt");

  // B fails on A's fresh LmTrain and both come up fresh
  b.hand_over();
  bench.run_until([&]() { return bench.both_up(); }, 6000, "both ends UP and fresh");
  expect(bench, bench.a->lmgr_event(kMgrLinkFailed) == 0, "no failure at A, whose reset was its fresh start");
  bench.drain(10000);
  return finish(bench);
}

}  // namespace

const std::map<std::string, TestCase>& all_tests() {
  static const std::map<std::string, TestCase> tests = {
      {"link_tb_bringup", {"first-light", bring_up}},
      {"link_tb_ep_rand_1e4",
       {"quartz", [](const std::string& seed) { return random_run(seed, false, 1e-4, 60000); }}},
      {"link_tb_ep_rand_1e2",
       {"garnet", [](const std::string& seed) { return random_run(seed, false, 1e-2, 60000); }}},
      {"link_tb_b2b_rand_1e4",
       {"basalt", [](const std::string& seed) { return random_run(seed, true, 1e-4, 60000); }}},
      {"link_tb_b2b_rand_1e2",
       {"obsidian", [](const std::string& seed) { return random_run(seed, true, 1e-2, 60000); }}},
      {"link_tb_throughput", {"steady", throughput}},
      {"link_tb_word_counts", {"tally", word_counts}},
      {"link_tb_wrap", {"wraparound", sequence_wrap}},
      {"link_tb_nak_replay", {"rewind", nak_during_replay}},
      {"link_tb_rollover", {"fourth-strike", replay_rollover}},
      {"link_tb_timeout_ack", {"photo-finish", timeout_vs_ack}},
      {"link_tb_bad_ctrl", {"static", corrupted_control}},
      {"link_tb_framing", {"lost-thread", framing}},
      {"link_tb_dark", {"lights-out", dark_both}},
      {"link_tb_overrun", {"deluge", overrun}},
      {"link_tb_ecc", {"cosmic-ray", ring_ecc}},
      {"link_tb_error_fail", {"futile-retrain", error_rate_fail}},
      {"link_tb_reset", {"cold-start", one_end_reset}},
      {"link_tb_retrain_join", {"handshake", retrain_join}},
      {"link_tb_align", {"metronome", align_interval}},
      {"link_tb_fail_mid_cell", {"guillotine", fail_mid_cell}},
      {"link_tb_enable", {"switch", link_enable}},
      {"link_tb_replay_fail", {"last-word", fail_before_replay_align}},
      {"link_tb_training", {"dance-card", training_words}},
      {"link_tb_xoff_hold", {"red-light", xoff_hold}},
      {"link_tb_xoff_f100",
       {"long-queue", [](const std::string& seed) { return xoff_round_trip_both(seed, 100); }}},
      {"link_tb_xoff_f157",
       {"far-shore", [](const std::string& seed) { return xoff_round_trip_both(seed, 157); }}},
      {"link_tb_damping", {"shock-absorber", flap_damping}},
      {"link_tb_error_rate", {"static-burst", error_rate}},
      {"link_tb_hold_copy", {"long-wait", hold_copy}},
      {"link_tb_retrain_copy", {"carbon-copy", retrain_copy}},
      {"link_tb_hold_burst", {"hailstorm", hold_burst}},
      {"link_tb_hold_backoff", {"cool-off", hold_backoff}},
      {"link_tb_retrain_backoff", {"long-haul", retrain_backoff}},
      {"link_tb_hold_timer_write", {"short-fuse", hold_timer_write}},
      {"link_tb_unsent_full", {"brim", unsent_full}},
      {"link_tb_model_stale_ack", {"echo-chamber", model_stale_train_ack}},
      {"link_tb_model_id_reset", {"short-memory", model_id_after_reset}},
  };
  return tests;
}

}  // namespace linktb
