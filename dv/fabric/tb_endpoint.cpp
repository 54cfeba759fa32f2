// Self-test of the link endpoint model: two endpoints over lossy wires
#include <cstdio>
#include <cstring>
#include <deque>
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

}  // namespace

int main() {
  int failures = 0;
  failures += run("clean", 11, 0.0, 20000, 400000);
  failures += run("errors_1e-4", 12, 1e-4, 20000, 400000);
  failures += run("errors_1e-2", 13, 1e-2, 20000, 800000);
  if (failures) {
    std::printf("FAIL fabric_endpoint_selftest\n");
    return 1;
  }
  std::printf("PASS fabric_endpoint_selftest\n");
  return 0;
}
