// Fabric model: fabric elements with two links to every adapter
#include <algorithm>
#include <cstdio>
#include <memory>
#include <sstream>
#include <vector>

#include "fabric_if.h"
#include "link_endpoint.h"
#include "rng.h"
#include "wire.h"

namespace aln {

namespace {

// Naks our receiver sends within this many cycles of a corrupted word or a
// link event, beyond the round trip, are excused by the clean-link check
constexpr uint64_t kCleanWindow = 1000;

class Fabric : public FabricIf {
 public:
  explicit Fabric(const FabricConfig& config)
      : config_(config),
        rng_(config.seed),
        loss_rng_(config.seed * 7919 + 3),
        to_peer_(kNumCards),
        lost_(kNumCards, 0) {
    to_fe_delay_ = std::max(1, config_.latency / 2);
    to_us_delay_ = std::max(1, config_.latency - to_fe_delay_);
    LinkTimers timers;
    timers.ack_latency = config_.ack_latency;
    timers.replay_timeout = config_.replay_timeout;
    timers.align_interval = config_.align_interval;
    timers.align_loss = config_.align_loss;
    timers.flow_refresh = config_.flow_refresh;
    timers.handshake_timeout = config_.handshake_timeout;
    timers.err_window = config_.err_window;
    timers.err_threshold = config_.err_threshold;
    for (int link = 0; link < kNumLinks; ++link) {
      // The fabric element numbers its links toward us by our link index
      auto endpoint = std::make_unique<LinkEndpoint>(link / 2, link, timers);
      endpoint->pull_cell = [this, link](WireCell& cell) { return pull(link, cell); };
      endpoint->deliver = [this, link](const WireCell& cell) {
        if (trace_.cell_accepted && cell.bytes[0] == kUnitData) {
          bool looped = decode_header(cell).dst_card == config_.own_card;
          trace_.cell_accepted(now_, link, cell, looped ? 0 : now_ + static_cast<uint64_t>(to_us_delay_));
        }
        route(link, cell);
      };
      endpoint->rescue = [this, link](std::vector<WireCell>& cells) {
        if (trace_.cell_rescued) {
          for (const WireCell& cell : cells) trace_.cell_rescued(now_, link, cell, false);
        }
        respray(link, cells, true);
      };
      endpoint->copy = [this, link](std::vector<WireCell>& cells) {
        if (!endpoints_[static_cast<size_t>(link ^ 1)]->up()) {
          dropped_copies_ += cells.size();
          return;
        }
        if (trace_.cell_rescued) {
          for (const WireCell& cell : cells) trace_.cell_rescued(now_, link, cell, true);
        }
        respray(link, cells, false);
      };
      endpoint->on_cell_sent = [this, link](const WireCell& cell, bool replay) {
        if (trace_.cell_sent) trace_.cell_sent(now_, link, cell, replay);
      };
      endpoint->on_state = [this, link](LinkState state, const char* cause) {
        if (trace_.state_changed) trace_.state_changed(now_, link, link_state_name(state), cause);
        if (state == LinkState::kDown) drop_handed(link);
      };
      endpoint->on_ack = [this, link](bool nak, bool overrun) {
        if (nak && now_ > quiet_until(link)) ++clean_naks_[link];
        if (nak && overrun && now_ > wire_loss_[link] + static_cast<uint64_t>(config_.latency) + kCleanWindow) {
          ++xoff_overruns_[link];
        }
      };
      endpoints_.push_back(std::move(endpoint));
      error_rate_[link][0] = error_rate_[link][1] = config_.cell_error_rate;
    }
  }

  void drive(uint64_t cycle, uint32_t* rx_valid_mask, LinkWords rx_words,
             uint32_t* tx_strobe_mask) override {
    now_ = cycle;
    apply_kills();
    admit_from_peers();
    *rx_valid_mask = 0;
    *tx_strobe_mask = 0;
    for (int link = 0; link < kNumLinks; ++link) {
      std::fill(rx_words[link], rx_words[link] + kWordBytes, 0);
      if ((cycle + 97ull * link) % static_cast<uint64_t>(config_.reach_interval) == 0) {
        link_queue_[link].push_back(reach_cell(link));
      }
      LinkEndpoint& endpoint = *endpoints_[link];
      LinkState before = endpoint.state();
      endpoint.tick(cycle);
      Word word;
      if (from_us_[link].pop(cycle, word)) endpoint.receive(word);
      if (rng_.chance(config_.strobe_rate)) {
        // A dark direction still strobes, but nothing sent on it arrives
        Word sent = endpoint.transmit();
        if (!dark_to_us_[link]) {
          uint64_t corrupted = to_us_[link].corrupted();
          to_us_[link].push(cycle + to_us_delay_, sent, rng_, error_rate_[link][1]);
          if (to_us_[link].corrupted() != corrupted) last_event_[link] = cycle;
        }
      }
      if (to_us_[link].pop(cycle, word)) {
        *rx_valid_mask |= 1u << link;
        std::copy(word.begin(), word.end(), rx_words[link]);
      }
      if (endpoint.state() != before) last_event_[link] = cycle;
      if (rng_.chance(config_.strobe_rate)) *tx_strobe_mask |= 1u << link;
    }
    strobe_mask_ = *tx_strobe_mask;
  }

  void sample(uint64_t cycle, const LinkWords tx_words) override {
    for (int link = 0; link < kNumLinks; ++link) {
      if (!(strobe_mask_ & (1u << link))) continue;
      Word word;
      std::copy(tx_words[link], tx_words[link] + kWordBytes, word.begin());
      check_unit_start(link, word);
      if (dark_to_fabric_[link]) continue;
      // A corrupted unit toward the element can be, or can hide by a framing
      // loss, a flow-control word, which is not retried
      uint64_t corrupted = from_us_[link].corrupted();
      from_us_[link].push(cycle + to_fe_delay_, word, rng_, error_rate_[link][0]);
      if (from_us_[link].corrupted() != corrupted) note_wire_loss(link);
    }
  }

  bool pop_to_peer(int card, WireCell& cell) override {
    auto& queue = to_peer_[card];
    if (queue.empty() || queue.front().first > now_) return false;
    cell = queue.front().second;
    queue.pop_front();
    ++units_[cell.bytes[0]].to_peers;
    return true;
  }

  void push_from_peer(int card, const WireCell& cell) override {
    (void)card;
    ++units_[cell.bytes[0]].from_peers;
    from_peers_.emplace_back(now_ + to_fe_delay_, cell);
  }

  bool pop_loopback_copy(WireCell& cell) override {
    if (loopback_copies_.empty()) return false;
    cell = loopback_copies_.front();
    loopback_copies_.pop_front();
    return true;
  }

  void kill_link(int link, uint64_t cycle) override { kills_.emplace_back(link, cycle); }

  size_t in_flight() const override {
    size_t count = from_peers_.size();
    for (const auto& queue : fe_queue_) count += queue.size();
    for (const auto& queue : handed_) count += queue.size();
    for (const auto& queue : to_peer_) count += queue.size();
    for (int link = 0; link < kNumLinks; ++link) {
      if (!dark_to_us_[link]) count += endpoints_[link]->unacked();
    }
    return count;
  }

  void set_dark(int link, LinkDirection direction, bool dark) override {
    if (direction != LinkDirection::kToUs) {
      if (dark && !dark_to_fabric_[link]) from_us_[link].clear();
      if (dark || dark_to_fabric_[link]) note_wire_loss(link);
      dark_to_fabric_[link] = dark;
    }
    if (direction != LinkDirection::kToFabric) {
      if (dark && !dark_to_us_[link]) to_us_[link].clear();
      dark_to_us_[link] = dark;
    }
    last_event_[link] = now_;
  }

  void set_error_rate(int link, LinkDirection direction, double rate) override {
    if (rate < 0) rate = config_.cell_error_rate;
    if (direction != LinkDirection::kToUs) error_rate_[link][0] = rate;
    if (direction != LinkDirection::kToFabric) error_rate_[link][1] = rate;
    last_event_[link] = now_;
  }

  void corrupt_next_cell(int link, LinkDirection direction, bool payload_only = false) override {
    if (direction != LinkDirection::kToUs) from_us_[link].corrupt_next_cell(payload_only);
    if (direction != LinkDirection::kToFabric) to_us_[link].corrupt_next_cell(payload_only);
    last_event_[link] = now_;
  }

  void hold_receive(int link, bool hold) override {
    endpoints_[link]->hold_receive(hold);
    last_event_[link] = now_;
  }

  void lose_acks(int link, bool lose) override {
    endpoints_[link]->lose_acks(lose);
    last_event_[link] = now_;
  }

  void add_drop_rule(const DropRule& rule) override {
    drop_rules_.push_back(rule);
    drop_seen_.push_back(0);
    drop_done_.push_back(0);
    drop_last_.push_back(0);
  }

  uint64_t dropped_cells(int rule) const override { return drop_done_[static_cast<size_t>(rule)]; }

  uint64_t last_drop_cycle(int rule) const override { return drop_last_[static_cast<size_t>(rule)]; }

  void lose_data(int src_card, uint64_t from, uint64_t count) override {
    LoseRule rule;
    rule.src_card = src_card;
    rule.from = from;
    rule.count = count;
    lose_rules_.push_back(rule);
  }

  void lose_data_rate(int src_card, uint64_t from, uint64_t until, double probability) override {
    LoseRule rule;
    rule.src_card = src_card;
    rule.from = from;
    rule.until = until;
    rule.probability = probability;
    lose_rules_.push_back(rule);
  }

  bool pop_lost_data(LostData& lost) override {
    if (lost_data_.empty()) return false;
    lost = lost_data_.front();
    lost_data_.pop_front();
    return true;
  }

  void set_trace(const FabricTrace& trace) override { trace_ = trace; }

  FabricLinkStatus link_status(int link) const override {
    const LinkEndpoint& endpoint = *endpoints_[link];
    const EndpointCounters& c = endpoint.counters();
    FabricLinkStatus status;
    status.up = endpoint.up();
    status.dark_to_us = dark_to_us_[link];
    status.dark_to_fabric = dark_to_fabric_[link];
    status.link_ups = c.link_ups;
    status.failures = c.failures;
    status.retrains = c.retrains;
    status.naks_sent = c.naks_sent;
    status.naks_received = c.naks_received;
    status.overrun_naks_received = c.overrun_naks_received;
    status.cells_replayed = c.cells_replayed;
    status.cells_received = c.cells_received;
    status.cells_copied = c.cells_copied;
    status.cells_started = started_[link];
    status.cells_unacked = endpoint.unacked();
    return status;
  }

  UnitCounts unit_counts(int unit) const override {
    UnitCounts counts = units_[static_cast<uint8_t>(unit)];
    for (const auto& entry : from_peers_) counts.waiting_to_us += entry.second.bytes[0] == unit;
    for (const auto& queue : fe_queue_) {
      for (const auto& cell : queue) counts.waiting_to_us += cell.bytes[0] == unit;
    }
    for (const auto& queue : to_peer_) {
      for (const auto& entry : queue) counts.waiting_to_peers += entry.second.bytes[0] == unit;
    }
    return counts;
  }

  uint64_t clean_link_naks(int link) const override { return clean_naks_[link]; }

  uint64_t xoff_overrun_naks(int link) const override { return xoff_overruns_[link]; }

  bool overrun_excusable(int link) const override { return wire_loss_seen_[link]; }

  int own_card() const override { return config_.own_card; }

  uint64_t errors() const override { return errors_; }

  uint64_t lost_cells(int card) const override { return lost_[card]; }

  std::string stats() const override {
    std::ostringstream out;
    for (int link = 0; link < kNumLinks; ++link) {
      const EndpointCounters& c = endpoints_[link]->counters();
      out << "\n  link " << link << (dark_to_us_[link] ? " dark toward us" : "")
          << (dark_to_fabric_[link] ? " dark toward the fabric" : "") << ": ups " << c.link_ups
          << " failures " << c.failures << " sent " << c.cells_sent << " replayed "
          << c.cells_replayed << " received " << c.cells_received << " crc32 " << c.crc32_errors
          << " crc16 " << c.crc16_errors << " framing " << c.framing_errors << " gaps " << c.gaps
          << " dups " << c.duplicates << " naks " << c.naks_sent << "/" << c.naks_received
          << " replays " << c.replays << " retrains " << c.retrains << " corrupted "
          << from_us_[link].corrupted() << "/" << to_us_[link].corrupted() << " overrun naks "
          << c.overrun_naks_received << " clean-link naks " << clean_naks_[link] << " overruns under XOFF "
          << xoff_overruns_[link] << " copies " << c.copies << " (" << c.cells_copied << " cells)";
      if (c.acks_lost > 0) out << " Acks and Naks lost " << c.acks_lost;
      if (!endpoints_[link]->last_failure().empty()) {
        out << " last failure: " << endpoints_[link]->last_failure();
      }
    }
    out << "\n  copies dropped for an other link not UP: " << dropped_copies_;
    for (const auto& text : error_texts_) out << "\n  protocol error: " << text;
    return out.str();
  }

 private:
  // A killed link goes dark both ways. The fabric element sees it by the
  // loss of alignment, fails its end and re-sprays what it had not delivered.
  void apply_kills() {
    for (const auto& kill : kills_) {
      if (kill.second == now_) set_dark(kill.first, LinkDirection::kBoth, true);
    }
  }

  void note_wire_loss(int link) {
    wire_loss_[link] = now_;
    wire_loss_seen_[link] = true;
  }

  uint64_t quiet_until(int link) const {
    return last_event_[link] + static_cast<uint64_t>(config_.latency) + kCleanWindow;
  }

  // Control-cell drop rules; true when the cell is to be dropped
  bool drop(const WireCell& cell) {
    if (drop_rules_.empty()) return false;
    CellHeader header = decode_header(cell);
    bool dropped = false;
    for (size_t i = 0; i < drop_rules_.size(); ++i) {
      const DropRule& rule = drop_rules_[i];
      if (header.unit != rule.unit || now_ < rule.from) continue;
      if (rule.src_card >= 0 && header.src_card != rule.src_card) continue;
      if (rule.dst_card >= 0 && header.dst_card != rule.dst_card) continue;
      uint64_t index = drop_seen_[i]++;
      if (!dropped && drop_done_[i] < rule.count && index % std::max<uint64_t>(rule.period, 1) == 0) {
        ++drop_done_[i];
        drop_last_[i] = now_;
        dropped = true;
      }
    }
    return dropped;
  }

  // Cells from peers enter the fabric element with the fewest queued cells
  void admit_from_peers() {
    while (!from_peers_.empty() && from_peers_.front().first <= now_) {
      int best = -1;
      for (int fe = 0; fe < kNumFabricElements; ++fe) {
        int element = (fe + next_fe_) % kNumFabricElements;
        if (dark_to_us_[2 * element] && dark_to_us_[2 * element + 1]) continue;
        if (best < 0 || fe_queue_[element].size() < fe_queue_[best].size()) best = element;
      }
      next_fe_ = (next_fe_ + 1) % kNumFabricElements;
      const WireCell& cell = from_peers_.front().second;
      if (drop(cell)) {
        ++units_[cell.bytes[0]].dropped_to_us;
        from_peers_.pop_front();
        continue;
      }
      if (lose(cell)) {
        ++units_[cell.bytes[0]].lost_to_us;
        from_peers_.pop_front();
        continue;
      }
      if (best < 0) {
        ++lost_[config_.own_card];
        ++units_[cell.bytes[0]].lost_to_us;
      } else {
        fe_queue_[best].push_back(cell);
      }
      from_peers_.pop_front();
    }
  }

  // A peer pushes the cells of a packet together and in order, so a cell
  // belongs to the packet of the last SOP cell of its context.
  bool lose(const WireCell& cell) {
    if (cell.bytes[0] != kUnitData) return false;
    CellHeader header = decode_header(cell);
    size_t context = static_cast<size_t>(header.src_card * kNumClasses + header.tclass);
    if (header.sop) {
      uint64_t id = 0;
      packet_id_of(cell.bytes.data() + kHeaderBytes, header.payload_bytes, id);
      last_sop_[context] = id;
      last_sop_seq_[context] = header.ctx_seq;
    }
    for (LoseRule& rule : lose_rules_) {
      if (rule.count == 0 || now_ < rule.from || now_ >= rule.until) continue;
      if (rule.src_card >= 0 && rule.src_card != header.src_card) continue;
      if (rule.probability < 1.0 && !loss_rng_.chance(rule.probability)) continue;
      --rule.count;
      LostData lost;
      lost.packet_id = last_sop_[context];
      lost.src_card = header.src_card;
      lost.tclass = header.tclass;
      lost.ctx_seq = header.ctx_seq;
      lost.sop_seq = last_sop_seq_[context];
      lost.payload_bytes = header.payload_bytes;
      lost.session = header.session;
      lost.sop = header.sop;
      lost.eop = header.eop;
      lost.cycle = now_;
      lost_data_.push_back(lost);
      return true;
    }
    return false;
  }

  bool pull(int link, WireCell& cell) {
    if (!handed_[link].empty()) {
      cell = handed_[link].front().first;
      handed_[link].pop_front();
      ++units_[cell.bytes[0]].handed;
      ++started_[link];
      return true;
    }
    if (!link_queue_[link].empty()) {
      cell = link_queue_[link].front();
      link_queue_[link].pop_front();
      ++units_[cell.bytes[0]].started_to_us;
      ++started_[link];
      return true;
    }
    auto& queue = fe_queue_[link / 2];
    if (queue.empty()) return false;
    cell = queue.front();
    queue.pop_front();
    ++units_[cell.bytes[0]].started_to_us;
    ++started_[link];
    return true;
  }

  // A cell the fabric element received from us
  void route(int link, const WireCell& cell) {
    CellHeader header = decode_header(cell);
    if (header.unit == kUnitReach || header.unit < kUnitData || header.unit > kUnitNull) {
      note_error(link, "cell of unit 0x%02x from the adapter", header.unit);
      return;
    }
    if (cell_words(header.payload_bytes) != header.len_words) {
      note_error(link, "cell with %d payload bytes in %d words", header.payload_bytes,
                 header.len_words);
      return;
    }
    if (header.dst_card >= kNumCards) {
      note_error(link, "cell toward card %d, beyond the chassis", header.dst_card);
      return;
    }
    ++units_[cell.bytes[0]].accepted_from_us;
    if (drop(cell)) {
      ++units_[cell.bytes[0]].dropped_from_us;
      return;
    }
    if (header.dst_card == config_.own_card) {
      ++units_[cell.bytes[0]].looped;
      fe_queue_[link / 2].push_back(cell);
      loopback_copies_.push_back(cell);
    } else {
      to_peer_[header.dst_card].emplace_back(now_ + to_us_delay_, cell);
    }
  }

  // Rescued and copied cells of a link go out on the other link of the same
  // fabric element, ahead of every new cell and behind earlier rescues and
  // copies. They must not wait in the element's shared queue, because a
  // link that failed for errors can come back and take them again. When the
  // other link is not UP, copies are dropped and rescued cells wait at the
  // head of the element's queue toward us.
  void respray(int link, std::vector<WireCell>& cells, bool rescued) {
    int element = link / 2;
    if (endpoints_[static_cast<size_t>(link ^ 1)]->up()) {
      for (const WireCell& cell : cells) {
        if (cell.bytes[0] != kUnitReach) handed_[link ^ 1].emplace_back(cell, rescued);
      }
      return;
    }
    for (auto cell = cells.rbegin(); cell != cells.rend(); ++cell) {
      if (cell->bytes[0] == kUnitReach || !rescued) continue;
      if (dark_to_us_[link] && dark_to_us_[link ^ 1]) {
        ++lost_[config_.own_card];
      } else {
        ++units_[cell->bytes[0]].requeued;
        fe_queue_[element].push_front(*cell);
      }
    }
  }

  // A link that fails drops the copies it had not started, and its rescued
  // cells go back to the head of the element's queue
  void drop_handed(int link) {
    auto& queue = handed_[link];
    for (auto entry = queue.rbegin(); entry != queue.rend(); ++entry) {
      if (!entry->second) continue;
      ++units_[entry->first.bytes[0]].requeued;
      fe_queue_[link / 2].push_front(entry->first);
    }
    queue.clear();
  }

  WireCell reach_cell(int link) const {
    WireCell cell;
    CellHeader header;
    header.unit = kUnitReach;
    header.src_card = link / 2;
    header.dst_card = config_.own_card;
    header.payload_bytes = 12;
    header.len_words = cell_words(header.payload_bytes);
    encode_header(cell, header);
    for (int byte = 0; byte < 8; ++byte) cell.bytes[16 + byte] = 0xff;
    seal_cell(cell);
    return cell;
  }

  // Structure of what we send: units must be known types
  void check_unit_start(int link, const Word& word) {
    int& remaining = tx_remaining_[link];
    if (remaining > 0) {
      --remaining;
      return;
    }
    uint8_t unit = word[0];
    if ((unit >> 4) == 1) {
      int len = word[1] & 0x1f;
      if (len < 4 || len > 16) {
        note_error(link, "transmitted cell with length %d", len);
        return;
      }
      remaining = len - 1;
      return;
    }
    bool known = unit == kUnitIdle || unit == kUnitAck || unit == kUnitNak || unit == kUnitFlow ||
                 unit == kUnitLinkMgmt || is_align_word(word);
    if (!known) note_error(link, "transmitted unknown unit 0x%02x", unit);
  }

  template <typename... Args>
  void note_error(int link, const char* format, Args... args) {
    ++errors_;
    if (error_texts_.size() < 20) {
      char text[200];
      std::snprintf(text, sizeof text, format, args...);
      char line[260];
      std::snprintf(line, sizeof line, "cycle %llu link %d: %s",
                    static_cast<unsigned long long>(now_), link, text);
      error_texts_.emplace_back(line);
    }
  }

  FabricConfig config_;
  Rng rng_;
  Rng loss_rng_;
  int to_fe_delay_ = 50;
  int to_us_delay_ = 50;
  uint64_t now_ = 0;
  uint32_t strobe_mask_ = 0;
  int next_fe_ = 0;
  std::vector<std::unique_ptr<LinkEndpoint>> endpoints_;
  FabricTrace trace_;
  WireLine from_us_[kNumLinks];
  WireLine to_us_[kNumLinks];
  int tx_remaining_[kNumLinks] = {};
  bool dark_to_us_[kNumLinks] = {};
  bool dark_to_fabric_[kNumLinks] = {};
  double error_rate_[kNumLinks][2] = {};  // toward the fabric, toward us
  uint64_t last_event_[kNumLinks] = {};
  uint64_t clean_naks_[kNumLinks] = {};
  uint64_t wire_loss_[kNumLinks] = {};
  bool wire_loss_seen_[kNumLinks] = {};
  uint64_t xoff_overruns_[kNumLinks] = {};
  std::vector<DropRule> drop_rules_;
  std::vector<uint64_t> drop_seen_;
  std::vector<uint64_t> drop_done_;
  std::vector<uint64_t> drop_last_;
  struct LoseRule {
    int src_card = -1;
    uint64_t from = 0;
    uint64_t until = ~0ull;
    uint64_t count = ~0ull;
    double probability = 1.0;
  };
  std::vector<LoseRule> lose_rules_;
  std::deque<LostData> lost_data_;
  uint64_t last_sop_[kNumCards * kNumClasses] = {};
  int last_sop_seq_[kNumCards * kNumClasses] = {};
  std::deque<WireCell> link_queue_[kNumLinks];
  std::deque<std::pair<WireCell, bool>> handed_[kNumLinks];
  uint64_t dropped_copies_ = 0;
  uint64_t started_[kNumLinks] = {};
  UnitCounts units_[256];
  std::deque<WireCell> fe_queue_[kNumFabricElements];
  std::vector<std::deque<std::pair<uint64_t, WireCell>>> to_peer_;
  std::deque<std::pair<uint64_t, WireCell>> from_peers_;
  std::deque<WireCell> loopback_copies_;
  std::vector<std::pair<int, uint64_t>> kills_;
  std::vector<uint64_t> lost_;
  uint64_t errors_ = 0;
  std::vector<std::string> error_texts_;
};

}  // namespace

std::unique_ptr<FabricIf> make_fabric(const FabricConfig& config) {
  return std::make_unique<Fabric>(config);
}

}  // namespace aln
