// Fabric model interface between the top-level harness and the fabric elements
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>

namespace aln {

#ifdef ALN_REDUCED
constexpr int kNumLinks = 4;
constexpr int kNumFabricElements = 2;
constexpr int kNumCards = 4;
constexpr int kDefaultOwnCard = 1;
#else
constexpr int kNumLinks = 24;
constexpr int kNumFabricElements = 12;
constexpr int kNumCards = 64;
constexpr int kDefaultOwnCard = 5;
#endif
constexpr int kWordBytes = 16;

// Raw cell as on the wire: len_words 4..16, bytes[0..16*len_words-1], CRC included
struct WireCell {
  int len_words = 0;
  std::array<uint8_t, 256> bytes{};
};

// One 128-bit word per link, byte i = word bits [8i+7:8i]
using LinkWords = uint8_t[kNumLinks][kWordBytes];

struct FabricConfig {
  int own_card = 5;
  uint64_t seed = 1;
  int latency = 100;              // one-way cycles, our transmitter to the far receiver
  double cell_error_rate = 0.0;   // per cell, on our links in both directions
  double strobe_rate = 0.92;      // pcs_tx_strobe and pcs_rx_valid duty
  int reach_interval = 2048;      // cycles between reachability cells per link
  // Link registers of the run, which the fabric element's link ends share
  int ack_latency = 213;
  int replay_timeout = 639;
  int align_interval = 128;
  int align_loss = 320;
  int flow_refresh = 256;
  int handshake_timeout = 1536;
  int err_window = 65536;
  int err_threshold = 64;
};

enum class LinkDirection { kBoth, kToFabric, kToUs };

// Cells of a type, source and destination (-1 for any), from a cycle on.
// Of the matching cells every period-th one is dropped, at most count of them.
struct DropRule {
  int unit = 0;
  int src_card = -1;
  int dst_card = -1;
  uint64_t from = 0;
  uint64_t count = ~0ull;
  uint64_t period = 1;
};

// A data cell toward us that a fabric element lost for good, with the packet
// it belonged to
struct LostData {
  uint64_t packet_id = 0;
  int src_card = 0;
  int tclass = 0;
  int ctx_seq = 0;
  int sop_seq = 0;  // ctx_seq of the packet's SOP cell
  int payload_bytes = 0;
  int session = 0;
  bool sop = false;
  bool eop = false;
  uint64_t cycle = 0;
};

// The fabric element's end of one of our links
struct FabricLinkStatus {
  bool up = false;
  bool dark_to_us = false;
  bool dark_to_fabric = false;
  uint64_t link_ups = 0;
  uint64_t failures = 0;
  uint64_t retrains = 0;
  uint64_t naks_sent = 0;
  uint64_t naks_received = 0;
  uint64_t overrun_naks_received = 0;
  uint64_t cells_replayed = 0;
  uint64_t cells_received = 0;
  uint64_t cells_copied = 0;
  // Cells started toward us (ring writes), and those not yet acknowledged
  uint64_t cells_started = 0;
  uint64_t cells_unacked = 0;
};

// Cells of one unit type through the fabric elements. Toward us a cell is
// counted when a link first starts it, and again when a failure puts it back
// into the element's queue (requeued) or a copy or rescue hands it to the
// other link (handed).
struct UnitCounts {
  uint64_t from_peers = 0;
  uint64_t dropped_to_us = 0;
  uint64_t lost_to_us = 0;
  uint64_t started_to_us = 0;
  uint64_t requeued = 0;
  uint64_t handed = 0;
  uint64_t accepted_from_us = 0;
  uint64_t dropped_from_us = 0;
  uint64_t looped = 0;
  uint64_t to_peers = 0;
  // Cells still queued toward us, or toward a peer, when the counts are taken
  uint64_t waiting_to_us = 0;
  uint64_t waiting_to_peers = 0;
};

// What the fabric element's end of each link does with data cells and with
// its link state, for the recovery printout. Any member may be left empty.
struct FabricTrace {
  // A cell starts toward us, sent again from the link's ring when replay is set
  std::function<void(uint64_t cycle, int link, const WireCell& cell, bool replay)> cell_sent;
  // A cell from us passed the link's checks. It reaches its destination
  // card's receiver at arrival, or 0 when it is looped back toward us.
  std::function<void(uint64_t cycle, int link, const WireCell& cell, uint64_t arrival)> cell_accepted;
  // An unacknowledged cell of a failed link is handed back for re-spray, or
  // a copy of a cell the link keeps is handed over (copy set)
  std::function<void(uint64_t cycle, int link, const WireCell& cell, bool copy)> cell_rescued;
  // The link enters a state (DOWN, ALIGN, HANDSHAKE, UP or RETRAIN), with
  // the cause of a failure or retrain
  std::function<void(uint64_t cycle, int link, const char* state, const char* cause)> state_changed;
};

class FabricIf {
 public:
  virtual ~FabricIf() = default;

  // Once per clock, before eval: drive pcs_rx_valid/word and pcs_tx_strobe for every link.
  // Bit l of a mask is link l. Words of links whose rx_valid bit is low are ignored.
  virtual void drive(uint64_t cycle, uint32_t* rx_valid_mask, LinkWords rx_words,
                     uint32_t* tx_strobe_mask) = 0;

  // Once per clock, after the edge: what we transmitted in that cycle. Only the
  // words of links whose tx_strobe bit was high in the matching drive() were taken.
  virtual void sample(uint64_t cycle, const LinkWords tx_words) = 0;

  // Cells we sent to card c != own card, delivered by the fabric after the
  // latency, exactly once each, in the order the fabric delivers them.
  virtual bool pop_to_peer(int card, WireCell& cell) = 0;

  // A peer adapter (card c != own) sends a cell toward us. The fabric fixes
  // link_seq and CRC on its own links.
  virtual void push_from_peer(int card, const WireCell& cell) = 0;

  // A copy of each cell we addressed to our own card, taken when the fabric
  // loops it back toward us, exactly once each. The harness reads credit and
  // VOQ-state cells of the loopback pair from here.
  virtual bool pop_loopback_copy(WireCell& cell) = 0;

  // Take link l out of service at the given cycle (both directions).
  virtual void kill_link(int link, uint64_t cycle) = 0;

  // Cells accepted by the fabric and not yet delivered (either direction).
  virtual size_t in_flight() const = 0;

  // Protocol violations seen on our links; any nonzero count fails the run.
  virtual uint64_t errors() const = 0;

  // Cells lost for good inside the fabric (uncorrectable events), per destination card
  virtual uint64_t lost_cells(int card) const = 0;

  virtual std::string stats() const = 0;  // per-link counters for the report

  // Scenario controls. They act from the next drive() on.

  // A dark direction carries nothing, and the words on its way are lost
  virtual void set_dark(int link, LinkDirection direction, bool dark) = 0;
  // Cell error probability of one link, overriding the configured one; a
  // negative rate restores it
  virtual void set_error_rate(int link, LinkDirection direction, double rate) = 0;
  // The next cell on the link is corrupted, in a payload word only if asked
  virtual void corrupt_next_cell(int link, LinkDirection direction, bool payload_only = false) = 0;
  // The fabric element holds the link off with XOFF, its receive buffers full
  virtual void hold_receive(int link, bool hold) = 0;
  // The Acks and Naks of the fabric element toward us on the link are lost
  // on the wire, as idle words
  virtual void lose_acks(int link, bool lose) = 0;
  // Control cells dropped inside the fabric, in both directions
  virtual void add_drop_rule(const DropRule& rule) = 0;
  virtual uint64_t dropped_cells(int rule) const = 0;
  virtual uint64_t last_drop_cycle(int rule) const = 0;
  // The next count data cells toward us from src_card (-1 for any peer) that
  // reach a fabric element from the given cycle on are lost there. Their
  // source link has acknowledged them, so nothing sends them again.
  virtual void lose_data(int src_card, uint64_t from, uint64_t count) = 0;
  // Every data cell toward us from src_card (-1 for any peer) that reaches a
  // fabric element in [from, until) is lost there with the given probability
  virtual void lose_data_rate(int src_card, uint64_t from, uint64_t until, double probability) = 0;
  // Data cells lost that way, oldest first, each reported once
  virtual bool pop_lost_data(LostData& lost) = 0;

  virtual void set_trace(const FabricTrace& trace) = 0;

  virtual FabricLinkStatus link_status(int link) const = 0;
  // Cells of a unit type (kUnitData, kUnitCredit, ...) in both directions
  virtual UnitCounts unit_counts(int unit) const = 0;
  virtual int own_card() const = 0;

  // Naks our receiver sent on link l (received by the fabric element) while
  // the fabric had corrupted nothing toward us on that link, and the link had
  // no dark, hold or retrain event, within the preceding clean window
  virtual uint64_t clean_link_naks(int link) const = 0;

  // Overrun Naks our receiver sent on link l (received by the fabric element)
  // while the element honoured XOFF: no flow-control word toward it was lost
  // and the link had no dark or state event within the preceding clean window
  virtual uint64_t xoff_overrun_naks(int link) const = 0;
  // True when link l had, at any time in the run, an event that can excuse an
  // overrun: a flow-control word toward the fabric lost, a dark direction, or
  // a state change of the fabric end after its first entry into UP
  virtual bool overrun_excusable(int link) const = 0;
};

// Implemented by the fabric model (dv/fabric)
std::unique_ptr<FabricIf> make_fabric(const FabricConfig& config);

}  // namespace aln
