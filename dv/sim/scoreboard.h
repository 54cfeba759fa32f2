// Reference model of packet delivery in both directions
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "wire.h"

namespace aln {

enum PacketState : uint8_t { kCreated, kOrdered, kDelivered, kLost };

struct PacketRecord {
  int src = 0;
  int dst = 0;
  int port = 0;
  int tclass = 0;
  int length = 0;
  uint64_t created = 0;
  uint64_t ordered = 0;
  PacketState state = kCreated;
  bool may_lose = false;
  bool error_ended = false;
  bool fabric_lost = false;
};

struct ContextStats {
  std::deque<uint64_t> queue;
  uint64_t delivered = 0;
  uint64_t delivered_bytes = 0;
  uint64_t lost = 0;
  uint64_t lost_not_allowed = 0;
  uint64_t error_ended = 0;
  uint64_t duplicated = 0;
  uint64_t fabric_lost = 0;
  uint64_t last_delivery = 0;
  uint64_t max_latency = 0;
};

// Counts of one context at our card, for comparison with the block's counters
struct ContextCounts {
  uint64_t delivered = 0;
  uint64_t lost = 0;
  uint64_t lost_any = 0;
  uint64_t error_ended = 0;
  uint64_t fabric_lost = 0;
  // Doomed one-cell packets that no later packet has passed. Their context
  // may hold no cell, and then nothing starts its reorder timer.
  uint64_t fabric_lost_silent = 0;
};

struct Window {
  uint64_t from = 0;
  uint64_t to = 0;
  bool contains(uint64_t cycle) const { return cycle >= from && cycle < to; }
};

// The delivery behind the longest charge of a disruption. The charged
// stretch runs from 'from' to the delivery or the next disruption.
struct RecoveryCharge {
  uint64_t wait = 0;
  uint64_t packet = 0;
  int src = 0;
  int dst = 0;
  int tclass = 0;
  uint64_t ordered = 0;
  uint64_t waiting_since = 0;
  uint64_t from = 0;
  uint64_t delivered = 0;
};

class Scoreboard {
 public:
  Scoreboard(int own_card, Window measure);
  void set_measure(Window measure) { measure_ = measure; }

  uint64_t create(int src, int dst, int port, int tclass, int length, uint64_t cycle);
  // The packet's place in its context is fixed (stream handshake or segmentation).
  void order(uint64_t id, uint64_t cycle);
  // A packet left a receiver's reassembly. A packet whose ordering never
  // happened, that comes twice, out of order or with other bytes fails.
  void deliver(int at_card, int src, int port, int tclass, bool error, const uint8_t* data,
               int length, uint64_t cycle);
  // Packets of one direction that a reset may legitimately lose
  void allow_loss_ordered_before(uint64_t cycle, int src_filter, int dst_filter);
  void allow_loss(uint64_t id);
  // A cell of the packet was lost for good in the fabric, so the packet must
  // never be delivered and the destination must declare it lost. Returns
  // false if the packet is not on its way.
  bool lose_in_fabric(uint64_t id);
  // Up to count packets toward card dst (-1 for any) may be lost without a
  // name, for damage whose victim only the block knows (an injected ECC error)
  void allow_unnamed_losses(int dst, uint64_t count);
  uint64_t unnamed_allowance_left() const;
  uint64_t unnamed_losses() const { return unnamed_used_; }
  uint64_t unnamed_error_ends() const { return unnamed_error_ended_; }
  // A link left service at this cycle; recovery is measured from it
  void add_disruption(uint64_t cycle);

  // The block was reset, so its counters restart here
  void start_epoch();
  ContextCounts own_context_counts(int src, int tclass) const;
  uint64_t own_packets_ordered() const { return own_ordered_ - epoch_own_ordered_; }

  // Undelivered ordered packets become lost; returns packets never ordered
  uint64_t finish();

  const PacketRecord& record(uint64_t id) const { return records_[id]; }
  uint64_t packets() const { return records_.size() - 1; }
  bool failed() const { return !first_error_.empty(); }
  const std::string& first_error() const { return first_error_; }
  void fail(const std::string& reason);
  uint64_t error_count() const { return errors_; }

  // Results
  uint64_t lost_total() const { return lost_; }
  uint64_t lost_not_allowed() const { return lost_not_allowed_; }
  uint64_t duplicated() const { return duplicated_; }
  uint64_t delivered_total() const { return delivered_; }
  uint64_t last_progress() const { return last_progress_; }
  uint64_t outstanding() const { return outstanding_; }
  // Outstanding packets with a cell lost in the fabric
  uint64_t doomed() const { return doomed_; }
  // Other outstanding packets whose loss is allowed, such as those in flight
  // at a block reset, which no later packet of their context may ever pass
  uint64_t loss_allowed_outstanding() const { return loss_allowed_outstanding_; }
  const std::vector<uint64_t>& disruptions() const { return disruptions_; }
  uint64_t recovery(size_t index) const { return recovery_[index].wait; }
  const RecoveryCharge& recovery_charge(size_t index) const { return recovery_[index]; }
  // The delivery behind the longest wait of a disruption
  std::string recovery_worst(size_t index) const;
  uint64_t worst_recovery() const;
  // The disruption with the longest charge, the earliest of equals
  size_t worst_disruption() const;
  // Bytes of the packets created inside the measure window, offered and delivered
  uint64_t ingress_offered_bytes() const { return ingress_offered_; }
  uint64_t ingress_delivered_bytes() const { return ingress_delivered_; }
  uint64_t egress_offered_bytes() const { return egress_offered_; }
  uint64_t egress_delivered_bytes() const { return egress_delivered_; }
  // Bytes delivered inside the measure window, whenever created, per direction
  uint64_t ingress_window_bytes() const { return ingress_window_; }
  uint64_t egress_window_bytes() const { return egress_window_; }
  // Bytes created and neither delivered nor lost yet, per direction
  int64_t ingress_backlog() const { return ingress_backlog_; }
  int64_t egress_backlog() const { return egress_backlog_; }
  // Bytes delivered at our egress inside the measure window, whenever created
  uint64_t port_delivered_bytes(int port) const { return port_delivered_[port]; }
  uint64_t source_port_bytes(int src, int port) const {
    return source_port_delivered_[static_cast<size_t>(src) * kNumPorts + static_cast<size_t>(port)];
  }
  uint64_t class_port_bytes(int port, int tclass) const {
    return class_port_delivered_[static_cast<size_t>(port) * kNumClasses + static_cast<size_t>(tclass)];
  }
  uint64_t egress_bytes_total() const { return egress_total_; }
  uint64_t undelivered_at_end() const { return undelivered_; }
  std::string context_table() const;
  // Contexts with packets on their way, the oldest packet of each
  std::string waiting_contexts(size_t limit) const;

 private:
  size_t context_key(int src, int dst, int tclass) const {
    return (static_cast<size_t>(src) * kNumCards + static_cast<size_t>(dst)) * kNumClasses +
           static_cast<size_t>(tclass);
  }
  void mark_lost(uint64_t id, ContextStats& context);

  int own_card_;
  Window measure_;
  std::vector<PacketRecord> records_;
  std::vector<ContextStats> contexts_;
  std::vector<uint8_t> scratch_;
  std::string first_error_;
  uint64_t errors_ = 0;
  uint64_t lost_ = 0;
  uint64_t lost_not_allowed_ = 0;
  uint64_t duplicated_ = 0;
  uint64_t delivered_ = 0;
  uint64_t outstanding_ = 0;
  uint64_t doomed_ = 0;
  uint64_t loss_allowed_outstanding_ = 0;
  std::vector<std::pair<int, uint64_t>> unnamed_allowance_;
  uint64_t unnamed_used_ = 0;
  uint64_t unnamed_error_ended_ = 0;
  uint64_t last_progress_ = 0;
  std::vector<uint64_t> disruptions_;
  std::vector<RecoveryCharge> recovery_;
  std::vector<bool> charged_;
  uint64_t ingress_offered_ = 0;
  uint64_t ingress_delivered_ = 0;
  uint64_t egress_offered_ = 0;
  uint64_t egress_delivered_ = 0;
  uint64_t ingress_window_ = 0;
  uint64_t egress_window_ = 0;
  int64_t ingress_backlog_ = 0;
  int64_t egress_backlog_ = 0;
  uint64_t port_delivered_[kNumPorts] = {};
  std::vector<uint64_t> source_port_delivered_;
  std::vector<uint64_t> class_port_delivered_;
  uint64_t own_ordered_ = 0;
  uint64_t epoch_own_ordered_ = 0;
  std::vector<ContextCounts> epoch_;
  uint64_t egress_total_ = 0;
  uint64_t undelivered_ = 0;
};

}  // namespace aln
