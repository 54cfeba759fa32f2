// Ingress traffic manager and egress sink models
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "rng.h"
#include "scoreboard.h"
#include "wire.h"

namespace aln {

constexpr int kBeatBytes = 256;
constexpr int kBeatWords32 = kBeatBytes / 4;
constexpr int kNumVoqs = kNumCards * kNumPorts * kNumClasses;
constexpr double kFullLoadBytesPerCycle = 800e9 / 8.0 / 425e6;

inline int voq_number(int card, int port, int tclass) {
  return (card * kNumPorts + port) * kNumClasses + tclass;
}

struct TrafficConfig {
  double load = 0.0;
  int packet_min = kMinPacketBytes;
  int packet_max = kMaxPacketBytes;
  std::vector<int> cards;
  std::vector<int> ports;
  std::vector<int> classes;
};

// Picks packets at a steady byte rate (load x 800 Gb/s)
class TrafficSource {
 public:
  TrafficSource(const TrafficConfig& config, uint64_t seed);
  // Calls back once per new packet this cycle
  template <typename Fn>
  void tick(Fn&& emit) {
    if (config_.load <= 0.0 || config_.cards.empty()) return;
    budget_ += config_.load * kFullLoadBytesPerCycle;
    while (budget_ >= next_length_) {
      budget_ -= next_length_;
      int card = config_.cards[static_cast<size_t>(rng_.range(0, static_cast<int>(config_.cards.size()) - 1))];
      int port = config_.ports[static_cast<size_t>(rng_.range(0, static_cast<int>(config_.ports.size()) - 1))];
      int tclass = config_.classes[static_cast<size_t>(rng_.range(0, static_cast<int>(config_.classes.size()) - 1))];
      emit(card, port, tclass, next_length_);
      next_length_ = rng_.range(config_.packet_min, config_.packet_max);
    }
  }

 private:
  TrafficConfig config_;
  Rng rng_;
  double budget_ = 0.0;
  int next_length_ = 0;
};

struct TmPortsIn {
  bool report_ready = false;
  bool dequeue_valid = false;
  uint64_t dequeue = 0;
  bool tready = false;
};

struct TmPortsOut {
  bool report_valid = false;
  uint32_t report[3] = {};
  bool dequeue_ready = false;
  bool tvalid = false;
  uint32_t tdata[kBeatWords32] = {};
  uint32_t tkeep[8] = {};
  bool tlast = false;
  uint32_t tuser = 0;
};

struct TmOptions {
  double dequeue_stall = 0.1;
  double stream_gap = 0.02;
  double close_before_last_beat = 0.5;
  double report_during_command = 0.25;
  uint32_t allowance_cap = 16384;
};

class IngressTm {
 public:
  IngressTm(int own_card, const TmOptions& options, Scoreboard& scoreboard, uint64_t seed);

  void add_packet(int card, int port, int tclass, int length, uint64_t cycle);
  // Values to drive before the edge
  void drive(TmPortsOut& out, uint64_t cycle);
  // Handshakes taken at the edge
  void edge(const TmPortsIn& in, uint64_t cycle);
  void block_reset(uint64_t cycle);
  // A closing report with no counts for a VOQ without a command, sent once none is open
  void stray_close(int voq, uint64_t cycle);
  uint64_t stray_closes() const { return stray_closes_; }

  uint64_t queued_packets() const { return queued_packets_; }
  uint64_t queued_bytes() const { return queued_bytes_; }
  bool idle() const;
  // Bytes of the closing reports whose command was accepted after the given cycle
  uint64_t dequeued_bytes(int voq, uint64_t commands_after) const;
  uint64_t commands() const { return commands_; }
  uint64_t reports() const { return reports_; }
  uint64_t max_depth() const { return max_depth_; }
  uint64_t beats() const { return beats_; }
  uint64_t stalled_cycles() const { return stalled_; }
  uint64_t report_stalls() const { return report_stalls_; }
  uint64_t dequeue_offers() const { return dequeue_offers_; }
  uint64_t open_command_cycles() const { return open_command_cycles_; }

 private:
  struct Packet {
    uint64_t id;
    int length;
  };
  struct Voq {
    std::deque<Packet> packets;
    uint64_t depth = 0;
    bool command = false;
    uint64_t command_bytes = 0;
    uint64_t command_packets = 0;
    bool dirty = false;
    uint64_t command_cycle = 0;
    std::vector<std::pair<uint64_t, uint64_t>> closed;
  };
  struct StreamPacket {
    int voq;
    uint64_t id;
    int length;
    bool closes_command;
  };
  struct Report {
    int voq;
    uint64_t depth;
    int head;
    bool done;
    uint64_t done_bytes;
    uint64_t done_packets;
    bool stray;
  };

  void mark_dirty(int voq);
  Report make_report(int voq, bool done);
  void encode_report(const Report& report, uint32_t* words) const;
  void accept_command(uint64_t bits, uint64_t cycle);

  int own_card_;
  TmOptions options_;
  Scoreboard& scoreboard_;
  Rng rng_;
  std::vector<Voq> voqs_;
  std::deque<int> dirty_;
  std::deque<int> closing_;
  std::deque<int> strays_;
  std::deque<StreamPacket> stream_;
  int beat_ = 0;
  bool presenting_ = false;
  Report presented_{};
  bool dequeue_ready_ = false;
  bool tvalid_ = false;
  uint64_t queued_packets_ = 0;
  uint64_t queued_bytes_ = 0;
  uint64_t commands_ = 0;
  uint64_t open_commands_ = 0;
  uint64_t reports_ = 0;
  uint64_t stray_closes_ = 0;
  uint64_t max_depth_ = 0;
  uint64_t beats_ = 0;
  uint64_t stalled_ = 0;
  uint64_t report_stalls_ = 0;
  uint64_t dequeue_offers_ = 0;
  uint64_t open_command_cycles_ = 0;
  uint8_t beat_bytes_[kBeatBytes] = {};
  std::vector<uint8_t> packet_;
};

struct EgressPortsIn {
  bool tvalid = false;
  const uint32_t* tdata = nullptr;
  const uint32_t* tkeep = nullptr;
  bool tlast = false;
  uint32_t tuser = 0;
};

class EgressSink {
 public:
  EgressSink(int own_card, Scoreboard& scoreboard, uint64_t seed);
  void set_backpressure(double probability) { backpressure_ = probability; }
  // tready low for hold cycles out of every period
  void set_hold(uint64_t hold, uint64_t period) {
    hold_ = hold;
    hold_period_ = period;
  }
  bool tready(uint64_t cycle);
  void edge(const EgressPortsIn& in, bool tready, uint64_t cycle);
  void block_reset();
  uint64_t packets() const { return packets_; }
  uint64_t error_packets() const { return error_packets_; }

 private:
  int own_card_;
  Scoreboard& scoreboard_;
  Rng rng_;
  double backpressure_ = 0.0;
  uint64_t hold_ = 0;
  uint64_t hold_period_ = 0;
  std::vector<uint8_t> packet_;
  bool in_packet_ = false;
  uint32_t user_ = 0;
  bool last_stalled_ = false;
  uint32_t stalled_data_[kBeatWords32] = {};
  uint32_t stalled_keep_[8] = {};
  bool stalled_last_ = false;
  uint32_t stalled_user_ = 0;
  uint64_t packets_ = 0;
  uint64_t error_packets_ = 0;
};

}  // namespace aln
