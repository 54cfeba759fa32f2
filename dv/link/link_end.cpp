// One RTL link end and the monitor of what it transmits
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vtb_link_wrap.h"
#include "Vtb_link_wrap__Dpi.h"
#include "link_tb.h"
#include "svdpi.h"
#include "verilated.h"

namespace linktb {

namespace {

constexpr int kLinkIndex = 3;
// Words that a unit may still leave after the link left UP (transmit pipeline)
constexpr uint64_t kStateSlack = 12;

template <typename Wide>
void word_to_wide(const Word& word, Wide& wide, int base_word) {
  for (int i = 0; i < 4; ++i) {
    wide[base_word + i] = static_cast<uint32_t>(word[4 * i]) | (static_cast<uint32_t>(word[4 * i + 1]) << 8) |
                          (static_cast<uint32_t>(word[4 * i + 2]) << 16) |
                          (static_cast<uint32_t>(word[4 * i + 3]) << 24);
  }
}

template <typename Wide>
Word wide_to_word(const Wide& wide, int base_word) {
  Word word{};
  for (int i = 0; i < 16; ++i) word[i] = static_cast<uint8_t>(wide[base_word + i / 4] >> (8 * (i % 4)));
  return word;
}

template <typename Wide>
WireCell wide_to_cell(const Wide& wide) {
  WireCell cell;
  for (int i = 0; i < 256; ++i) cell.bytes[i] = static_cast<uint8_t>(wide[i / 4] >> (8 * (i % 4)));
  cell.len_words = unit_length(wide_to_word(wide, 0));
  if (cell.len_words == 1) cell.len_words = 16;
  return cell;
}

}  // namespace

RtlEnd::RtlEnd(VerilatedContext* context, const std::string& name, const EndConfig& config)
    : name_(name), config_(config), top_(new Vtb_link_wrap{context, name.c_str()}) {
  top_->card_id_i = static_cast<uint8_t>(config.card);
  top_->link_enable_i = 1;
  top_->ack_latency_i = static_cast<uint16_t>(config.timers.ack_latency);
  top_->replay_timeout_i = static_cast<uint16_t>(config.timers.replay_timeout);
  top_->align_interval_i = static_cast<uint16_t>(config.timers.align_interval);
  top_->align_loss_i = static_cast<uint16_t>(config.timers.align_loss);
  top_->flow_refresh_i = static_cast<uint16_t>(config.timers.flow_refresh);
  top_->handshake_timeout_i = static_cast<uint16_t>(config.timers.handshake_timeout);
  set_damping(config.damp);
  top_->clk_i = 0;
  top_->rst_ni = 0;
  top_->spray_drained_i = 1;
  const char* trace = getenv("LINK_TB_TRACE");
  trace_ = trace && std::string(trace).find(name) != std::string::npos;
}

RtlEnd::~RtlEnd() {
  top_->final();
  delete top_;
}

int RtlEnd::acked_seq() const { return top_->acked_seq_o; }
int RtlEnd::next_transmit_seq() const { return top_->next_transmit_seq_o; }
int RtlEnd::next_rcv_seq() const { return top_->next_rcv_seq_o; }
bool RtlEnd::full() const { return top_->full_o; }
bool RtlEnd::xoff() const { return top_->xoff_o; }

void RtlEnd::drive(bool reset, bool strobe, bool rx_valid, const Word& rx_word, bool pop, bool rescue_ready) {
  top_->rst_ni = reset ? 0 : 1;
  top_->pcs_tx_strobe_i = strobe;
  top_->pcs_rx_valid_i = rx_valid;
  word_to_wide(rx_valid ? rx_word : Word{}, top_->pcs_rx_word_i, 0);
  top_->cell_pop_i = pop;
  top_->rescue_ready_i = rescue_ready;
  top_->lane_valid_i = 0;
  top_->lane_to_us_i = 0;
  if (reset) in_unit_ = false;
}

void RtlEnd::settle() {
  top_->clk_i = 0;
  top_->eval();
}

bool RtlEnd::can_write() const { return top_->link_up_o && !top_->full_o; }

void RtlEnd::write(const WireCell& cell, int lane) {
  top_->lane_valid_i |= static_cast<uint8_t>(1u << lane);
  top_->lane_to_us_i |= static_cast<uint8_t>(1u << lane);
  for (int i = 0; i < 64; ++i) {
    top_->lane_cell_i[64 * lane + i] = static_cast<uint32_t>(cell.bytes[4 * i]) |
                                       (static_cast<uint32_t>(cell.bytes[4 * i + 1]) << 8) |
                                       (static_cast<uint32_t>(cell.bytes[4 * i + 2]) << 16) |
                                       (static_cast<uint32_t>(cell.bytes[4 * i + 3]) << 24);
  }
}

void RtlEnd::sample(uint64_t cycle) {
  cycle_ = cycle;
  int state = top_->link_state_o;
  if (trace_ && state != state_) printf("%llu %s state %s\n", (unsigned long long)cycle, name_.c_str(), state_name(state));
  if (trace_ && top_->xoff_o != last_xoff_) printf("%llu %s xoff %d\n", (unsigned long long)cycle, name_.c_str(), top_->xoff_o);
  last_xoff_ = top_->xoff_o;
  if (trace_ && top_->pcs_rx_valid_i && top_->pcs_rx_word_i[0] != 0) {
    printf("%llu %s receives %s\n", (unsigned long long)cycle, name_.c_str(), hex_word(wide_to_word(top_->pcs_rx_word_i, 0)).c_str());
  }
  if (state == kUp) last_up_cycle = cycle;
  if (state == kUp && state_ != kUp) up_since_ = cycle;
  if (state != state_) state_since_ = cycle;
  check_timers(cycle, state);
  if (state == kDown && state_ != kDown) {
    highest_seq = -1;
    prev_cell_seq_ = -1;
    last_ack_seq_ = -1;
  }
  // The alignment count starts again at the first alignment word after a
  // failure, because FAILED and DOWN send idle words only
  if (state == kDown || state == kFailed) align_seen_ = false;
  state_ = state;

  tx_taken = top_->pcs_tx_strobe_i;
  if (tx_taken) {
    tx_word = wide_to_word(top_->pcs_tx_word_o, 0);
    if (top_->rst_ni) monitor_word(cycle, tx_word);
  }
  cell_taken = top_->cell_valid_o && top_->cell_pop_i;
  if (cell_taken) cell_out = wide_to_cell(top_->cell_data_o);
  rescue_taken = top_->rescue_valid_o && top_->rescue_ready_i;
  if (rescue_taken) {
    rescue_out = wide_to_cell(top_->rescue_cell_o);
    rescue_copy = top_->rescue_copy_o;
    rescue_copy_link = top_->rescue_copy_link_o;
  }

  // A copy names this link. A rescued cell is read in FAILED, and no test
  // holds the reader's output through a whole failure and bring-up, so a
  // cell handed back in UP or RETRAIN is a copy.
  if (rescue_taken && top_->rst_ni && error) {
    if (rescue_copy && rescue_copy_link != kLinkIndex) {
      error(name_ + ": copied cell names link " + std::to_string(rescue_copy_link) + " at cycle " +
            std::to_string(cycle));
    }
    if (!rescue_copy && (state == kUp || state == kRetrain)) {
      error(name_ + ": cell handed back in " + state_name(state) + " without its link at cycle " +
            std::to_string(cycle));
    }
  }

  if (trace_ && (top_->ltx_events_o & ~1u)) printf("%llu %s ltx events %02x\n", (unsigned long long)cycle, name_.c_str(), top_->ltx_events_o);
  for (int bit = 0; bit < kTxEventCount; ++bit) ltx_events_[bit] += (top_->ltx_events_o >> bit) & 1;
  for (int bit = 0; bit < kRxEventCount; ++bit) lrx_events_[bit] += (top_->lrx_events_o >> bit) & 1;
  for (int bit = 0; bit < kMgrEventCount; ++bit) lmgr_events_[bit] += (top_->lmgr_events_o >> bit) & 1;

  // Detail words: ECC in the low 32 bits of the transmitter's, and the
  // failure and rescue ECC words of the link manager's
  uint64_t tx_ecc = (1ull << kTxEccUncorrectable) | (1ull << kTxEccCorrected);
  if (top_->ltx_events_o & tx_ecc) ring_ecc_detail = static_cast<uint32_t>(top_->ltx_detail_o);
  if ((top_->lmgr_events_o >> kMgrRescueEccDrop) & 1) rescue_ecc_detail = top_->lmgr_detail_o[0];
  if ((top_->lmgr_events_o >> kMgrLinkFailed) & 1) failure_detail = top_->lmgr_detail_o[2];
}

void RtlEnd::rising_edge() {
  top_->clk_i = 1;
  top_->eval();
}

std::string RtlEnd::event_summary() const {
  static const char* tx_names[] = {"cell_sent",        "ecc_uncorrectable", "ecc_corrected",
                                   "replay_rollover",  "replay_started",    "nak_received",
                                   "ack_out_of_range", "nak_received_overrun", "word_sent",
                                   "hold_expired"};
  static const char* rx_names[] = {"null_cell",    "malformed",     "overrun",          "duplicate",
                                   "sequence_gap", "framing_error", "crc16_error",      "crc32_error",
                                   "cell_received", "word_received", "nak_sent_overrun", "nak_sent"};
  static const char* mgr_names[] = {"rescue_ecc_drop", "rescued_cell",       "alignment_lost",
                                    "retrain",         "link_failed",        "link_up",
                                    "retrain_rollover", "retrain_error_rate", "retrain_peer",
                                    "damp_suppressed",  "damp_released"};
  std::string text = name_ + ":";
  char item[64];
  for (int bit = 0; bit < kTxEventCount; ++bit) {
    snprintf(item, sizeof(item), " ltx.%s=%llu", tx_names[bit], static_cast<unsigned long long>(ltx_events_[bit]));
    text += item;
  }
  for (int bit = 0; bit < kRxEventCount; ++bit) {
    snprintf(item, sizeof(item), " lrx.%s=%llu", rx_names[bit], static_cast<unsigned long long>(lrx_events_[bit]));
    text += item;
  }
  for (int bit = 0; bit < kMgrEventCount; ++bit) {
    snprintf(item, sizeof(item), " lmgr.%s=%llu", mgr_names[bit],
             static_cast<unsigned long long>(lmgr_events_[bit]));
    text += item;
  }
  return text;
}

void RtlEnd::set_link_enable(bool enable) { top_->link_enable_i = enable; }

void RtlEnd::set_damping(const DampConfig& damp) {
  config_.damp = damp;
  top_->damp_penalty_i = static_cast<uint16_t>(damp.penalty);
  top_->damp_suppress_i = static_cast<uint16_t>(damp.suppress);
  top_->damp_reuse_i = static_cast<uint16_t>(damp.reuse);
  top_->damp_decay_i = static_cast<uint16_t>(damp.decay_cycles);
  top_->damp_ceiling_i = static_cast<uint16_t>(damp.ceiling);
  top_->err_window_i = static_cast<uint32_t>(damp.err_window);
  top_->err_threshold_i = static_cast<uint16_t>(damp.err_threshold);
}

void RtlEnd::ring_flip(int slot, int word, const uint8_t* mask17) {
  svLogicVecVal mask[5];
  std::memset(mask, 0, sizeof(mask));
  for (int i = 0; i < 17; ++i) mask[i / 4].aval |= static_cast<uint32_t>(mask17[i]) << (8 * (i % 4));
  std::string scope_name = std::string(top_->name()) + ".tb_link_wrap";
  svScope scope = svGetScopeFromName(scope_name.c_str());
  if (!scope) {
    if (error) error(name_ + ": no DPI scope " + scope_name);
    return;
  }
  svSetScope(scope);
  tb_ring_flip(slot, word, mask);
  top_->eval();
}

// Ack latency and flow-control refresh, while the link stays UP. The slack
// covers a cell in progress, higher-priority words and the pipeline.
void RtlEnd::check_timers(uint64_t cycle, int state) {
  constexpr uint64_t kSlack = 48;
  int nrs = next_rcv_seq();
  if (state != kUp) {
    ack_owed_since_ = -1;
  } else {
    if (nrs != last_nrs_ && ack_owed_since_ < 0) ack_owed_since_ = static_cast<int64_t>(cycle);
    uint64_t limit = static_cast<uint64_t>(config_.timers.ack_latency) + kSlack;
    if (ack_owed_since_ >= 0 && cycle - static_cast<uint64_t>(ack_owed_since_) > limit) {
      if (error) {
        error(name_ + ": no Ack or Nak for NEXT_RCV_SEQ " + std::to_string(nrs) + " within " + std::to_string(limit) +
              " cycles at cycle " + std::to_string(cycle));
      }
      ack_owed_since_ = -1;
    }
    uint64_t since = last_flow_cycle_ > up_since_ ? last_flow_cycle_ : up_since_;
    uint64_t refresh = static_cast<uint64_t>(config_.timers.flow_refresh) + kSlack;
    if (cycle - since > refresh) {
      if (error) error(name_ + ": no flow-control word for " + std::to_string(cycle - since) + " cycles");
      last_flow_cycle_ = cycle;
    }
  }
  last_nrs_ = nrs;
}

// Wire monitor

void RtlEnd::monitor_word(uint64_t cycle, const Word& word) {
  ++words_sent;
  if (in_unit_) {
    for (int b = 0; b < 16; ++b) unit_.cell.bytes[16 * unit_words_ + b] = word[b];
    ++unit_words_;
    ++words_since_align_;
    if (unit_words_ == unit_.length) {
      in_unit_ = false;
      monitor_unit(unit_);
    }
    return;
  }

  bool is_align = aln::is_align_word(word);
  int due = config_.timers.align_interval;
  if (align_seen_ && state_ != kDown && words_since_align_ >= due && !is_align) {
    if (!align_late_counted_) {
      ++align_late;
      if (trace_) printf("%llu %s alignment due after %d words, sends %02x\n", (unsigned long long)cycle, name_.c_str(), words_since_align_, word[0]);
    }
    align_late_counted_ = true;
    if (words_since_align_ >= due + align_tolerance && !align_error_reported_ && error) {
      error(name_ + ": alignment word due after " + std::to_string(words_since_align_) + " words, sent " +
            hex_word(word) + " at cycle " + std::to_string(cycle));
      align_error_reported_ = true;
    }
  }
  if (state_ == kDown && cycle > state_since_ + kStateSlack && word[0] != aln::kUnitIdle && error) {
    error(name_ + ": " + hex_word(word) + " sent in DOWN at cycle " + std::to_string(cycle));
  }
  if (word[0] == aln::kUnitIdle) {
    if (word != Word{} && error) error(name_ + ": idle word with nonzero bytes " + hex_word(word));
    ++words_since_align_;
    return;
  }
  if (is_align) {
    if (trace_) printf("%llu %s sends align after %d words\n", (unsigned long long)cycle, name_.c_str(), words_since_align_);
    if (state_ == kFailed && error) error(name_ + ": alignment word sent in FAILED at cycle " + std::to_string(cycle));
    ++align_words;
    words_since_align_ = 0;
    align_late_counted_ = false;
    align_error_reported_ = false;
    align_seen_ = true;
    last_unit_align_ = true;
    TxUnit unit;
    unit.cycle = cycle;
    unit.state = state_;
    unit.type = aln::kUnitAlign;
    unit.first = word;
    if (on_unit) on_unit(unit);
    return;
  }
  ++words_since_align_;
  unit_ = TxUnit{};
  unit_.cycle = cycle;
  unit_.state = state_;
  unit_.type = word[0];
  unit_.first = word;
  unit_.length = unit_length(word);
  if (unit_is_cell(word)) {
    unit_.cell = WireCell{};
    unit_.cell.len_words = unit_.length;
    for (int b = 0; b < 16; ++b) unit_.cell.bytes[b] = word[b];
    unit_words_ = 1;
    in_unit_ = true;
    return;
  }
  monitor_unit(unit_);
}

void RtlEnd::monitor_unit(TxUnit& unit) {
  ++units_sent;
  if (trace_) {
    printf("%llu %s sends %02x seq %d len %d %s\n", (unsigned long long)unit.cycle, name_.c_str(), unit.type,
           unit_is_cell(unit.first) ? (int)aln::get_bits(unit.cell.bytes.data(), 16, 12) : -1, unit.length,
           hex_word(unit.first).c_str());
  }
  auto report = [&](const std::string& text) {
    if (error) error(name_ + ": " + text + " at cycle " + std::to_string(unit.cycle));
  };
  bool recently_up = state_ == kUp || unit.cycle <= last_up_cycle + kStateSlack;
  const Word& word = unit.first;

  if (unit_is_cell(word)) {
    ++cells_started;
    uint32_t computed = cell_crc(unit.cell);
    uint32_t stored = stored_crc(unit.cell);
    unit.crc_good = computed == stored;
    unit.stomped = stored == ~computed;
    if (unit.stomped) ++stomped_cells;
    if (!unit.crc_good && !unit.stomped) {
      if (state_ == kFailed || state_ == kDown) {
        ++cells_cut;
        if (trace_) printf("%llu %s cell cut short by the failure\n", (unsigned long long)cycle_, name_.c_str());
        return;
      }
      report("cell with a wrong CRC-32\n  " + aln::hex_cell(unit.cell));
    }
    unit.seq = static_cast<int>(aln::get_bits(unit.cell.bytes.data(), 16, 12));
    if (!recently_up) report(std::string("cell sent in state ") + state_name(state_));
    if (confirm_owed_) report("cell sent before LmConfirm");

    // Under XOFF no cell starts, neither a new one nor a replayed one
    if (peer_xoff_at && peer_xoff_at(unit.cycle)) report("cell " + std::to_string(unit.seq) + " started under XOFF");
    if (highest_seq < 0) {
      if (unit.seq != 0) report("first cell of a fresh link has link_seq " + std::to_string(unit.seq));
      highest_seq = unit.seq;
    } else if (seq_diff(unit.seq, highest_seq) == 1) {
      highest_seq = unit.seq;
    } else if (seq_diff(highest_seq, unit.seq) >= kRingSlots) {
      report("cell link_seq " + std::to_string(unit.seq) + " is neither new nor within the ring (highest " +
             std::to_string(highest_seq) + ")");
    }
    // A step back starts a replay. A step forward past the next cell is only
    // allowed over cells that an Ack freed during a replay.
    unit.replay_start = prev_cell_seq_ >= 0 && seq_diff(prev_cell_seq_, unit.seq) < 2048;
    if (prev_cell_seq_ >= 0 && !unit.replay_start && unit.seq != ((prev_cell_seq_ + 1) & kSeqMask)) {
      int skipped_to = (unit.seq - 1) & kSeqMask;
      if (seq_diff(acked_seq(), skipped_to) >= 2048) {
        report("cell " + std::to_string(unit.seq) + " follows " + std::to_string(prev_cell_seq_) +
               " although ACKD_SEQ is only " + std::to_string(acked_seq()));
      }
    }
    // A replayed cell queued behind an alignment word when the link failed
    // leaves without it
    unit.after_align = last_unit_align_;
    if (unit.replay_start && !last_unit_align_ && unit.state != kFailed) {
      report("replay from link_seq " + std::to_string(unit.seq) + " without an alignment word since the last cell");
    }
    prev_cell_seq_ = unit.seq;
    last_unit_align_ = false;

    if (unit.type == aln::kUnitNull) {
      ++null_cells;
      aln::CellHeader header = aln::decode_header(unit.cell);
      bool clean = header.src_card == config_.card && header.session == 0 && !header.sop && !header.eop &&
                   header.dst_card == 0 && header.dst_port == 0 && header.tclass == 0 && header.ctx_seq == 0 &&
                   header.payload_bytes == 0;
      for (int i = 12; i < 16 * unit.length - 4; ++i) clean = clean && unit.cell.bytes[i] == 0;
      if (!clean) report("null cell with fields other than src_card set\n  " + aln::hex_cell(unit.cell));
    }
    if (on_unit) on_unit(unit);
    return;
  }

  uint8_t type = word[0];
  if (type != aln::kUnitAck && type != aln::kUnitNak && type != aln::kUnitFlow && type != aln::kUnitLinkMgmt) {
    report("word that starts no unit: " + hex_word(word));
    return;
  }
  if (!crc16_ok(word)) report("control word with a wrong CRC-16: " + hex_word(word));
  if (type == aln::kUnitAck || type == aln::kUnitNak) {
    // Bit 20 is the overrun flag of a Nak, and must stay clear in an Ack
    uint8_t overrun_bit = type == aln::kUnitNak ? 0x10 : 0x00;
    bool zero = (word[2] & 0xf0 & ~overrun_bit) == 0;
    for (int i = 3; i < 14; ++i) zero = zero && word[i] == 0;
    if (!zero) report("Ack or Nak with reserved bits set: " + hex_word(word));
    if (type == aln::kUnitNak) {
      bool overrun = (word[2] & 0x10) != 0;
      uint64_t overruns = lrx_events_[kRxOverrun];
      ++naks_sent;
      if (overrun) ++overrun_naks_sent;
      if (overrun && overruns == overruns_at_last_nak_) report("Nak with the overrun flag but no overrun since the last Nak: " + hex_word(word));
      overruns_at_last_nak_ = overruns;
    }
    unit.seq = word[1] | ((word[2] & 0x0f) << 8);
    if (!recently_up) report(std::string("Ack or Nak sent in state ") + state_name(state_));
    int expected = (next_rcv_seq() - 1) & kSeqMask;
    if (seq_diff(expected, unit.seq) > 32) {
      report("Ack or Nak of " + std::to_string(unit.seq) + " while NEXT_RCV_SEQ - 1 is " + std::to_string(expected));
    }
    if (last_ack_seq_ >= 0 && seq_diff(unit.seq, last_ack_seq_) >= 2048) {
      report("Ack or Nak went back from " + std::to_string(last_ack_seq_) + " to " + std::to_string(unit.seq));
    }
    last_ack_seq_ = unit.seq;
    ack_owed_since_ = unit.seq == ((next_rcv_seq() - 1) & kSeqMask) ? -1 : static_cast<int64_t>(unit.cycle);
  } else if (type == aln::kUnitFlow) {
    bool zero = (word[1] & 0xfe) == 0;
    for (int i = 2; i < 14; ++i) zero = zero && word[i] == 0;
    if (!zero) report("flow-control word with reserved bits set: " + hex_word(word));
    if (!recently_up) report(std::string("flow-control word sent in state ") + state_name(state_));
    last_flow_cycle_ = unit.cycle;
  } else {
    int step = word[1] & 3;
    bool fresh = (word[1] & 4) != 0;
    bool zero = (word[1] & 0xf8) == 0 && (word[2] & 0xc0) == 0 && (word[3] & 0xe0) == 0 && (word[5] & 0xf0) == 0;
    for (int i = 8; i < 14; ++i) zero = zero && word[i] == 0;
    if (!zero) report("link-management word with reserved bits set: " + hex_word(word));
    if (step == 3) report("LmStatus sent: " + hex_word(word));
    if ((word[2] & 0x3f) != config_.card) report("link-management word with another card: " + hex_word(word));
    if ((word[3] & 0x1f) != kLinkIndex) report("link-management word with another link: " + hex_word(word));
    if (step == 0 && word[7] != 0) report("LmTrain with a nonzero echo: " + hex_word(word));
    bool settled = unit.cycle > state_since_ + kStateSlack;
    if ((step == 0 || step == 1) && settled) {
      if (state_ == kRetrain && fresh) report("training word with fresh set in RETRAIN: " + hex_word(word));
      if ((state_ == kAlign || state_ == kHandshake) && !fresh) {
        report("training word without fresh in a bring-up: " + hex_word(word));
      }
      if (state_ == kAlign && step != 0) report("LmTrainAck sent in ALIGN: " + hex_word(word));
    }
    if (step == 0 || step == 1) {
      confirm_owed_ = true;
      if (fresh) ++fresh_training_words;
    } else if (step == 2) {
      confirm_owed_ = false;
    }
  }
  if (on_unit) on_unit(unit);
}

}  // namespace linktb
