// Our cells that go out again under a new link sequence, seen at the ports
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <queue>
#include <string>
#include <unordered_map>
#include <vector>

#include "fabric_if.h"
#include "wire.h"

namespace aln {

// A copied cell must never go back on the link it was copied from while
// another link is in the link mask of its destination (interface
// specification, Hold limit and copies). The ports do not show which link a
// copy came from, so the check takes a cell's placements, each a link, a
// link sequence and a life of that link between two fresh bring-ups, and
// fails when a new placement lands on the link of the cell's latest earlier
// placement in the same life while another link surely held the
// destination in its mask. Optionally every placement that its link does not
// acknowledge must be followed by a placement on another link within a bound,
// or within a later one after a copy of its link that ended early.
class ResprayCheck {
 public:
  struct Params {
    uint64_t reach_age = 16384;
    // Cycles from a placement's first word to the first word of a copy on
    // another link, 0 when the run does not ask for it
    uint64_t held_copy_bound = 0;
    // After an early end: the wait for the next copy, and the cycles from
    // that copy's start to the first word on another link
    uint64_t hold_limit = 0;
    uint64_t copy_terms = 0;
  };

  using Fail = std::function<void(const std::string&)>;

  ResprayCheck(const Params& params, Fail fail);

  // Every cycle: the words the PCS took from our transmitters and the words
  // our receivers took
  void sample_tx(uint64_t cycle, uint32_t strobe, const LinkWords words);
  void sample_rx(uint64_t cycle, uint32_t valid, const LinkWords words);
  void block_reset(uint64_t cycle);

  // Every cycle after the samples, and once at the end of the run with last
  // set: decides every check whose evidence is complete
  void settle(uint64_t now, bool last = false);

  std::string report() const;

 private:
  struct Placement {
    uint64_t first_tx = 0;
    uint64_t earliest_write = 0;
    // Held placements only: the cycle by which a copy must leave, and the
    // latest early end that moved it
    uint64_t deadline = 0;
    uint64_t early_end = 0;
    uint32_t life = 0;
    uint16_t seq = 0;
    int8_t link = 0;
  };

  struct Record {
    uint64_t hash = 0;
    uint64_t last_seen = 0;
    int dst = 0;
    // Every placement, the latest last
    std::vector<Placement> placements;
    // Placements still waiting for a copy on another link
    std::vector<Placement> held;
  };

  // A new placement on the link of the latest earlier one, decided once a
  // departure from UP would show on the wire
  struct Suspect {
    uint64_t key = 0;
    Placement before;
    Placement now;
    uint64_t decide_at = 0;
  };

  struct HeldDue {
    uint64_t due = 0;
    uint64_t key = 0;
    Placement placement;
    bool operator>(const HeldDue& other) const { return due > other.due; }
  };

  struct Span {
    uint64_t from = 0;
    uint64_t until = 0;
    uint64_t mask = 0;
  };

  // A cell of this link that went out again under a new link sequence, on
  // this link or another
  struct Replaced {
    uint64_t at = 0;
    uint32_t life = 0;
    uint16_t seq = 0;
  };

  struct Stretch {
    uint64_t from = 0;
    uint64_t until = 0;
    bool open = true;
  };

  struct PendingReach {
    int seq = 0;
    uint64_t mask = 0;
    uint64_t received = 0;
  };

  struct Parse {
    int words_left = 0;
    int words = 0;
    bool aligned = false;
    uint64_t start = 0;
    WireCell cell;
  };

  struct Link {
    Parse tx;
    Parse rx;
    uint32_t life = 1;
    bool fresh_since_cell = false;
    bool up = false;
    uint64_t life_up = 0;
    int peer_attempt = -1;
    // Cells of the current life by link sequence
    std::vector<uint64_t> first_tx = std::vector<uint64_t>(4096);
    std::vector<uint64_t> seq_hash = std::vector<uint64_t>(4096);
    std::vector<uint32_t> seq_life = std::vector<uint32_t>(4096);
    std::vector<uint16_t> payload = std::vector<uint16_t>(4096);
    // Reachability cells received in this UP, and the masks they set
    std::vector<PendingReach> reach;
    int accepted_reach = -1;
    bool span_open = false;
    Span open;
    uint64_t last_reach = 0;
    std::vector<Span> spans;
    // Acks and Naks of the fabric end in this life (cycle, sequence)
    std::vector<std::pair<uint64_t, int>> fabric_acks;
    std::vector<Replaced> replaced;
    // Stretches out of UP in this life
    std::vector<Stretch> retrains;
  };

  void tx_word(uint64_t cycle, int link, const uint8_t* word);
  void rx_word(uint64_t cycle, int link, const uint8_t* word);
  void cell_sent(int link, const WireCell& cell, uint64_t start);
  void our_training_word(uint64_t cycle, int link, const uint8_t* word);
  void fabric_training_word(uint64_t cycle, int link, const uint8_t* word);
  void leave_up(int link, uint64_t at);
  void our_ack(uint64_t cycle, int link, int seq);
  void apply_reach(int link, const PendingReach& reach, uint64_t at);
  void close_span(int link, uint64_t at);
  uint64_t earliest_write(int link, int seq) const;
  // Some link other than skip had card dst in its mask in every cycle of
  // [from, to], judged at now; the link is returned, or -1
  int other_link_reaching(int skip, int dst, uint64_t from, uint64_t to, uint64_t now) const;
  bool fabric_acked(int link, const Placement& placement, uint64_t by) const;
  uint64_t after_early_end(const Placement& placement, uint64_t now, uint64_t& early_end) const;
  void note_wait(uint64_t key, const Placement& held, int link, uint64_t start);
  void decide_suspect(const Suspect& suspect, uint64_t now);
  void decide_held(const HeldDue& held, uint64_t now);
  static bool identify(const WireCell& cell, const CellHeader& header, uint64_t& key);
  static std::string describe(uint64_t key);

  Params params_;
  Fail fail_;
  Link links_[kNumLinks];
  std::unordered_map<uint64_t, Record> records_;
  std::vector<Suspect> suspects_;
  std::priority_queue<HeldDue, std::vector<HeldDue>, std::greater<HeldDue>> held_due_;
  uint64_t next_prune_ = 0;
  uint64_t resets_ = 0;

  // Totals for the report
  uint64_t cells_[256] = {};
  uint64_t unidentified_[256] = {};
  uint64_t placements_ = 0;
  uint64_t replays_ = 0;
  uint64_t other_link_placements_ = 0;
  uint64_t same_link_after_down_ = 0;
  uint64_t suspects_alone_ = 0;
  uint64_t violations_ = 0;
  uint64_t suspects_undecided_ = 0;
  uint64_t held_checked_ = 0;
  uint64_t held_acked_ = 0;
  uint64_t held_alone_ = 0;
  uint64_t held_failed_link_ = 0;
  uint64_t held_late_ = 0;
  uint64_t held_early_end_ = 0;
  uint64_t held_past_bound_ = 0;
  uint64_t held_undecided_ = 0;
  uint64_t held_worst_ = 0;
  std::string held_worst_text_;
};

}  // namespace aln
