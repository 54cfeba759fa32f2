// Stages of the cell behind a recovery charge, from the ports and the fabric model
#pragma once

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "fabric_if.h"
#include "scoreboard.h"

namespace aln {

class RecoveryTrace {
 public:
  explicit RecoveryTrace(int own_card);

  // Hooks for the fabric model's link ends
  FabricTrace fabric_hooks();

  // Every cycle: the words the PCS took from our transmitters and the words
  // our receivers took
  void sample_tx(uint64_t cycle, uint32_t strobe, const LinkWords words);
  void sample_rx(uint64_t cycle, uint32_t valid, const LinkWords words);

  // Every cycle after reset: whether the egress stream took a beat
  void sample_egress(uint64_t cycle, bool beat);

  // LINK_STATE_r (links 8r to 8r + 7) as read over APB at cycle
  void link_states(uint64_t cycle, int reg, uint32_t value);

  // The stage block of one charge, one line per stage. length is the
  // packet's length, now the last cycle of the run.
  std::string stages(const RecoveryCharge& charge, int length, uint64_t disruption, int disruption_link,
                     const std::string& note, uint64_t now) const;

 private:
  enum class CellStep : uint8_t {
    kOurSent,
    kOurArrived,
    kFabricSent,
    kFabricReplayed,
    kFabricAccepted,
    kFabricRescued,
    kFabricCopied
  };

  struct CellEvent {
    uint64_t cycle = 0;
    uint64_t extra = 0;  // link sequence, or the arrival at the destination card
    uint32_t key = 0;
    CellStep step = CellStep::kOurSent;
    int8_t link = 0;
    bool good = true;
  };

  enum class Side : uint8_t { kFabric, kRegister, kTraining, kAlignment };

  struct LinkEvent {
    uint64_t cycle = 0;
    int link = 0;
    Side side = Side::kFabric;
    bool leaves_up = false;
    std::string text;
  };

  struct Parse {
    int words_left = 0;
    int words = 0;
    bool aligned = false;
    uint64_t start = 0;
    WireCell cell;
  };

  static uint32_t cell_key(const CellHeader& header);
  void note_packet(const WireCell& cell, const CellHeader& header);
  void add_cell(uint64_t cycle, int link, const WireCell& cell, CellStep step, uint64_t extra, bool good);
  void add_link(uint64_t cycle, int link, Side side, bool leaves_up, const std::string& text);
  void our_training_word(uint64_t cycle, int link, const uint8_t* word);
  // Cycle of the first Ack or Nak of ours on the copy's link, in the same
  // life of the link, that covers its sequence; 0 when there is none
  uint64_t covering_ack(const CellEvent& copy) const;

  int own_card_;
  std::vector<CellEvent> cells_;
  std::vector<LinkEvent> links_;
  std::unordered_map<uint64_t, uint32_t> packet_sop_;

  Parse tx_[kNumLinks];
  Parse rx_[kNumLinks];
  uint64_t last_rx_align_[kNumLinks] = {};
  int fabric_state_up_[kNumLinks] = {};
  int our_attempt_[kNumLinks] = {};
  int our_confirm_[kNumLinks] = {};
  bool our_up_by_words_[kNumLinks] = {};
  int register_state_[kNumLinks] = {};
  uint64_t register_read_[3] = {};
  // Acks and Naks our receivers sent (cycle, sequence), and the fresh
  // bring-ups of our end, per link
  std::vector<std::pair<uint64_t, int>> our_acks_[kNumLinks];
  std::vector<uint64_t> our_fresh_[kNumLinks];
  // Egress beats taken before each cycle
  std::vector<uint64_t> egress_beats_;
  uint64_t beats_ = 0;
  uint64_t beats_between(uint64_t from, uint64_t to) const;
};

}  // namespace aln
