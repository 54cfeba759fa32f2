// Link testbench: one RTL end against the C++ endpoint, or two RTL ends
#pragma once

#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "link_tb.h"

namespace linktb {

struct CellMix {
  double data = 0.86;
  double credit = 0.06;
  double voq_state = 0.06;
  double reach = 0.0;
  double null_cell = 0.0;
  double malformed = 0.0;
  bool full_only = false;
  bool small_only = false;  // one-word payloads, so cells of four words
};

SentCell make_cell(Rng& rng, int src, int dst, const CellMix& mix, uint64_t uid);

// The cells one sender has to send: rescued ones first, then queued, then new
struct Source {
  std::deque<SentCell> rescued;
  std::deque<SentCell> queued;
  bool generate = true;
  CellMix mix;
  int src = 0;
  int dst = 0;
  uint64_t next_uid = 1;
  bool empty() const { return rescued.empty() && queued.empty() && !generate; }
  bool take(Rng& rng, SentCell& cell);
};

struct BenchConfig {
  std::string test;
  std::string seed_name;
  bool far_is_rtl = true;
  aln::LinkTimers timers;
  DampConfig damp;
  int latency = 20;
  double error_rate = 0.0;
  double strobe_rate = 0.92;
  double write_rate = 1.0;
  // When set, the write rate changes every 500 to 5,000 cycles among light
  // and saturating loads
  bool write_phases = false;
  double rescue_ready_rate = 0.8;
};

// Pop pattern of one receiver: free running, or phases with stalls
struct PopPattern {
  double rate = 1.0;
  bool stalls = false;
  int stall_min = 200;
  int stall_max = 1500;
  int run_min = 500;
  int run_max = 4000;
  bool hold = false;
  // internal
  bool stalled = false;
  uint64_t phase_end = 0;
};

class Bench {
 public:
  explicit Bench(const BenchConfig& config);
  ~Bench();

  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void fail(const std::string& text);
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string>& failures() const { return failures_; }

  // Stops new traffic, waits until every cell written has arrived, then
  // checks that nothing was lost.
  bool drain(uint64_t limit);
  bool both_up() const;
  std::string summary() const;

  BenchConfig config;
  Rng rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<RtlEnd> a;
  std::unique_ptr<RtlEnd> b;
  std::unique_ptr<aln::LinkEndpoint> endpoint;
  Channel a_to_far;
  Channel far_to_a;
  Scoreboard a_sent;    // cells from A to the far end
  Scoreboard far_sent;  // cells from the far end to A
  Source a_source;
  Source far_source;
  PopPattern a_pop;
  PopPattern far_pop;
  bool reset_a = false;
  bool reset_b = false;
  uint64_t cycle = 0;
  uint64_t strobes_a = 0;
  uint64_t words_delivered_far = 0;
  bool check_ack_limit = true;
  // Writes made in the cycle the link left UP that never reached the ring
  uint64_t turned_back = 0;
  int max_occupancy[2] = {0, 0};
  uint64_t full_cycles[2] = {0, 0};
  // Follows the flow-control words reaching each RTL end and fails a new
  // cell started under XOFF. Only for channels that damage no words.
  bool check_xoff = false;
  // Words as they reach an RTL receiver (0 is A, 1 is B)
  std::function<void(int end, uint64_t cycle, const Word& word)> on_rx;
  // Called at the end of every cycle, before the cycle count moves on
  std::function<void()> after_step;

 private:
  void step_end(int index);
  void check_end(int index);
  bool pop_now(PopPattern& pattern);
  void update_write_rate(int index);
  void track_flow(int index, const Word& word);

  // Unit parser of the words reaching each RTL end, for the XOFF check
  struct FlowTracker {
    bool synced = false;
    int remaining = 0;
    bool xoff = false;
    uint64_t xoff_since = 0;
    std::deque<std::pair<uint64_t, uint64_t>> xoff_spans;
  };
  FlowTracker flow_[2];

  std::vector<std::string> failures_;
  int prev_state_[2] = {kDown, kDown};
  uint64_t writes_in_life_[2] = {0, 0};
  int since_write_[2] = {100, 100};
  int64_t turnback_check_[2] = {-1, -1};
  double write_rate_[2] = {1.0, 1.0};
  uint64_t write_phase_end_[2] = {0, 0};
  uint64_t endpoint_failures_ = 0;
  // Cells copied in the current life of each RTL end
  std::vector<SentCell> copies_[2];
};

}  // namespace linktb
