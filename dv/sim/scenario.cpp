// Fabric scenarios: options, timed link events and their checks
#include "scenario.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "wire.h"

namespace aln {

namespace {

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::string part;
  std::istringstream stream(text);
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

uint64_t number(const std::string& text) { return std::strtoull(text.c_str(), nullptr, 0); }

const char* kMalformedKinds[] = {"length", "dest", "type"};

}  // namespace

void Scenario::fail_parse(const std::string& option, const std::string& value) const {
  std::fprintf(stderr, "bad value for %s: %s\n", option.c_str(), value.c_str());
  std::exit(2);
}

const char* Scenario::usage() {
  return "fabric scenario options (cycles are absolute, L is one of our links, 0..23 or 0..3 when reduced):\n"
         "  --link-kill L@C[:both|in|out]   link dark from C on, both ways or one (in is toward us)\n"
         "  --link-return L@C               a dark link carries words again from C\n"
         "  --kill-in-replay L@C[:DELAY]    corrupt a cell each way at C, kill DELAY cycles after the\n"
         "                                  fabric's Nak, inside our replay (default 74)\n"
         "  --link-flap L@C:DARK:PERIOD:N   N times, every PERIOD cycles, dark both ways for DARK cycles\n"
         "  --link-xoff L@C:LEN             the fabric element holds the link off with XOFF for LEN cycles\n"
         "  --lose-acks L@C:LEN             the fabric element's Acks and Naks toward us on the link are\n"
         "                                  lost for LEN cycles\n"
         "  --error-burst L@C:LEN:RATE[:both|in|out]  cell error probability RATE for LEN cycles\n"
         "  --kill-series L,L,...@C:GAP     kill the links one after another, GAP cycles apart\n"
         "  --corrupt-cells L@C:N:GAP[:both|in|out]  corrupt a payload word of the next cell, N times,\n"
         "                                  GAP cycles apart\n"
         "  --drop-cells credit|voq-state@C[:COUNT[:PERIOD[:SRC[:DST]]]]  drop control cells in the\n"
         "                                  fabric, every PERIOD-th match, at most COUNT (SRC, DST: card)\n"
         "  --malformed length|dest|type@C[:CARD]  a malformed cell from peer CARD toward us\n"
         "  --lose-data N@C[:CARD]          a fabric element loses for good the next N data cells\n"
         "                                  toward us from C on (from peer CARD only, if given)\n"
         "  --lose-data-rate P@FROM:UNTIL[:CARD]  a fabric element loses for good each data cell toward\n"
         "                                  us that reaches it in [FROM, UNTIL) with probability P\n"
         "  --expect-damped L@FROM:UNTIL    link L stays out of UP at the fabric end in that span\n"
         "  --expect-retrain L              the fabric end of L joins at least one retrain\n"
         "  --expect-up L@C                 link L is UP again by C and carries cells after C\n";
}

int Scenario::parse(int argc, char** argv, int i) {
  std::string option = argv[i];
  static const char* kOptions[] = {"--link-kill",   "--link-return", "--kill-in-replay", "--link-flap",
                                   "--link-xoff",   "--error-burst", "--kill-series",    "--drop-cells",
                                   "--malformed",   "--expect-damped", "--expect-retrain", "--expect-up",
                                   "--lose-data",   "--corrupt-cells", "--lose-data-rate", "--lose-acks"};
  bool known = false;
  for (const char* name : kOptions) known = known || option == name;
  if (!known) return 0;
  if (i + 1 >= argc) fail_parse(option, "(missing)");
  std::string value = argv[i + 1];

  if (option == "--expect-retrain") {
    Expectation expectation;
    expectation.kind = Expectation::kRetrain;
    expectation.link = static_cast<int>(number(value));
    expectations_.push_back(expectation);
    return 2;
  }

  size_t at = value.find('@');
  if (at == std::string::npos) fail_parse(option, value);
  std::string head = value.substr(0, at);
  std::vector<std::string> tail = split(value.substr(at + 1), ':');
  if (tail.empty()) fail_parse(option, value);
  uint64_t cycle = number(tail[0]);
  int link = static_cast<int>(number(head));
  auto direction_of = [&](size_t index) {
    if (tail.size() <= index || tail[index] == "both") return LinkDirection::kBoth;
    if (tail[index] == "in") return LinkDirection::kToUs;
    if (tail[index] == "out") return LinkDirection::kToFabric;
    fail_parse(option, value);
    return LinkDirection::kBoth;
  };

  if (option == "--lose-data") {
    LoseRule rule;
    rule.count = number(head);
    rule.from = cycle;
    if (tail.size() > 1) rule.src_card = static_cast<int>(number(tail[1]));
    if (rule.count == 0 || rule.src_card >= kNumCards) fail_parse(option, value);
    loses_.push_back(rule);
    return 2;
  }
  if (option == "--lose-data-rate") {
    LoseRule rule;
    rule.probability = std::strtod(head.c_str(), nullptr);
    rule.from = cycle;
    if (tail.size() < 2) fail_parse(option, value);
    rule.until = number(tail[1]);
    if (tail.size() > 2) rule.src_card = static_cast<int>(number(tail[2]));
    if (rule.probability <= 0.0 || rule.probability > 1.0 || rule.until <= rule.from || rule.src_card >= kNumCards) {
      fail_parse(option, value);
    }
    loses_.push_back(rule);
    return 2;
  }

  Event event;
  event.cycle = cycle;
  event.link = link;
  if (option == "--link-kill") {
    event.action = Action::kDark;
    event.direction = direction_of(1);
    event.disruption = true;
    add(event);
  } else if (option == "--link-return") {
    event.action = Action::kLight;
    event.disruption = true;
    add(event);
  } else if (option == "--kill-in-replay") {
    ReplayKill kill;
    kill.link = link;
    kill.start = cycle;
    if (tail.size() > 1) kill.delay = number(tail[1]);
    replay_kills_.push_back(kill);
  } else if (option == "--link-flap") {
    if (tail.size() < 4) fail_parse(option, value);
    uint64_t dark = number(tail[1]);
    uint64_t period = number(tail[2]);
    uint64_t count = number(tail[3]);
    for (uint64_t n = 0; n < count; ++n) {
      event.cycle = cycle + n * period;
      event.action = Action::kDark;
      event.disruption = true;
      add(event);
      event.cycle += dark;
      event.action = Action::kLight;
      add(event);
    }
  } else if (option == "--link-xoff") {
    if (tail.size() < 2) fail_parse(option, value);
    event.action = Action::kHold;
    event.disruption = true;
    event.length = number(tail[1]);
    add(event);
    event.cycle = cycle + number(tail[1]);
    event.action = Action::kRelease;
    event.disruption = false;
    add(event);
  } else if (option == "--lose-acks") {
    if (tail.size() < 2) fail_parse(option, value);
    event.action = Action::kLoseAcks;
    event.disruption = true;
    event.length = number(tail[1]);
    add(event);
    event.cycle = cycle + number(tail[1]);
    event.action = Action::kKeepAcks;
    event.disruption = false;
    add(event);
  } else if (option == "--error-burst") {
    if (tail.size() < 3) fail_parse(option, value);
    event.action = Action::kErrorRate;
    event.rate = std::strtod(tail[2].c_str(), nullptr);
    event.direction = direction_of(3);
    event.disruption = true;
    event.length = number(tail[1]);
    add(event);
    event.cycle = cycle + number(tail[1]);
    event.rate = -1.0;
    event.disruption = false;
    add(event);
  } else if (option == "--kill-series") {
    if (tail.size() < 2) fail_parse(option, value);
    uint64_t gap = number(tail[1]);
    std::vector<std::string> links = split(head, ',');
    for (size_t n = 0; n < links.size(); ++n) {
      event.link = static_cast<int>(number(links[n]));
      event.cycle = cycle + n * gap;
      event.action = Action::kDark;
      event.disruption = true;
      add(event);
    }
  } else if (option == "--corrupt-cells") {
    if (tail.size() < 3) fail_parse(option, value);
    uint64_t count = number(tail[1]);
    uint64_t gap = number(tail[2]);
    event.action = Action::kCorrupt;
    event.direction = direction_of(3);
    event.payload_only = true;
    for (uint64_t n = 0; n < count; ++n) {
      event.cycle = cycle + n * gap;
      add(event);
    }
  } else if (option == "--drop-cells") {
    DropRule rule;
    if (head == "credit") {
      rule.unit = kUnitCredit;
    } else if (head == "voq-state") {
      rule.unit = kUnitVoqState;
    } else {
      fail_parse(option, value);
    }
    rule.from = cycle;
    if (tail.size() > 1) rule.count = number(tail[1]);
    if (tail.size() > 2) rule.period = number(tail[2]);
    if (tail.size() > 3) rule.src_card = static_cast<int>(number(tail[3]));
    if (tail.size() > 4) rule.dst_card = static_cast<int>(number(tail[4]));
    drops_.push_back(rule);
  } else if (option == "--malformed") {
    event.action = Action::kMalformed;
    event.kind = -1;
    for (int kind = 0; kind < 3; ++kind) {
      if (head == kMalformedKinds[kind]) event.kind = kind;
    }
    if (event.kind < 0) fail_parse(option, value);
    event.card = tail.size() > 1 ? static_cast<int>(number(tail[1])) : 1;
    event.link = 0;
    add(event);
  } else {
    Expectation expectation;
    expectation.link = link;
    expectation.from = cycle;
    if (option == "--expect-damped") {
      if (tail.size() < 2) fail_parse(option, value);
      expectation.kind = Expectation::kDamped;
      expectation.until = number(tail[1]);
    } else {
      expectation.kind = Expectation::kUp;
    }
    expectations_.push_back(expectation);
  }
  if (link < 0 || link >= kNumLinks) fail_parse(option, value);
  return 2;
}

void Scenario::apply(FabricIf& fabric) {
  own_card_ = fabric.own_card();
  for (const DropRule& rule : drops_) fabric.add_drop_rule(rule);
  for (const LoseRule& rule : loses_) {
    if (rule.probability > 0.0) {
      fabric.lose_data_rate(rule.src_card, rule.from, rule.until, rule.probability);
    } else {
      fabric.lose_data(rule.src_card, rule.from, rule.count);
    }
  }
  watches_.assign(expectations_.size(), Watch{});
}

void Scenario::tick(uint64_t cycle, FabricIf& fabric) {
  for (const Event& event : events_) {
    if (event.cycle != cycle) continue;
    if (event.disruption) note_disruption(cycle, event.link, describe(event));
    switch (event.action) {
      case Action::kDark:
        fabric.set_dark(event.link, event.direction, true);
        break;
      case Action::kLight:
        fabric.set_dark(event.link, LinkDirection::kBoth, false);
        break;
      case Action::kErrorRate:
        fabric.set_error_rate(event.link, event.direction, event.rate);
        break;
      case Action::kHold:
        fabric.hold_receive(event.link, true);
        break;
      case Action::kRelease:
        fabric.hold_receive(event.link, false);
        break;
      case Action::kLoseAcks:
        fabric.lose_acks(event.link, true);
        break;
      case Action::kKeepAcks:
        fabric.lose_acks(event.link, false);
        break;
      case Action::kCorrupt:
        fabric.corrupt_next_cell(event.link, event.direction, event.payload_only);
        break;
      case Action::kMalformed: {
        CellHeader header;
        header.unit = kUnitData;
        header.src_card = event.card;
        header.dst_card = own_card_;
        header.sop = true;
        header.eop = true;
        header.payload_bytes = 100;
        header.len_words = cell_words(header.payload_bytes);
        if (event.kind == 0) header.len_words = 16;
        if (event.kind == 1) header.dst_card = (own_card_ + 1) % kNumCards;
        if (event.kind == 2) header.unit = 0x17;
        WireCell cell;
        cell.len_words = header.len_words;
        encode_header(cell, header);
        seal_cell(cell);
        fabric.push_from_peer(event.card, cell);
        ++malformed_sent_[event.kind];
        malformed_headers_.push_back(header);
        break;
      }
    }
  }

  for (ReplayKill& kill : replay_kills_) {
    if (kill.done) continue;
    if (!kill.armed && cycle == kill.start) {
      kill.naks_before = fabric.link_status(kill.link).naks_sent;
      fabric.corrupt_next_cell(kill.link, LinkDirection::kBoth);
      kill.armed = true;
    } else if (kill.armed && kill.kill_at == 0 && fabric.link_status(kill.link).naks_sent > kill.naks_before) {
      kill.kill_at = cycle + kill.delay;
    } else if (kill.kill_at != 0 && cycle == kill.kill_at) {
      fabric.set_dark(kill.link, LinkDirection::kBoth, true);
      note_disruption(cycle, kill.link,
                      "link " + std::to_string(kill.link) + " dark both ways inside a replay");
      kill.done = true;
    }
  }

  for (size_t n = 0; n < expectations_.size(); ++n) {
    const Expectation& expectation = expectations_[n];
    Watch& watch = watches_[n];
    FabricLinkStatus status = fabric.link_status(expectation.link);
    if (!watch.started) {
      watch.started = true;
      watch.retrains_at_start = status.retrains;
    }
    if (cycle == expectation.from) {
      watch.ups_at_from = status.link_ups;
      watch.received_at_from = status.cells_received;
    }
    if (expectation.kind == Expectation::kDamped && cycle >= expectation.from && cycle < expectation.until &&
        status.up) {
      watch.up_seen_inside = true;
    }
    if (expectation.kind == Expectation::kRetrain) watch.up_at_until = status.retrains > watch.retrains_at_start;
    if (expectation.kind == Expectation::kUp && cycle >= expectation.from) {
      watch.checked = true;
      watch.up_at_until = status.up;
      watch.received_at_until = status.cells_received;
    }
    if (expectation.kind == Expectation::kDamped && cycle == expectation.until) watch.checked = true;
  }
}

std::vector<uint64_t> Scenario::disruption_cycles() const { return disruptions_; }

bool Scenario::disrupts() const {
  for (const Event& event : events_) {
    if (event.disruption) return true;
  }
  return !replay_kills_.empty();
}

void Scenario::note_disruption(uint64_t cycle, int link, const std::string& note) {
  disruptions_.push_back(cycle);
  disruption_notes_.push_back(note);
  disruption_links_.push_back(link);
}

std::string Scenario::describe(const Event& event) {
  static const char* const kDirections[] = {"both ways", "toward the fabric", "toward us"};
  std::string link = "link " + std::to_string(event.link);
  const char* direction = kDirections[static_cast<int>(event.direction)];
  char rate[32];
  std::snprintf(rate, sizeof rate, "%g", event.rate);
  switch (event.action) {
    case Action::kDark:
      return link + " dark " + direction;
    case Action::kLight:
      return link + " carries words again";
    case Action::kErrorRate:
      return "error burst on " + link + ", cell error probability " + rate + " " + direction + " for " +
             std::to_string(event.length) + " cycles";
    case Action::kHold:
      return "XOFF hold of " + link + " for " + std::to_string(event.length) + " cycles";
    case Action::kLoseAcks:
      return "Acks and Naks toward us on " + link + " lost for " + std::to_string(event.length) + " cycles";
    default:
      return link;
  }
}

std::vector<int> Scenario::watched_links() const {
  std::vector<int> links;
  for (const Expectation& expectation : expectations_) links.push_back(expectation.link);
  return links;
}

std::string Scenario::check(const FabricIf& fabric) const {
  (void)fabric;
  for (const ReplayKill& kill : replay_kills_) {
    if (!kill.done) return "kill in a replay on link " + std::to_string(kill.link) + ": no Nak came, nothing killed";
  }
  for (size_t n = 0; n < expectations_.size(); ++n) {
    const Expectation& expectation = expectations_[n];
    const Watch& watch = watches_[n];
    std::string link = "link " + std::to_string(expectation.link);
    switch (expectation.kind) {
      case Expectation::kDamped:
        if (!watch.checked) return link + ": the run ended before the damping span did";
        if (watch.up_seen_inside) return link + ": UP inside the span where it should stay damped";
        break;
      case Expectation::kRetrain:
        if (!watch.up_at_until) return link + ": the fabric end never joined a retrain";
        break;
      case Expectation::kUp:
        if (!watch.checked) return link + ": the run ended before the cycle it should be UP again";
        if (!watch.up_at_until) return link + ": not UP again at the end of the run";
        if (watch.received_at_until <= watch.received_at_from) return link + ": UP again but carries no cells";
        break;
    }
  }
  return {};
}

std::string Scenario::report(const FabricIf& fabric) const {
  std::ostringstream out;
  bool any = false;
  for (size_t n = 0; n < drops_.size(); ++n) {
    out << (any ? "\n" : "") << "scenario: dropped " << fabric.dropped_cells(static_cast<int>(n)) << " "
        << (drops_[n].unit == kUnitCredit ? "credit" : "VOQ-state") << " cells, the last at cycle "
        << fabric.last_drop_cycle(static_cast<int>(n));
    any = true;
  }
  for (const ReplayKill& kill : replay_kills_) {
    out << (any ? "\n" : "") << "scenario: link " << kill.link << " killed at " << kill.kill_at << ", "
        << kill.delay << " cycles after the fabric's Nak";
    any = true;
  }
  for (int kind = 0; kind < 3; ++kind) {
    if (malformed_sent_[kind] == 0) continue;
    out << (any ? "\n" : "") << "scenario: " << malformed_sent_[kind] << " malformed cells (" << kMalformedKinds[kind]
        << ") sent toward us";
    any = true;
  }
  uint64_t clean = 0;
  for (int link = 0; link < kNumLinks; ++link) clean += fabric.clean_link_naks(link);
  if (!events_.empty() || !replay_kills_.empty() || clean > 0) {
    out << (any ? "\n" : "") << "scenario: Naks from us on clean links " << clean;
  }
  return out.str();
}

}  // namespace aln
