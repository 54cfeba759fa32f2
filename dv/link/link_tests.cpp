// Link-layer test cases
#include "link_tests.h"

#include <cstdio>

#include "link_bench.h"

namespace linktb {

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
  return config;
}

void expect(Bench& bench, bool condition, const std::string& text) {
  if (!condition) bench.fail("expected " + text);
}

// Bring-up

Result bring_up(const std::string& seed) {
  // Both RTL ends out of reset together
  {
    Bench bench(base_config("bringup", seed, true));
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
  Bench bench(config);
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
  };
  return tests;
}

}  // namespace linktb
