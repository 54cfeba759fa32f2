// The other 63 adapters of the chassis, as destinations and as sources
#include "peer.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace aln {

namespace {

constexpr int kFlows = kNumPorts * kNumClasses;
constexpr uint32_t kHalfQuanta = 1u << 23;
constexpr uint32_t kHalfCtxSeq = 1u << 13;
constexpr uint32_t kStampMask = 0xffff;
constexpr uint32_t kHalfStamp = 1u << 15;
constexpr uint64_t kTimeoutSweep = 64;

bool newer_stamp(uint32_t stamp, uint32_t last) {
  uint32_t delta = (stamp - last) & kStampMask;
  return delta >= 1 && delta < kHalfStamp;
}

std::string at_cycle(uint64_t cycle) {
  char text[40];
  std::snprintf(text, sizeof text, "cycle %llu: ", static_cast<unsigned long long>(cycle));
  return text;
}

}  // namespace

struct DestFlow {
  int level = kLevelEmpty;
  uint32_t need = 0;
  bool has_stamp = false;
  uint32_t stamp = 0;
  uint32_t issued = 0;
  uint32_t received_echo = 0;
  uint32_t returned_echo = 0;
  bool pending = false;
  bool has_entry = false;
  bool audit_mark = false;
  VoqStateEntry entry;
};

struct Slot {
  bool present = false;
  bool sop = false;
  bool eop = false;
  int port = 0;
  int payload = 0;
  uint8_t data[kCellPayloadBytes];
};

struct DestContext {
  uint32_t receive_point = 0;
  bool reported = false;
  int session = 0;
  std::vector<Slot> slots;
  // Payload of each data cell that arrived in the session, by context
  // sequence (-1 while none has), and our context reports of the session
  std::vector<int16_t> seq_payload;
  std::vector<std::pair<uint32_t, uint32_t>> reports;
  int held = 0;
  uint64_t timer_start = 0;
};

struct SrcPacket {
  uint64_t id;
  int length;
};

struct SrcVoq {
  std::deque<SrcPacket> packets;
  uint64_t depth = 0;
  uint64_t balance = 0;
  uint32_t last_seen = 0;
  uint32_t received = 0;
  uint32_t returned = 0;
  uint64_t charged = 0;
  uint32_t stamp = 0;
  int level = kLevelEmpty;
  int reported_level = kLevelEmpty;
  uint32_t reported_need = 0;
  uint32_t reported_received = 0;
  uint32_t reported_returned = 0;
  bool queued = false;
  uint64_t credit_cycle = 0;
};

struct PeerSet::Peer {
  int card = 0;

  // Destination of our traffic
  int session = 0;
  bool synced = false;
  bool known = false;
  DestFlow flows[kFlows];
  uint64_t pool_used = 0;
  DestContext contexts[kNumClasses];
  std::deque<int> credit_pending;
  uint64_t credit_first = 0;
  uint64_t last_credit_cell = 0;
  bool announce = false;
  bool announce_answer = false;
  bool grants_dirty = false;
  int grant_next = 0;
  // Token buckets in 1/256 bytes, brought up to date when a grant is tried
  int64_t port_tokens[kNumPorts] = {};
  int64_t root_tokens = 0;
  uint64_t tokens_at = 0;
  // A flow refused for pool room holds a claim on the room.
  int claim_flow = -1;
  uint64_t claim_bytes = 0;
  bool token_wait = false;
  bool opened = false;
  uint64_t last_open = 0;
  uint64_t sync_cycle = 0;
  int epoch_sessions = 0;
  bool open_waiting = false;
  int audit_next = 0;

  // Source toward us
  int src_session = 0;
  bool adopted = false;
  int adoptions = 0;
  uint32_t next_seq[kNumClasses] = {};
  uint32_t known_receive_point[kNumClasses] = {};
  SrcVoq voqs[kFlows];
  bool restarted = false;
  // Context reports: bytes numbered in each context in the session
  uint64_t context_bytes[kNumClasses] = {};
  bool context_numbered[kNumClasses] = {};
  int report_next = 0;
  std::deque<int> state_pending;
  uint64_t state_first = 0;
  uint64_t last_state_cell = 0;
  bool send_dirty = false;
  int refresh_next = 0;
  uint64_t next_refresh = 0;
  uint64_t queued_packets = 0;
};

// Loopback monitor

void LoopbackMonitor::block_reset() {
  credit_session_ = -1;
  synced_ = false;
  sessions_ = 0;
  grant_updates_ = 0;
  quanta_ = 0;
  for (auto& flow : flows_) flow = Flow();
  for (auto& seen : seen_) seen.clear();
}

void LoopbackMonitor::observe(const WireCell& cell, uint64_t cycle) {
  std::string problem = check_cell(cell, own_card_);
  if (!problem.empty()) {
    scoreboard_.fail(at_cycle(cycle) + "looped-back cell: " + problem);
    return;
  }
  CellHeader h = decode_header(cell);
  if (h.unit == kUnitData) {
    // A hold-limit copy of ours reaches our own reorder unit twice. The slot
    // half the sequence space behind is cleared, so a wrap is no duplicate.
    std::vector<int8_t>& seen = seen_[h.tclass];
    if (seen.empty()) seen.assign(kCtxSeqMask + 1, 0);
    int8_t mark = static_cast<int8_t>(h.session + 1);
    if (seen[static_cast<size_t>(h.ctx_seq)] == mark) ++duplicates_;
    seen[static_cast<size_t>(h.ctx_seq)] = mark;
    seen[static_cast<size_t>((h.ctx_seq + (kCtxSeqMask + 1) / 2) & kCtxSeqMask)] = 0;
    return;
  }
  if (h.unit != kUnitCredit && h.unit != kUnitVoqState) return;
  if (h.src_card != own_card_) {
    scoreboard_.fail(at_cycle(cycle) + "looped-back control cell with a foreign src_card");
    return;
  }
  auto follow_session = [&](int session) {
    if (credit_session_ == session) return true;
    int ahead = (session - credit_session_) & 15;
    if (credit_session_ < 0 || (ahead >= 1 && ahead <= 7)) {
      credit_session_ = session;
      synced_ = false;
      ++sessions_;
      for (auto& flow : flows_) flow = Flow();
      return true;
    }
    return false;
  };
  if (h.unit == kUnitCredit) {
    CreditCell credit;
    std::string error = parse_credit_cell(cell, credit);
    if (!error.empty()) {
      scoreboard_.fail(at_cycle(cycle) + "looped-back " + error);
      return;
    }
    if (!synced_) ++credit_unsynced_;
    if (!follow_session(credit.session)) return;
    for (const auto& e : credit.entries) {
      Flow& flow = flows_[e.port * kNumClasses + e.tclass];
      uint32_t delta = (e.granted - flow.issued) & kQuantaMask;
      if (delta >= 1 && delta < kHalfQuanta) {
        flow.issued = e.granted;
        ++grant_updates_;
        quanta_ += delta;
      }
    }
    return;
  }
  VoqStateCell state;
  std::string error = parse_voq_state_cell(cell, state);
  if (!error.empty()) {
    scoreboard_.fail(at_cycle(cycle) + "looped-back " + error);
    return;
  }
  if (state.fresh) ++fresh_state_;
  if (state.fresh || credit_session_ < 0) return;
  if (!follow_session(state.session)) return;
  if (!synced_) {
    synced_ = true;
    sync_cycle_ = cycle;
  }
  for (const auto& e : state.entries) {
    Flow& flow = flows_[e.port * kNumClasses + e.tclass];
    if (flow.has_entry && !newer_stamp(e.stamp, flow.entry.stamp)) continue;
    flow.has_entry = true;
    flow.entry = e;
  }
}

// Peer set

PeerSet::PeerSet(const PeerParams& params, FabricIf& fabric, Scoreboard& scoreboard,
                 uint64_t seed)
    : params_(params),
      fabric_(fabric),
      scoreboard_(scoreboard),
      rng_(seed),
      loopback_(params.own_card, scoreboard),
      packet_(kMaxPacketBytes + kCellPayloadBytes) {
  for (int card = 0; card < kNumCards; ++card) {
    auto peer = std::make_unique<Peer>();
    peer->card = card;
    peer->next_refresh = static_cast<uint64_t>(rng_.range(0, static_cast<int>(params_.voq_refresh_step)));
    peers_.push_back(std::move(peer));
  }
}

PeerSet::~PeerSet() = default;

void PeerSet::block_reset() { loopback_.block_reset(); }

void PeerSet::start_epoch() {
  for (auto& peer : peers_) peer->epoch_sessions = 0;
  grant_updates_ = 0;
  quanta_in_ = 0;
}

void PeerSet::restart_source(int card, uint64_t cycle) {
  Peer& peer = *peers_[static_cast<size_t>(card)];
  now_ = cycle;
  scoreboard_.allow_loss_ordered_before(cycle + 1, card, params_.own_card);
  peer.adopted = false;
  peer.src_session = 0;
  peer.restarted = true;
  for (int c = 0; c < kNumClasses; ++c) {
    peer.context_bytes[c] = 0;
    peer.context_numbered[c] = false;
  }
  peer.state_pending.clear();
  for (int index = 0; index < kFlows; ++index) {
    SrcVoq& voq = peer.voqs[index];
    voq.balance = 0;
    voq.last_seen = 0;
    voq.received = 0;
    voq.returned = 0;
    voq.charged = 0;
    voq.stamp = 0;
    voq.reported_level = kLevelEmpty;
    voq.reported_need = 0;
    voq.reported_received = 0;
    voq.reported_returned = 0;
    voq.queued = false;
    if (voq.depth > 0) src_update_state(peer, index, true);
  }
}

uint64_t PeerSet::resend_credit(uint64_t cycle) {
  uint64_t cells = 0;
  for (auto& holder : peers_) {
    Peer& peer = *holder;
    if (peer.card == params_.own_card || !peer.known || !peer.synced) continue;
    for (int index = 0; index < kFlows; ++index) {
      DestFlow& flow = peer.flows[index];
      if (!flow.has_entry || flow.pending) continue;
      flow.pending = true;
      if (peer.credit_pending.empty()) peer.credit_first = cycle;
      peer.credit_pending.push_back(index);
    }
    while (!peer.credit_pending.empty()) {
      dest_emit_credit(peer, cycle, true);
      ++cells;
    }
  }
  return cells;
}

bool PeerSet::restarted(int card) const { return peers_[static_cast<size_t>(card)]->restarted; }

int PeerSet::source_session(int card) const {
  const Peer& peer = *peers_[static_cast<size_t>(card)];
  return peer.adopted ? peer.src_session : -1;
}

void PeerSet::add_packet(int src, int port, int tclass, int length, uint64_t cycle) {
  now_ = cycle;
  Peer& peer = *peers_[static_cast<size_t>(src)];
  uint64_t id = scoreboard_.create(src, params_.own_card, port, tclass, length, cycle);
  int index = port * kNumClasses + tclass;
  SrcVoq& voq = peer.voqs[index];
  voq.packets.push_back({id, length});
  voq.depth += static_cast<uint64_t>(length);
  ++peer.queued_packets;
  src_update_state(peer, index);
  peer.send_dirty = true;
}

void PeerSet::tick(uint64_t cycle) {
  now_ = cycle;
  uint64_t audit_step = std::max<uint64_t>(1, params_.audit_interval / kFlows);
  WireCell cell;
  while (fabric_.pop_loopback_copy(cell)) loopback_.observe(cell, cycle);

  for (auto& holder : peers_) {
    Peer& peer = *holder;
    if (peer.card == params_.own_card) continue;
    while (fabric_.pop_to_peer(peer.card, cell)) handle_cell(peer, cell, cycle);
    if (cycle % kTimeoutSweep == static_cast<uint64_t>(peer.card)) dest_timeouts(peer, cycle);
    if (peer.open_waiting && cycle - peer.last_open >= params_.reorder_timeout) {
      dest_open_session(peer, peer.session + 1, true, cycle);
    }
    if (peer.grants_dirty ||
        (peer.token_wait && (cycle & 15) == (static_cast<uint64_t>(peer.card) & 15))) {
      dest_grants(peer, cycle);
    }
    if (cycle % audit_step == 0) dest_audit(peer, cycle);
    dest_emit_credit(peer, cycle, false);

    if (params_.quiet || !((params_.source_mask >> peer.card) & 1)) continue;
    if (cycle >= peer.next_refresh) {
      peer.next_refresh += params_.voq_refresh_step;
      int index = peer.refresh_next;
      peer.refresh_next = (peer.refresh_next + 1) % kFlows;
      SrcVoq& voq = peer.voqs[index];
      if (!voq.queued) {
        voq.queued = true;
        if (peer.state_pending.empty()) peer.state_first = cycle;
        peer.state_pending.push_back(index);
      }
    }
    if (peer.send_dirty) src_send(peer, cycle);
    src_emit_state(peer, cycle);
  }
}

void PeerSet::handle_cell(Peer& peer, const WireCell& cell, uint64_t cycle) {
  std::string problem = check_cell(cell, peer.card);
  if (!problem.empty()) {
    fail(at_cycle(cycle) + "cell to card " + std::to_string(peer.card) + ": " + problem + " [" +
         hex_cell(cell) + "]");
    return;
  }
  CellHeader h = decode_header(cell);
  if (h.src_card != params_.own_card) {
    fail(at_cycle(cycle) + "cell to card " + std::to_string(peer.card) + " with src_card " +
         std::to_string(h.src_card));
    return;
  }
  switch (h.unit) {
    case kUnitData:
      ++counters_.data_cells;
      dest_data(peer, cell, cycle);
      break;
    case kUnitCredit: {
      ++counters_.credit_cells;
      CreditCell credit;
      std::string error = parse_credit_cell(cell, credit);
      if (!error.empty()) {
        fail(at_cycle(cycle) + error);
        return;
      }
      src_credit(peer, credit, cycle);
      break;
    }
    case kUnitVoqState: {
      ++counters_.voq_state_cells;
      VoqStateCell state;
      std::string error = parse_voq_state_cell(cell, state);
      if (!error.empty()) {
        fail(at_cycle(cycle) + error);
        return;
      }
      dest_voq_state(peer, state, cycle);
      break;
    }
    case kUnitNull:
      ++counters_.null_cells;
      break;
    default:
      fail(at_cycle(cycle) + "our block sent a reachability cell");
      break;
  }
}

// Destination role

void PeerSet::dest_open_session(Peer& peer, int session, bool answer, uint64_t cycle) {
  peer.session = session & 15;
  peer.known = true;
  peer.synced = false;
  peer.pool_used = 0;
  peer.claim_flow = -1;
  for (auto& flow : peer.flows) flow = DestFlow();
  peer.credit_pending.clear();
  for (auto& context : peer.contexts) {
    for (auto& slot : context.slots) {
      if (slot.present) ++counters_.flushed_cells;
      slot.present = false;
    }
    context.held = 0;
    context.receive_point = 0;
    context.reported = false;
    context.session = peer.session;
    context.seq_payload.clear();
    context.reports.clear();
  }
  peer.announce = true;
  peer.announce_answer = answer;
  peer.opened = true;
  peer.last_open = cycle;
  peer.open_waiting = false;
  ++peer.epoch_sessions;
  ++counters_.sessions_opened;
}

void PeerSet::dest_voq_state(Peer& peer, const VoqStateCell& state, uint64_t cycle) {
  for (const auto& e : state.entries) {
    if (voq_number(peer.card, e.port, e.tclass) != g_trace_voq) continue;
    std::printf("trace %llu: entry at card %d, stamp %u, session %d%s, destination session %d%s%s\n",
                static_cast<unsigned long long>(cycle), peer.card, e.stamp, state.session,
                state.fresh ? " fresh" : "", peer.session, peer.known ? "" : " unknown",
                peer.synced ? "" : " not synchronized");
  }
  if (state.fresh) {
    if (peer.synced && peer.opened && cycle - peer.last_open < params_.reorder_timeout) {
      // A new session for a synchronized source waits out the hold-off.
      peer.open_waiting = true;
    } else if (peer.synced || !peer.known) {
      dest_open_session(peer, peer.known ? peer.session + 1 : 1, true, cycle);
    } else {
      peer.announce = true;
      peer.announce_answer = true;
    }
    return;
  }
  if (!peer.known) {
    dest_open_session(peer, state.session + 1, false, cycle);
    return;
  }
  if (state.session != peer.session) {
    ++counters_.wrong_session;
    ++counters_.voq_state_wrong_session;
    if (!peer.synced) {
      // A lost announcement is repeated.
      peer.announce = true;
      peer.announce_answer = false;
    }
    return;
  }
  if (!peer.synced) peer.sync_cycle = cycle;
  peer.synced = true;
  if (state.report.valid) {
    peer.contexts[state.report.tclass].reports.emplace_back(state.report.ctx_seq, state.report.bytes);
  }
  for (const auto& e : state.entries) {
    DestFlow& flow = peer.flows[e.port * kNumClasses + e.tclass];
    if (flow.has_stamp && !newer_stamp(e.stamp, flow.stamp)) {
      ++counters_.stale_entries;
      if (voq_number(peer.card, e.port, e.tclass) == g_trace_voq) {
        std::printf("trace %llu: entry stale at card %d, stamp %u after %u\n", static_cast<unsigned long long>(cycle),
                    peer.card, e.stamp, flow.stamp);
      }
      continue;
    }
    if (((flow.issued - e.received) & kQuantaMask) >= kHalfQuanta) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "VOQ %d/%d/%d reports %u quanta received, %u issued by card %d", peer.card,
                    e.port, e.tclass, e.received, flow.issued, peer.card);
      fail(at_cycle(cycle) + text);
    }
    flow.has_stamp = true;
    flow.stamp = e.stamp;
    flow.level = e.level;
    flow.need = e.need;
    flow.received_echo = e.received;
    uint64_t returned = static_cast<uint32_t>(e.returned_bytes - flow.returned_echo);
    peer.pool_used -= std::min(returned, peer.pool_used);
    flow.returned_echo = e.returned_bytes;
    flow.has_entry = true;
    flow.entry = e;
    if (voq_number(peer.card, e.port, e.tclass) == g_trace_voq) {
      std::printf("trace %llu: entry applied at card %d, level %d need %u received %u returned %u stamp %u\n",
                  static_cast<unsigned long long>(cycle), peer.card, e.level, e.need, e.received,
                  e.returned_bytes, e.stamp);
    }
  }
  peer.grants_dirty = true;
}

void PeerSet::dest_grants(Peer& peer, uint64_t cycle) {
  peer.grants_dirty = false;
  peer.token_wait = false;
  if (!peer.synced) return;

  // Shaper tokens
  const int64_t cap = params_.bucket_cap << 8;
  int64_t elapsed = static_cast<int64_t>(cycle - peer.tokens_at);
  peer.tokens_at = cycle;
  for (auto& tokens : peer.port_tokens) {
    tokens = std::min(cap, tokens + elapsed * static_cast<int64_t>(params_.port_rate));
  }
  peer.root_tokens = std::min(cap, peer.root_tokens + elapsed * static_cast<int64_t>(params_.root_rate));

  // A claim lapses once its flow needs nothing more.
  if (peer.claim_flow >= 0) {
    const DestFlow& claimed = peer.flows[peer.claim_flow];
    uint64_t claimed_flight = static_cast<uint64_t>((claimed.issued - claimed.received_echo) & kQuantaMask)
                              << params_.quantum_log2;
    if (claimed.level == kLevelEmpty || claimed.need <= claimed_flight) peer.claim_flow = -1;
  }

  uint64_t quantum = 1ull << params_.quantum_log2;
  for (int n = 0; n < kFlows; ++n) {
    int index = (peer.grant_next + n) % kFlows;
    DestFlow& flow = peer.flows[index];
    if (flow.level == kLevelEmpty) continue;
    uint64_t in_flight = static_cast<uint64_t>((flow.issued - flow.received_echo) & kQuantaMask)
                         << params_.quantum_log2;
    if (flow.need <= in_flight) continue;
    int port = index / kNumClasses;
    if (peer.port_tokens[port] < 0 || peer.root_tokens < 0) {
      peer.token_wait = true;
      continue;
    }
    uint64_t outstanding = flow.need - in_flight;
    uint64_t quanta = (outstanding + quantum - 1) >> params_.quantum_log2;
    uint64_t bytes = quanta << params_.quantum_log2;
    uint64_t claim = peer.claim_flow >= 0 && peer.claim_flow != index ? peer.claim_bytes : 0;
    if (peer.pool_used + bytes + claim > params_.pool_bytes) {
      ++counters_.pool_full;
      if (peer.claim_flow < 0) {
        peer.claim_flow = index;
        peer.claim_bytes = bytes;
      }
      continue;
    }
    if (peer.claim_flow == index) peer.claim_flow = -1;
    flow.issued = (flow.issued + static_cast<uint32_t>(quanta)) & kQuantaMask;
    flow.audit_mark = false;
    peer.pool_used += bytes;
    peer.port_tokens[port] -= static_cast<int64_t>(bytes) << 8;
    peer.root_tokens -= static_cast<int64_t>(bytes) << 8;
    ++counters_.grants;
    if (voq_number(peer.card, port, index % kNumClasses) == g_trace_voq) {
      std::printf("trace %llu: grant %llu quanta, issued %u\n", static_cast<unsigned long long>(cycle),
                  static_cast<unsigned long long>(quanta), flow.issued);
    }
    if (!flow.pending) {
      flow.pending = true;
      if (peer.credit_pending.empty()) peer.credit_first = cycle;
      peer.credit_pending.push_back(index);
    }
  }
  peer.grant_next = (peer.grant_next + 1) % kFlows;
}

// One flow a visit, so each of our VOQs is seen about once per AUDIT_INTERVAL.
// A flow behind at two visits in a row gets its unchanged count re-sent.
void PeerSet::dest_audit(Peer& peer, uint64_t cycle) {
  if (!peer.synced) return;
  DestFlow& flow = peer.flows[peer.audit_next];
  int index = peer.audit_next;
  peer.audit_next = (peer.audit_next + 1) % kFlows;
  if (!flow.has_entry || flow.issued == flow.received_echo) {
    flow.audit_mark = false;
    return;
  }
  if (!flow.audit_mark) {
    flow.audit_mark = true;
    return;
  }
  ++counters_.audit_repaired;
  if (!flow.pending) {
    flow.pending = true;
    if (peer.credit_pending.empty()) peer.credit_first = cycle;
    peer.credit_pending.push_back(index);
  }
}

void PeerSet::dest_emit_credit(Peer& peer, uint64_t cycle, bool force) {
  bool due = force || peer.announce ||
             peer.credit_pending.size() >= static_cast<size_t>(kCreditEntriesPerCell) ||
             (!peer.credit_pending.empty() && cycle - peer.credit_first >= params_.credit_pack_timer) ||
             cycle - peer.last_credit_cell >= params_.credit_refresh;
  if (!due || !peer.known) return;
  CreditCell credit;
  credit.src_card = peer.card;
  credit.dst_card = params_.own_card;
  credit.session = peer.session;
  credit.session_answer = peer.announce && peer.announce_answer;
  for (int c = 0; c < kNumClasses; ++c) {
    credit.window_valid[c] = peer.contexts[c].reported;
    credit.window[c] = peer.contexts[c].receive_point;
  }
  while (!peer.credit_pending.empty() &&
         credit.entries.size() < static_cast<size_t>(kCreditEntriesPerCell)) {
    int index = peer.credit_pending.front();
    peer.credit_pending.pop_front();
    DestFlow& flow = peer.flows[index];
    flow.pending = false;
    credit.entries.push_back({index / kNumClasses, index % kNumClasses, flow.issued});
  }
  for (const auto& e : credit.entries) {
    if (voq_number(peer.card, e.port, e.tclass) == g_trace_voq) {
      std::printf("trace %llu: credit cell sent with granted %u\n", static_cast<unsigned long long>(cycle),
                  e.granted);
    }
  }
  fabric_.push_from_peer(peer.card, build_credit_cell(credit));
  ++counters_.credit_cells_out;
  if (!peer.synced) ++counters_.credit_cells_out_unsynced;
  counters_.credit_entries_out += credit.entries.size();
  peer.announce = false;
  peer.last_credit_cell = cycle;
  if (!peer.credit_pending.empty()) peer.credit_first = cycle;
}

void PeerSet::dest_data(Peer& peer, const WireCell& cell, uint64_t cycle) {
  CellHeader h = decode_header(cell);
  DestContext& context = peer.contexts[h.tclass];
  if (!peer.synced || h.session != context.session) {
    ++counters_.wrong_session;
    return;
  }
  uint32_t distance = (static_cast<uint32_t>(h.ctx_seq) - context.receive_point) & kCtxSeqMask;
  if (distance >= params_.window_cells) {
    if (distance >= (kCtxSeqMask + 1) - 8192) {
      ++counters_.context_duplicates;
      return;
    }
    char text[160];
    std::snprintf(text, sizeof text,
                  "card %d context %d/%d: cell %d beyond the window (receive point %u)",
                  peer.card, params_.own_card, h.tclass, h.ctx_seq, context.receive_point);
    fail(at_cycle(cycle) + text);
    return;
  }
  if (context.slots.empty()) context.slots.resize(256);
  if (context.seq_payload.empty()) context.seq_payload.assign(kCtxSeqMask + 1, -1);
  context.seq_payload[static_cast<size_t>(h.ctx_seq)] = static_cast<int16_t>(h.payload_bytes);
  Slot& slot = context.slots[static_cast<size_t>(h.ctx_seq & 255)];
  if (slot.present) {
    ++counters_.context_duplicates;
    return;
  }
  slot.present = true;
  slot.sop = h.sop;
  slot.eop = h.eop;
  slot.port = h.dst_port;
  slot.payload = h.payload_bytes;
  std::memcpy(slot.data, cell.bytes.data() + kHeaderBytes, static_cast<size_t>(h.payload_bytes));
  ++context.held;
  context.timer_start = cycle;
  dest_release(peer, h.tclass, cycle);
}

void PeerSet::dest_release(Peer& peer, int tclass, uint64_t cycle) {
  DestContext& context = peer.contexts[tclass];
  while (context.held > 0) {
    int cells = 0;
    bool whole = false;
    for (uint32_t k = 0; k < params_.window_cells; ++k) {
      const Slot& slot = context.slots[(context.receive_point + k) & 255];
      if (!slot.present) break;
      if (k == 0 && !slot.sop) {
        char text[128];
        std::snprintf(text, sizeof text, "card %d context %d/%d: cell %u at the receive point lacks SOP",
                      peer.card, params_.own_card, tclass, context.receive_point);
        fail(at_cycle(cycle) + text);
        return;
      }
      if (k > 0 && slot.sop) {
        fail(at_cycle(cycle) + "SOP inside a packet on card " + std::to_string(peer.card));
        return;
      }
      ++cells;
      if (slot.eop) {
        whole = true;
        break;
      }
    }
    if (!whole) return;

    int length = 0;
    int port = context.slots[context.receive_point & 255].port;
    for (int k = 0; k < cells; ++k) {
      Slot& slot = context.slots[(context.receive_point + static_cast<uint32_t>(k)) & 255];
      if (slot.port != port) fail(at_cycle(cycle) + "port changes inside a packet");
      std::memcpy(packet_.data() + length, slot.data, static_cast<size_t>(slot.payload));
      length += slot.payload;
      slot.present = false;
    }
    context.held -= cells;
    context.receive_point = (context.receive_point + static_cast<uint32_t>(cells)) & kCtxSeqMask;
    context.reported = true;
    peer.pool_used -= std::min(static_cast<uint64_t>(length), peer.pool_used);
    peer.grants_dirty = true;
    scoreboard_.deliver(peer.card, params_.own_card, port, tclass, false, packet_.data(), length,
                        cycle);
  }
}

void PeerSet::dest_timeouts(Peer& peer, uint64_t cycle) {
  for (int tclass = 0; tclass < kNumClasses; ++tclass) {
    DestContext& context = peer.contexts[tclass];
    if (context.held == 0 || cycle - context.timer_start < params_.reorder_timeout) continue;
    uint32_t next = context.receive_point;
    uint32_t highest = 0;
    bool found_sop = false;
    for (uint32_t k = 1; k < params_.window_cells; ++k) {
      const Slot& slot = context.slots[(context.receive_point + k) & 255];
      if (!slot.present) continue;
      highest = k;
      if (slot.sop && !found_sop) {
        found_sop = true;
        next = context.receive_point + k;
      }
    }
    if (!found_sop) next = context.receive_point + highest + 1;
    uint64_t dropped = 0;
    for (uint32_t seq = context.receive_point; seq != next; ++seq) {
      Slot& slot = context.slots[seq & 255];
      if (slot.present) {
        slot.present = false;
        --context.held;
        dropped += static_cast<uint64_t>(slot.payload);
      }
    }
    context.receive_point = next & kCtxSeqMask;
    context.reported = true;
    context.timer_start = cycle;
    peer.pool_used -= std::min(dropped, peer.pool_used);
    ++counters_.timeout_loss;
    dest_release(peer, tclass, cycle);
  }
}

// Source role

void PeerSet::src_adopt(Peer& peer, int session, uint64_t cycle) {
  if (peer.adopted) scoreboard_.allow_loss_ordered_before(cycle + 1, peer.card, params_.own_card);
  peer.src_session = session;
  peer.adopted = true;
  ++peer.adoptions;
  ++counters_.sessions_adopted;
  for (int c = 0; c < kNumClasses; ++c) {
    peer.next_seq[c] = 0;
    peer.known_receive_point[c] = 0;
    peer.context_bytes[c] = 0;
    peer.context_numbered[c] = false;
  }
  for (int index = 0; index < kFlows; ++index) {
    SrcVoq& voq = peer.voqs[index];
    voq.balance = 0;
    voq.last_seen = 0;
    voq.received = 0;
    voq.returned = 0;
    voq.charged = 0;
    voq.stamp = 0;
    voq.reported_received = 0;
    voq.reported_returned = 0;
    if (voq.depth > 0 && !voq.queued) {
      voq.queued = true;
      if (peer.state_pending.empty()) peer.state_first = cycle;
      peer.state_pending.push_back(index);
    }
  }
  peer.send_dirty = true;
}

void PeerSet::src_credit(Peer& peer, const CreditCell& credit, uint64_t cycle) {
  // While fresh only an answer is adopted, because any other credit cell may
  // be left over from before the reset.
  int ahead = (credit.session - peer.src_session) & 15;
  if (!peer.adopted) {
    if (!credit.session_answer) {
      ++counters_.session_refused;
      return;
    }
    src_adopt(peer, credit.session, cycle);
  } else if (credit.session != peer.src_session) {
    if (ahead < 1 || ahead > 7) {
      ++counters_.session_refused;
      return;
    }
    src_adopt(peer, credit.session, cycle);
  }
  for (int c = 0; c < kNumClasses; ++c) {
    if (!credit.window_valid[c]) continue;
    uint32_t delta = (credit.window[c] - peer.known_receive_point[c]) & kCtxSeqMask;
    if (delta == 0 || delta >= kHalfCtxSeq) continue;
    uint32_t ahead_of_sent = (peer.next_seq[c] - credit.window[c]) & kCtxSeqMask;
    if (ahead_of_sent >= kHalfCtxSeq) {
      char text[160];
      std::snprintf(text, sizeof text, "credit cell to card %d moves class %d receive point to %u past %u sent",
                    peer.card, c, credit.window[c], peer.next_seq[c]);
      fail(at_cycle(cycle) + text);
      continue;
    }
    peer.known_receive_point[c] = credit.window[c];
    peer.send_dirty = true;
  }
  for (const auto& e : credit.entries) {
    int index = e.port * kNumClasses + e.tclass;
    SrcVoq& voq = peer.voqs[index];
    uint32_t delta = (e.granted - voq.last_seen) & kQuantaMask;
    if (delta == 0 || delta >= kHalfQuanta) {
      ++counters_.stale_credit;
      continue;
    }
    voq.last_seen = e.granted;
    voq.credit_cycle = cycle;
    voq.received = (voq.received + delta) & kQuantaMask;
    ++grant_updates_;
    quanta_in_ += delta;
    voq.balance += static_cast<uint64_t>(delta) << params_.quantum_log2;
    counters_.credit_bytes_in += static_cast<uint64_t>(delta) << params_.quantum_log2;
    if (voq.depth == 0) {
      voq.returned += static_cast<uint32_t>(voq.balance);
      counters_.returned_bytes_out += voq.balance;
      voq.balance = 0;
    }
    src_update_state(peer, index);
    peer.send_dirty = true;
  }

  // We dropped a VOQ-state cell of this peer, so every VOQ with a backlog
  // reports again.
  if (credit.resend) {
    ++counters_.resend_requests;
    for (int index = 0; index < kFlows; ++index) {
      if (peer.voqs[index].depth > 0) src_update_state(peer, index, true);
    }
  }
}

void PeerSet::src_update_state(Peer& peer, int index, bool force) {
  SrcVoq& voq = peer.voqs[index];
  if (voq.depth == 0) {
    voq.level = kLevelEmpty;
  } else if (voq.depth >= params_.level_high_on) {
    voq.level = kLevelHigh;
  } else if (voq.level != kLevelHigh || voq.depth < params_.level_high_off) {
    voq.level = kLevelLow;
  }
  uint64_t head = voq.packets.empty() ? 0 : static_cast<uint64_t>(voq.packets.front().length);
  uint64_t want = std::max(head, std::min<uint64_t>(voq.depth, params_.need_cap));
  uint32_t need = want > voq.balance ? static_cast<uint32_t>(want - voq.balance) : 0;
  // A need that moves inside one quantum changes no grant, so it is not
  // reported. New credit is, even when the need keeps its quantum count,
  // because the destination holds a grant in flight until it sees received.
  auto quanta = [this](uint64_t bytes) { return (bytes + (1ull << params_.quantum_log2) - 1) >> params_.quantum_log2; };
  bool changed = voq.level != voq.reported_level || quanta(need) != quanta(voq.reported_need) ||
                 voq.received != voq.reported_received || voq.returned != voq.reported_returned;
  if ((changed || force) && !voq.queued) {
    voq.queued = true;
    if (peer.state_pending.empty()) peer.state_first = now_;
    peer.state_pending.push_back(index);
  }
}

void PeerSet::src_send(Peer& peer, uint64_t cycle) {
  peer.send_dirty = false;
  if (!peer.adopted) return;
  for (int index = 0; index < kFlows; ++index) {
    SrcVoq& voq = peer.voqs[index];
    if (voq.packets.empty()) continue;
    int tclass = index % kNumClasses;
    int port = index / kNumClasses;
    bool sent = false;
    while (!voq.packets.empty()) {
      SrcPacket packet = voq.packets.front();
      if (voq.balance < static_cast<uint64_t>(packet.length)) break;
      uint32_t used = (peer.next_seq[tclass] - peer.known_receive_point[tclass]) & kCtxSeqMask;
      uint32_t room = params_.window_cells > used ? params_.window_cells - used : 0;
      int cells = packet_cells(packet.length);
      if (static_cast<uint32_t>(cells) > room) break;

      voq.packets.pop_front();
      voq.depth -= static_cast<uint64_t>(packet.length);
      voq.balance -= static_cast<uint64_t>(packet.length);
      voq.charged += static_cast<uint64_t>(packet.length);
      peer.context_bytes[tclass] += static_cast<uint64_t>(packet.length);
      peer.context_numbered[tclass] = true;
      --peer.queued_packets;
      sent = true;
      scoreboard_.order(packet.id, cycle);
      packet_bytes(packet.id, packet.length, packet_.data());
      for (int k = 0; k < cells; ++k) {
        int offset = k * kCellPayloadBytes;
        int payload = std::min(kCellPayloadBytes, packet.length - offset);
        WireCell cell;
        CellHeader h;
        h.unit = kUnitData;
        h.payload_bytes = payload;
        h.len_words = cell_words(payload);
        h.session = peer.src_session;
        h.src_card = peer.card;
        h.dst_card = params_.own_card;
        h.dst_port = port;
        h.tclass = tclass;
        h.ctx_seq = static_cast<int>(peer.next_seq[tclass]);
        h.sop = k == 0;
        h.eop = k == cells - 1;
        encode_header(cell, h);
        std::memcpy(cell.bytes.data() + kHeaderBytes, packet_.data() + offset,
                    static_cast<size_t>(payload));
        seal_cell(cell);
        fabric_.push_from_peer(peer.card, cell);
        peer.next_seq[tclass] = (peer.next_seq[tclass] + 1) & kCtxSeqMask;
        ++counters_.cells_sent;
      }
    }
    if (!sent) continue;
    uint64_t head = voq.packets.empty() ? 0 : static_cast<uint64_t>(voq.packets.front().length);
    if (voq.depth == 0 || voq.balance < head) {
      voq.returned += static_cast<uint32_t>(voq.balance);
      counters_.returned_bytes_out += voq.balance;
      voq.balance = 0;
    }
    src_update_state(peer, index);
  }
}

void PeerSet::src_emit_state(Peer& peer, uint64_t cycle) {
  if (peer.state_pending.empty()) return;
  // A full cell still keeps VOQ_STATE_PACK cycles after the previous one.
  bool full = peer.state_pending.size() >= static_cast<size_t>(kVoqStateEntriesPerCell) &&
              cycle - peer.last_state_cell >= params_.voq_state_pack_timer;
  bool due = full || cycle - peer.state_first >= params_.voq_state_pack_timer;
  if (!due) return;
  VoqStateCell state;
  state.src_card = peer.card;
  state.dst_card = params_.own_card;
  state.session = peer.adopted ? peer.src_session : 0;
  state.fresh = !peer.adopted;
  // One context a cell, the classes in turn. A context reports nothing
  // until it has numbered a packet in the adopted session.
  int report_class = peer.report_next;
  peer.report_next = (peer.report_next + 1) % kNumClasses;
  if (peer.adopted && peer.context_numbered[report_class]) {
    state.report.valid = true;
    state.report.tclass = report_class;
    state.report.ctx_seq = peer.next_seq[report_class];
    state.report.bytes = static_cast<uint32_t>(peer.context_bytes[report_class]);
  }
  while (!peer.state_pending.empty() &&
         state.entries.size() < static_cast<size_t>(kVoqStateEntriesPerCell)) {
    int index = peer.state_pending.front();
    peer.state_pending.pop_front();
    SrcVoq& voq = peer.voqs[index];
    voq.queued = false;
    uint64_t head = voq.packets.empty() ? 0 : static_cast<uint64_t>(voq.packets.front().length);
    uint64_t want = std::max(head, std::min<uint64_t>(voq.depth, params_.need_cap));
    uint32_t need = want > voq.balance ? static_cast<uint32_t>(want - voq.balance) : 0;
    voq.stamp = (voq.stamp + 1) & kStampMask;
    voq.reported_level = voq.level;
    voq.reported_need = need;
    voq.reported_received = voq.received;
    voq.reported_returned = voq.returned;
    VoqStateEntry e;
    e.port = index / kNumClasses;
    e.tclass = index % kNumClasses;
    e.level = voq.level;
    e.stamp = voq.stamp;
    e.need = need;
    e.received = voq.received;
    e.returned_bytes = voq.returned;
    state.entries.push_back(e);
  }
  fabric_.push_from_peer(peer.card, build_voq_state_cell(state));
  ++counters_.voq_state_cells_out;
  if (state.fresh) ++counters_.voq_state_fresh_out;
  peer.last_state_cell = cycle;
  if (!peer.state_pending.empty()) peer.state_first = cycle;
}

// Results

bool PeerSet::sources_idle() const {
  for (const auto& peer : peers_) {
    if (peer->queued_packets > 0) return false;
  }
  return true;
}

uint64_t PeerSet::queued_packets() const {
  uint64_t total = 0;
  for (const auto& peer : peers_) total += peer->queued_packets;
  return total;
}

uint64_t PeerSet::queued_bytes(int src, int port, int tclass) const {
  return peers_[static_cast<size_t>(src)]->voqs[port * kNumClasses + tclass].depth;
}

uint64_t PeerSet::last_credit(int src, int port, int tclass) const {
  return peers_[static_cast<size_t>(src)]->voqs[port * kNumClasses + tclass].credit_cycle;
}

PeerCounters PeerSet::totals() const {
  PeerCounters totals = counters_;
  totals.loopback_fresh_state = loopback_.fresh_state_cells();
  totals.loopback_credit_unsynced = loopback_.credit_cells_unsynced();
  return totals;
}

int PeerSet::max_adoptions() const {
  int most = 0;
  for (const auto& peer : peers_) {
    if (!peer->restarted) most = std::max(most, peer->adoptions);
  }
  return most;
}

bool PeerSet::check_credit_invariant(const IngressTm& tm, std::string& summary) {
  uint64_t issued_total = 0;
  uint64_t dequeued_total = 0;
  uint64_t returned_total = 0;
  uint64_t after_total = 0;
  uint64_t checked = 0;
  bool ok = true;
  char text[256];
  for (int card = 0; card < kNumCards; ++card) {
    const Peer& peer = *peers_[static_cast<size_t>(card)];
    for (int port = 0; port < kNumPorts; ++port) {
      for (int tclass = 0; tclass < kNumClasses; ++tclass) {
        int index = port * kNumClasses + tclass;
        uint64_t synced_at = card == params_.own_card ? loopback_.sync_cycle() : peer.sync_cycle;
        uint64_t dequeued = tm.dequeued_bytes(voq_number(card, port, tclass), synced_at);
        bool has_entry;
        VoqStateEntry entry;
        uint32_t issued;
        if (card == params_.own_card) {
          has_entry = loopback_.has_entry(port, tclass);
          entry = loopback_.entry(port, tclass);
          issued = loopback_.issued(port, tclass);
        } else {
          has_entry = peer.flows[index].has_entry;
          entry = peer.flows[index].entry;
          issued = peer.flows[index].issued;
        }
        if (!has_entry) {
          if (dequeued > 0) {
            std::snprintf(text, sizeof text,
                          "VOQ %d/%d/%d dequeued %llu bytes and was never reported", card, port,
                          tclass, static_cast<unsigned long long>(dequeued));
            fail(text);
            ok = false;
          }
          continue;
        }
        ++checked;
        uint64_t received_bytes = static_cast<uint64_t>(entry.received) << params_.quantum_log2;
        uint64_t spent = dequeued + entry.returned_bytes;
        uint32_t after = (issued - entry.received) & kQuantaMask;
        if (entry.level != kLevelEmpty || received_bytes != spent || after >= kHalfQuanta) {
          std::snprintf(text, sizeof text,
                        "credit invariant, VOQ %d/%d/%d: final level %d, received %llu B, "
                        "dequeued %llu B + returned %u B, issued %u quanta",
                        card, port, tclass, entry.level,
                        static_cast<unsigned long long>(received_bytes),
                        static_cast<unsigned long long>(dequeued), entry.returned_bytes, issued);
          fail(text);
          ok = false;
          continue;
        }
        issued_total += static_cast<uint64_t>(issued) << params_.quantum_log2;
        dequeued_total += dequeued;
        returned_total += entry.returned_bytes;
        after_total += static_cast<uint64_t>(after) << params_.quantum_log2;
      }
    }
  }
  std::snprintf(text, sizeof text,
                "credit issued to us %llu B = dequeued %llu B + returned %llu B + granted after "
                "the last report %llu B, balances 0 (%llu VOQs)",
                static_cast<unsigned long long>(issued_total),
                static_cast<unsigned long long>(dequeued_total),
                static_cast<unsigned long long>(returned_total),
                static_cast<unsigned long long>(after_total),
                static_cast<unsigned long long>(checked));
  summary = text;
  if (issued_total != dequeued_total + returned_total + after_total) ok = false;
  return ok;
}

bool PeerSet::check_source_flows(std::string& summary) {
  uint64_t received_total = 0;
  uint64_t charged_total = 0;
  uint64_t returned_total = 0;
  uint64_t checked = 0;
  bool ok = true;
  char text[256];
  for (const auto& holder : peers_) {
    const Peer& peer = *holder;
    if (peer.card == params_.own_card || !((params_.source_mask >> peer.card) & 1)) continue;
    for (int index = 0; index < kFlows; ++index) {
      const SrcVoq& voq = peer.voqs[index];
      uint64_t received = static_cast<uint64_t>(voq.received) << params_.quantum_log2;
      if (received == 0 && voq.depth == 0) continue;
      ++checked;
      if (voq.depth != 0 || voq.balance != 0 || received != voq.charged + voq.returned) {
        std::snprintf(text, sizeof text,
                      "credit invariant, flow %d/%d/%d toward us: depth %llu B, balance %llu B, received %llu B, "
                      "charged %llu B + returned %u B",
                      peer.card, index / kNumClasses, index % kNumClasses, static_cast<unsigned long long>(voq.depth),
                      static_cast<unsigned long long>(voq.balance), static_cast<unsigned long long>(received),
                      static_cast<unsigned long long>(voq.charged), voq.returned);
        fail(text);
        ok = false;
        continue;
      }
      received_total += received;
      charged_total += voq.charged;
      returned_total += voq.returned;
    }
  }
  std::snprintf(text, sizeof text,
                "credit from us to the peers' VOQs %llu B = charged %llu B + returned %llu B, balances 0 (%llu flows)",
                static_cast<unsigned long long>(received_total), static_cast<unsigned long long>(charged_total),
                static_cast<unsigned long long>(returned_total), static_cast<unsigned long long>(checked));
  summary = text;
  return ok;
}

bool PeerSet::check_context_reports(std::string& summary) {
  uint64_t checked = 0;
  uint64_t open = 0;
  bool ok = true;
  for (const auto& holder : peers_) {
    const Peer& peer = *holder;
    if (peer.card == params_.own_card) continue;
    for (int tclass = 0; tclass < kNumClasses; ++tclass) {
      const DestContext& context = peer.contexts[tclass];
      for (const auto& report : context.reports) {
        uint64_t bytes = 0;
        bool known = !context.seq_payload.empty();
        for (uint32_t seq = 0; known && seq < report.first; ++seq) {
          if (context.seq_payload[seq] < 0) known = false;
          else bytes += static_cast<uint64_t>(context.seq_payload[seq]);
        }
        if (!known) {
          ++open;
          continue;
        }
        ++checked;
        if (static_cast<uint32_t>(bytes) != report.second) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "our context report to card %d class %d: start %u with %u bytes, the cells before it carry %llu",
                        peer.card, tclass, report.first, report.second, static_cast<unsigned long long>(bytes));
          fail(text);
          ok = false;
        }
      }
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "context reports from us: %llu checked against the cells before their start, %llu "
                "with a cell missing", static_cast<unsigned long long>(checked), static_cast<unsigned long long>(open));
  summary = text;
  return ok;
}

CreditTotals PeerSet::credit_totals() const {
  CreditTotals totals;
  for (int card = 0; card < kNumCards; ++card) {
    const Peer& peer = *peers_[static_cast<size_t>(card)];
    bool own = card == params_.own_card;
    if (own ? loopback_.sessions() > 1 : peer.epoch_sessions > 1) totals.one_session = false;
    for (int index = 0; index < kFlows; ++index) {
      int port = index / kNumClasses;
      int tclass = index % kNumClasses;
      uint32_t issued = own ? loopback_.issued(port, tclass) : peer.flows[index].issued;
      totals.issued_bytes += static_cast<uint64_t>(issued) << params_.quantum_log2;
      bool has_entry = own ? loopback_.has_entry(port, tclass) : peer.flows[index].has_entry;
      if (!has_entry) continue;
      const VoqStateEntry& entry = own ? loopback_.entry(port, tclass) : peer.flows[index].entry;
      totals.received_bytes += static_cast<uint64_t>(entry.received) << params_.quantum_log2;
      totals.returned_bytes += entry.returned_bytes;
    }
  }
  totals.grant_updates = grant_updates_ + loopback_.grant_updates();
  totals.quanta = quanta_in_ + loopback_.quanta();
  return totals;
}

std::string PeerSet::stats() const {
  char text[768];
  const PeerCounters& c = counters_;
  std::snprintf(
      text, sizeof text,
      "peers: data cells in %llu, credit in %llu, voq-state in %llu, null %llu, data cells out %llu, "
      "credit out %llu (%llu entries), voq-state out %llu\n"
      "peers: grants %llu, pool full %llu, sessions opened %llu, adopted %llu, refused %llu, "
      "resend requests %llu, audit re-sends %llu\n"
      "peers: context duplicates %llu, wrong session %llu, stale entries %llu, stale credit "
      "%llu, timeouts %llu, flushed %llu\n",
      static_cast<unsigned long long>(c.data_cells), static_cast<unsigned long long>(c.credit_cells),
      static_cast<unsigned long long>(c.voq_state_cells),
      static_cast<unsigned long long>(c.null_cells), static_cast<unsigned long long>(c.cells_sent),
      static_cast<unsigned long long>(c.credit_cells_out),
      static_cast<unsigned long long>(c.credit_entries_out),
      static_cast<unsigned long long>(c.voq_state_cells_out),
      static_cast<unsigned long long>(c.grants), static_cast<unsigned long long>(c.pool_full),
      static_cast<unsigned long long>(c.sessions_opened),
      static_cast<unsigned long long>(c.sessions_adopted),
      static_cast<unsigned long long>(c.session_refused),
      static_cast<unsigned long long>(c.resend_requests),
      static_cast<unsigned long long>(c.audit_repaired),
      static_cast<unsigned long long>(c.context_duplicates),
      static_cast<unsigned long long>(c.wrong_session),
      static_cast<unsigned long long>(c.stale_entries),
      static_cast<unsigned long long>(c.stale_credit),
      static_cast<unsigned long long>(c.timeout_loss),
      static_cast<unsigned long long>(c.flushed_cells));
  return text;
}

}  // namespace aln
