// Link-layer testbench: channel, RTL end driver, wire monitor and scoreboard
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "link_endpoint.h"
#include "rng.h"
#include "wire.h"

class Vtb_link_wrap;
class VerilatedContext;

namespace linktb {

using aln::Rng;
using aln::WireCell;
using aln::Word;

constexpr int kSeqMask = 0xfff;
constexpr int kRingSlots = 64;

// Link states of aln_link_state_e
enum LinkState { kDown = 0, kAlign = 1, kHandshake = 2, kUp = 3, kRetrain = 4, kFailed = 5 };
const char* state_name(int state);

// Event bits, numbered from the last field of each packed struct
enum LtxEvent {
  kTxCellSent = 0,
  kTxEccUncorrectable,
  kTxEccCorrected,
  kTxRetrainRequest,
  kTxReplayStarted,
  kTxNakReceived,
  kTxAckOutOfRange,
  kTxNakReceivedOverrun,
  kTxWordSent,
  kTxHoldExpired,
  kTxEventCount
};
enum LrxEvent {
  kRxNullCell = 0,
  kRxMalformed,
  kRxOverrun,
  kRxDuplicate,
  kRxSequenceGap,
  kRxFramingError,
  kRxCrc16Error,
  kRxCrc32Error,
  kRxCellReceived,
  kRxWordReceived,
  kRxNakSentOverrun,
  kRxNakSent,
  kRxEventCount
};
enum LmgrEvent {
  kMgrRescueEccDrop = 0,
  kMgrRescuedCell,
  kMgrAlignmentLost,
  kMgrRetrain,
  kMgrLinkFailed,
  kMgrLinkUp,
  kMgrRetrainRollover,
  kMgrRetrainErrorRate,
  kMgrRetrainPeer,
  kMgrDampSuppressed,
  kMgrDampReleased,
  kMgrEventCount
};

inline int seq_diff(int a, int b) { return (a - b) & kSeqMask; }

// Wire helpers
bool unit_is_cell(const Word& word);
int unit_length(const Word& word);
Word control_word(uint8_t unit, uint32_t value);
Word lm_word(int step, bool fresh, int card, int link, int next_rcv_seq, int id, int echo);
bool crc16_ok(const Word& word);
uint32_t cell_crc(const WireCell& cell);
uint32_t stored_crc(const WireCell& cell);
std::string hex_word(const Word& word);
uint64_t seed_from_name(const std::string& name);

// What the channel does to one word of a unit
enum class Fault { kNone, kDrop, kCorrupt, kDuplicate, kDropUnit };

struct UnitFault {
  Fault fault = Fault::kNone;
  int word = 0;
};

// One direction of a link: a fixed delay, words in order, and faults.
// Words leave exactly `latency` cycles after they were sent, so the
// receive valid follows the far strobe pattern.
class Channel {
 public:
  Channel(const std::string& name, uint64_t seed) : name_(name), rng_(seed) {}

  int latency = 20;
  double unit_error_rate = 0.0;
  bool blackout = false;
  // Chooses the fate of a unit from its first word when set
  std::function<UnitFault(const Word& first, int length)> filter;

  void send(uint64_t cycle, const Word& word);
  bool receive(uint64_t cycle, Word& word);
  // Hands a unit to the receiver at the first unit boundary at or after the cycle
  void inject(const std::vector<Word>& words, uint64_t cycle);
  void inject(const Word& word, uint64_t cycle) { inject(std::vector<Word>{word}, cycle); }
  void clear();
  size_t pending() const { return queue_.size(); }

  uint64_t faults = 0;
  uint64_t units = 0;

 private:
  struct Entry {
    uint64_t arrival;
    Word word;
    bool unit_start;
  };
  void push(uint64_t arrival, const Word& word, bool unit_start);

  std::string name_;
  Rng rng_;
  std::deque<Entry> queue_;
  struct Injection {
    uint64_t cycle;
    std::vector<Word> words;
  };
  std::deque<Injection> pending_;
  std::deque<Word> injecting_;
  int remaining_ = 0;
  int index_ = 0;
  UnitFault current_;
};

// A cell as the writer made it, with what the receiver must do with it
struct SentCell {
  uint64_t uid = 0;
  WireCell image;
  bool skip = false;         // acknowledged and dropped by the receiver (null, malformed, ECC victim)
  bool rescue_drop = false;  // dropped by the sender at rescue (null, ECC victim)
};

// In-order, exactly-once check of one direction across link lives.
// A life starts at every fresh bring-up of the sender.
class Scoreboard {
 public:
  explicit Scoreboard(const std::string& name) : name_(name) {}

  std::function<void(const std::string&)> error;

  void sender_fresh(bool lost_allowed_before);
  void receiver_fresh(bool lost_allowed_before);
  // Returns the link sequence the cell gets
  int write(const SentCell& cell);
  // The last n writes of the current life did not reach the ring
  void unwrite(int count, std::vector<SentCell>& returned);
  // The cell with this sequence became a null cell, or has an uncorrectable error
  void mark_skip(int life_index, int seq);
  void deliver(const WireCell& cell);
  // Rescue of the current sender life; returns the cell to send again
  bool rescue(const WireCell& cell, SentCell& again);
  void end_of_rescue();
  void check_drained(bool require_all);

  uint64_t delivered() const { return delivered_; }
  uint64_t written() const { return written_; }
  uint64_t rescued() const { return rescued_; }
  // Runs of cells handed back, each a copy or a rescue
  uint64_t runs() const { return runs_; }
  size_t life() const { return lives_.size() - 1; }
  // Cells written in the current life and not yet delivered
  size_t outstanding() const;
  // Cells of the current sender life the receiver may have acknowledged:
  // those passed up plus any skipped ones right after them. -1 when the
  // receiver is still taking cells of an older life.
  long acked_limit() const;
  const std::vector<SentCell>& life_cells() const { return lives_.back().cells; }

 private:
  struct Life {
    std::vector<SentCell> cells;
    size_t delivered = 0;  // cells before this index reached the receiver or were skipped
    long rescue_start = -1;  // first cell of the latest run handed back
    size_t rescue_next = 0;
    std::vector<bool> handed;  // cells handed back by a copy or a rescue
    bool lost_allowed = false;        // the sender was reset, its ring is gone
    bool acked_loss_allowed = false;  // the receiver was reset with acknowledged cells inside
  };
  void fail(const std::string& text);
  void deliver_to(Life& life, size_t index);
  bool same_content(const WireCell& a, const WireCell& b, bool compare_seq) const;

  std::string name_;
  std::vector<Life> lives_{Life{}};
  long paired_ = -1;    // sender life the receiver is taking cells from
  long previous_ = -1;  // the life it took cells from before its last failure
  int previous_left_ = 0;
  std::map<uint64_t, int> delivered_count_;
  std::map<uint64_t, int> rescued_count_;
  uint64_t delivered_ = 0;
  uint64_t written_ = 0;
  uint64_t rescued_ = 0;
  uint64_t runs_ = 0;
};

// A unit seen leaving a transmitter
struct TxUnit {
  uint64_t cycle = 0;  // cycle of its first word
  int state = kDown;   // link state at its first word
  uint8_t type = 0;
  int length = 1;
  Word first{};
  WireCell cell;
  int seq = -1;
  bool crc_good = true;
  bool stomped = false;
  bool replay_start = false;
  bool after_align = false;
};

// Flap damping and error-rate registers of one RTL end
struct DampConfig {
  int penalty = 1000;
  int suppress = 2000;
  int reuse = 750;
  int decay_cycles = 4096;
  int ceiling = 8000;
  int err_window = 65536;
  int err_threshold = 64;
};

struct EndConfig {
  int card = 5;
  aln::LinkTimers timers;
  DampConfig damp;
};

// One RTL link end (tb_link_wrap) with its wire monitor
class RtlEnd {
 public:
  RtlEnd(VerilatedContext* context, const std::string& name, const EndConfig& config);
  ~RtlEnd();

  const std::string& name() const { return name_; }
  Vtb_link_wrap* top() { return top_; }
  const EndConfig& config() const { return config_; }

  // Cycle phases, driven by the bench
  void drive(bool reset, bool strobe, bool rx_valid, const Word& rx_word, bool pop, bool rescue_ready);
  void settle();
  bool can_write() const;
  void write(const WireCell& cell, int lane);
  void sample(uint64_t cycle);
  void rising_edge();

  // Results of the sampled cycle
  bool tx_taken = false;
  Word tx_word{};
  bool cell_taken = false;
  WireCell cell_out;
  bool rescue_taken = false;
  WireCell rescue_out;
  // The handed-back cell is a copy, and the link it names
  bool rescue_copy = false;
  int rescue_copy_link = 0;

  int state() const { return state_; }
  // Words of the cell now leaving that have been sent, 0 between units
  int cell_words_sent() const { return in_unit_ ? unit_words_ : 0; }
  bool up() const { return state_ == kUp; }
  int acked_seq() const;
  int next_transmit_seq() const;
  int next_rcv_seq() const;
  bool full() const;
  bool xoff() const;
  uint64_t ltx_event(int bit) const { return ltx_events_[bit]; }
  uint64_t lrx_event(int bit) const { return lrx_events_[bit]; }
  uint64_t lmgr_event(int bit) const { return lmgr_events_[bit]; }
  std::string event_summary() const;
  // Capture detail words of the last event of each kind
  uint32_t ring_ecc_detail = 0;
  uint32_t rescue_ecc_detail = 0;
  uint32_t failure_detail = 0;

  void set_link_enable(bool enable);
  void set_damping(const DampConfig& damp);
  // Flips bits of one stored ring word
  void ring_flip(int slot, int word, const uint8_t* mask17);

  // Monitor hooks and state
  std::function<void(const std::string&)> error;
  std::function<void(const TxUnit&)> on_unit;
  // True when the peer's XOFF had reached this end well before the cycle
  std::function<bool(uint64_t cycle)> peer_xoff_at;
  uint64_t units_sent = 0;
  uint64_t cells_started = 0;
  uint64_t stomped_cells = 0;
  uint64_t null_cells = 0;
  // Cells whose words stopped when the link failed
  uint64_t cells_cut = 0;
  uint64_t align_words = 0;
  // Boundaries where an alignment word was due and another unit went out.
  // Only a lateness of align_tolerance words or more is reported as an error.
  uint64_t align_late = 0;
  int align_tolerance = 3;
  uint64_t words_sent = 0;
  uint64_t fresh_training_words = 0;
  uint64_t naks_sent = 0;
  uint64_t overrun_naks_sent = 0;
  int highest_seq = -1;  // highest link sequence sent in this life
  uint64_t last_up_cycle = 0;

 private:
  void check_timers(uint64_t cycle, int state);
  void monitor_word(uint64_t cycle, const Word& word);
  void monitor_unit(TxUnit& unit);

  std::string name_;
  EndConfig config_;
  Vtb_link_wrap* top_;
  int state_ = kDown;
  uint64_t ltx_events_[kTxEventCount] = {};
  uint64_t lrx_events_[kRxEventCount] = {};
  uint64_t lmgr_events_[kMgrEventCount] = {};

  // Monitor
  bool in_unit_ = false;
  TxUnit unit_;
  int unit_words_ = 0;
  int words_since_align_ = 0;
  bool align_seen_ = false;
  bool align_late_counted_ = false;
  bool align_error_reported_ = false;
  bool last_unit_align_ = false;
  bool confirm_owed_ = false;
  int prev_cell_seq_ = -1;
  int last_ack_seq_ = -1;
  uint64_t cycle_ = 0;
  bool trace_ = false;
  int last_nrs_ = 0;
  int64_t ack_owed_since_ = -1;
  uint64_t up_since_ = 0;
  uint64_t state_since_ = 0;
  bool last_xoff_ = false;
  uint64_t last_flow_cycle_ = 0;
  uint64_t overruns_at_last_nak_ = 0;
};

}  // namespace linktb
