// One end of a fabric link, written from the interface specification
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "fabric_if.h"
#include "rng.h"

namespace aln {

using Word = std::array<uint8_t, kWordBytes>;

// A lit link never leaves its receive valid low for 32 cycles in a row, so a
// link that delivers no word for twice that has gone dark
constexpr uint64_t kDarkLimit = 64;

struct LinkTimers {
  int ack_latency = 213;
  int replay_timeout = 639;
  int align_interval = 128;
  int align_loss = 320;
  int flow_refresh = 256;
  int handshake_timeout = 1536;
  int err_window = 65536;
  int err_threshold = 64;
};

struct EndpointCounters {
  uint64_t cells_sent = 0;
  uint64_t cells_replayed = 0;
  uint64_t cells_received = 0;
  uint64_t crc32_errors = 0;
  uint64_t crc16_errors = 0;
  uint64_t framing_errors = 0;
  uint64_t gaps = 0;
  uint64_t duplicates = 0;
  uint64_t naks_sent = 0;
  uint64_t naks_received = 0;
  uint64_t overrun_naks_sent = 0;
  uint64_t overrun_naks_received = 0;
  uint64_t overruns = 0;
  uint64_t acks_out_of_range = 0;
  uint64_t replays = 0;
  uint64_t retrains = 0;
  uint64_t link_ups = 0;
  uint64_t failures = 0;
  uint64_t copies = 0;
  uint64_t cells_copied = 0;
  uint64_t error_rate_retrains = 0;
  uint64_t error_rate_failures = 0;
  uint64_t probation_retrains = 0;
  uint64_t acks_lost = 0;
};

enum class LinkState { kDown, kAlign, kHandshake, kUp, kRetrain };
const char* link_state_name(LinkState state);

// Control-word helpers shared by the fabric and its self-test
uint16_t crc16_ibm3740(const uint8_t* bytes, int count);
Word make_align_word();
bool is_align_word(const Word& word);

class LinkEndpoint {
 public:
  LinkEndpoint(int card, int link_id, const LinkTimers& timers);

  // Where new cells come from, where received cells go, and where the
  // unacknowledged cells of a failed link are handed back.
  std::function<bool(WireCell&)> pull_cell;
  std::function<void(const WireCell&)> deliver;
  std::function<void(std::vector<WireCell>&)> rescue;
  // Copies of cells the link keeps, handed over at a retrain or at the hold
  // limit. The link still holds, sends and frees them.
  std::function<void(std::vector<WireCell>&)> copy;

  // Once per cycle, in this order: tick, receive (when a word arrived),
  // transmit (when the strobe allows a word).
  void tick(uint64_t cycle);
  void receive(const Word& word);
  Word transmit();

  // Fails the link from outside (a dark link seen by the fabric element)
  void fail(const char* reason);

  // While set, the receive buffers count as full: the far end is held off
  // with XOFF and a cell that still arrives in sequence is an overrun.
  void hold_receive(bool hold);
  bool receive_held() const { return hold_receive_; }

  // While set, the Ack and Nak words this end sends are lost on the wire.
  // The end goes on as if they had left.
  void lose_acks(bool lose) { lose_acks_ = lose; }
  bool peer_xoff() const { return peer_xoff_; }

  // Called for every Ack or Nak taken while UP, with the Nak's overrun flag
  std::function<void(bool nak, bool overrun)> on_ack;

  // Observers for the recovery printout: a cell starting on the wire (sent
  // again from the ring when replay is set) and every change of state, with
  // the cause of a failure or retrain
  std::function<void(const WireCell& cell, bool replay)> on_cell_sent;
  std::function<void(LinkState state, const char* cause)> on_state;

  bool up() const { return state_ == LinkState::kUp; }
  LinkState state() const { return state_; }
  size_t unacked() const;
  const EndpointCounters& counters() const { return counters_; }
  const std::string& last_failure() const { return last_failure_; }

 private:
  struct LmWord {
    int step = 0;
    bool fresh = false;
    int next_rcv_seq = 0;
    int id = 0;
    int echo = 0;
  };

  static int seq_diff(int a, int b) { return (a - b) & 0xfff; }

  void set_state(LinkState state, const char* cause);
  void bring_up_fresh();
  void enter_up();
  void start_retrain(bool joined, int peer_id, const char* cause);
  bool consistent(const LmWord& word) const;
  bool seq_in_our_range(int seq) const;
  void handle_lm(const LmWord& word);
  void handle_ack(int seq, bool nak, bool overrun);
  void request_replay();
  void handle_cell(const WireCell& cell);
  void nak_cause(bool overrun = false);
  void unit_start(const Word& word);
  Word control_word(uint8_t unit, int seq_or_flag) const;
  Word lm_word(int step) const;
  void begin_cell(const WireCell& cell);
  int first_uncopied() const;
  void copy_uncopied();
  void count_error();
  bool within_window(bool valid, uint64_t since) const;

  int card_;
  int link_id_;
  LinkTimers timers_;
  uint64_t cycle_ = 0;
  LinkState state_ = LinkState::kDown;
  EndpointCounters counters_;
  std::string last_failure_;

  // Training
  int my_id_ = 0;
  int peer_id_ = -1;
  int step_ = 1;
  bool fresh_ = true;
  bool confirm_pending_ = false;
  bool replay_after_retrain_ = false;
  uint64_t training_start_ = 0;
  uint64_t last_align_ = 0;
  uint64_t last_word_ = 0;

  // Sender
  std::array<WireCell, 64> ring_{};
  std::array<uint64_t, 64> written_{};
  uint64_t hold_limit_ = 0;
  bool copy_mark_ = false;
  int copy_seq_ = 0;

  // Error rate and probation. The last events are kept across a fresh bring-up.
  uint64_t errors_ = 0;
  uint64_t error_window_start_ = 0;
  bool retrained_ = false;
  uint64_t last_retrain_ = 0;
  bool error_failed_ = false;
  uint64_t last_error_failure_ = 0;
  bool failed_ = false;
  uint64_t last_failure_cycle_ = 0;
  int nts_ = 0;
  int ackd_ = 4095;
  int send_seq_ = 0;
  int sent_end_ = 0;
  int replay_num_ = 0;
  bool replay_pending_ = false;
  bool align_before_replay_ = false;
  bool replay_timer_on_ = false;
  uint64_t replay_timer_start_ = 0;
  int words_since_align_ = 0;
  bool peer_xoff_ = false;
  std::vector<Word> unit_words_;
  size_t unit_index_ = 0;

  // Receiver
  bool aligned_ = false;
  std::vector<Word> rx_cell_;
  int rx_cell_len_ = 0;
  int nrs_ = 0;
  bool nak_scheduled_ = false;
  bool nak_pending_ = false;
  bool ack_pending_ = false;
  bool ack_timer_on_ = false;
  uint64_t ack_timer_start_ = 0;
  bool flow_pending_ = true;
  uint64_t last_flow_ = 0;
  bool hold_receive_ = false;
  bool lose_acks_ = false;
  bool nak_overrun_ = false;
};

// A wire with a fixed delay that corrupts one bit of a unit with a given
// probability per unit. Units are found by parsing the words as sent.
class WireLine {
 public:
  void push(uint64_t arrival, Word word, Rng& rng, double unit_error_rate);
  // A payload-only corruption leaves word 0 alone, so the header and the
  // framing survive and the receiver sees exactly one bad CRC-32.
  void corrupt_next_cell(bool payload_only = false) {
    force_ = true;
    force_payload_ = payload_only;
  }
  bool pop(uint64_t cycle, Word& word);
  void clear() {
    words_.clear();
    remaining_ = 0;
  }
  size_t size() const { return words_.size(); }
  uint64_t corrupted() const { return corrupted_; }

 private:
  std::deque<std::pair<uint64_t, Word>> words_;
  int remaining_ = 0;
  int index_ = 0;
  int corrupt_at_ = -1;
  bool force_ = false;
  bool force_payload_ = false;
  uint64_t corrupted_ = 0;
};

}  // namespace aln
