// Fabric model interface between the top-level harness and the fabric elements
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <memory>
#include <string>

namespace aln {

constexpr int kNumLinks = 24;
constexpr int kNumFabricElements = 12;
constexpr int kNumCards = 64;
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
};

// Implemented by the fabric model (dv/fabric)
std::unique_ptr<FabricIf> make_fabric(const FabricConfig& config);

}  // namespace aln
