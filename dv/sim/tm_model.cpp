// Ingress traffic manager and egress sink models
#include "tm_model.h"

#include <cstdio>
#include <cstring>

namespace aln {

TrafficSource::TrafficSource(const TrafficConfig& config, uint64_t seed)
    : config_(config), rng_(seed) {
  next_length_ = rng_.range(config_.packet_min, config_.packet_max);
}

// Ingress TM

IngressTm::IngressTm(int own_card, const TmOptions& options, Scoreboard& scoreboard,
                     uint64_t seed)
    : own_card_(own_card),
      options_(options),
      scoreboard_(scoreboard),
      rng_(seed),
      voqs_(kNumVoqs),
      packet_(kMaxPacketBytes + kBeatBytes) {}

void IngressTm::mark_dirty(int voq) {
  Voq& entry = voqs_[static_cast<size_t>(voq)];
  if (!entry.dirty) {
    entry.dirty = true;
    dirty_.push_back(voq);
  }
}

void IngressTm::add_packet(int card, int port, int tclass, int length, uint64_t cycle) {
  int voq = voq_number(card, port, tclass);
  uint64_t id = scoreboard_.create(own_card_, card, port, tclass, length, cycle);
  Voq& entry = voqs_[static_cast<size_t>(voq)];
  entry.packets.push_back({id, length});
  entry.depth += static_cast<uint64_t>(length);
  if (entry.depth > max_depth_) max_depth_ = entry.depth;
  if (entry.depth > 0xffffff) scoreboard_.fail("TM model VOQ depth beyond 24 bits");
  ++queued_packets_;
  queued_bytes_ += static_cast<uint64_t>(length);
  mark_dirty(voq);
}

IngressTm::Report IngressTm::make_report(int voq, bool done) {
  Voq& entry = voqs_[static_cast<size_t>(voq)];
  Report report{};
  report.voq = voq;
  report.depth = entry.depth;
  report.head = entry.packets.empty() ? 0 : entry.packets.front().length;
  report.done = done;
  if (done) {
    report.done_bytes = entry.command_bytes;
    report.done_packets = entry.command_packets;
  }
  return report;
}

void IngressTm::encode_report(const Report& report, uint32_t* words) const {
  uint8_t bytes[12] = {};
  put_bits(bytes, 0, 16, report.done_packets);
  put_bits(bytes, 16, 24, report.done_bytes);
  put_bits(bytes, 40, 1, report.done ? 1 : 0);
  put_bits(bytes, 41, 14, static_cast<uint64_t>(report.head));
  put_bits(bytes, 55, 24, report.depth);
  put_bits(bytes, 79, 13, static_cast<uint64_t>(report.voq));
  for (int w = 0; w < 3; ++w) {
    words[w] = static_cast<uint32_t>(bytes[4 * w]) | static_cast<uint32_t>(bytes[4 * w + 1]) << 8 |
               static_cast<uint32_t>(bytes[4 * w + 2]) << 16 |
               static_cast<uint32_t>(bytes[4 * w + 3]) << 24;
  }
}

void IngressTm::drive(TmPortsOut& out, uint64_t cycle) {
  (void)cycle;

  // Depth reports
  if (!presenting_ && !strays_.empty() && !voqs_[static_cast<size_t>(strays_.front())].command) {
    presented_ = make_report(strays_.front(), true);
    presented_.done_bytes = 0;
    presented_.done_packets = 0;
    presented_.stray = true;
    presenting_ = true;
    strays_.pop_front();
  }
  if (!presenting_) {
    if (!closing_.empty()) {
      int voq = closing_.front();
      closing_.pop_front();
      presented_ = make_report(voq, true);
      presenting_ = true;
    } else {
      size_t scan = dirty_.size();
      while (scan-- > 0 && !presenting_) {
        int voq = dirty_.front();
        dirty_.pop_front();
        Voq& entry = voqs_[static_cast<size_t>(voq)];
        if (entry.command && !rng_.chance(options_.report_during_command)) {
          dirty_.push_back(voq);
          continue;
        }
        entry.dirty = false;
        presented_ = make_report(voq, false);
        presenting_ = true;
      }
    }
  }
  out.report_valid = presenting_;
  if (presenting_) encode_report(presented_, out.report);

  // Dequeue commands
  dequeue_ready_ = !rng_.chance(options_.dequeue_stall);
  out.dequeue_ready = dequeue_ready_;

  // Packet stream. Once valid, a beat stays until taken.
  if (!tvalid_) tvalid_ = !stream_.empty() && !rng_.chance(options_.stream_gap);
  out.tvalid = tvalid_;
  std::memset(out.tdata, 0, sizeof out.tdata);
  std::memset(out.tkeep, 0, sizeof out.tkeep);
  out.tlast = false;
  out.tuser = 0;
  if (tvalid_) {
    const StreamPacket& packet = stream_.front();
    if (beat_ == 0) packet_bytes(packet.id, packet.length, packet_.data());
    int start = beat_ * kBeatBytes;
    int count = packet.length - start;
    if (count > kBeatBytes) count = kBeatBytes;
    std::memset(beat_bytes_, 0, sizeof beat_bytes_);
    std::memcpy(beat_bytes_, packet_.data() + start, static_cast<size_t>(count));
    for (int w = 0; w < kBeatWords32; ++w) {
      out.tdata[w] = static_cast<uint32_t>(beat_bytes_[4 * w]) |
                     static_cast<uint32_t>(beat_bytes_[4 * w + 1]) << 8 |
                     static_cast<uint32_t>(beat_bytes_[4 * w + 2]) << 16 |
                     static_cast<uint32_t>(beat_bytes_[4 * w + 3]) << 24;
    }
    for (int i = 0; i < count; ++i) out.tkeep[i >> 5] |= 1u << (i & 31);
    out.tlast = start + count == packet.length;
    out.tuser = static_cast<uint32_t>(packet.voq);
  }
}

void IngressTm::accept_command(uint64_t bits, uint64_t cycle) {
  char text[200];
  uint32_t allowance = static_cast<uint32_t>(bits & 0xffffff);
  int voq = static_cast<int>((bits >> 24) & 0x1fff);
  Voq& entry = voqs_[static_cast<size_t>(voq)];
  if (voq == g_trace_voq) {
    std::printf("trace %llu: dequeue command, allowance %u\n", static_cast<unsigned long long>(cycle),
                allowance);
  }
  int card = voq >> 7;
  int port = (voq >> 3) & 15;
  int tclass = voq & 7;
  ++commands_;
  if (entry.command) {
    std::snprintf(text, sizeof text,
                  "cycle %llu: dequeue command for VOQ %d/%d/%d while one is outstanding",
                  static_cast<unsigned long long>(cycle), card, port, tclass);
    scoreboard_.fail(text);
    return;
  }
  if (entry.packets.empty()) {
    std::snprintf(text, sizeof text, "cycle %llu: dequeue command for empty VOQ %d/%d/%d",
                  static_cast<unsigned long long>(cycle), card, port, tclass);
    scoreboard_.fail(text);
    return;
  }
  if (allowance < static_cast<uint32_t>(entry.packets.front().length)) {
    std::snprintf(text, sizeof text,
                  "cycle %llu: allowance %u below head packet %d of VOQ %d/%d/%d",
                  static_cast<unsigned long long>(cycle), allowance, entry.packets.front().length,
                  card, port, tclass);
    scoreboard_.fail(text);
    return;
  }
  if (allowance > options_.allowance_cap) {
    std::snprintf(text, sizeof text, "cycle %llu: allowance %u above the cap %u",
                  static_cast<unsigned long long>(cycle), allowance, options_.allowance_cap);
    scoreboard_.fail(text);
  }

  entry.command = true;
  entry.command_cycle = cycle;
  if (++open_commands_ > 64) {
    std::snprintf(text, sizeof text, "cycle %llu: more than 64 dequeue commands outstanding",
                  static_cast<unsigned long long>(cycle));
    scoreboard_.fail(text);
  }
  entry.command_bytes = 0;
  entry.command_packets = 0;
  uint32_t left = allowance;
  while (!entry.packets.empty() && static_cast<uint32_t>(entry.packets.front().length) <= left) {
    Packet packet = entry.packets.front();
    entry.packets.pop_front();
    left -= static_cast<uint32_t>(packet.length);
    entry.depth -= static_cast<uint64_t>(packet.length);
    entry.command_bytes += static_cast<uint64_t>(packet.length);
    ++entry.command_packets;
    stream_.push_back({voq, packet.id, packet.length, false});
  }
  if (rng_.chance(options_.close_before_last_beat)) {
    closing_.push_back(voq);
  } else {
    stream_.back().closes_command = true;
  }
}

void IngressTm::edge(const TmPortsIn& in, uint64_t cycle) {
  if (presenting_ && !in.report_ready) ++report_stalls_;
  if (in.dequeue_valid) ++dequeue_offers_;
  if (presenting_ && in.report_ready) {
    presenting_ = false;
    ++reports_;
    if (presented_.voq == g_trace_voq) {
      std::printf("trace %llu: TM report depth %llu head %d%s\n", static_cast<unsigned long long>(cycle),
                  static_cast<unsigned long long>(presented_.depth), presented_.head,
                  presented_.done ? " closing" : "");
    }
    if (presented_.stray) {
      ++stray_closes_;
      std::printf("cycle %llu: TM closing report for VOQ %d/%d/%d without a command\n",
                  static_cast<unsigned long long>(cycle), presented_.voq >> 7, (presented_.voq >> 3) & 15,
                  presented_.voq & 7);
    } else if (presented_.done) {
      Voq& entry = voqs_[static_cast<size_t>(presented_.voq)];
      entry.command = false;
      --open_commands_;
      entry.closed.emplace_back(entry.command_cycle, presented_.done_bytes);
    }
  }

  if (in.dequeue_valid && dequeue_ready_) accept_command(in.dequeue, cycle);
  open_command_cycles_ += open_commands_;
  if (tvalid_ && !in.tready) ++stalled_;

  if (tvalid_ && in.tready) {
    ++beats_;
    StreamPacket& packet = stream_.front();
    if (beat_ == 0) scoreboard_.order(packet.id, cycle);
    ++beat_;
    tvalid_ = false;
    if (beat_ * kBeatBytes >= packet.length) {
      if (packet.closes_command) closing_.push_back(packet.voq);
      --queued_packets_;
      queued_bytes_ -= static_cast<uint64_t>(packet.length);
      stream_.pop_front();
      beat_ = 0;
    }
  }
}

void IngressTm::stray_close(int voq, uint64_t cycle) {
  (void)cycle;
  strays_.push_back(voq);
}

void IngressTm::block_reset(uint64_t cycle) {
  (void)cycle;
  // A packet cut off in mid-stream is gone. Packets not yet started go back to
  // the head of their VOQ because the block has forgotten the command.
  if (beat_ > 0 && !stream_.empty()) {
    --queued_packets_;
    queued_bytes_ -= static_cast<uint64_t>(stream_.front().length);
    stream_.pop_front();
  }
  beat_ = 0;
  tvalid_ = false;
  while (!stream_.empty()) {
    StreamPacket packet = stream_.back();
    stream_.pop_back();
    Voq& entry = voqs_[static_cast<size_t>(packet.voq)];
    entry.packets.push_front({packet.id, packet.length});
    entry.depth += static_cast<uint64_t>(packet.length);
  }
  closing_.clear();
  dirty_.clear();
  presenting_ = false;
  open_commands_ = 0;
  for (int voq = 0; voq < kNumVoqs; ++voq) {
    Voq& entry = voqs_[static_cast<size_t>(voq)];
    entry.command = false;
    entry.dirty = false;
    entry.closed.clear();
    if (entry.depth > 0) mark_dirty(voq);
  }
}

uint64_t IngressTm::dequeued_bytes(int voq, uint64_t commands_after) const {
  uint64_t bytes = 0;
  for (const auto& closed : voqs_[static_cast<size_t>(voq)].closed) {
    if (closed.first > commands_after) bytes += closed.second;
  }
  return bytes;
}

bool IngressTm::idle() const {
  return queued_packets_ == 0 && stream_.empty() && closing_.empty() && !presenting_ &&
         dirty_.empty();
}

// Egress sink

EgressSink::EgressSink(int own_card, Scoreboard& scoreboard, uint64_t seed)
    : own_card_(own_card), scoreboard_(scoreboard), rng_(seed) {
  packet_.reserve(kMaxPacketBytes + kBeatBytes);
}

bool EgressSink::tready(uint64_t cycle) {
  if (hold_period_ > 0 && cycle % hold_period_ < hold_) return false;
  return !rng_.chance(backpressure_);
}

void EgressSink::edge(const EgressPortsIn& in, bool tready, uint64_t cycle) {
  char text[200];
  if (last_stalled_) {
    bool same = in.tvalid && std::memcmp(stalled_data_, in.tdata, sizeof stalled_data_) == 0 &&
                std::memcmp(stalled_keep_, in.tkeep, sizeof stalled_keep_) == 0 &&
                stalled_last_ == in.tlast && stalled_user_ == in.tuser;
    if (!same) {
      std::snprintf(text, sizeof text,
                    "cycle %llu: egress beat changed or withdrawn while tready was low",
                    static_cast<unsigned long long>(cycle));
      scoreboard_.fail(text);
    }
  }
  last_stalled_ = in.tvalid && !tready;
  if (last_stalled_) {
    std::memcpy(stalled_data_, in.tdata, sizeof stalled_data_);
    std::memcpy(stalled_keep_, in.tkeep, sizeof stalled_keep_);
    stalled_last_ = in.tlast;
    stalled_user_ = in.tuser;
  }
  if (!in.tvalid || !tready) return;

  if (!in_packet_) {
    user_ = in.tuser;
    packet_.clear();
    in_packet_ = true;
  } else if ((in.tuser & 0x1fff) != (user_ & 0x1fff)) {
    std::snprintf(text, sizeof text, "cycle %llu: egress tuser changed inside a packet",
                  static_cast<unsigned long long>(cycle));
    scoreboard_.fail(text);
  }

  int count = 0;
  bool contiguous = true;
  for (int i = 0; i < kBeatBytes; ++i) {
    bool kept = (in.tkeep[i >> 5] >> (i & 31)) & 1;
    if (kept) {
      if (count != i) contiguous = false;
      ++count;
    }
  }
  if (!contiguous || count == 0 || (!in.tlast && count != kBeatBytes)) {
    std::snprintf(text, sizeof text, "cycle %llu: egress tkeep not contiguous from byte 0 (%d bytes%s)",
                  static_cast<unsigned long long>(cycle), count, in.tlast ? ", last" : "");
    scoreboard_.fail(text);
  }
  for (int i = 0; i < count; ++i) {
    packet_.push_back(static_cast<uint8_t>(in.tdata[i >> 2] >> (8 * (i & 3))));
  }
  if (packet_.size() > static_cast<size_t>(kMaxPacketBytes)) {
    std::snprintf(text, sizeof text, "cycle %llu: egress packet longer than %d bytes",
                  static_cast<unsigned long long>(cycle), kMaxPacketBytes);
    scoreboard_.fail(text);
    in_packet_ = false;
    return;
  }
  if (in.tlast) {
    // tuser: src_card [5:0], port [9:6], class [12:10], error [13]
    int src = static_cast<int>(in.tuser & 63);
    int port = static_cast<int>((in.tuser >> 6) & 15);
    int tclass = static_cast<int>((in.tuser >> 10) & 7);
    bool error = ((in.tuser >> 13) & 1) != 0;
    if (error) ++error_packets_;
    ++packets_;
    scoreboard_.deliver(own_card_, src, port, tclass, error, packet_.data(),
                        static_cast<int>(packet_.size()), cycle);
    in_packet_ = false;
  }
}

void EgressSink::block_reset() {
  in_packet_ = false;
  last_stalled_ = false;
}

}  // namespace aln
