// One end of a fabric link, written from the interface specification
#include "link_endpoint.h"

#include <cstdio>

#include "wire.h"

namespace aln {

namespace {

constexpr int kStepTrain = 0;
constexpr int kStepTrainAck = 1;
constexpr int kStepConfirm = 2;
constexpr uint8_t kAlignFill = 0xa5;

}  // namespace

uint16_t crc16_ibm3740(const uint8_t* bytes, int count) {
  uint16_t crc = 0xffff;
  for (int i = 0; i < count; ++i) {
    crc ^= static_cast<uint16_t>(bytes[i]) << 8;
    for (int bit = 0; bit < 8; ++bit) {
      crc = (crc & 0x8000) ? static_cast<uint16_t>((crc << 1) ^ 0x1021)
                           : static_cast<uint16_t>(crc << 1);
    }
  }
  return crc;
}

Word make_align_word() {
  Word word;
  word.fill(kAlignFill);
  word[0] = kUnitAlign;
  return word;
}

bool is_align_word(const Word& word) { return word == make_align_word(); }

const char* link_state_name(LinkState state) {
  switch (state) {
    case LinkState::kDown:
      return "DOWN";
    case LinkState::kAlign:
      return "ALIGN";
    case LinkState::kHandshake:
      return "HANDSHAKE";
    case LinkState::kUp:
      return "UP";
    case LinkState::kRetrain:
      return "RETRAIN";
  }
  return "?";
}

LinkEndpoint::LinkEndpoint(int card, int link_id, const LinkTimers& timers)
    : card_(card),
      link_id_(link_id),
      timers_(timers),
      hold_limit_(static_cast<uint64_t>((timers.replay_timeout + timers.ack_latency) / 2 + 64)) {}

size_t LinkEndpoint::unacked() const { return static_cast<size_t>(seq_diff(nts_, ackd_ + 1)); }

// Link states

void LinkEndpoint::set_state(LinkState state, const char* cause) {
  state_ = state;
  if (on_state) on_state(state, cause);
}

void LinkEndpoint::bring_up_fresh() {
  nts_ = 0;
  ackd_ = 4095;
  send_seq_ = 0;
  sent_end_ = 0;
  nrs_ = 0;
  nak_scheduled_ = false;
  nak_pending_ = false;
  ack_pending_ = false;
  ack_timer_on_ = false;
  replay_num_ = 0;
  replay_pending_ = false;
  replay_timer_on_ = false;
  align_before_replay_ = false;
  copy_mark_ = false;
  peer_xoff_ = false;
  aligned_ = false;
  rx_cell_.clear();
  fresh_ = true;
  my_id_ = (my_id_ % 255) + 1;
  peer_id_ = -1;
  step_ = 1;
  training_start_ = cycle_;
  last_align_ = cycle_;
  last_word_ = cycle_;
  set_state(LinkState::kAlign, "");
}

void LinkEndpoint::enter_up() {
  bool from_retrain = state_ == LinkState::kRetrain;
  set_state(LinkState::kUp, "");
  errors_ = 0;
  error_window_start_ = cycle_;
  confirm_pending_ = true;
  ++counters_.link_ups;
  if (from_retrain && seq_diff(sent_end_, ackd_ + 1) != 0) {
    // The replay after a retrain does not count toward REPLAY_NUM
    replay_pending_ = true;
    align_before_replay_ = true;
    replay_after_retrain_ = true;
  }
}

void LinkEndpoint::start_retrain(bool joined, int peer_id, const char* cause) {
  ++counters_.retrains;
  retrained_ = true;
  last_retrain_ = cycle_;
  set_state(LinkState::kRetrain, cause);
  fresh_ = false;
  my_id_ = (my_id_ % 255) + 1;
  peer_id_ = joined ? peer_id : -1;
  step_ = joined ? 2 : 1;
  training_start_ = cycle_;
  replay_timer_on_ = false;
  replay_pending_ = false;
  nak_pending_ = false;
  ack_pending_ = false;
  ack_timer_on_ = false;
  nak_scheduled_ = false;
  copy_uncopied();
}

// Copies

int LinkEndpoint::first_uncopied() const { return copy_mark_ ? copy_seq_ : (ackd_ + 1) & 0xfff; }

// The copy is handed over at once, so the link never waits for a readout.
// Reachability cells belong to their link and are never copied.
void LinkEndpoint::copy_uncopied() {
  int from = first_uncopied();
  if (from == nts_) return;
  std::vector<WireCell> cells;
  for (int seq = from; seq != nts_; seq = (seq + 1) & 0xfff) {
    const WireCell& cell = ring_[seq & 63];
    if (cell.bytes[0] != kUnitReach && cell.bytes[0] != kUnitNull) cells.push_back(cell);
  }
  copy_mark_ = true;
  copy_seq_ = nts_;
  ++counters_.copies;
  counters_.cells_copied += cells.size();
  if (copy && !cells.empty()) copy(cells);
}

// Error rate

bool LinkEndpoint::within_window(bool valid, uint64_t since) const {
  return valid && cycle_ - since < static_cast<uint64_t>(timers_.err_window);
}

// A threshold reached soon after a retrain or an error-rate failure fails the
// link instead of retraining it again
void LinkEndpoint::count_error() {
  if (state_ != LinkState::kUp || timers_.err_window == 0 || timers_.err_threshold == 0) return;
  if (++errors_ < static_cast<uint64_t>(timers_.err_threshold)) return;
  if (within_window(retrained_, last_retrain_) || within_window(error_failed_, last_error_failure_)) {
    ++counters_.error_rate_failures;
    error_failed_ = true;
    last_error_failure_ = cycle_;
    fail("error rate soon after a retrain");
    return;
  }
  ++counters_.error_rate_retrains;
  start_retrain(false, -1, "error rate");
}

void LinkEndpoint::fail(const char* reason) {
  if (state_ == LinkState::kDown) return;
  ++counters_.failures;
  last_failure_ = reason;
  failed_ = true;
  last_failure_cycle_ = cycle_;
  std::vector<WireCell> cells;
  for (int seq = first_uncopied(); seq != nts_; seq = (seq + 1) & 0xfff) {
    const WireCell& cell = ring_[seq & 63];
    if (cell.bytes[0] != kUnitNull) cells.push_back(cell);
  }
  unit_words_.clear();
  unit_index_ = 0;
  copy_mark_ = false;
  set_state(LinkState::kDown, reason);
  if (rescue && !cells.empty()) rescue(cells);
}

void LinkEndpoint::hold_receive(bool hold) {
  if (hold != hold_receive_) flow_pending_ = true;
  hold_receive_ = hold;
}

bool LinkEndpoint::seq_in_our_range(int seq) const {
  // ACKD_SEQ + 1 to NTS inclusive
  return seq_diff(seq, ackd_ + 1) <= seq_diff(nts_, ackd_ + 1);
}

bool LinkEndpoint::consistent(const LmWord& word) const {
  if (word.fresh != fresh_) return false;
  if (state_ == LinkState::kRetrain && !seq_in_our_range(word.next_rcv_seq)) return false;
  return true;
}

void LinkEndpoint::handle_lm(const LmWord& word) {
  if (word.step != kStepTrain && word.step != kStepTrainAck && word.step != kStepConfirm) return;
  switch (state_) {
    case LinkState::kHandshake:
    case LinkState::kRetrain:
      if (word.step == kStepConfirm) {
        if (step_ == 2 && word.id == peer_id_ && word.echo == my_id_) enter_up();
        return;
      }
      if (!consistent(word)) {
        fail("inconsistent training word");
        return;
      }
      // Every consistent training word names the peer's current attempt
      peer_id_ = word.id;
      step_ = 2;
      if (word.step == kStepTrainAck && word.echo == my_id_) {
        peer_id_ = word.id;
        enter_up();
      }
      return;
    case LinkState::kUp:
      if (word.step == kStepConfirm) return;
      if (word.step == kStepTrainAck && word.id == peer_id_ && word.echo == my_id_) {
        confirm_pending_ = true;
        return;
      }
      if (word.fresh || !seq_in_our_range(word.next_rcv_seq)) {
        fail("training word in UP");
        return;
      }
      start_retrain(true, word.id, "peer retrain");
      if (word.step == kStepTrainAck && word.echo == my_id_) enter_up();
      return;
    default:
      return;
  }
}

// Sender

void LinkEndpoint::request_replay() {
  if (replay_num_ == 3) {
    // The fourth replay without progress becomes a retrain
    start_retrain(false, -1, "replay rollover");
    return;
  }
  ++replay_num_;
  ++counters_.replays;
  replay_pending_ = true;
  align_before_replay_ = true;
  replay_timer_on_ = true;
  replay_timer_start_ = cycle_;
}

void LinkEndpoint::handle_ack(int seq, bool nak, bool overrun) {
  if (state_ != LinkState::kUp) return;
  if (on_ack) on_ack(nak, overrun);
  int highest_sent = (sent_end_ - 1) & 0xfff;
  int span = seq_diff(highest_sent, ackd_);
  int offset = seq_diff(seq, ackd_);
  if (offset > span) {
    ++counters_.acks_out_of_range;
    if (nak && !overrun) count_error();
    return;
  }
  if (offset > 0) {
    // Cells the replay had not reached yet are freed too
    if (seq_diff(send_seq_, ackd_ + 1) < offset) send_seq_ = (seq + 1) & 0xfff;
    if (copy_mark_ && seq_diff(copy_seq_ - 1, ackd_) <= static_cast<int>(offset)) copy_mark_ = false;
    ackd_ = seq;
    replay_num_ = 0;
    bool outstanding = seq_diff(sent_end_, ackd_ + 1) != 0;
    replay_timer_on_ = outstanding;
    replay_timer_start_ = cycle_;
  }
  if (nak) {
    ++counters_.naks_received;
    if (overrun) ++counters_.overrun_naks_received;
    if (seq_diff(sent_end_, ackd_ + 1) != 0) request_replay();
    if (!overrun) count_error();
  }
}

Word LinkEndpoint::control_word(uint8_t unit, int value) const {
  Word word{};
  word[0] = unit;
  if (unit == kUnitFlow) {
    word[1] = static_cast<uint8_t>(value & 1);
  } else {
    word[1] = static_cast<uint8_t>(value & 0xff);
    word[2] = static_cast<uint8_t>((value >> 8) & 0x0f);
  }
  uint16_t crc = crc16_ibm3740(word.data(), 14);
  word[14] = static_cast<uint8_t>(crc & 0xff);
  word[15] = static_cast<uint8_t>(crc >> 8);
  return word;
}

Word LinkEndpoint::lm_word(int step) const {
  Word word{};
  word[0] = kUnitLinkMgmt;
  word[1] = static_cast<uint8_t>((step & 3) | (fresh_ ? 4 : 0));
  word[2] = static_cast<uint8_t>(card_ & 0x3f);
  word[3] = static_cast<uint8_t>(link_id_ & 0x1f);
  word[4] = static_cast<uint8_t>(nrs_ & 0xff);
  word[5] = static_cast<uint8_t>((nrs_ >> 8) & 0x0f);
  word[6] = static_cast<uint8_t>(my_id_);
  word[7] = static_cast<uint8_t>(step == kStepTrain ? 0 : (peer_id_ < 0 ? 0 : peer_id_));
  uint16_t crc = crc16_ibm3740(word.data(), 14);
  word[14] = static_cast<uint8_t>(crc & 0xff);
  word[15] = static_cast<uint8_t>(crc >> 8);
  return word;
}

void LinkEndpoint::begin_cell(const WireCell& cell) {
  unit_words_.resize(cell.len_words);
  for (int w = 0; w < cell.len_words; ++w) {
    for (int b = 0; b < kWordBytes; ++b) unit_words_[w][b] = cell.bytes[16 * w + b];
  }
  unit_index_ = 0;
  if (!replay_timer_on_) {
    replay_timer_on_ = true;
    replay_timer_start_ = cycle_;
  }
}

void LinkEndpoint::tick(uint64_t cycle) {
  cycle_ = cycle;
  if (state_ == LinkState::kDown) {
    bring_up_fresh();
    return;
  }
  bool training = state_ == LinkState::kHandshake || state_ == LinkState::kRetrain;
  if ((training || state_ == LinkState::kUp) && cycle_ - last_align_ > static_cast<uint64_t>(timers_.align_loss)) {
    fail("alignment lost");
    return;
  }
  if ((training || state_ == LinkState::kUp) && cycle_ - last_word_ >= kDarkLimit) {
    fail("alignment lost, link dark");
    return;
  }
  if (training && cycle_ - training_start_ > static_cast<uint64_t>(timers_.handshake_timeout)) {
    fail("handshake timeout");
    return;
  }
  // Cell age limit, every cycle counting
  bool holding = seq_diff(nts_, ackd_ + 1) != 0;
  uint64_t age_limit = 8 * static_cast<uint64_t>(timers_.replay_timeout);
  if (state_ != LinkState::kAlign && holding && cycle_ - written_[(ackd_ + 1) & 63] > age_limit) {
    fail("cell age limit");
    return;
  }
  if (state_ != LinkState::kUp) return;

  // Error windows restart every ERR_WINDOW cycles after the entry into UP
  if (timers_.err_window > 0 && cycle_ - error_window_start_ >= static_cast<uint64_t>(timers_.err_window)) {
    errors_ = 0;
    error_window_start_ = cycle_;
  }

  // Hold limit of the oldest uncopied cell, XOFF cycles included. On
  // probation after a failure the held cell retrains the link, and the
  // retrain copies.
  int oldest = first_uncopied();
  if (oldest != nts_ && cycle_ - written_[oldest & 63] > hold_limit_) {
    bool probation = timers_.err_threshold > 0 && within_window(failed_, last_failure_cycle_);
    if (probation) {
      ++counters_.probation_retrains;
      start_retrain(false, -1, "held cell on probation");
      return;
    }
    copy_uncopied();
  }

  // REPLAY_TIMER holds its value while the peer signals XOFF
  if (replay_timer_on_ && peer_xoff_) ++replay_timer_start_;
  if (replay_timer_on_ && cycle_ - replay_timer_start_ >= static_cast<uint64_t>(timers_.replay_timeout)) {
    replay_timer_start_ = cycle_;
    request_replay();
  }
  if (ack_timer_on_ && cycle_ - ack_timer_start_ >= static_cast<uint64_t>(timers_.ack_latency)) {
    ack_pending_ = true;
  }
  if (cycle_ - last_flow_ >= static_cast<uint64_t>(timers_.flow_refresh)) flow_pending_ = true;
}

Word LinkEndpoint::transmit() {
  Word idle{};
  if (unit_index_ < unit_words_.size()) {
    ++words_since_align_;
    return unit_words_[unit_index_++];
  }
  unit_words_.clear();
  unit_index_ = 0;
  if (state_ == LinkState::kDown) return idle;

  bool align_due = words_since_align_ >= timers_.align_interval;
  if (state_ != LinkState::kUp) {
    if (align_due || state_ == LinkState::kAlign) {
      // In ALIGN every other word is an alignment word
      if (align_due || words_since_align_ > 0) {
        words_since_align_ = 0;
        return make_align_word();
      }
    }
    ++words_since_align_;
    return lm_word(step_ == 1 ? kStepTrain : kStepTrainAck);
  }

  // Under XOFF no cell starts, replayed or new, and the alignment word of a
  // pending replay waits with it
  bool replay_starting = replay_pending_ && align_before_replay_ && !peer_xoff_;
  if (align_due || replay_starting) {
    words_since_align_ = 0;
    align_before_replay_ = false;
    return make_align_word();
  }
  ++words_since_align_;
  if (nak_pending_) {
    nak_pending_ = false;
    ack_pending_ = false;
    ack_timer_on_ = false;
    ++counters_.naks_sent;
    Word nak = control_word(kUnitNak, (nrs_ - 1) & 0xfff);
    if (nak_overrun_) {
      ++counters_.overrun_naks_sent;
      nak[2] |= 0x10;
      uint16_t crc = crc16_ibm3740(nak.data(), 14);
      nak[14] = static_cast<uint8_t>(crc & 0xff);
      nak[15] = static_cast<uint8_t>(crc >> 8);
    }
    if (lose_acks_) {
      ++counters_.acks_lost;
      return idle;
    }
    return nak;
  }
  if (ack_pending_) {
    ack_pending_ = false;
    ack_timer_on_ = false;
    if (lose_acks_) {
      ++counters_.acks_lost;
      return idle;
    }
    return control_word(kUnitAck, (nrs_ - 1) & 0xfff);
  }
  if (flow_pending_) {
    flow_pending_ = false;
    last_flow_ = cycle_;
    return control_word(kUnitFlow, hold_receive_ ? 1 : 0);
  }
  if (confirm_pending_) {
    confirm_pending_ = false;
    return lm_word(kStepConfirm);
  }
  if (replay_pending_) {
    replay_pending_ = false;
    replay_after_retrain_ = false;
    send_seq_ = (ackd_ + 1) & 0xfff;
  }
  if (peer_xoff_) return idle;
  if (send_seq_ != sent_end_) {
    ++counters_.cells_replayed;
    begin_cell(ring_[send_seq_ & 63]);
    if (on_cell_sent) on_cell_sent(ring_[send_seq_ & 63], true);
    send_seq_ = (send_seq_ + 1) & 0xfff;
    return unit_words_[unit_index_++];
  }
  if (unacked() < 64 && pull_cell) {
    WireCell cell;
    if (pull_cell(cell)) {
      put_bits(cell.bytes.data(), 16, 12, static_cast<uint64_t>(nts_));
      seal_cell(cell);
      ring_[nts_ & 63] = cell;
      written_[nts_ & 63] = cycle_;
      nts_ = (nts_ + 1) & 0xfff;
      send_seq_ = nts_;
      sent_end_ = nts_;
      ++counters_.cells_sent;
      begin_cell(cell);
      if (on_cell_sent) on_cell_sent(cell, false);
      return unit_words_[unit_index_++];
    }
  }
  return idle;
}

// Receiver

void LinkEndpoint::nak_cause(bool overrun) {
  if (state_ != LinkState::kUp) return;
  if (!nak_scheduled_) {
    nak_scheduled_ = true;
    nak_pending_ = true;
    nak_overrun_ = overrun;
  }
}

void LinkEndpoint::handle_cell(const WireCell& cell) {
  if (state_ != LinkState::kUp) return;
  if (!crc_ok(cell)) {
    ++counters_.crc32_errors;
    count_error();
    nak_cause();
    return;
  }
  int seq = static_cast<int>(get_bits(cell.bytes.data(), 16, 12));
  if (seq == nrs_) {
    bool dropped_anyway = cell.bytes[0] == kUnitNull;
    if (hold_receive_ && !dropped_anyway) {
      ++counters_.overruns;
      nak_cause(true);
      return;
    }
    nrs_ = (nrs_ + 1) & 0xfff;
    nak_scheduled_ = false;
    ++counters_.cells_received;
    if (!ack_timer_on_) {
      ack_timer_on_ = true;
      ack_timer_start_ = cycle_;
    }
    if (cell.bytes[0] != kUnitNull && deliver) deliver(cell);
    return;
  }
  int behind = seq_diff(nrs_, seq);
  if (behind >= 1 && behind <= 2048) {
    ++counters_.duplicates;
    ack_pending_ = true;
    return;
  }
  ++counters_.gaps;
  nak_cause();
}

void LinkEndpoint::unit_start(const Word& word) {
  uint8_t unit = word[0];
  if (unit == kUnitIdle) return;
  if (is_align_word(word)) {
    last_align_ = cycle_;
    if (state_ == LinkState::kAlign) {
      set_state(LinkState::kHandshake, "");
      training_start_ = cycle_;
    }
    return;
  }
  if ((unit >> 4) == 1) {
    int len = word[1] & 0x1f;
    if (len >= 4 && len <= 16) {
      rx_cell_.assign(1, word);
      rx_cell_len_ = len;
      return;
    }
  }
  if (unit == kUnitAck || unit == kUnitNak || unit == kUnitFlow || unit == kUnitLinkMgmt) {
    uint16_t crc = crc16_ibm3740(word.data(), 14);
    if (word[14] != (crc & 0xff) || word[15] != (crc >> 8)) {
      ++counters_.crc16_errors;
      count_error();
      nak_cause();
      return;
    }
    if (unit == kUnitAck || unit == kUnitNak) {
      handle_ack(word[1] | ((word[2] & 0x0f) << 8), unit == kUnitNak, (word[2] & 0x10) != 0);
    } else if (unit == kUnitFlow) {
      peer_xoff_ = (word[1] & 1) != 0;
    } else {
      LmWord lm;
      lm.step = word[1] & 3;
      lm.fresh = (word[1] & 4) != 0;
      lm.next_rcv_seq = word[4] | ((word[5] & 0x0f) << 8);
      lm.id = word[6];
      lm.echo = word[7];
      handle_lm(lm);
    }
    return;
  }
  ++counters_.framing_errors;
  aligned_ = false;
  count_error();
  nak_cause();
}

void LinkEndpoint::receive(const Word& word) {
  last_word_ = cycle_;
  if (state_ == LinkState::kDown) return;
  if (!rx_cell_.empty()) {
    rx_cell_.push_back(word);
    if (static_cast<int>(rx_cell_.size()) == rx_cell_len_) {
      WireCell cell;
      cell.len_words = rx_cell_len_;
      for (int w = 0; w < rx_cell_len_; ++w) {
        for (int b = 0; b < kWordBytes; ++b) cell.bytes[16 * w + b] = rx_cell_[w][b];
      }
      rx_cell_.clear();
      handle_cell(cell);
    }
    return;
  }
  if (!aligned_) {
    if (is_align_word(word)) {
      aligned_ = true;
      unit_start(word);
    }
    return;
  }
  unit_start(word);
}

// Wire

void WireLine::push(uint64_t arrival, Word word, Rng& rng, double unit_error_rate) {
  if (remaining_ == 0) {
    int len = 1;
    if ((word[0] >> 4) == 1 && (word[1] & 0x1f) >= 4 && (word[1] & 0x1f) <= 16) len = word[1] & 0x1f;
    remaining_ = len;
    index_ = 0;
    bool cell = len > 1;
    bool forced = force_ && cell;
    bool hit = word[0] != kUnitIdle && (forced || rng.chance(unit_error_rate));
    int first = forced && force_payload_ ? 1 : 0;
    if (cell) force_ = false;
    corrupt_at_ = hit ? rng.range(first, len - 1) : -1;
  }
  if (index_ == corrupt_at_) {
    int bit = rng.range(0, 127);
    word[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
    ++corrupted_;
  }
  ++index_;
  --remaining_;
  words_.emplace_back(arrival, word);
}

bool WireLine::pop(uint64_t cycle, Word& word) {
  if (words_.empty() || words_.front().first > cycle) return false;
  word = words_.front().second;
  words_.pop_front();
  return true;
}

}  // namespace aln
