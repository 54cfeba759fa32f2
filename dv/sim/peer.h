// The other 63 adapters of the chassis, as destinations and as sources
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "fabric_if.h"
#include "rng.h"
#include "scoreboard.h"
#include "tm_model.h"
#include "wire.h"

namespace aln {

struct PeerParams {
  int own_card = 5;
  int quantum_log2 = 9;
  uint32_t window_cells = 256;
  uint64_t pool_bytes = 262144;
  uint32_t need_cap = 16384;
  uint32_t level_high_on = 16384;
  uint32_t level_high_off = 8192;
  uint64_t credit_pack_timer = 32;
  uint64_t credit_refresh = 512;
  uint64_t voq_state_pack_timer = 64;
  uint64_t reorder_timeout = 8192;
  uint64_t audit_interval = 32768;
  // Shapers, bytes per cycle in 8.8 fixed point, and their bucket cap
  uint64_t port_rate = 7529;
  uint64_t root_rate = 60235;
  int64_t bucket_cap = 32768;
  // The model refreshes one of its VOQs toward us every this many cycles
  uint64_t voq_refresh_step = 512;
  // Peers send nothing of their own (loopback-only runs)
  bool quiet = false;
  // Peers that act as sources toward us, VOQ-state cells included
  uint64_t source_mask = ~0ull;
};

struct PeerCounters {
  uint64_t data_cells = 0;
  uint64_t credit_cells = 0;
  uint64_t voq_state_cells = 0;
  uint64_t null_cells = 0;
  uint64_t context_duplicates = 0;
  uint64_t wrong_session = 0;
  uint64_t stale_entries = 0;
  uint64_t stale_credit = 0;
  uint64_t session_refused = 0;
  uint64_t sessions_opened = 0;
  uint64_t sessions_adopted = 0;
  uint64_t timeout_loss = 0;
  uint64_t flushed_cells = 0;
  uint64_t grants = 0;
  uint64_t cells_sent = 0;
  uint64_t credit_cells_out = 0;
  uint64_t credit_entries_out = 0;
  uint64_t voq_state_cells_out = 0;
  // Cells toward us that a fresh or not yet synchronized pair may refuse
  uint64_t voq_state_fresh_out = 0;
  uint64_t credit_cells_out_unsynced = 0;
  uint64_t voq_state_wrong_session = 0;
  // The same of our own card to itself, seen on the loopback
  uint64_t loopback_fresh_state = 0;
  uint64_t loopback_credit_unsynced = 0;
  uint64_t credit_bytes_in = 0;
  uint64_t returned_bytes_out = 0;
  uint64_t pool_full = 0;
  uint64_t resend_requests = 0;
  uint64_t audit_repaired = 0;
};

// Credit and VOQ-state cells of our own card to itself, seen through the
// fabric's loopback copies, for the credit invariant of the loopback pair
// Credit seen at the ports since our last block reset, for the block's credit counters
struct CreditTotals {
  // Our VOQs: the destinations' last applied VOQ-state entries in the current session
  uint64_t received_bytes = 0;
  uint64_t returned_bytes = 0;
  // Our VOQs: the destinations' grants in the current session, in bytes
  uint64_t issued_bytes = 0;
  // Every destination opened exactly one session for us since our last reset
  bool one_session = true;
  // Our flows: credit entries that raised a source's count, and the quanta they added
  uint64_t grant_updates = 0;
  uint64_t quanta = 0;
};

class LoopbackMonitor {
 public:
  LoopbackMonitor(int own_card, Scoreboard& scoreboard) : own_card_(own_card), scoreboard_(scoreboard) {}
  void observe(const WireCell& cell, uint64_t cycle);
  void block_reset();
  bool has_entry(int port, int tclass) const { return flows_[port * kNumClasses + tclass].has_entry; }
  const VoqStateEntry& entry(int port, int tclass) const { return flows_[port * kNumClasses + tclass].entry; }
  uint32_t issued(int port, int tclass) const { return flows_[port * kNumClasses + tclass].issued; }
  // First non-fresh VOQ-state cell of the current session
  uint64_t sync_cycle() const { return sync_cycle_; }
  int sessions() const { return sessions_; }
  uint64_t grant_updates() const { return grant_updates_; }
  uint64_t quanta() const { return quanta_; }
  // Our fresh VOQ-state cells, and our credit cells seen before we synchronized
  uint64_t fresh_state_cells() const { return fresh_state_; }
  uint64_t credit_cells_unsynced() const { return credit_unsynced_; }
  // Data cells of ours looped back more than once, our own copies among them
  uint64_t duplicates() const { return duplicates_; }

 private:
  struct Flow {
    bool has_entry = false;
    VoqStateEntry entry;
    uint32_t issued = 0;
  };
  int own_card_;
  Scoreboard& scoreboard_;
  int credit_session_ = -1;
  bool synced_ = false;
  uint64_t sync_cycle_ = 0;
  int sessions_ = 0;
  uint64_t grant_updates_ = 0;
  uint64_t quanta_ = 0;
  uint64_t fresh_state_ = 0;
  uint64_t credit_unsynced_ = 0;
  uint64_t duplicates_ = 0;
  // Session + 1 of the last looped data cell of each class and sequence
  std::vector<int8_t> seen_[kNumClasses];
  Flow flows_[kNumPorts * kNumClasses];
};

class PeerSet {
 public:
  PeerSet(const PeerParams& params, FabricIf& fabric, Scoreboard& scoreboard, uint64_t seed);
  ~PeerSet();

  // A packet arrives at peer src's VOQ toward our card
  void add_packet(int src, int port, int tclass, int length, uint64_t cycle);
  void tick(uint64_t cycle);
  // Our block was reset; loopback accounting restarts
  uint64_t looped_duplicates() const { return loopback_.duplicates(); }
  void block_reset();
  // Counts compared with the block's counters restart with its reset
  void start_epoch();
  // The source side of peer card restarts: it forgets its session and its
  // balances and asks for a new session with fresh VOQ-state cells
  void restart_source(int card, uint64_t cycle);
  // Every destination re-sends the count of each of our flows it has granted,
  // as its audit does for one flow. Returns the credit cells sent.
  uint64_t resend_credit(uint64_t cycle);
  bool restarted(int card) const;
  // Session of peer card's source side toward us, -1 while fresh
  int source_session(int card) const;

  bool sources_idle() const;
  uint64_t queued_packets() const;
  // Bytes queued at peer src's VOQ toward our port and class
  uint64_t queued_bytes(int src, int port, int tclass) const;
  // Cycle of the last credit cell that raised that VOQ's count, 0 if none
  uint64_t last_credit(int src, int port, int tclass) const;
  PeerCounters totals() const;
  int max_adoptions() const;
  // Exact form checked at the end of a drained run, per VOQ of ours toward
  // a destination D and per session: received x quantum = dequeued + returned
  // in D's last applied VOQ-state entry, that entry is empty, and the
  // destination's issued count is at least the received count. Dequeued bytes
  // count the commands accepted after D synchronized the current session,
  // because credit of that session cannot reach us any earlier.
  bool check_credit_invariant(const IngressTm& tm, std::string& summary);
  // Every VOQ of every peer toward us, at the end of a drained run: empty,
  // no balance, and received x quantum = charged + returned in its session
  bool check_source_flows(std::string& summary);
  CreditTotals credit_totals() const;
  // Our context reports (s, bytes) of each context in its current session
  // against the payload of the data cells before s that reached the peer;
  // reports with a cell before s still missing are left open
  bool check_context_reports(std::string& summary);
  std::string stats() const;

 private:
  struct Peer;
  void handle_cell(Peer& peer, const WireCell& cell, uint64_t cycle);
  void dest_voq_state(Peer& peer, const VoqStateCell& state, uint64_t cycle);
  void dest_open_session(Peer& peer, int session, bool answer, uint64_t cycle);
  void dest_data(Peer& peer, const WireCell& cell, uint64_t cycle);
  void dest_release(Peer& peer, int tclass, uint64_t cycle);
  void dest_timeouts(Peer& peer, uint64_t cycle);
  void dest_grants(Peer& peer, uint64_t cycle);
  void dest_audit(Peer& peer, uint64_t cycle);
  void dest_emit_credit(Peer& peer, uint64_t cycle, bool force);
  void src_credit(Peer& peer, const CreditCell& credit, uint64_t cycle);
  void src_adopt(Peer& peer, int session, uint64_t cycle);
  void src_send(Peer& peer, uint64_t cycle);
  void src_update_state(Peer& peer, int index, bool force = false);
  void src_emit_state(Peer& peer, uint64_t cycle);
  void fail(const std::string& reason) { scoreboard_.fail(reason); }

  PeerParams params_;
  FabricIf& fabric_;
  Scoreboard& scoreboard_;
  Rng rng_;
  LoopbackMonitor loopback_;
  std::vector<std::unique_ptr<Peer>> peers_;
  PeerCounters counters_;
  std::vector<uint8_t> packet_;
  uint64_t now_ = 0;
  uint64_t grant_updates_ = 0;
  uint64_t quanta_in_ = 0;
};

}  // namespace aln
