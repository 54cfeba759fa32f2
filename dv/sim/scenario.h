// Fabric scenarios of a top-level run: link kills and returns, flaps, error bursts, cell drops and losses
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fabric_if.h"
#include "wire.h"

namespace aln {

class Scenario {
 public:
  // Takes the option at argv[i] (and its value); returns how many arguments it used, 0 if none.
  int parse(int argc, char** argv, int i);

  // Option lines for the usage text
  static const char* usage();

  // Once, right after the fabric is made
  void apply(FabricIf& fabric);

  // Once per cycle, before FabricIf::drive
  void tick(uint64_t cycle, FabricIf& fabric);

  // Cycles at which a link left service, for the recovery measure
  std::vector<uint64_t> disruption_cycles() const;
  // What each of those disruptions was, and its link
  const std::vector<std::string>& disruption_notes() const { return disruption_notes_; }
  const std::vector<int>& disruption_links() const { return disruption_links_; }
  // The scenario has at least one disruption
  bool disrupts() const;
  // Links named in an expectation, whose block counters the run prints
  std::vector<int> watched_links() const;

  // End of run: empty when every scenario check holds, otherwise the reason
  std::string check(const FabricIf& fabric) const;

  // Lines for the run summary
  std::string report(const FabricIf& fabric) const;

  // Control cells are dropped inside the fabric
  bool drops_control() const { return !drops_.empty(); }
  bool drops_voq_state() const {
    for (const DropRule& rule : drops_) {
      if (rule.unit == kUnitVoqState) return true;
    }
    return false;
  }

  // Malformed cells sent toward us, by kind: 0 length, 1 destination, 2 type
  uint64_t malformed_sent(int kind) const { return malformed_sent_[kind]; }
  // Headers of the malformed cells, in the order they were sent
  const std::vector<CellHeader>& malformed_headers() const { return malformed_headers_; }

 private:
  enum class Action { kDark, kLight, kErrorRate, kHold, kRelease, kCorrupt, kMalformed, kLoseAcks, kKeepAcks };

  struct Event {
    uint64_t cycle = 0;
    Action action = Action::kDark;
    int link = 0;
    LinkDirection direction = LinkDirection::kBoth;
    double rate = 0.0;
    int kind = 0;  // malformed variant
    int card = 0;
    bool disruption = false;
    bool payload_only = false;
    uint64_t length = 0;
  };

  // A kill timed into the replay that a corrupted cell causes
  struct ReplayKill {
    int link = 0;
    uint64_t start = 0;
    uint64_t delay = 74;
    uint64_t naks_before = 0;
    uint64_t kill_at = 0;
    bool armed = false;
    bool done = false;
  };

  struct Expectation {
    enum Kind { kDamped, kRetrain, kUp } kind = kUp;
    int link = 0;
    uint64_t from = 0;
    uint64_t until = 0;
  };

  void add(const Event& event) { events_.push_back(event); }
  void fail_parse(const std::string& option, const std::string& value) const;

  std::vector<Event> events_;
  std::vector<ReplayKill> replay_kills_;
  std::vector<Expectation> expectations_;
  struct LoseRule {
    int src_card = -1;
    uint64_t from = 0;
    uint64_t count = 0;
    uint64_t until = 0;
    double probability = 0.0;
  };

  std::vector<DropRule> drops_;
  std::vector<LoseRule> loses_;
  void note_disruption(uint64_t cycle, int link, const std::string& note);
  static std::string describe(const Event& event);

  std::vector<uint64_t> disruptions_;
  std::vector<std::string> disruption_notes_;
  std::vector<int> disruption_links_;
  int own_card_ = 5;
  uint64_t malformed_sent_[3] = {};
  std::vector<CellHeader> malformed_headers_;

  // Live observations behind the expectations
  struct Watch {
    uint64_t retrains_at_start = 0;
    uint64_t ups_at_from = 0;
    uint64_t received_at_from = 0;
    bool started = false;
    bool up_seen_inside = false;
    bool up_at_until = false;
    uint64_t received_at_until = 0;
    bool checked = false;
  };
  std::vector<Watch> watches_;
};

}  // namespace aln
