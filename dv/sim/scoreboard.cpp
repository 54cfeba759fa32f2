// Reference model of packet delivery in both directions
#include "scoreboard.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace aln {

Scoreboard::Scoreboard(int own_card, Window measure)
    : own_card_(own_card),
      measure_(measure),
      records_(1),
      contexts_(static_cast<size_t>(kNumCards) * kNumCards * kNumClasses),
      scratch_(kMaxPacketBytes + 256),
      source_port_delivered_(static_cast<size_t>(kNumCards) * kNumPorts),
      class_port_delivered_(static_cast<size_t>(kNumPorts) * kNumClasses),
      epoch_(static_cast<size_t>(kNumCards) * kNumClasses) {}

void Scoreboard::fail(const std::string& reason) {
  ++errors_;
  if (first_error_.empty()) first_error_ = reason;
  if (errors_ <= 20) std::fprintf(stderr, "error: %s\n", reason.c_str());
}

uint64_t Scoreboard::create(int src, int dst, int port, int tclass, int length, uint64_t cycle) {
  PacketRecord record;
  record.src = src;
  record.dst = dst;
  record.port = port;
  record.tclass = tclass;
  record.length = length;
  record.created = cycle;
  records_.push_back(record);
  ++outstanding_;
  if (src == own_card_) ingress_backlog_ += length;
  if (dst == own_card_) egress_backlog_ += length;
  if (measure_.contains(cycle)) {
    if (src == own_card_) ingress_offered_ += static_cast<uint64_t>(length);
    if (dst == own_card_) egress_offered_ += static_cast<uint64_t>(length);
  }
  return records_.size() - 1;
}

void Scoreboard::order(uint64_t id, uint64_t cycle) {
  PacketRecord& record = records_[id];
  if (record.state != kCreated) {
    char text[128];
    std::snprintf(text, sizeof text, "packet %llu sent twice by its source",
                  static_cast<unsigned long long>(id));
    fail(text);
    return;
  }
  record.state = kOrdered;
  record.ordered = cycle;
  if (record.src == own_card_) ++own_ordered_;
  contexts_[context_key(record.src, record.dst, record.tclass)].queue.push_back(id);
}

void Scoreboard::mark_lost(uint64_t id, ContextStats& context) {
  PacketRecord& record = records_[id];
  if (record.may_lose && !record.fabric_lost) --loss_allowed_outstanding_;
  record.state = kLost;
  ++context.lost;
  ++lost_;
  --outstanding_;
  if (record.src == own_card_) ingress_backlog_ -= record.length;
  if (record.dst == own_card_) egress_backlog_ -= record.length;
  if (record.fabric_lost) --doomed_;
  for (auto& allowance : unnamed_allowance_) {
    if (record.may_lose || allowance.second == 0) continue;
    if (allowance.first >= 0 && allowance.first != record.dst) continue;
    --allowance.second;
    record.may_lose = true;
    ++unnamed_used_;
    if (record.error_ended) ++unnamed_error_ended_;
  }
  if (!record.may_lose) {
    ++lost_not_allowed_;
    ++context.lost_not_allowed;
  }
}

void Scoreboard::deliver(int at_card, int src, int port, int tclass, bool error,
                         const uint8_t* data, int length, uint64_t cycle) {
  char text[256];
  uint64_t id = 0;
  bool identified = packet_id_of(data, length, id);
  if (error) {
    // The packet was ended with the error flag, so it counts as lost where it stood.
    if (length >= 8) {
      id = 0;
      for (int i = 0; i < 8; ++i) id |= static_cast<uint64_t>(data[i]) << (8 * i);
    }
    ContextStats& context = contexts_[context_key(src, at_card, tclass)];
    if (id > 0 && id < records_.size() && !context.queue.empty() && context.queue.front() == id) {
      context.queue.pop_front();
      records_[id].error_ended = true;
      ++context.error_ended;
      mark_lost(id, context);
      std::snprintf(text, sizeof text, "packet %llu ended with the tuser error flag",
                    static_cast<unsigned long long>(id));
      if (!records_[id].may_lose) fail(text);
    } else {
      std::snprintf(text, sizeof text,
                    "error-flagged packet of %d bytes from card %d class %d not identified",
                    length, src, tclass);
      fail(text);
    }
    last_progress_ = cycle;
    return;
  }

  if (!identified || id == 0 || id >= records_.size()) {
    std::snprintf(text, sizeof text,
                  "unidentified packet of %d bytes at card %d (src %d port %d class %d)", length,
                  at_card, src, port, tclass);
    fail(text);
    return;
  }
  PacketRecord& record = records_[id];
  if (record.dst != at_card || record.src != src || record.port != port ||
      record.tclass != tclass || record.length != length) {
    std::snprintf(text, sizeof text,
                  "packet %llu delivered at card %d as src %d port %d class %d len %d, "
                  "sent from %d to %d port %d class %d len %d",
                  static_cast<unsigned long long>(id), at_card, src, port, tclass, length,
                  record.src, record.dst, record.port, record.tclass, record.length);
    fail(text);
    return;
  }
  packet_bytes(id, length, scratch_.data());
  if (std::memcmp(scratch_.data(), data, static_cast<size_t>(length)) != 0) {
    int at = 0;
    while (at < length && scratch_[at] == data[at]) ++at;
    std::snprintf(text, sizeof text, "packet %llu (%d bytes) differs from byte %d",
                  static_cast<unsigned long long>(id), length, at);
    fail(text);
    return;
  }
  ContextStats& context = contexts_[context_key(src, at_card, tclass)];
  if (record.state == kDelivered) {
    ++context.duplicated;
    ++duplicated_;
    std::snprintf(text, sizeof text, "packet %llu delivered twice",
                  static_cast<unsigned long long>(id));
    fail(text);
    return;
  }
  if (record.state == kLost) {
    std::snprintf(text, sizeof text, "packet %llu delivered after a later packet of its context",
                  static_cast<unsigned long long>(id));
    fail(text);
    return;
  }
  if (record.fabric_lost) {
    std::snprintf(text, sizeof text, "packet %llu delivered although the fabric lost one of its cells",
                  static_cast<unsigned long long>(id));
    fail(text);
    return;
  }
  if (record.state != kOrdered) {
    std::snprintf(text, sizeof text, "packet %llu delivered before its source sent it",
                  static_cast<unsigned long long>(id));
    fail(text);
    return;
  }
  while (!context.queue.empty() && context.queue.front() != id) {
    uint64_t skipped = context.queue.front();
    context.queue.pop_front();
    mark_lost(skipped, context);
  }
  if (context.queue.empty()) {
    fail("scoreboard context queue lost a packet");
    return;
  }
  context.queue.pop_front();

  // Recovery covers the packets ordered up to 2,000 cycles after a link
  // left service, because cells of those may still have been sprayed onto it.
  // The wait of this delivery began at the later of the packet's ordering and
  // the context's previous delivery, and every cycle of it belongs to the
  // latest disruption at or before that cycle. Each disruption is charged
  // with its own stretch of the wait.
  uint64_t waiting_since = std::max(context.last_delivery, record.ordered);
  std::vector<size_t> by_time(disruptions_.size());
  for (size_t i = 0; i < by_time.size(); ++i) by_time[i] = i;
  std::stable_sort(by_time.begin(), by_time.end(),
                   [this](size_t a, size_t b) { return disruptions_[a] < disruptions_[b]; });
  for (size_t n = 0; n < by_time.size(); ++n) {
    size_t i = by_time[n];
    uint64_t at = disruptions_[i];
    if (at > cycle) break;
    if (record.ordered > at + 2000) continue;
    uint64_t from = std::max(at, waiting_since);
    uint64_t until = n + 1 < by_time.size() ? std::min(cycle, disruptions_[by_time[n + 1]]) : cycle;
    if (until <= from) continue;
    uint64_t wait = until - from;
    if (wait <= recovery_[i].wait && charged_[i]) continue;
    charged_[i] = true;
    RecoveryCharge& charge = recovery_[i];
    charge.wait = wait;
    charge.packet = id;
    charge.src = src;
    charge.dst = at_card;
    charge.tclass = tclass;
    charge.ordered = record.ordered;
    charge.waiting_since = waiting_since;
    charge.from = from;
    charge.delivered = cycle;
  }
  context.max_latency = std::max(context.max_latency, cycle - record.ordered);
  if (record.may_lose) --loss_allowed_outstanding_;
  record.state = kDelivered;
  ++context.delivered;
  context.delivered_bytes += static_cast<uint64_t>(length);
  context.last_delivery = cycle;
  ++delivered_;
  --outstanding_;
  if (src == own_card_) ingress_backlog_ -= length;
  if (at_card == own_card_) egress_backlog_ -= length;
  last_progress_ = cycle;
  if (at_card == own_card_) egress_total_ += static_cast<uint64_t>(length);
  if (measure_.contains(record.created)) {
    if (src == own_card_) ingress_delivered_ += static_cast<uint64_t>(length);
    if (at_card == own_card_) egress_delivered_ += static_cast<uint64_t>(length);
  }
  if (measure_.contains(cycle)) {
    if (src == own_card_) ingress_window_ += static_cast<uint64_t>(length);
    if (at_card == own_card_) egress_window_ += static_cast<uint64_t>(length);
  }
  if (at_card == own_card_ && measure_.contains(cycle)) {
    port_delivered_[port] += static_cast<uint64_t>(length);
    source_port_delivered_[static_cast<size_t>(src) * kNumPorts + static_cast<size_t>(port)] +=
        static_cast<uint64_t>(length);
    class_port_delivered_[static_cast<size_t>(port) * kNumClasses + static_cast<size_t>(tclass)] +=
        static_cast<uint64_t>(length);
  }
}

void Scoreboard::allow_loss_ordered_before(uint64_t cycle, int src_filter, int dst_filter) {
  for (size_t id = 1; id < records_.size(); ++id) {
    PacketRecord& record = records_[id];
    if (record.state != kOrdered || record.ordered >= cycle) continue;
    if (src_filter >= 0 && record.src != src_filter) continue;
    if (dst_filter >= 0 && record.dst != dst_filter) continue;
    if (!record.may_lose) ++loss_allowed_outstanding_;
    record.may_lose = true;
  }
}

void Scoreboard::start_epoch() {
  epoch_own_ordered_ = own_ordered_;
  for (int src = 0; src < kNumCards; ++src) {
    for (int tclass = 0; tclass < kNumClasses; ++tclass) {
      const ContextStats& context = contexts_[context_key(src, own_card_, tclass)];
      ContextCounts& base = epoch_[static_cast<size_t>(src * kNumClasses + tclass)];
      base.delivered = context.delivered;
      base.lost = context.lost_not_allowed;
      base.lost_any = context.lost;
      base.error_ended = context.error_ended;
      base.fabric_lost = context.fabric_lost;
    }
  }
}

ContextCounts Scoreboard::own_context_counts(int src, int tclass) const {
  const ContextStats& context = contexts_[context_key(src, own_card_, tclass)];
  const ContextCounts& base = epoch_[static_cast<size_t>(src * kNumClasses + tclass)];
  ContextCounts counts;
  counts.delivered = context.delivered - base.delivered;
  counts.lost = context.lost_not_allowed - base.lost;
  counts.lost_any = context.lost - base.lost_any;
  counts.error_ended = context.error_ended - base.error_ended;
  counts.fabric_lost = context.fabric_lost - base.fabric_lost;
  for (uint64_t id : context.queue) {
    const PacketRecord& record = records_[id];
    if (record.fabric_lost && record.length <= kCellPayloadBytes) ++counts.fabric_lost_silent;
  }
  return counts;
}

void Scoreboard::allow_loss(uint64_t id) {
  PacketRecord& record = records_[id];
  if (!record.may_lose && (record.state == kCreated || record.state == kOrdered)) ++loss_allowed_outstanding_;
  record.may_lose = true;
}

void Scoreboard::allow_unnamed_losses(int dst, uint64_t count) { unnamed_allowance_.emplace_back(dst, count); }

uint64_t Scoreboard::unnamed_allowance_left() const {
  uint64_t left = 0;
  for (const auto& allowance : unnamed_allowance_) left += allowance.second;
  return left;
}

bool Scoreboard::lose_in_fabric(uint64_t id) {
  if (id == 0 || id >= records_.size()) return false;
  PacketRecord& record = records_[id];
  if (record.state != kOrdered) return false;
  if (record.fabric_lost) return true;
  if (record.may_lose) --loss_allowed_outstanding_;
  record.fabric_lost = true;
  record.may_lose = true;
  ++contexts_[context_key(record.src, record.dst, record.tclass)].fabric_lost;
  ++doomed_;
  return true;
}

uint64_t Scoreboard::finish() {
  for (auto& context : contexts_) {
    while (!context.queue.empty()) {
      ++undelivered_;
      mark_lost(context.queue.front(), context);
      context.queue.pop_front();
    }
  }
  uint64_t never_sent = 0;
  for (size_t id = 1; id < records_.size(); ++id) {
    if (records_[id].state == kCreated) ++never_sent;
  }
  return never_sent;
}

void Scoreboard::add_disruption(uint64_t cycle) {
  disruptions_.push_back(cycle);
  recovery_.emplace_back();
  charged_.push_back(false);
}

std::string Scoreboard::recovery_worst(size_t index) const {
  const RecoveryCharge& charge = recovery_[index];
  if (!charged_[index]) return std::string();
  char text[160];
  std::snprintf(text, sizeof text, "%d->%d c%d packet %llu ordered at %llu, waiting since %llu, delivered at %llu",
                charge.src, charge.dst, charge.tclass, static_cast<unsigned long long>(charge.packet),
                static_cast<unsigned long long>(charge.ordered),
                static_cast<unsigned long long>(charge.waiting_since),
                static_cast<unsigned long long>(charge.delivered));
  return text;
}

uint64_t Scoreboard::worst_recovery() const {
  uint64_t worst = 0;
  for (const RecoveryCharge& charge : recovery_) worst = std::max(worst, charge.wait);
  return worst;
}

size_t Scoreboard::worst_disruption() const {
  size_t worst = 0;
  for (size_t i = 1; i < recovery_.size(); ++i) {
    if (recovery_[i].wait > recovery_[worst].wait) worst = i;
  }
  return worst;
}

std::string Scoreboard::waiting_contexts(size_t limit) const {
  std::string text;
  size_t listed = 0;
  char line[160];
  for (size_t key = 0; key < contexts_.size() && listed < limit; ++key) {
    const ContextStats& context = contexts_[key];
    if (context.queue.empty()) continue;
    const PacketRecord& record = records_[context.queue.front()];
    std::snprintf(line, sizeof line,
                  "waiting: %2d->%2d c%d, %zu packets, oldest %llu (port %d, %d bytes) ordered at cycle %llu\n",
                  record.src, record.dst, record.tclass, context.queue.size(),
                  static_cast<unsigned long long>(context.queue.front()), record.port, record.length,
                  static_cast<unsigned long long>(record.ordered));
    text += line;
    ++listed;
  }

  // Packets still held by their source, which a stall with no waiting
  // context leaves as the only trace
  for (size_t id = 1; id < records_.size() && listed < limit; ++id) {
    const PacketRecord& record = records_[id];
    if (record.state != kCreated) continue;
    std::snprintf(line, sizeof line, "held at source: %2d->%2d c%d, packet %zu (port %d, %d bytes) created at cycle %llu\n",
                  record.src, record.dst, record.tclass, id, record.port, record.length,
                  static_cast<unsigned long long>(record.created));
    text += line;
    ++listed;
  }
  return text;
}

std::string Scoreboard::context_table() const {
  std::string text = "context        delivered       bytes   lost  dup  max_latency\n";
  char line[128];
  for (int src = 0; src < kNumCards; ++src) {
    for (int dst = 0; dst < kNumCards; ++dst) {
      for (int tclass = 0; tclass < kNumClasses; ++tclass) {
        const ContextStats& c = contexts_[context_key(src, dst, tclass)];
        if (c.delivered == 0 && c.lost == 0 && c.duplicated == 0) continue;
        std::snprintf(line, sizeof line, "%2d->%2d c%d  %12llu %12llu %6llu %4llu %8llu\n", src,
                      dst, tclass, static_cast<unsigned long long>(c.delivered),
                      static_cast<unsigned long long>(c.delivered_bytes),
                      static_cast<unsigned long long>(c.lost),
                      static_cast<unsigned long long>(c.duplicated),
                      static_cast<unsigned long long>(c.max_latency));
        text += line;
      }
    }
  }
  return text;
}

}  // namespace aln
