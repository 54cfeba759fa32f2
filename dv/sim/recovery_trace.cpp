// Stages of the cell behind a recovery charge, from the ports and the fabric model
#include "recovery_trace.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "link_endpoint.h"
#include "wire.h"

namespace aln {

namespace {

// Alignment words come every 128 words, about 140 cycles at 92% strobes, and
// wait at most for one cell. A longer silence on a link is a loss of them.
constexpr uint64_t kAlignGap = 200;

// A stage block stays readable with this many lines of each kind
constexpr size_t kMaxCopies = 16;
constexpr size_t kMaxLinkEvents = 24;

const char* const kRegisterStates[] = {"DOWN", "ALIGN", "HANDSHAKE", "UP", "RETRAIN", "FAILED"};
constexpr int kRegisterUp = 3;

const char* register_state(int code) { return code >= 0 && code < 6 ? kRegisterStates[code] : "reserved"; }

std::string delta(uint64_t cycle, uint64_t origin) {
  char text[32];
  if (cycle >= origin) {
    std::snprintf(text, sizeof text, "+%" PRIu64, cycle - origin);
  } else {
    std::snprintf(text, sizeof text, "-%" PRIu64, origin - cycle);
  }
  return text;
}

}  // namespace

RecoveryTrace::RecoveryTrace(int own_card) : own_card_(own_card) {
  for (int link = 0; link < kNumLinks; ++link) {
    tx_[link].aligned = true;
    our_attempt_[link] = -1;
    our_confirm_[link] = -1;
    register_state_[link] = -1;
  }
}

uint32_t RecoveryTrace::cell_key(const CellHeader& header) {
  return static_cast<uint32_t>(header.src_card) << 23 | static_cast<uint32_t>(header.dst_card) << 17 |
         static_cast<uint32_t>(header.tclass) << 14 | static_cast<uint32_t>(header.ctx_seq);
}

// The SOP cell of a packet carries its number in the first eight payload bytes
void RecoveryTrace::note_packet(const WireCell& cell, const CellHeader& header) {
  if (!header.sop || header.payload_bytes < 8) return;
  uint64_t id = 0;
  for (int i = 0; i < 8; ++i) id |= static_cast<uint64_t>(cell.bytes[static_cast<size_t>(kHeaderBytes + i)]) << (8 * i);
  packet_sop_.emplace(id, cell_key(header));
}

void RecoveryTrace::add_cell(uint64_t cycle, int link, const WireCell& cell, CellStep step, uint64_t extra,
                             bool good) {
  CellHeader header = decode_header(cell);
  if (header.unit != kUnitData) return;
  if (good) note_packet(cell, header);
  CellEvent event;
  event.cycle = cycle;
  event.extra = extra;
  event.key = cell_key(header);
  event.step = step;
  event.link = static_cast<int8_t>(link);
  event.good = good;
  cells_.push_back(event);
}

void RecoveryTrace::add_link(uint64_t cycle, int link, Side side, bool leaves_up, const std::string& text) {
  LinkEvent event;
  event.cycle = cycle;
  event.link = link;
  event.side = side;
  event.leaves_up = leaves_up;
  event.text = text;
  links_.push_back(event);
}

FabricTrace RecoveryTrace::fabric_hooks() {
  FabricTrace trace;
  trace.cell_sent = [this](uint64_t cycle, int link, const WireCell& cell, bool replay) {
    add_cell(cycle, link, cell, replay ? CellStep::kFabricReplayed : CellStep::kFabricSent,
             static_cast<uint64_t>(decode_header(cell).link_seq), true);
  };
  trace.cell_accepted = [this](uint64_t cycle, int link, const WireCell& cell, uint64_t arrival) {
    add_cell(cycle, link, cell, CellStep::kFabricAccepted, arrival, true);
  };
  trace.cell_rescued = [this](uint64_t cycle, int link, const WireCell& cell, bool copy) {
    add_cell(cycle, link, cell, copy ? CellStep::kFabricCopied : CellStep::kFabricRescued, 0, true);
  };
  trace.state_changed = [this](uint64_t cycle, int link, const char* state, const char* cause) {
    std::string name = state;
    bool up = name == "UP";
    bool leaves = fabric_state_up_[link] && !up;
    fabric_state_up_[link] = up;
    std::string text = "fabric end enters " + name;
    if (name == "DOWN") text = "fabric end fails";
    if (cause && *cause) text += std::string(" (") + cause + ")";
    add_link(cycle, link, Side::kFabric, leaves, text);
  };
  return trace;
}

// Training words of a new attempt mean that our end left UP (or comes up
// fresh), and an LmConfirm that it entered UP.
void RecoveryTrace::our_training_word(uint64_t cycle, int link, const uint8_t* word) {
  int step = word[1] & 3;
  bool fresh = (word[1] & 4) != 0;
  int id = word[6];
  if (step == 0 || step == 1) {
    if (id == our_attempt_[link]) return;
    our_attempt_[link] = id;
    bool leaves = our_up_by_words_[link];
    our_up_by_words_[link] = false;
    if (fresh) our_fresh_[link].push_back(cycle);
    add_link(cycle, link, Side::kTraining, leaves,
             std::string("our end sends training words of a new attempt, ") + (fresh ? "fresh" : "a retrain") +
                 " (id " + std::to_string(id) + ")");
  } else if (step == 2) {
    if (id == our_confirm_[link]) return;
    our_confirm_[link] = id;
    our_up_by_words_[link] = true;
    add_link(cycle, link, Side::kTraining, false,
             "our end sends LmConfirm and is UP (id " + std::to_string(id) + ")");
  }
}

void RecoveryTrace::sample_tx(uint64_t cycle, uint32_t strobe, const LinkWords words) {
  for (int link = 0; link < kNumLinks; ++link) {
    if (!(strobe & (1u << link))) continue;
    const uint8_t* word = words[link];
    Parse& parse = tx_[link];
    if (parse.words_left > 0) {
      std::copy(word, word + kWordBytes, parse.cell.bytes.begin() + 16 * parse.words);
      ++parse.words;
      if (--parse.words_left == 0) {
        add_cell(parse.start, link, parse.cell, CellStep::kOurSent,
                 static_cast<uint64_t>(decode_header(parse.cell).link_seq), true);
      }
      continue;
    }
    uint8_t unit = word[0];
    int len = word[1] & 0x1f;
    if ((unit >> 4) == 1 && len >= 4 && len <= 16) {
      std::copy(word, word + kWordBytes, parse.cell.bytes.begin());
      parse.cell.len_words = len;
      parse.words = 1;
      parse.words_left = len - 1;
      parse.start = cycle;
    } else if (unit == kUnitLinkMgmt) {
      our_training_word(cycle, link, word);
    } else if (unit == kUnitAck || unit == kUnitNak) {
      our_acks_[link].emplace_back(cycle, word[1] | (word[2] & 0x0f) << 8);
    }
  }
}

void RecoveryTrace::sample_rx(uint64_t cycle, uint32_t valid, const LinkWords words) {
  for (int link = 0; link < kNumLinks; ++link) {
    if (!(valid & (1u << link))) continue;
    Word word;
    std::copy(words[link], words[link] + kWordBytes, word.begin());
    Parse& parse = rx_[link];

    // An alignment word puts the parser on a boundary wherever it was
    if (is_align_word(word)) {
      uint64_t last = last_rx_align_[link];
      if (last > 0 && cycle - last > kAlignGap) {
        add_link(last, link, Side::kAlignment, false,
                 "no alignment word toward us after this one until cycle " + std::to_string(cycle));
      }
      last_rx_align_[link] = cycle;
      parse.aligned = true;
      parse.words_left = 0;
      continue;
    }
    if (!parse.aligned) continue;
    if (parse.words_left > 0) {
      std::copy(word.begin(), word.end(), parse.cell.bytes.begin() + 16 * parse.words);
      ++parse.words;
      if (--parse.words_left == 0) {
        add_cell(cycle, link, parse.cell, CellStep::kOurArrived,
                 static_cast<uint64_t>(decode_header(parse.cell).link_seq), crc_ok(parse.cell));
      }
      continue;
    }
    uint8_t unit = word[0];
    int len = word[1] & 0x1f;
    if ((unit >> 4) == 1 && len >= 4 && len <= 16) {
      std::copy(word.begin(), word.end(), parse.cell.bytes.begin());
      parse.cell.len_words = len;
      parse.words = 1;
      parse.words_left = len - 1;
    } else if (unit != kUnitIdle && unit != kUnitAck && unit != kUnitNak && unit != kUnitFlow &&
               unit != kUnitLinkMgmt) {
      // A framing error: the receiver waits for the next alignment word
      parse.aligned = false;
    }
  }
}

// An Ack or Nak carries NRS - 1, so it covers every sequence up to 2,047
// behind it. A fresh bring-up of our end restarts NRS and ends the search.
uint64_t RecoveryTrace::covering_ack(const CellEvent& copy) const {
  const auto& acks = our_acks_[copy.link];
  const auto& fresh = our_fresh_[copy.link];
  auto restart = std::upper_bound(fresh.begin(), fresh.end(), copy.cycle);
  uint64_t life_end = restart == fresh.end() ? UINT64_MAX : *restart;
  auto ack = std::upper_bound(acks.begin(), acks.end(), std::make_pair(copy.cycle, 0x1000));
  for (; ack != acks.end() && ack->first < life_end; ++ack) {
    int behind = (ack->second - static_cast<int>(copy.extra)) & 0xfff;
    if (behind < 2048) return ack->first;
  }
  return 0;
}

void RecoveryTrace::sample_egress(uint64_t cycle, bool beat) {
  while (egress_beats_.size() <= cycle) egress_beats_.push_back(beats_);
  if (beat) ++beats_;
}

uint64_t RecoveryTrace::beats_between(uint64_t from, uint64_t to) const {
  auto before = [this](uint64_t cycle) {
    if (egress_beats_.empty()) return uint64_t{0};
    return cycle < egress_beats_.size() ? egress_beats_[cycle] : egress_beats_.back();
  };
  return before(to) - before(from);
}

void RecoveryTrace::link_states(uint64_t cycle, int reg, uint32_t value) {
  uint64_t previous = register_read_[reg];
  register_read_[reg] = cycle;
  for (int n = 0; n < 8; ++n) {
    int link = 8 * reg + n;
    if (link >= kNumLinks) break;
    int state = static_cast<int>((value >> (4 * n)) & 0xf);
    int old = register_state_[link];
    if (state == old) continue;
    register_state_[link] = state;
    std::string text = std::string("LINK_STATE shows our end in ") + register_state(state);
    if (old >= 0) text += " (read before at cycle " + std::to_string(previous) + ")";
    add_link(cycle, link, Side::kRegister, old == kRegisterUp, text);
  }
}

std::string RecoveryTrace::stages(const RecoveryCharge& charge, int length, uint64_t disruption,
                                  int disruption_link, const std::string& note, uint64_t now) const {
  std::string out;
  char line[512];
  bool toward_us = charge.dst == own_card_;
  auto stage = [&](const char* name, bool seen, uint64_t cycle, int link, const std::string& text) {
    std::snprintf(line, sizeof line, "recovery-stage %-12s %8s %7s %4s  %s\n", name,
                  seen ? std::to_string(cycle).c_str() : "-", seen ? delta(cycle, disruption).c_str() : "-",
                  link >= 0 ? std::to_string(link).c_str() : "-", text.c_str());
    out += line;
  };

  std::snprintf(line, sizeof line,
                "recovery-stages begin: charge %" PRIu64 " cycles, disruption at cycle %" PRIu64
                ", packet %" PRIu64 " from card %d to card %d class %d (%d bytes), ordered at %" PRIu64
                ", waiting since %" PRIu64 ", released at %" PRIu64 "\n",
                charge.wait, disruption, charge.packet, charge.src, charge.dst, charge.tclass, length,
                charge.ordered, charge.waiting_since, charge.delivered);
  out += line;

  // The cells of the packet, from the key of its SOP cell
  auto found = packet_sop_.find(charge.packet);
  if (found == packet_sop_.end()) {
    stage("disruption", true, disruption, disruption_link, note);
    out += "recovery-stage note: no cell of the packet was seen on a link\nrecovery-stages end\n";
    return out;
  }
  int cells = packet_cells(length);
  uint32_t sop = found->second;
  uint32_t context = sop & ~static_cast<uint32_t>(kCtxSeqMask);
  std::vector<uint32_t> keys;
  for (int k = 0; k < cells; ++k) keys.push_back(context | ((sop + static_cast<uint32_t>(k)) & kCtxSeqMask));
  std::vector<std::vector<CellEvent>> events(keys.size());
  for (const CellEvent& event : cells_) {
    if (event.cycle < charge.ordered || event.cycle > charge.delivered) continue;
    auto at = std::find(keys.begin(), keys.end(), event.key);
    if (at != keys.end()) events[static_cast<size_t>(at - keys.begin())].push_back(event);
  }

  // Arrival of each cell at the destination card's receiver. Toward a peer
  // the fabric end's acceptance is exact. At our receiver a copy was taken
  // by its link when a later Ack or Nak of ours covers its link sequence and
  // no other good copy of that sequence came in between. The first copy so
  // taken counts, since the reorder unit drops later ones as duplicates.
  // Without such an Ack the last good copy before the release stands for it.
  auto taken = [&](const std::vector<CellEvent>& list, const CellEvent& copy) {
    uint64_t ack = covering_ack(copy);
    if (ack == 0) return false;
    for (const CellEvent& other : list) {
      if (other.step == CellStep::kOurArrived && other.good && other.link == copy.link &&
          other.extra == copy.extra && other.cycle > copy.cycle && other.cycle < ack) {
        return false;
      }
    }
    return true;
  };
  auto arrival_of = [&](const std::vector<CellEvent>& list, CellEvent& chosen, bool& confirmed) {
    bool any = false;
    confirmed = false;
    for (const CellEvent& event : list) {
      if (toward_us) {
        if (event.step != CellStep::kOurArrived || !event.good) continue;
        chosen = event;
        any = true;
        confirmed = taken(list, event);
        if (confirmed) break;
      } else if (event.step == CellStep::kFabricAccepted && event.extra > 0 && !any) {
        chosen = event;
        any = true;
        confirmed = true;
      }
    }
    return any;
  };
  size_t waiting = 0;
  uint64_t latest = 0;
  bool any_arrival = false;
  for (size_t k = 0; k < events.size(); ++k) {
    std::stable_sort(events[k].begin(), events[k].end(),
                     [](const CellEvent& a, const CellEvent& b) { return a.cycle < b.cycle; });
    CellEvent chosen;
    bool confirmed = false;
    if (!arrival_of(events[k], chosen, confirmed)) continue;
    uint64_t at = toward_us ? chosen.cycle : chosen.extra;
    if (!any_arrival || at >= latest) {
      latest = at;
      waiting = k;
      any_arrival = true;
    }
  }
  const std::vector<CellEvent>& list = events[waiting];
  std::snprintf(line, sizeof line,
                "recovery-stages cell: %d of %d, context sequence %u, %s, %s\n", static_cast<int>(waiting) + 1,
                cells, keys[waiting] & kCtxSeqMask, toward_us ? "toward us" : "toward a peer",
                any_arrival ? "the last of its packet to arrive" : "no cell of the packet arrived");

  out += line;

  // Sends on the link that first carried the cell, and on others after it
  CellStep send_step = toward_us ? CellStep::kFabricSent : CellStep::kOurSent;
  const CellEvent* first = nullptr;
  const CellEvent* respray = nullptr;
  const CellEvent* rescue = nullptr;
  int replays = 0;
  uint64_t last_replay = 0;
  for (const CellEvent& event : list) {
    bool send = event.step == send_step || (toward_us && event.step == CellStep::kFabricReplayed);
    if (send && !first) {
      first = &event;
      continue;
    }
    if (!first) continue;
    if (send && event.link != first->link && !respray) respray = &event;
    if (send && event.link == first->link && !respray) {
      ++replays;
      last_replay = event.cycle;
    }
    bool handed = event.step == CellStep::kFabricRescued || event.step == CellStep::kFabricCopied;
    if (handed && toward_us && !rescue) rescue = &event;
  }
  CellEvent arrived;
  bool confirmed = false;
  bool has_arrival = arrival_of(list, arrived, confirmed);
  uint64_t arrival = has_arrival ? (toward_us ? arrived.cycle : arrived.extra) : 0;
  int holding = first ? first->link : -1;
  uint64_t span_from = first ? first->cycle : charge.waiting_since;
  uint64_t span_to = respray ? respray->cycle : (has_arrival ? arrival : charge.delivered);

  stage("disruption", true, disruption, disruption_link, note);
  stage("ordered", true, charge.ordered, -1,
        toward_us ? "the peer hands the packet to the fabric" : "first beat accepted on our ingress stream");
  stage("first_send", first != nullptr, first ? first->cycle : 0, holding,
        toward_us ? "the fabric end starts the cell toward us" : "our transmitter starts the cell");

  // Detection on the holding link at either end, and the silence on the wire
  std::vector<LinkEvent> nearby;
  for (const LinkEvent& event : links_) {
    if (event.link == holding || event.link == disruption_link) nearby.push_back(event);
  }
  std::stable_sort(nearby.begin(), nearby.end(),
                   [](const LinkEvent& a, const LinkEvent& b) { return a.cycle < b.cycle; });
  auto find_link = [&](Side side, bool leaving) -> const LinkEvent* {
    for (const LinkEvent& event : nearby) {
      if (event.link != holding || event.side != side) continue;
      if (leaving && !event.leaves_up) continue;
      uint64_t from = side == Side::kAlignment ? (span_from > kAlignGap ? span_from - kAlignGap : 0) : span_from;
      if (event.cycle >= from && event.cycle <= span_to) return &event;
    }
    return nullptr;
  };
  const LinkEvent* fabric_detect = find_link(Side::kFabric, true);
  const LinkEvent* register_detect = find_link(Side::kRegister, true);
  const LinkEvent* words_detect = find_link(Side::kTraining, true);
  const LinkEvent* silence = find_link(Side::kAlignment, false);
  std::string none = "no change of state on the holding link while it held the cell";
  stage("detection", fabric_detect != nullptr, fabric_detect ? fabric_detect->cycle : 0, holding,
        fabric_detect ? fabric_detect->text : "fabric end: " + none);
  stage("detection", register_detect != nullptr, register_detect ? register_detect->cycle : 0, holding,
        register_detect ? register_detect->text : "our end, LINK_STATE: " + none);
  stage("detection", words_detect != nullptr, words_detect ? words_detect->cycle : 0, holding,
        words_detect ? words_detect->text : "our end, training words: " + none);
  if (silence) {
    stage("align_loss", true, silence->cycle, holding, silence->text);
  } else if (holding >= 0 && last_rx_align_[holding] + kAlignGap < now && last_rx_align_[holding] <= span_to) {
    stage("align_loss", true, last_rx_align_[holding], holding,
          "no alignment word toward us after this one until the end of the run");
  } else {
    stage("align_loss", false, 0, holding, "alignment words toward us kept coming on the holding link");
  }

  if (toward_us) {
    stage("rescue_read", rescue != nullptr, rescue ? rescue->cycle : 0, holding,
          !rescue ? "the fabric end neither rescued nor copied the cell"
          : rescue->step == CellStep::kFabricCopied ? "the fabric end hands over a copy of the cell"
                                                    : "the fabric end hands the cell back for re-spray");
  } else {
    stage("rescue_read", false, 0, holding, "not visible at the ports (our ring's rescue readout)");
  }
  if (replays > 0) {
    stage("replay", true, last_replay, holding,
          "sent again on the holding link " + std::to_string(replays) + " times, the last at this cycle");
  }
  stage("respray", respray != nullptr, respray ? respray->cycle : 0, respray ? respray->link : -1,
        respray ? (toward_us ? "the fabric end starts the cell on another link"
                             : "our transmitter starts the cell on another link")
                : "the cell stayed on the link that first carried it");
  if (toward_us) {
    stage("arrival", has_arrival, arrival, has_arrival ? arrived.link : -1,
          !has_arrival ? "no good copy reached our receiver"
          : confirmed  ? "last word at our receiver of the copy our link took (covered by our Ack or Nak at cycle " +
                            std::to_string(covering_ack(arrived)) + ")"
                       : "last word at our receiver of the last good copy before the release (no Ack of ours covers it)");
    stage("merge_pick", false, 0, -1, "not visible at the ports");
    stage("release", true, charge.delivered, -1, "last beat of the packet on the egress stream");
    if (has_arrival && arrival < charge.delivered) {
      uint64_t span = charge.delivered - arrival;
      uint64_t beats = beats_between(arrival + 1, charge.delivered + 1);
      std::snprintf(line, sizeof line,
                    "recovery-egress %" PRIu64 " beats in the %" PRIu64 " cycles from the arrival to the release (%.0f%%)\n",
                    beats, span, 100.0 * static_cast<double>(beats) / static_cast<double>(span));
      out += line;
    }
  } else {
    stage("arrival", has_arrival, arrival, has_arrival ? arrived.link : -1,
          has_arrival ? "at the destination card's receiver, accepted by the fabric end at cycle " +
                            std::to_string(arrived.cycle)
                      : "the fabric end accepted no copy");
    stage("merge_pick", false, 0, -1, "the destination is a peer model without a merge");
    stage("release", true, charge.delivered, -1, "the destination card releases the packet");
  }

  // Every copy of the cell, then the link events of the holding and the disrupted link
  static const char* const kSteps[] = {"our transmitter starts it",      "its last word reaches our receiver",
                                       "the fabric end starts it",       "the fabric end sends it again",
                                       "the fabric end accepts it",      "the fabric end hands it to re-spray",
                                       "the fabric end hands over a copy"};
  size_t copies = 0;
  for (const CellEvent& event : list) {
    if (++copies > kMaxCopies) break;
    std::string text = kSteps[static_cast<int>(event.step)];
    if (event.step == CellStep::kOurArrived) {
      text += !event.good ? ", CRC-32 bad" : taken(list, event) ? ", CRC-32 good, taken by the link" : ", CRC-32 good";
    }
    if (event.step != CellStep::kFabricRescued && event.step != CellStep::kFabricCopied &&
        event.step != CellStep::kFabricAccepted) {
      text += ", link sequence " + std::to_string(event.extra);
    }
    std::snprintf(line, sizeof line, "recovery-copy %8" PRIu64 " %7s %4d  %s\n", event.cycle,
                  delta(event.cycle, disruption).c_str(), event.link, text.c_str());
    out += line;
  }
  uint64_t from = std::min(disruption, span_from);
  size_t printed = 0;
  for (const LinkEvent& event : nearby) {
    if (event.cycle + kAlignGap < from || event.cycle > charge.delivered) continue;
    if (++printed > kMaxLinkEvents) break;
    std::snprintf(line, sizeof line, "recovery-link %8" PRIu64 " %7s %4d  %s\n", event.cycle,
                  delta(event.cycle, disruption).c_str(), event.link, event.text.c_str());
    out += line;
  }
  out += "recovery-stages end\n";
  return out;
}

}  // namespace aln
