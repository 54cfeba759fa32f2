// Our cells that go out again under a new link sequence, seen at the ports
#include "respray_check.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "link_endpoint.h"

namespace aln {

namespace {

// Our end's first training word after it leaves UP follows at most the four
// words queued at a failure, the rest of a cell and the output pipeline
constexpr uint64_t kLeaveLag = 64;
// The transmitter counts a cell as sent a few cycles before the PCS takes
// its first word
constexpr uint64_t kWriteSlack = 16;
// From our Ack of a reachability cell to the spray's use of its mask
constexpr uint64_t kMaskSlack = 32;
// The spray writes no cell behind this many bytes not yet sent
constexpr uint64_t kUnsentLimit = 256;
// A copy ends early 16 cycles after the spray took its last cell, and the
// reader learns of it through its 4-cycle pipeline. The taken cell's first
// word on its new link comes after the take, so its first word plus 20 is
// no earlier than the end.
constexpr uint64_t kEarlyEndLag = 16 + 4;
// While a copy is read the spray takes one of its cells at least every 16
// cycles, and a taken cell starts within 38 cycles on its new link, so the
// cells of one copy start less than 71 cycles apart. Copies of one link
// start at least HOLD_LIMIT apart, except at the entry to a retrain.
constexpr uint64_t kCopyGap = 128;
constexpr uint64_t kPrunePeriod = 4096;
constexpr uint64_t kHorizon = 65536;
constexpr int kSeqMask = 0xfff;
constexpr int kSeqHalf = 2048;
constexpr int kStepConfirm = 2;
constexpr uint64_t kKindMask = 3ull << 60;
constexpr uint64_t kDataKey = 1ull << 60;
constexpr uint64_t kVoqStateKey = 2ull << 60;
constexpr int kEpochLsb = 56;

bool control_crc_ok(const uint8_t* word) {
  uint16_t crc = crc16_ibm3740(word, 14);
  return word[14] == (crc & 0xff) && word[15] == (crc >> 8);
}

// Header and payload with the link sequence cleared, which a copy keeps
uint64_t content_hash(const WireCell& cell, const CellHeader& header) {
  int end = std::min(kHeaderBytes + header.payload_bytes, 16 * cell.len_words - 4);
  uint64_t hash = 1469598103934665603ull;
  for (int i = 0; i < end; ++i) {
    uint8_t byte = cell.bytes[static_cast<size_t>(i)];
    if (i == 2) byte = 0;
    if (i == 3) byte &= 0xf0;
    hash = (hash ^ byte) * 1099511628211ull;
  }
  return hash;
}

bool covers(int ack, int seq) { return ((ack - seq) & kSeqMask) < kSeqHalf; }

}  // namespace

ResprayCheck::ResprayCheck(const Params& params, Fail fail) : params_(params), fail_(std::move(fail)) {
  for (Link& link : links_) link.tx.aligned = true;
}

// Data cells are known by context and context sequence in their session.
// A VOQ-state cell is known by its first entry, whose stamp no other entry
// of that VOQ carries. Credit cells can repeat exactly (a refresh with the
// same receive points, an audit re-sending the same counts), and a
// VOQ-state cell without entries names nothing, so neither is followed.
bool ResprayCheck::identify(const WireCell& cell, const CellHeader& h, uint64_t& key) {
  uint64_t pair = static_cast<uint64_t>(h.src_card) << 48 | static_cast<uint64_t>(h.dst_card) << 40 |
                  static_cast<uint64_t>(h.session) << 28;
  if (h.unit == kUnitData) {
    key = kDataKey | pair | static_cast<uint64_t>(h.tclass) << 32 | static_cast<uint64_t>(h.ctx_seq);
    return true;
  }
  if (h.unit != kUnitVoqState) return false;
  const uint8_t* b = cell.bytes.data();
  if (b[13] == 0 || h.len_words < 2) return false;
  uint64_t port = b[16] & 0xf;
  uint64_t tclass = (b[16] >> 4) & 7;
  uint64_t stamp = static_cast<uint64_t>(b[18] | b[19] << 8);
  key = kVoqStateKey | pair | port << 20 | tclass << 16 | stamp;
  return true;
}

std::string ResprayCheck::describe(uint64_t key) {
  int src = static_cast<int>(key >> 48 & 0x3f);
  int dst = static_cast<int>(key >> 40 & 0x3f);
  int session = static_cast<int>(key >> 28 & 0xf);
  char text[160];
  if ((key & kKindMask) == kDataKey) {
    std::snprintf(text, sizeof text, "data cell %d->%d class %d context sequence 0x%04x session %d", src, dst,
                  static_cast<int>(key >> 32 & 7), static_cast<int>(key & 0x3fff), session);
  } else {
    std::snprintf(text, sizeof text, "VOQ-state cell %d->%d session %d, first entry port %d class %d stamp 0x%04x",
                  src, dst, session, static_cast<int>(key >> 20 & 0xf), static_cast<int>(key >> 16 & 7),
                  static_cast<int>(key & 0xffff));
  }
  return text;
}

void ResprayCheck::sample_tx(uint64_t cycle, uint32_t strobe, const LinkWords words) {
  for (int link = 0; link < kNumLinks; ++link) {
    if (strobe >> link & 1) tx_word(cycle, link, words[link]);
  }
}

void ResprayCheck::sample_rx(uint64_t cycle, uint32_t valid, const LinkWords words) {
  for (int link = 0; link < kNumLinks; ++link) {
    if (valid >> link & 1) rx_word(cycle, link, words[link]);
  }
}

void ResprayCheck::tx_word(uint64_t cycle, int link, const uint8_t* word) {
  Parse& parse = links_[link].tx;
  if (parse.words_left > 0) {
    std::copy(word, word + kWordBytes, parse.cell.bytes.begin() + 16 * parse.words);
    ++parse.words;
    if (--parse.words_left == 0) cell_sent(link, parse.cell, parse.start);
    return;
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
    our_ack(cycle, link, word[1] | (word[2] & 0x0f) << 8);
  }
}

void ResprayCheck::rx_word(uint64_t cycle, int link, const uint8_t* word) {
  Link& state = links_[link];
  Parse& parse = state.rx;
  Word whole;
  std::copy(word, word + kWordBytes, whole.begin());
  if (is_align_word(whole)) {
    parse.aligned = true;
    parse.words_left = 0;
    return;
  }
  if (!parse.aligned) return;
  if (parse.words_left > 0) {
    std::copy(word, word + kWordBytes, parse.cell.bytes.begin() + 16 * parse.words);
    ++parse.words;
    if (--parse.words_left > 0) return;
    CellHeader header = decode_header(parse.cell);
    if (header.unit == kUnitReach && state.up && crc_ok(parse.cell)) {
      PendingReach reach;
      reach.seq = header.link_seq;
      reach.mask = get_bits(parse.cell.bytes.data(), 128, 64);
      reach.received = cycle;
      state.reach.push_back(reach);
    }
    return;
  }
  uint8_t unit = word[0];
  int len = word[1] & 0x1f;
  if ((unit >> 4) == 1 && len >= 4 && len <= 16) {
    std::copy(word, word + kWordBytes, parse.cell.bytes.begin());
    parse.cell.len_words = len;
    parse.words = 1;
    parse.words_left = len - 1;
    return;
  }
  if (unit == kUnitIdle) return;
  if (unit == kUnitAck || unit == kUnitNak || unit == kUnitFlow || unit == kUnitLinkMgmt) {
    if (!control_crc_ok(word)) return;
    if (unit == kUnitLinkMgmt) {
      fabric_training_word(cycle, link, word);
    } else if (unit != kUnitFlow && params_.held_copy_bound > 0) {
      state.fabric_acks.emplace_back(cycle, word[1] | (word[2] & 0x0f) << 8);
    }
    return;
  }
  parse.aligned = false;
}

// Our end sends LmTrain and LmTrainAck only outside UP, and an LmConfirm only
// in UP. A fresh training word means that the link went through DOWN.
void ResprayCheck::our_training_word(uint64_t cycle, int link, const uint8_t* word) {
  Link& state = links_[link];
  int step = word[1] & 3;
  bool fresh = (word[1] & 4) != 0;
  if (step == kStepConfirm) {
    if (!state.up) {
      state.up = true;
      state.reach.clear();
      if (state.life_up == 0) state.life_up = cycle;
      if (!state.retrains.empty() && state.retrains.back().open) {
        state.retrains.back().open = false;
        state.retrains.back().until = cycle;
      }
    }
    return;
  }
  if (step > kStepConfirm) return;
  if (state.up) leave_up(link, cycle > kLeaveLag ? cycle - kLeaveLag : 0);
  if (fresh && !state.fresh_since_cell) {
    ++state.life;
    state.fresh_since_cell = true;
    state.life_up = 0;
    state.fabric_acks.clear();
    state.retrains.clear();
  }
}

// A training word of a new attempt of the fabric end takes our end out of
// UP, whether it joins a retrain or fails. A repeated LmTrainAck of the
// attempt we answered does not.
void ResprayCheck::fabric_training_word(uint64_t cycle, int link, const uint8_t* word) {
  Link& state = links_[link];
  int step = word[1] & 3;
  if (step >= kStepConfirm) return;
  int id = word[6];
  if (state.up && id != state.peer_attempt) leave_up(link, cycle);
  state.peer_attempt = id;
}

void ResprayCheck::leave_up(int link, uint64_t at) {
  Link& state = links_[link];
  state.up = false;
  state.reach.clear();
  close_span(link, at);
  state.retrains.push_back(Stretch{at, 0, true});
}

// Our Ack or Nak carries NEXT_RCV_SEQ - 1, so every reachability cell it
// covers has been accepted and its mask set
void ResprayCheck::our_ack(uint64_t cycle, int link, int seq) {
  Link& state = links_[link];
  if (!state.up) return;
  size_t kept = 0;
  for (const PendingReach& reach : state.reach) {
    if (!covers(seq, reach.seq)) {
      state.reach[kept++] = reach;
      continue;
    }
    if (reach.seq != state.accepted_reach) apply_reach(link, reach, cycle);
    state.accepted_reach = reach.seq;
  }
  state.reach.resize(kept);
}

// A mask holds from our Ack of its cell until the next one arrives, the link
// leaves UP or REACH_AGE passes without a reachability cell. Between the
// arrival of a changed mask and our Ack of it either mask may be in use.
void ResprayCheck::apply_reach(int link, const PendingReach& reach, uint64_t at) {
  Link& state = links_[link];
  if (state.span_open && state.open.mask == reach.mask && reach.received <= state.last_reach + params_.reach_age) {
    state.last_reach = std::max(state.last_reach, reach.received);
    return;
  }
  if (state.span_open) {
    uint64_t expiry = state.last_reach + params_.reach_age;
    uint64_t end = std::min(reach.received, expiry);
    if (end > state.open.from) state.spans.push_back(Span{state.open.from, end, state.open.mask});
    if (reach.received < expiry && at > reach.received) {
      state.spans.push_back(Span{reach.received, std::min(at, expiry), state.open.mask & reach.mask});
    }
  }
  state.span_open = true;
  state.open = Span{at, 0, reach.mask};
  state.last_reach = reach.received;
}

void ResprayCheck::close_span(int link, uint64_t at) {
  Link& state = links_[link];
  if (!state.span_open) return;
  state.span_open = false;
  uint64_t end = std::min(at, state.last_reach + params_.reach_age);
  if (end > state.open.from) state.spans.push_back(Span{state.open.from, end, state.open.mask});
}

void ResprayCheck::block_reset(uint64_t cycle) {
  ++resets_;
  for (int link = 0; link < kNumLinks; ++link) {
    Link& state = links_[link];
    if (state.up) leave_up(link, cycle);
    ++state.life;
    state.fresh_since_cell = true;
    state.life_up = 0;
    state.peer_attempt = -1;
    state.fabric_acks.clear();
    state.retrains.clear();
    state.tx.words_left = 0;
    state.rx.words_left = 0;
    state.rx.aligned = false;
  }
}

// The spray writes a cell only while its link holds less than 256 bytes not
// yet sent, and cells leave in sequence order. So once the cells ahead of
// this one reach 256 payload bytes, the oldest of them had started before
// this one was written. Payload bytes undercount a cell, which only moves
// the bound earlier. Without such cells the bound is the life's first UP.
uint64_t ResprayCheck::earliest_write(int link, int seq) const {
  const Link& state = links_[link];
  auto back = [](uint64_t cycle) { return cycle > kWriteSlack ? cycle - kWriteSlack : 0; };
  uint64_t bytes = 0;
  int oldest = seq;
  for (int ahead = 1; ahead <= 64; ++ahead) {
    int s = (seq - ahead) & kSeqMask;
    if (state.seq_life[static_cast<size_t>(s)] != state.life || state.first_tx[static_cast<size_t>(s)] == 0) {
      return back(state.life_up);
    }
    oldest = s;
    bytes += state.payload[static_cast<size_t>(s)];
    if (bytes >= kUnsentLimit) break;
  }
  return back(state.first_tx[static_cast<size_t>(oldest)]);
}

void ResprayCheck::cell_sent(int link, const WireCell& cell, uint64_t start) {
  Link& state = links_[link];
  state.fresh_since_cell = false;
  CellHeader header = decode_header(cell);
  ++cells_[static_cast<uint8_t>(header.unit)];
  size_t seq = static_cast<size_t>(header.link_seq);
  uint64_t hash = content_hash(cell, header);
  bool replay = state.seq_life[seq] == state.life && state.first_tx[seq] != 0 && state.seq_hash[seq] == hash;
  Placement placement;
  placement.first_tx = start;
  placement.life = state.life;
  placement.seq = static_cast<uint16_t>(seq);
  placement.link = static_cast<int8_t>(link);
  if (!replay) {
    placement.earliest_write = earliest_write(link, static_cast<int>(seq));
    state.seq_life[seq] = state.life;
    state.first_tx[seq] = start;
    state.seq_hash[seq] = hash;
    state.payload[seq] = static_cast<uint16_t>(header.payload_bytes);
  }

  uint64_t key = 0;
  if (!identify(cell, header, key)) {
    ++unidentified_[static_cast<uint8_t>(header.unit)];
    return;
  }
  // Sessions and stamps start again after a block reset
  key |= (resets_ & 0xf) << kEpochLsb;
  if (replay) {
    ++replays_;
    return;
  }
  ++placements_;
  auto found = records_.find(key);
  if (found == records_.end() || found->second.hash != hash) {
    Record record;
    record.hash = hash;
    record.dst = header.dst_card;
    found = records_.insert_or_assign(key, std::move(record)).first;
  } else {
    Record& record = found->second;
    for (size_t n = 0; n < record.held.size();) {
      const Placement& held = record.held[n];
      if (held.link == link || start < held.earliest_write || start > held.deadline) {
        ++n;
        continue;
      }
      note_wait(key, held, link, start);
      record.held.erase(record.held.begin() + static_cast<long>(n));
    }
    const Placement& before = record.placements.back();
    if (before.link != link) {
      links_[before.link].replaced.push_back(Replaced{start, before.life, before.seq});
      ++other_link_placements_;
    } else if (before.life != state.life) {
      ++same_link_after_down_;
    } else {
      links_[link].replaced.push_back(Replaced{start, before.life, before.seq});
      suspects_.push_back(Suspect{key, before, placement, start + kLeaveLag});
    }
  }
  Record& record = found->second;
  record.last_seen = start;
  record.placements.push_back(placement);
  if (record.placements.size() > 8) record.placements.erase(record.placements.begin());
  if (params_.held_copy_bound == 0) return;
  // A copy can leave on another link before this link starts the cell
  for (const Placement& other : record.placements) {
    if (other.link != link && other.first_tx >= placement.earliest_write) return;
  }
  placement.deadline = start + params_.held_copy_bound;
  record.held.push_back(placement);
  held_due_.push(HeldDue{placement.deadline, key, placement});
}

void ResprayCheck::note_wait(uint64_t key, const Placement& held, int link, uint64_t start) {
  if (start > held.first_tx + params_.held_copy_bound) ++held_past_bound_;
  uint64_t wait = start > held.first_tx ? start - held.first_tx : 0;
  if (wait <= held_worst_) return;
  held_worst_ = wait;
  char text[300];
  std::snprintf(text, sizeof text,
                "%s, first sent on link %d as cell 0x%03x at cycle %" PRIu64 ", on link %d at cycle %" PRIu64,
                describe(key).c_str(), held.link, held.seq, held.first_tx, link, start);
  held_worst_text_ = text;
}

int ResprayCheck::other_link_reaching(int skip, int dst, uint64_t from, uint64_t to, uint64_t now) const {
  for (int link = 0; link < kNumLinks; ++link) {
    if (link == skip) continue;
    const Link& state = links_[link];
    std::vector<Span> spans;
    for (const Span& span : state.spans) {
      if (span.mask >> dst & 1) spans.push_back(span);
    }
    if (state.span_open && (state.open.mask >> dst & 1)) {
      uint64_t seen_to = now > kLeaveLag ? now - kLeaveLag : 0;
      spans.push_back(Span{state.open.from, std::min(seen_to, state.last_reach + params_.reach_age), state.open.mask});
    }
    std::sort(spans.begin(), spans.end(), [](const Span& a, const Span& b) { return a.from < b.from; });
    uint64_t covered = from;
    bool started = false;
    for (const Span& span : spans) {
      uint64_t begin = span.from + kMaskSlack;
      if (begin > covered) break;
      if (span.until <= covered) continue;
      covered = span.until;
      started = true;
      if (covered >= to) break;
    }
    if (started && covered >= to) return link;
  }
  return -1;
}

bool ResprayCheck::fabric_acked(int link, const Placement& placement, uint64_t by) const {
  const auto& acks = links_[link].fabric_acks;
  auto first = std::lower_bound(acks.begin(), acks.end(), std::make_pair(placement.first_tx, -1));
  for (auto ack = first; ack != acks.end() && ack->first <= by; ++ack) {
    if (covers(ack->second, placement.seq)) return true;
  }
  return false;
}

// A copy reads its link's uncopied cells in sequence order, and only cells
// written before it started. So a copy that stopped short of this placement
// sent only earlier cells of the link again, none of them before the
// placement's earliest write. The latest of them bounds the early end from
// above. The next copy then falls due HOLD_LIMIT after the end, or on the
// return to UP if the end fell in a retrain. Returns the new deadline, or 0.
uint64_t ResprayCheck::after_early_end(const Placement& placement, uint64_t now, uint64_t& early_end) const {
  const Link& state = links_[placement.link];
  if (state.life != placement.life) return 0;
  std::vector<Replaced> cells;
  for (const Replaced& cell : state.replaced) {
    if (cell.life == placement.life) cells.push_back(cell);
  }
  std::sort(cells.begin(), cells.end(), [](const Replaced& a, const Replaced& b) { return a.at < b.at; });

  // One copy per run of cells sent again
  uint64_t latest = 0;
  for (size_t first = 0; first < cells.size();) {
    size_t last = first;
    bool short_of = cells[first].at > placement.earliest_write;
    for (;; ++last) {
      int ahead = (placement.seq - cells[last].seq) & kSeqMask;
      if (ahead == 0 || ahead >= kSeqHalf) short_of = false;
      if (last + 1 == cells.size() || cells[last + 1].at > cells[last].at + kCopyGap) break;
    }
    if (short_of) latest = cells[last].at;
    first = last + 1;
  }
  if (latest == 0) return 0;

  early_end = latest + kEarlyEndLag;
  uint64_t start = early_end + params_.hold_limit;
  for (const Stretch& stretch : state.retrains) {
    if (stretch.from > early_end || (!stretch.open && stretch.until <= early_end)) continue;
    start = std::max(start, stretch.open ? now : stretch.until);
  }
  return start + params_.copy_terms;
}

void ResprayCheck::decide_suspect(const Suspect& suspect, uint64_t now) {
  auto found = records_.find(suspect.key);
  if (found == records_.end()) return;
  const Record& record = found->second;
  int link = suspect.now.link;
  int other = other_link_reaching(link, record.dst, suspect.now.earliest_write, suspect.now.first_tx, now);
  if (other < 0) {
    ++suspects_alone_;
    return;
  }
  ++violations_;
  char text[600];
  std::snprintf(text, sizeof text,
                "cycle %" PRIu64 ": %s went out on link %d as new cell 0x%03x, but its latest earlier placement "
                "was cell 0x%03x on the same link, first sent at cycle %" PRIu64
                " with no DOWN of the link since, while link %d had card %d in its mask",
                suspect.now.first_tx, describe(suspect.key).c_str(), link, suspect.now.seq, suspect.before.seq,
                suspect.before.first_tx, other, record.dst);
  fail_(text);
}

void ResprayCheck::decide_held(const HeldDue& due, uint64_t now) {
  auto found = records_.find(due.key);
  if (found == records_.end()) return;
  Record& record = found->second;
  const Placement& placement = due.placement;
  auto held = std::find_if(record.held.begin(), record.held.end(), [&](const Placement& p) {
    return p.link == placement.link && p.seq == placement.seq && p.life == placement.life &&
           p.first_tx == placement.first_tx;
  });
  if (held == record.held.end()) return;
  int link = placement.link;
  bool decided = links_[link].life != placement.life || fabric_acked(link, *held, due.due);

  // Later deadline after an early end
  if (!decided) {
    uint64_t early_end = 0;
    uint64_t deadline = after_early_end(*held, now, early_end);
    if (deadline > held->deadline) {
      if (held->early_end == 0) ++held_early_end_;
      held->deadline = deadline;
      held->early_end = early_end;
    }
  }
  if (!decided && held->deadline > due.due) {
    for (const Placement& other : record.placements) {
      if (other.link != link && other.first_tx >= held->earliest_write && other.first_tx <= held->deadline) {
        note_wait(due.key, *held, other.link, other.first_tx);
        record.held.erase(held);
        return;
      }
    }
    held_due_.push(HeldDue{held->deadline, due.key, *held});
    return;
  }

  Placement late = *held;
  record.held.erase(held);
  ++held_checked_;
  if (links_[link].life != late.life) {
    ++held_failed_link_;
    return;
  }
  if (decided) {
    ++held_acked_;
    return;
  }
  int other = other_link_reaching(link, record.dst, late.earliest_write, due.due, now);
  if (other < 0) {
    ++held_alone_;
    return;
  }
  ++held_late_;
  char text[700];
  if (late.early_end == 0) {
    std::snprintf(text, sizeof text,
                  "cycle %" PRIu64 ": %s first sent on link %d as cell 0x%03x at cycle %" PRIu64
                  " has no Ack from the fabric end and no copy on another link within %" PRIu64
                  " cycles, while link %d had card %d in its mask",
                  due.due, describe(due.key).c_str(), link, late.seq, late.first_tx, params_.held_copy_bound, other,
                  record.dst);
  } else {
    std::snprintf(text, sizeof text,
                  "cycle %" PRIu64 ": %s first sent on link %d as cell 0x%03x at cycle %" PRIu64
                  " has no Ack from the fabric end and no copy on another link by then, the bound after an early "
                  "end of the link's copy at cycle %" PRIu64 " at the latest, while link %d had card %d in its mask",
                  due.due, describe(due.key).c_str(), link, late.seq, late.first_tx, late.early_end, other, record.dst);
  }
  fail_(text);
}

void ResprayCheck::settle(uint64_t now, bool last) {
  for (size_t n = 0; n < suspects_.size();) {
    if (!last && now < suspects_[n].decide_at) {
      ++n;
      continue;
    }
    Suspect suspect = suspects_[n];
    suspects_.erase(suspects_.begin() + static_cast<long>(n));
    if (now < suspect.decide_at) {
      ++suspects_undecided_;
      continue;
    }
    decide_suspect(suspect, now);
  }
  while (!held_due_.empty() && (last || held_due_.top().due + kLeaveLag <= now)) {
    HeldDue due = held_due_.top();
    held_due_.pop();
    if (due.due <= now) {
      decide_held(due, now);
      continue;
    }
    // Due after the end of the run
    auto found = records_.find(due.key);
    if (found == records_.end()) continue;
    const Placement& placement = due.placement;
    for (const Placement& held : found->second.held) {
      if (held.link != placement.link || held.seq != placement.seq || held.life != placement.life ||
          held.first_tx != placement.first_tx) {
        continue;
      }
      if (links_[held.link].life != held.life) {
        ++held_checked_;
        ++held_failed_link_;
      } else if (fabric_acked(held.link, held, now)) {
        ++held_checked_;
        ++held_acked_;
      } else {
        ++held_undecided_;
      }
      break;
    }
  }
  if (now < next_prune_ || last) return;
  next_prune_ = now + kPrunePeriod;
  for (Link& link : links_) {
    auto old = [now](const Replaced& cell) { return cell.at + kHorizon < now; };
    link.replaced.erase(std::remove_if(link.replaced.begin(), link.replaced.end(), old), link.replaced.end());
  }
  for (auto record = records_.begin(); record != records_.end();) {
    if (record->second.last_seen + kHorizon < now && record->second.held.empty()) {
      record = records_.erase(record);
    } else {
      ++record;
    }
  }
}

std::string ResprayCheck::report() const {
  char text[900];
  int length = std::snprintf(
      text, sizeof text,
      "respray check: %" PRIu64 " data and %" PRIu64 " VOQ-state cells sent, %" PRIu64 " VOQ-state cells without "
      "entries and %" PRIu64 " credit cells not followed; %" PRIu64 " placements of followed cells and %" PRIu64
      " replays; a new placement went on another link %" PRIu64 " times, on the same link after a DOWN %" PRIu64
      " times, on the same link while no other link surely had the destination in its mask %" PRIu64
      " times, and on the same link while another had it %" PRIu64 " times (%" PRIu64 " left undecided at the end)\n",
      cells_[kUnitData], cells_[kUnitVoqState], unidentified_[kUnitVoqState], unidentified_[kUnitCredit],
      placements_, replays_, other_link_placements_, same_link_after_down_, suspects_alone_, violations_,
      suspects_undecided_);
  std::string out(text, static_cast<size_t>(std::max(length, 0)));
  if (params_.held_copy_bound == 0) return out;
  length = std::snprintf(
      text, sizeof text,
      "held copies: bound %" PRIu64 " cycles, %" PRIu64 " placements given a later bound after an early end, of "
      "which %" PRIu64 " had their copy past the first; %" PRIu64 " placements without a copy on another link in "
      "time, of which %" PRIu64 " were acknowledged, %" PRIu64 " had no other link surely reaching their "
      "destination, %" PRIu64 " were on a link that failed and %" PRIu64 " were late; %" PRIu64
      " left undecided at the end; longest wait for a copy %" PRIu64 " cycles%s%s\n",
      params_.held_copy_bound, held_early_end_, held_past_bound_, held_checked_, held_acked_, held_alone_,
      held_failed_link_, held_late_, held_undecided_, held_worst_, held_worst_text_.empty() ? "" : ", ",
      held_worst_text_.c_str());
  out.append(text, static_cast<size_t>(std::max(length, 0)));
  return out;
}

}  // namespace aln
