// Self-test of the link endpoint model: two endpoints over lossy wires
#include <cstdio>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "link_endpoint.h"
#include "wire.h"

using namespace aln;

namespace {

WireCell make_cell(int id, int payload) {
  WireCell cell;
  CellHeader header;
  header.unit = kUnitData;
  header.src_card = 1;
  header.dst_card = 2;
  header.sop = true;
  header.eop = true;
  header.payload_bytes = payload;
  header.len_words = cell_words(payload);
  encode_header(cell, header);
  std::memcpy(&cell.bytes[12], &id, sizeof id);
  seal_cell(cell);
  return cell;
}

int run(const char* name, uint64_t seed, double error_rate, int cells, uint64_t max_cycles) {
  Rng rng(seed);
  LinkTimers timers;
  LinkEndpoint a(1, 0, timers);
  LinkEndpoint b(2, 0, timers);
  std::deque<WireCell> source;
  for (int id = 0; id < cells; ++id) source.push_back(make_cell(id, rng.range(1, 240)));
  std::vector<int> seen;
  a.pull_cell = [&](WireCell& cell) {
    if (source.empty()) return false;
    cell = source.front();
    source.pop_front();
    return true;
  };
  b.deliver = [&](const WireCell& cell) {
    int id;
    std::memcpy(&id, &cell.bytes[12], sizeof id);
    seen.push_back(id);
  };
  int rescued = 0;
  a.rescue = [&](std::vector<WireCell>& list) {
    rescued += static_cast<int>(list.size());
    for (auto it = list.rbegin(); it != list.rend(); ++it) source.push_front(*it);
  };
  WireLine ab;
  WireLine ba;
  const int latency = 30;
  uint64_t cycle = 0;
  for (; cycle < max_cycles; ++cycle) {
    a.tick(cycle);
    b.tick(cycle);
    Word word;
    if (ab.pop(cycle, word)) b.receive(word);
    if (ba.pop(cycle, word)) a.receive(word);
    if (rng.chance(0.92)) ab.push(cycle + latency, a.transmit(), rng, error_rate);
    if (rng.chance(0.92)) ba.push(cycle + latency, b.transmit(), rng, error_rate);
    if (source.empty() && a.unacked() == 0 && a.up() && static_cast<int>(seen.size()) >= cells) break;
  }
  // Exactly once and in order, allowing a rescued cell to repeat only after a failure
  int expected = 0;
  int repeats = 0;
  for (int id : seen) {
    if (id == expected) {
      ++expected;
    } else if (id < expected && a.counters().failures > 0) {
      ++repeats;
    } else {
      std::printf("FAIL %s: cell %d delivered where %d was expected\n", name, id, expected);
      return 1;
    }
  }
  if (expected != cells) {
    std::printf("FAIL %s: %d of %d cells delivered after %llu cycles\n", name, expected, cells,
                static_cast<unsigned long long>(cycle));
    return 1;
  }
  const EndpointCounters& ca = a.counters();
  const EndpointCounters& cb = b.counters();
  std::printf("%s: %d cells in %llu cycles, replays %llu, naks %llu, crc32 %llu, crc16 %llu, "
              "framing %llu, failures %llu, rescued %d, repeats %d, corrupted %llu/%llu\n",
              name, cells, static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(ca.replays),
              static_cast<unsigned long long>(cb.naks_sent),
              static_cast<unsigned long long>(cb.crc32_errors),
              static_cast<unsigned long long>(ca.crc16_errors + cb.crc16_errors),
              static_cast<unsigned long long>(cb.framing_errors),
              static_cast<unsigned long long>(ca.failures + cb.failures), rescued, repeats,
              static_cast<unsigned long long>(ab.corrupted()),
              static_cast<unsigned long long>(ba.corrupted()));
  return 0;
}

// The far end holds its receive buffers full for a while, so the near end's
// cells wait under XOFF. Each must be copied once, between the hold limit and
// a few cycles after it, and the link must still deliver every cell once.
int run_copies(const char* name, uint64_t seed) {
  Rng rng(seed);
  LinkTimers timers;
  LinkEndpoint a(1, 0, timers);
  LinkEndpoint b(2, 0, timers);
  const uint64_t hold_limit = static_cast<uint64_t>((timers.replay_timeout + timers.ack_latency) / 2 + 64);
  const int cells = 3000;
  int next_id = 0;
  uint64_t cycle = 0;
  std::vector<uint64_t> written(cells, 0);
  std::vector<int> copied(cells, 0);
  std::vector<int> seen;
  std::string error;
  a.pull_cell = [&](WireCell& cell) {
    if (next_id == cells) return false;
    cell = make_cell(next_id, rng.range(1, 240));
    written[static_cast<size_t>(next_id++)] = cycle;
    return true;
  };
  // A copy takes every uncopied cell once the oldest passes the hold limit
  a.copy = [&](std::vector<WireCell>& list) {
    for (size_t n = 0; n < list.size(); ++n) {
      int id;
      std::memcpy(&id, &list[n].bytes[12], sizeof id);
      uint64_t age = cycle - written[static_cast<size_t>(id)];
      if (++copied[static_cast<size_t>(id)] > 1 && error.empty()) error = "cell copied twice";
      bool late = age > hold_limit + 16;
      bool early = n == 0 && age <= hold_limit;
      if ((late || early) && error.empty()) {
        error = "cell " + std::to_string(id) + " copied " + std::to_string(age) + " cycles after its write";
      }
    }
  };
  b.deliver = [&](const WireCell& cell) {
    int id;
    std::memcpy(&id, &cell.bytes[12], sizeof id);
    seen.push_back(id);
  };
  WireLine ab;
  WireLine ba;
  const int latency = 50;
  for (; cycle < 200000; ++cycle) {
    b.hold_receive(cycle >= 20000 && cycle < 22000);
    a.tick(cycle);
    b.tick(cycle);
    Word word;
    if (ab.pop(cycle, word)) b.receive(word);
    if (ba.pop(cycle, word)) a.receive(word);
    if (rng.chance(0.92)) ab.push(cycle + latency, a.transmit(), rng, 0.0);
    if (rng.chance(0.92)) ba.push(cycle + latency, b.transmit(), rng, 0.0);
    if (next_id == cells && a.unacked() == 0 && static_cast<int>(seen.size()) >= cells) break;
  }
  for (int id = 0; id < static_cast<int>(seen.size()) && error.empty(); ++id) {
    if (seen[static_cast<size_t>(id)] != id) error = "cell " + std::to_string(id) + " out of order";
  }
  if (error.empty() && static_cast<int>(seen.size()) != cells) error = "not every cell delivered";
  if (error.empty() && a.counters().copies == 0) error = "no copy under a 2,000-cycle hold";
  if (!error.empty()) {
    std::printf("FAIL %s: %s\n", name, error.c_str());
    return 1;
  }
  std::printf("%s: %d cells in %llu cycles, %llu copies of %llu cells, failures %llu\n", name, cells,
              static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(a.counters().copies),
              static_cast<unsigned long long>(a.counters().cells_copied),
              static_cast<unsigned long long>(a.counters().failures + b.counters().failures));
  return 0;
}

}  // namespace

int main() {
  int failures = 0;
  failures += run("clean", 11, 0.0, 20000, 400000);
  failures += run("errors_1e-4", 12, 1e-4, 20000, 400000);
  failures += run("errors_1e-2", 13, 1e-2, 20000, 800000);
  failures += run_copies("copies_under_hold", 14);
  if (failures) {
    std::printf("FAIL fabric_endpoint_selftest\n");
    return 1;
  }
  std::printf("PASS fabric_endpoint_selftest\n");
  return 0;
}
