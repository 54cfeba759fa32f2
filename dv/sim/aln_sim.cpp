// Top-level harness: aln_top with the TM models, the fabric and the peer adapters
#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Valn_top.h"
#include "aln_regs.h"
#include "apb.h"
#include "fabric_if.h"
#include "irq_check.h"
#include "peer.h"
#include "recovery_trace.h"
#include "respray_check.h"
#include "rng.h"
#include "rx_watch.h"
#include "scenario.h"
#include "scoreboard.h"
#include "tm_model.h"
#include "wire.h"

using namespace aln;

namespace {

struct RegInfo {
  const char* name;
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
  const char* access;
  bool writable() const { return std::strcmp(access, "RW") == 0; }
};

const RegInfo kRegs[] = {
#define ALN_REG_INFO(name, offset, mask, reset, access) {#name, offset, mask, reset, #access},
    ALN_REGISTER_LIST(ALN_REG_INFO)
#undef ALN_REG_INFO
};

const RegInfo* find_reg(const std::string& name) {
  for (const auto& reg : kRegs) {
    if (name == reg.name) return &reg;
  }
  return nullptr;
}

// WFQ weight of a source card: byte card % 4 of SOURCE_WEIGHT_(card / 4),
// as last written during configuration, else its reset value
int source_weight(const std::vector<std::pair<std::string, uint32_t>>& writes, int card) {
  std::string name = "SOURCE_WEIGHT_" + std::to_string(card / 4);
  uint32_t value = find_reg(name)->reset;
  for (const auto& write : writes) {
    if (write.first == name) value = write.second;
  }
  return static_cast<int>((value >> (8 * (card % 4))) & 0xff);
}

uint32_t unused_offset() {
  for (uint32_t offset = 0xffc;; offset -= 4) {
    bool mapped = false;
    for (const auto& reg : kRegs) mapped = mapped || reg.offset == offset;
    if (!mapped) return offset;
  }
}

const uint32_t kMalformedOffsets[3] = {ALN_BLOCK_MALFORMED_LENGTH_LO_OFFSET,
                                       ALN_BLOCK_MALFORMED_DESTINATION_LO_OFFSET,
                                       ALN_BLOCK_MALFORMED_TYPE_LO_OFFSET};
const char* const kMalformedNames[3] = {"BLOCK_MALFORMED_LENGTH", "BLOCK_MALFORMED_DESTINATION",
                                        "BLOCK_MALFORMED_TYPE"};

// Least-squares slope of a count sampled inside the measure window, so
// that the packets in flight at the two ends of the window do not count
struct BacklogFit {
  double samples = 0.0;
  double sum_t = 0.0;
  double sum_tt = 0.0;
  double sum_y = 0.0;
  double sum_ty = 0.0;
  void add(double t, double y) {
    samples += 1.0;
    sum_t += t;
    sum_tt += t * t;
    sum_y += y;
    sum_ty += t * y;
  }
  double slope() const {
    double det = samples * sum_tt - sum_t * sum_t;
    return det > 0.0 ? (samples * sum_ty - sum_t * sum_y) / det : 0.0;
  }
};

// A bad code word stored through ECC_INJECT
struct EccInjection {
  bool ring = false;
  int link = 0;
  uint64_t cycle = 0;
  bool two_bits = false;
  bool done = false;
};

// A register write in mid-run, such as clearing a LINK_ENABLE bit
struct TimedWrite {
  std::string name;
  uint32_t value = 0;
  uint64_t cycle = 0;
  bool done = false;
};

// Every destination re-sending its credit counts at once
struct CreditResend {
  uint64_t cycle = 0;
  bool done = false;
};

// A peer VOQ toward us kept backlogged from a given cycle
struct PeerFlow {
  int card = 0;
  int port = 0;
  int tclass = 0;
  uint64_t start = 0;
};

// A closing report from the TM for a VOQ that has no command
struct StrayClose {
  int voq = 0;
  uint64_t cycle = 0;
  bool done = false;
};

struct Options {
  std::string name = "aln_sim";
  uint64_t seed = 1;
  int own_card = kDefaultOwnCard;
  double load = 0.5;
  double peer_load = -1.0;
  double cell_err = 0.0;
  uint64_t cycles = 30000;
  int latency = 100;
  double backpressure = 0.0;
  uint64_t hold = 0;
  uint64_t hold_period = 0;
  int packet_min = kMinPacketBytes;
  int packet_max = kMaxPacketBytes;
  bool loopback_only = false;
  std::vector<int> dst_cards;
  std::vector<int> src_cards;
  std::vector<int> ports;
  std::vector<int> peer_ports;
  std::vector<int> classes;
  std::vector<std::pair<int, uint64_t>> kills;
  uint64_t reset_at = 0;
  uint64_t reset_length = 16;
  std::vector<std::pair<std::string, uint32_t>> regs;
  uint64_t warmup = 5000;
  uint64_t window = 0;
  bool end_after_window = false;
  int share_port = -1;
  double require_share_error = 0.0;
  int class_share_port = -1;
  bool require_class_share = false;
  uint64_t drain = 30000;
  uint64_t settle = 3000;
  uint64_t stall_limit = 20000;
  uint64_t watchdog = 0;
  double require_goodput = 0.0;
  double require_throughput = 0.0;
  bool require_control_kept = false;
  bool require_cells_accounted = false;
  bool require_pool_return = false;
  bool require_held_copies = false;
  std::vector<std::pair<int, uint64_t>> peer_restarts;
  uint64_t require_kill_recovery = 0;
  uint64_t require_port_bytes = 0;
  int require_port = -1;
  uint64_t progress = 0;
  uint64_t peer_refresh = 512;
  bool src_cards_given = false;
  std::vector<EccInjection> injections;
  std::vector<TimedWrite> timed_writes;
  std::vector<StrayClose> stray_closes;
  std::vector<CreditResend> credit_resends;
  std::vector<PeerFlow> peer_flows;
  Scenario scenario;
  IrqCheck irq;
};

[[noreturn]] void usage(const char* problem) {
  std::fprintf(stderr, "aln_sim: %s\n", problem);
  std::fprintf(stderr,
               "usage: aln_sim [--seed N] [--load F] [--peer-load F] [--cell-err P] [--cycles N]\n"
               "  [--kill-link L@CYCLE] [--latency F] [--backpressure P] [--egress-hold H@PERIOD]\n"
               "  [--pkt-min B] [--pkt-max B] [--loopback-only] [--dst-cards LIST]\n"
               "  [--src-cards LIST] [--ports LIST] [--peer-ports LIST] [--classes LIST]\n"
               "  [--reset-at CYCLE] [--reset-length N] [--reg NAME=VALUE] [--warmup N]\n"
               "  [--drain N] [--stall-limit N] [--watchdog N] [--require-goodput F]\n"
               "  [--require-kill-recovery N] [--require-port-gbps PORT@GBPS] [--progress N]\n"
               "  [--trace-voq CARD,PORT,CLASS] [--peer-refresh CYCLES]\n"
               "  [--window N] [--end-after-window] [--share-port P] [--require-share-error F]\n"
               "  [--ecc-inject buffer|ring:LINK@CYCLE:single|double] [--name NAME]\n"
               "  [--require-throughput F] [--require-control-kept] [--require-pool-return]\n"
               "  [--require-cells-accounted] [--peer-restart CARD@CYCLE] [--reg-at NAME=VALUE@CYCLE]\n"
               "  [--tm-stray-close CARD,PORT,CLASS@CYCLE] [--credit-resend CYCLE]\n"
               "  [--class-share-port P] [--require-class-share] [--require-held-copies]\n"
               "  [--peer-flow CARD,PORT,CLASS@CYCLE]\n%s%s",
               Scenario::usage(), IrqCheck::usage());
  std::exit(2);
}

std::vector<int> parse_list(const std::string& text, int limit) {
  std::vector<int> values;
  if (text == "none") return values;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, ',')) {
    size_t dash = part.find('-');
    int low = std::atoi(part.substr(0, dash).c_str());
    int high = dash == std::string::npos ? low : std::atoi(part.substr(dash + 1).c_str());
    if (low < 0 || high >= limit || low > high) usage("list value out of range");
    for (int v = low; v <= high; ++v) values.push_back(v);
  }
  return values;
}

Options parse(int argc, char** argv) {
  Options o;
  std::string require_port_text;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage(("missing value for " + arg).c_str());
      return argv[++i];
    };
    if (arg == "--seed") o.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--name") o.name = value();
    else if (arg == "--own-card") o.own_card = std::atoi(value().c_str());
    else if (arg == "--load") o.load = std::atof(value().c_str());
    else if (arg == "--peer-load") o.peer_load = std::atof(value().c_str());
    else if (arg == "--cell-err") o.cell_err = std::atof(value().c_str());
    else if (arg == "--cycles") o.cycles = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--latency") o.latency = std::atoi(value().c_str());
    else if (arg == "--backpressure") o.backpressure = std::atof(value().c_str());
    else if (arg == "--egress-hold") {
      std::string text = value();
      size_t at = text.find('@');
      if (at == std::string::npos) usage("--egress-hold wants HOLD@PERIOD");
      o.hold = std::strtoull(text.substr(0, at).c_str(), nullptr, 0);
      o.hold_period = std::strtoull(text.substr(at + 1).c_str(), nullptr, 0);
    } else if (arg == "--pkt-min") o.packet_min = std::atoi(value().c_str());
    else if (arg == "--pkt-max") o.packet_max = std::atoi(value().c_str());
    else if (arg == "--loopback-only") o.loopback_only = true;
    else if (arg == "--dst-cards") o.dst_cards = parse_list(value(), kNumCards);
    else if (arg == "--src-cards") {
      o.src_cards = parse_list(value(), kNumCards);
      o.src_cards_given = true;
    }
    else if (arg == "--ports") o.ports = parse_list(value(), kBuildPorts);
    else if (arg == "--peer-ports") o.peer_ports = parse_list(value(), kBuildPorts);
    else if (arg == "--classes") o.classes = parse_list(value(), kNumClasses);
    else if (arg == "--kill-link") {
      std::string text = value();
      size_t at = text.find('@');
      if (at == std::string::npos) usage("--kill-link wants LINK@CYCLE");
      int link = std::atoi(text.substr(0, at).c_str());
      if (link < 0 || link >= kNumLinks) usage("--kill-link link out of range");
      o.kills.push_back({link, std::strtoull(text.substr(at + 1).c_str(), nullptr, 0)});
    } else if (arg == "--reset-at") o.reset_at = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--reset-length") o.reset_length = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--reg") {
      std::string text = value();
      size_t eq = text.find('=');
      if (eq == std::string::npos) usage("--reg wants NAME=VALUE");
      std::string reg = text.substr(0, eq);
      if (!find_reg(reg) || !find_reg(reg)->writable()) usage(("unknown register " + reg).c_str());
      o.regs.push_back({reg, static_cast<uint32_t>(std::strtoul(text.substr(eq + 1).c_str(), nullptr, 0))});
    } else if (arg == "--warmup") o.warmup = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--window") o.window = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--end-after-window") o.end_after_window = true;
    else if (arg == "--share-port") o.share_port = std::atoi(value().c_str());
    else if (arg == "--require-share-error") o.require_share_error = std::atof(value().c_str());
    else if (arg == "--class-share-port") o.class_share_port = std::atoi(value().c_str());
    else if (arg == "--require-class-share") o.require_class_share = true;
    else if (arg == "--drain") o.drain = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--stall-limit") o.stall_limit = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--watchdog") o.watchdog = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--require-goodput") o.require_goodput = std::atof(value().c_str());
    else if (arg == "--require-throughput") o.require_throughput = std::atof(value().c_str());
    else if (arg == "--require-control-kept") o.require_control_kept = true;
    else if (arg == "--require-cells-accounted") o.require_cells_accounted = true;
    else if (arg == "--require-pool-return") o.require_pool_return = true;
    else if (arg == "--require-held-copies") o.require_held_copies = true;
    else if (arg == "--peer-restart") {
      std::string text = value();
      size_t at = text.find('@');
      if (at == std::string::npos) usage("--peer-restart wants CARD@CYCLE");
      int card = std::atoi(text.substr(0, at).c_str());
      if (card < 0 || card >= kNumCards) usage("--peer-restart card out of range");
      o.peer_restarts.push_back({card, std::strtoull(text.substr(at + 1).c_str(), nullptr, 0)});
    }
    else if (arg == "--require-kill-recovery") o.require_kill_recovery = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--require-port-gbps") require_port_text = value();
    else if (arg == "--progress") o.progress = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--peer-refresh") o.peer_refresh = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--ecc-inject") {
      std::string text = value();
      size_t at = text.find('@');
      size_t colon = text.rfind(':');
      if (at == std::string::npos || colon == std::string::npos || colon < at) {
        usage("--ecc-inject wants buffer@CYCLE:single|double or ring:LINK@CYCLE:single|double");
      }
      EccInjection injection;
      std::string where = text.substr(0, at);
      if (where.rfind("ring:", 0) == 0) {
        injection.ring = true;
        injection.link = std::atoi(where.substr(5).c_str());
        if (injection.link < 0 || injection.link >= kNumLinks) usage("--ecc-inject link out of range");
      } else if (where != "buffer") {
        usage("--ecc-inject wants buffer or ring:LINK");
      }
      injection.cycle = std::strtoull(text.substr(at + 1, colon - at - 1).c_str(), nullptr, 0);
      std::string bits = text.substr(colon + 1);
      if (bits != "single" && bits != "double") usage("--ecc-inject wants single or double");
      injection.two_bits = bits == "double";
      o.injections.push_back(injection);
    }
    else if (arg == "--reg-at") {
      std::string text = value();
      size_t eq = text.find('=');
      size_t at = text.find('@');
      if (eq == std::string::npos || at == std::string::npos || at < eq) usage("--reg-at wants NAME=VALUE@CYCLE");
      TimedWrite write;
      write.name = text.substr(0, eq);
      if (!find_reg(write.name) || !find_reg(write.name)->writable()) {
        usage(("unknown register " + write.name).c_str());
      }
      write.value = static_cast<uint32_t>(std::strtoul(text.substr(eq + 1, at - eq - 1).c_str(), nullptr, 0));
      write.cycle = std::strtoull(text.substr(at + 1).c_str(), nullptr, 0);
      o.timed_writes.push_back(write);
    }
    else if (arg == "--tm-stray-close") {
      std::string text = value();
      size_t at = text.find('@');
      if (at == std::string::npos) usage("--tm-stray-close wants CARD,PORT,CLASS@CYCLE");
      std::vector<int> parts = parse_list(text.substr(0, at), kNumCards);
      if (parts.size() != 3 || parts[1] >= kNumPorts || parts[2] >= kNumClasses) {
        usage("--tm-stray-close wants CARD,PORT,CLASS@CYCLE");
      }
      StrayClose stray;
      stray.voq = voq_number(parts[0], parts[1], parts[2]);
      stray.cycle = std::strtoull(text.substr(at + 1).c_str(), nullptr, 0);
      o.stray_closes.push_back(stray);
    }
    else if (arg == "--peer-flow") {
      std::string text = value();
      size_t at = text.find('@');
      if (at == std::string::npos) usage("--peer-flow wants CARD,PORT,CLASS@CYCLE");
      std::vector<int> parts = parse_list(text.substr(0, at), kNumCards);
      if (parts.size() != 3 || parts[1] >= kBuildPorts || parts[2] >= kNumClasses) {
        usage("--peer-flow wants CARD,PORT,CLASS@CYCLE");
      }
      o.peer_flows.push_back({parts[0], parts[1], parts[2], std::strtoull(text.substr(at + 1).c_str(), nullptr, 0)});
    }
    else if (arg == "--credit-resend") o.credit_resends.push_back({std::strtoull(value().c_str(), nullptr, 0), false});
    else if (arg == "--trace-voq") {
      std::vector<int> parts = parse_list(value(), kNumCards);
      if (parts.size() != 3) usage("--trace-voq wants CARD,PORT,CLASS");
      g_trace_voq = voq_number(parts[0], parts[1], parts[2]);
    }
    else {
      int used = o.scenario.parse(argc, argv, i);
      if (used == 0) used = o.irq.parse(argc, argv, i);
      if (used == 0) usage(("unknown option " + arg).c_str());
      i += used - 1;
    }
  }
  if (o.packet_min < kMinPacketBytes || o.packet_max > kMaxPacketBytes || o.packet_min > o.packet_max)
    usage("packet sizes must lie in 64..9216");
  if (o.own_card < 0 || o.own_card >= kNumCards) usage("own card out of range");
  if (o.share_port >= kBuildPorts) usage("share port out of range");
  if (o.require_share_error > 0.0 && o.share_port < 0) usage("--require-share-error needs --share-port");
  if (o.class_share_port >= kBuildPorts) usage("class share port out of range");
  if (o.require_class_share && o.class_share_port < 0) usage("--require-class-share needs --class-share-port");
  if (o.ports.empty()) o.ports = parse_list("0-" + std::to_string(kBuildPorts - 1), kBuildPorts);
  if (o.peer_ports.empty()) o.peer_ports = o.ports;
  if (o.classes.empty()) o.classes = parse_list("0-7", kNumClasses);
  if (o.loopback_only) {
    o.dst_cards = {o.own_card};
    o.src_cards.clear();
    o.peer_load = 0.0;
  } else {
    if (o.dst_cards.empty()) o.dst_cards = parse_list("0-" + std::to_string(kNumCards - 1), kNumCards);
    if (!o.src_cards_given) {
      for (int card = 0; card < kNumCards; ++card) {
        if (card != o.own_card) o.src_cards.push_back(card);
      }
    }
    std::vector<int> sources;
    for (int card : o.src_cards) {
      if (card != o.own_card) sources.push_back(card);
    }
    o.src_cards = sources;
    if (o.peer_load < 0.0) o.peer_load = o.load;
  }

  // Peer flows replace the peers' random traffic toward us
  if (!o.peer_flows.empty()) {
    if (o.loopback_only) usage("--peer-flow and --loopback-only exclude each other");
    if (!o.src_cards_given) o.src_cards.clear();
    for (const auto& flow : o.peer_flows) {
      if (flow.card == o.own_card) usage("--peer-flow needs a card other than our own");
      bool listed = std::find(o.src_cards.begin(), o.src_cards.end(), flow.card) != o.src_cards.end();
      if (!listed && o.src_cards_given) usage("--peer-flow needs a card of --src-cards");
      if (!listed) o.src_cards.push_back(flow.card);
    }
    std::sort(o.src_cards.begin(), o.src_cards.end());
    o.peer_load = 0.0;
  }
  for (const auto& restart : o.peer_restarts) {
    if (std::find(o.src_cards.begin(), o.src_cards.end(), restart.first) == o.src_cards.end()) {
      usage("--peer-restart needs a card that sends toward us");
    }
  }
  if (!require_port_text.empty()) {
    size_t at = require_port_text.find('@');
    if (at == std::string::npos) usage("--require-port-gbps wants PORT@GBPS");
    o.require_port = std::atoi(require_port_text.substr(0, at).c_str());
    double gbps = std::atof(require_port_text.substr(at + 1).c_str());
    o.require_port_bytes = static_cast<uint64_t>(gbps);
  }
  return o;
}

double gbps(uint64_t bytes, uint64_t cycles) {
  if (cycles == 0) return 0.0;
  return static_cast<double>(bytes) * 8.0 * 0.425 / static_cast<double>(cycles);
}

// Wide-port helpers

void words_to_link_bytes(const uint32_t* words, LinkWords bytes) {
  for (int link = 0; link < kNumLinks; ++link) {
    for (int i = 0; i < kWordBytes; ++i) {
      bytes[link][i] = static_cast<uint8_t>(words[4 * link + i / 4] >> (8 * (i % 4)));
    }
  }
}

void link_bytes_to_words(const LinkWords bytes, uint32_t* words) {
  for (int link = 0; link < kNumLinks; ++link) {
    for (int w = 0; w < 4; ++w) {
      words[4 * link + w] = static_cast<uint32_t>(bytes[link][4 * w]) |
                            static_cast<uint32_t>(bytes[link][4 * w + 1]) << 8 |
                            static_cast<uint32_t>(bytes[link][4 * w + 2]) << 16 |
                            static_cast<uint32_t>(bytes[link][4 * w + 3]) << 24;
    }
  }
}

class Harness {
 public:
  explicit Harness(const Options& options)
      : o_(options),
        measure_{0, 0},
        scoreboard_(options.own_card, Window{0, 0}),
        trace_(options.own_card) {}

  int run();

 private:
  void configure(bool first);
  void start_reset(uint64_t cycle);
  void read_counters(bool drained);
  void read_table_counter(int table, int entry, unsigned counter, std::function<void(uint64_t)> done);
  void read_block_counter(uint32_t offset, std::function<void(uint64_t)> done);
  void compare_count(const std::string& what, uint64_t seen, uint64_t expected, bool at_most = false);
  void compare_range(const std::string& what, uint64_t seen, uint64_t low, uint64_t high);
  void read_link_words(int link, int kind, std::function<void(uint64_t seen, uint64_t low, uint64_t high)> done);
  void check_link_words();
  void count_words(uint64_t cycle, uint32_t tx_strobe, uint32_t rx_valid);
  bool words_at(int kind, int link, uint64_t cycle, uint64_t& words) const;
  void poll_links_up(uint64_t cycle);
  void note_count(const std::string& what, uint64_t seen, const std::string& why);
  void account(const std::string& what, uint64_t seen, uint64_t low, uint64_t high);
  void account_cells();
  void check_reset_outputs(uint64_t cycle, uint32_t tx_strobe, const LinkWords tx_bytes);
  void note_fabric_loss(const LostData& lost);
  void inject(EccInjection& injection, uint64_t cycle);
  void set_detail_check();
  void set_cause_check();
  void alignment_cause(int link, uint64_t align_loss, uint64_t& last, uint64_t& limit, std::string& what) const;
  uint32_t reg_value(const char* name, uint32_t reset) const;
  uint64_t hold_limit() const;
  uint64_t held_copy_bound() const;
  uint64_t pool_lost_bytes() const;
  uint64_t pool_release_bound() const;
  void poll_pool();
  uint64_t injections(bool ring, bool two_bits) const;
  bool quiescent(uint64_t cycle) const;

  Options o_;
  Window measure_;
  Scoreboard scoreboard_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Valn_top> top_;
  std::unique_ptr<FabricIf> fabric_;
  std::unique_ptr<IngressTm> tm_;
  std::unique_ptr<EgressSink> sink_;
  std::unique_ptr<PeerSet> peers_;
  std::unique_ptr<TrafficSource> ingress_traffic_;
  std::unique_ptr<TrafficSource> peer_traffic_;
  Rng flow_rng_;
  std::vector<uint64_t> flow_packets_;
  RxWatch rx_watch_;
  RecoveryTrace trace_;
  std::unique_ptr<ResprayCheck> respray_;
  bool tracing_ = false;
  bool poll_states_ = false;
  int next_state_reg_ = 0;
  ApbMaster apb_;
  bool configured_ = false;
  uint64_t configured_at_ = 0;
  bool in_reset_ = false;
  bool initializing_ = true;
  uint64_t init_done_cycle_ = 0;
  uint64_t reset_release_ = 0;
  bool did_reset_ = false;
  uint64_t epoch_commands_ = 0;
  std::vector<std::string> counter_lines_;
  std::string counter_failure_;
  uint64_t counter_checks_ = 0;
  uint64_t malformed_base_[3] = {};
  bool malformed_base_due_ = false;
  uint64_t dropped_base_[2] = {};
  bool dropped_base_asked_ = false;
  uint64_t link_malformed_ = 0;
  uint64_t doomed_until_ = 0;
  uint64_t fabric_failures_[kNumLinks] = {};
  uint64_t fabric_retrains_[kNumLinks] = {};
  std::vector<std::string> disruption_causes_;
  std::vector<int> disruption_links_;
  // CONTEXT_TIMEOUT detail of each lost cell: E before, E after, E after
  // when the timeout found no later packet
  struct TimeoutDetail {
    uint32_t before = 0;
    uint32_t after = 0;
    uint32_t after_alone = 0;
  };
  std::vector<TimeoutDetail> timeout_details_;
  // Cells lost in the fabric, for the pool's expected bytes held
  std::vector<LostData> fabric_losses_;
  BacklogFit ingress_backlog_;
  BacklogFit egress_backlog_;
  // Bytes of each source delivered at the share port inside the window
  std::vector<BacklogFit> share_fits_ = std::vector<BacklogFit>(kNumCards);
  // Bytes of each class delivered at the class share port inside the window
  std::vector<BacklogFit> class_fits_ = std::vector<BacklogFit>(kNumClasses);
  // Words the PCS took from each link (kind 0) and words delivered to it with
  // the valid strobe (kind 1) since power-on, with the counts after each of
  // the last kWordHistory edges for the counter snapshots
  static constexpr uint64_t kWordHistory = 1024;
  // Words taken this many cycles before a counter snapshot or the end of
  // initialization must be counted, because the link's pipeline from the PCS
  // to its event is not given
  static constexpr uint64_t kSnapshotLag = 64;
  std::vector<uint64_t> word_history_ = std::vector<uint64_t>(kWordHistory * 2 * kNumLinks);
  uint64_t words_[2][kNumLinks] = {};
  uint64_t words_at_init_[2][kNumLinks] = {};
  uint64_t words_before_init_[2][kNumLinks] = {};
  uint64_t words_counted_to_ = 0;
  // Links read UP through LINK_STATE after a block reset
  uint32_t links_up_mask_ = 0;
  uint64_t links_up_cycle_ = 0;
  uint64_t next_link_poll_ = 0;
  // POOL_HELD readings after the last loss: the first of the current run of zeros
  uint64_t pool_zero_since_ = 0;
  uint64_t pool_reads_ = 0;
  uint64_t pool_last_held_ = 0;
};

void Harness::configure(bool first) {
  o_.irq.set_time_origin(reset_release_);
  auto expect = [this](const char* what, uint32_t want, uint32_t mask) {
    return [this, what, want, mask](uint32_t data, bool slverr, uint64_t cycle) {
      if (slverr || (data & mask) != (want & mask)) {
        char text[200];
        std::snprintf(text, sizeof text, "cycle %" PRIu64 ": register %s read 0x%08x%s, expected 0x%08x",
                      cycle, what, data, slverr ? " with PSLVERR" : "", want & mask);
        scoreboard_.fail(text);
      }
    };
  };
  // In the first cycle after reset the access waits for init_done on pready.
  apb_.read(ALN_CARD_ID_OFFSET, expect("CARD_ID after reset", ALN_CARD_ID_RESET, ALN_CARD_ID_CARD_ID_MASK));
  apb_.read(ALN_STATUS_OFFSET, expect("STATUS", 1, ALN_STATUS_INIT_DONE_MASK));
  if (first) {
    // Counters, status and link states may have moved by now, so only the
    // identifier and the writable registers are held to their reset values.
    for (const auto& reg : kRegs) {
      if (reg.writable() || reg.offset == ALN_ID_OFFSET) apb_.read(reg.offset, expect(reg.name, reg.reset, reg.mask));
    }

    // Unmapped and reserved addresses answer PSLVERR, a write to a read-only
    // register is ignored, bits above a field read as zero, pstrb is honoured.
    auto expect_error = [this](const char* what) {
      return [this, what](uint32_t, bool slverr, uint64_t cycle) {
        if (!slverr) {
          scoreboard_.fail("cycle " + std::to_string(cycle) + ": no PSLVERR for " + what);
        }
      };
    };
    apb_.read(0x008, expect_error("a read of unmapped 0x008"));
    apb_.read(unused_offset(), expect_error("a read of an unused address"));
    apb_.write(0x0fc, 0x1234, expect_error("a write to unmapped 0x0fc"));
    apb_.write(ALN_ID_OFFSET, 0);
    apb_.read(ALN_ID_OFFSET, expect("ID after a write", ALN_ID_RESET, ALN_ID_VALUE_MASK));
    apb_.write(ALN_CARD_ID_OFFSET, 0xffffffc0u | 0x2a);
    apb_.read(ALN_CARD_ID_OFFSET, expect("CARD_ID bits above the field", 0x2a, 0xffffffffu));
    apb_.write(ALN_CARD_ID_OFFSET, 0x11, nullptr, 0x0);
    apb_.read(ALN_CARD_ID_OFFSET, expect("CARD_ID after a write without strobes", 0x2a, 0xffffffffu));
  }
  apb_.write(ALN_CARD_ID_OFFSET, static_cast<uint32_t>(o_.own_card));
  for (const auto& setting : o_.regs) {
    const RegInfo* reg = find_reg(setting.first);
    apb_.write(reg->offset, setting.second);
  }
  for (const auto& setting : o_.regs) {
    const RegInfo* reg = find_reg(setting.first);
    apb_.read(reg->offset, expect(reg->name, setting.second, reg->mask));
  }
  apb_.read(ALN_CARD_ID_OFFSET, [this](uint32_t data, bool slverr, uint64_t cycle) {
    if (slverr || (data & ALN_CARD_ID_CARD_ID_MASK) != static_cast<uint32_t>(o_.own_card)) {
      char text[160];
      std::snprintf(text, sizeof text, "cycle %" PRIu64 ": CARD_ID reads 0x%x after writing %d", cycle, data,
                    o_.own_card);
      scoreboard_.fail(text);
    }
    // Loopback control cells of the old session are ignored up to here.
    if (did_reset_) peers_->block_reset();
    configured_ = true;
    configured_at_ = cycle;
  });

  // Cells for our card that arrived while CARD_ID still held another value
  // were rightly counted as malformed, so the end of the run compares from
  // bases read once those counts have reached the counters.
  malformed_base_due_ = true;
}

void Harness::start_reset(uint64_t cycle) {
  std::printf("cycle %" PRIu64 ": block reset for %" PRIu64 " cycles\n", cycle, o_.reset_length);
  in_reset_ = true;
  initializing_ = true;
  did_reset_ = true;
  reset_release_ = cycle + o_.reset_length;
  configured_ = false;
  links_up_mask_ = 0;
  links_up_cycle_ = 0;
  tm_->block_reset(cycle);
  respray_->block_reset(cycle);
  sink_->block_reset();
  peers_->block_reset();
  apb_.abandon();
  // Everything our TM handed over before the reset may be gone.
  scoreboard_.allow_loss_ordered_before(cycle + 1, o_.own_card, -1);
  scoreboard_.start_epoch();
  epoch_commands_ = tm_->commands();
}

void Harness::read_table_counter(int table, int entry, unsigned counter, std::function<void(uint64_t)> done) {
  auto low = std::make_shared<uint32_t>(0);
  uint32_t select = static_cast<uint32_t>(table) << ALN_CNT_SELECT_TABLE_LSB |
                    static_cast<uint32_t>(entry) << ALN_CNT_SELECT_ENTRY_LSB |
                    counter << ALN_CNT_SELECT_COUNTER_LSB;
  apb_.write(ALN_CNT_SELECT_OFFSET, select);
  apb_.read(ALN_CNT_VALUE_LO_OFFSET, [low](uint32_t data, bool, uint64_t) { *low = data; });
  apb_.read(ALN_CNT_VALUE_HI_OFFSET, [low, done](uint32_t data, bool, uint64_t) {
    done(static_cast<uint64_t>(data & ALN_CNT_VALUE_HI_VALUE_MASK) << 32 | *low);
  });
}

void Harness::read_block_counter(uint32_t offset, std::function<void(uint64_t)> done) {
  auto low = std::make_shared<uint32_t>(0);
  apb_.read(offset, [low](uint32_t data, bool, uint64_t) { *low = data; });
  apb_.read(offset + 4, [low, done](uint32_t data, bool, uint64_t) {
    done(static_cast<uint64_t>(data) << 32 | *low);
  });
}

void Harness::compare_count(const std::string& what, uint64_t seen, uint64_t expected, bool at_most) {
  ++counter_checks_;
  bool good = at_most ? seen <= expected : seen == expected;
  char line[200];
  std::snprintf(line, sizeof line, "counter %-44s %10" PRIu64 "  expected %s%" PRIu64 "%s", what.c_str(), seen,
                at_most ? "at most " : "", expected, good ? "" : "  MISMATCH");
  counter_lines_.push_back(line);
  if (!good && counter_failure_.empty()) counter_failure_ = line;
}

void Harness::compare_range(const std::string& what, uint64_t seen, uint64_t low, uint64_t high) {
  ++counter_checks_;
  bool good = seen >= low && seen <= high;
  char line[200];
  std::snprintf(line, sizeof line, "counter %-44s %10" PRIu64 "  expected %" PRIu64 " to %" PRIu64 "%s", what.c_str(),
                seen, low, high, good ? "" : "  MISMATCH");
  counter_lines_.push_back(line);
  if (!good && counter_failure_.empty()) counter_failure_ = line;
}

void Harness::note_count(const std::string& what, uint64_t seen, const std::string& why) {
  char line[200];
  std::snprintf(line, sizeof line, "counter %-44s %10" PRIu64 "  (not compared%s%s)", what.c_str(), seen,
                why.empty() ? "" : ", ", why.c_str());
  counter_lines_.push_back(line);
}

// A count that must lie in [low, high]. Only --require-cells-accounted makes
// a miss fail the run.
void Harness::account(const std::string& what, uint64_t seen, uint64_t low, uint64_t high) {
  char line[240];
  bool good = seen >= low && seen <= high;
  std::string expected = low == high ? std::to_string(low) : std::to_string(low) + " to " + std::to_string(high);
  std::snprintf(line, sizeof line, "account %-44s %10" PRIu64 "  expected %s%s", what.c_str(), seen,
                expected.c_str(), good ? "" : (o_.require_cells_accounted ? "  MISMATCH" : "  (not required)"));
  counter_lines_.push_back(line);
  if (!o_.require_cells_accounted) return;
  ++counter_checks_;
  if (!good && counter_failure_.empty()) counter_failure_ = line;
}

// Every VOQ-state and credit cell of a drained run: sent, against dropped on
// purpose in the fabric or handed to a link at each fabric element, then
// passed up by our links, and dropped by the block only for a counted reason.
// The other way, what the fabric ends took from us against what reached the
// peers. A reset restarts the link counters and a failed link can pass a
// cell up twice, so those runs are left out. Runs with malformed cells from
// the scenario are left out too, because no run has tried the link sums on
// them yet.
void Harness::account_cells() {
  std::string left_out;
  if (did_reset_) left_out = "a block reset";
  else if (!o_.peer_restarts.empty()) left_out = "a peer restart";
  else if (!scoreboard_.disruptions().empty()) left_out = "a link disruption";
  else if (o_.scenario.malformed_sent(0) + o_.scenario.malformed_sent(1) + o_.scenario.malformed_sent(2) > 0)
    left_out = "malformed cells";
  if (!left_out.empty()) {
    std::string line = "account: cells not accounted, the run had " + left_out;
    counter_lines_.push_back(line);
    if (o_.require_cells_accounted && counter_failure_.empty()) counter_failure_ = line;
    return;
  }

  // Fabric model, both directions
  PeerCounters peers = peers_->totals();
  for (int unit : {kUnitVoqState, kUnitCredit}) {
    std::string name = unit == kUnitVoqState ? "VOQ-state" : "credit";
    UnitCounts u = fabric_->unit_counts(unit);
    uint64_t peers_sent = unit == kUnitVoqState ? peers.voq_state_cells_out : peers.credit_cells_out;
    uint64_t peers_got = unit == kUnitVoqState ? peers.voq_state_cells : peers.credit_cells;
    char text[240];
    std::snprintf(text, sizeof text,
                  "account: %s cells toward us %" PRIu64 " from the peers and %" PRIu64 " looped, %" PRIu64
                  " dropped and %" PRIu64 " lost in the fabric, %" PRIu64 " started on our links, %" PRIu64
                  " waiting",
                  name.c_str(), peers_sent, u.looped, u.dropped_to_us, u.lost_to_us,
                  u.started_to_us - u.requeued, u.waiting_to_us);
    counter_lines_.push_back(text);
    account(name + " cells from the peers", peers_sent, u.from_peers, u.from_peers);
    account(name + " cells started toward us", u.started_to_us - u.requeued,
            u.from_peers + u.looped - u.dropped_to_us - u.lost_to_us - u.waiting_to_us,
            u.from_peers + u.looped - u.dropped_to_us - u.lost_to_us - u.waiting_to_us);
    std::snprintf(text, sizeof text,
                  "account: %s cells from us %" PRIu64 " taken by the fabric ends, %" PRIu64 " dropped, %" PRIu64
                  " looped, %" PRIu64 " at the peers, %" PRIu64 " waiting",
                  name.c_str(), u.accepted_from_us, u.dropped_from_us, u.looped, peers_got, u.waiting_to_peers);
    counter_lines_.push_back(text);
    uint64_t reached = u.accepted_from_us - u.dropped_from_us - u.looped - u.waiting_to_peers;
    account(name + " cells from us at the peers", peers_got, reached, reached);
  }

  // Our receivers pass up every cell started toward us exactly once, as a
  // good cell or as a malformed one (cells that arrive before CARD_ID is
  // written are malformed). At the time of the read a cell acknowledged to
  // the fabric end has been passed up, and one not yet started cannot be.
  auto links_checked = std::make_shared<int>(0);
  auto low_sum = std::make_shared<uint64_t>(0);
  auto high_sum = std::make_shared<uint64_t>(0);
  auto seen_sum = std::make_shared<uint64_t>(0);
  for (int link = 0; link < kNumLinks; ++link) {
    FabricLinkStatus before = fabric_->link_status(link);
    if (before.failures > 0) continue;
    uint64_t low = before.cells_started - before.cells_unacked;
    ++*links_checked;
    auto malformed = std::make_shared<uint64_t>(0);
    read_table_counter(0, link, ALN_LINK_CNT_MALFORMED, [malformed](uint64_t seen) { *malformed = seen; });
    read_table_counter(
        0, link, ALN_LINK_CNT_CELLS_RECEIVED,
        [this, link, low, malformed, links_checked, low_sum, high_sum, seen_sum](uint64_t good) {
          uint64_t seen = good + *malformed;
          uint64_t high = fabric_->link_status(link).cells_started;
          *low_sum += low;
          *high_sum += high;
          *seen_sum += seen;
          if (seen < low || seen > high) {
            account("link " + std::to_string(link) + " CELLS_RECEIVED + MALFORMED", seen, low, high);
          }
          if (--*links_checked > 0) return;
          account("CELLS_RECEIVED + MALFORMED of the links", *seen_sum, *low_sum, *high_sum);
        });
  }
  if (*links_checked < kNumLinks) {
    counter_lines_.push_back("account: CELLS_RECEIVED left out on " + std::to_string(kNumLinks - *links_checked) +
                             " links whose fabric end failed");
  }

  // Cells the block may refuse in a run without resets: fresh VOQ-state
  // cells that meet a synchronized pair, and credit cells sent before the
  // pair synchronized that overtake the answer
  read_block_counter(ALN_BLOCK_STATE_WRONG_SESSION_LO_OFFSET, [this, peers](uint64_t seen) {
    account("BLOCK_STATE_WRONG_SESSION", seen, 0, peers.voq_state_fresh_out + peers.loopback_fresh_state);
  });
  read_block_counter(ALN_BLOCK_SESSIONS_REFUSED_LO_OFFSET, [this, peers](uint64_t seen) {
    account("BLOCK_SESSIONS_REFUSED", seen, 0, peers.credit_cells_out_unsynced + peers.loopback_credit_unsynced);
  });
  // Every grant of a destination reached our VOQ and was counted
  read_block_counter(ALN_BLOCK_CREDIT_RECEIVED_BYTES_LO_OFFSET, [this](uint64_t seen) {
    CreditTotals totals = peers_->credit_totals();
    if (!totals.one_session || o_.scenario.drops_control()) {
      note_count("BLOCK_CREDIT_RECEIVED_BYTES against grants", seen, "a session change or dropped credit cells");
      return;
    }
    account("BLOCK_CREDIT_RECEIVED_BYTES against grants", seen, totals.issued_bytes, totals.issued_bytes);
  });
}

void Harness::count_words(uint64_t cycle, uint32_t tx_strobe, uint32_t rx_valid) {
  uint64_t* row = &word_history_[(cycle % kWordHistory) * 2 * kNumLinks];
  for (int link = 0; link < kNumLinks; ++link) {
    words_[0][link] += tx_strobe >> link & 1;
    words_[1][link] += rx_valid >> link & 1;
    row[link] = words_[0][link];
    row[kNumLinks + link] = words_[1][link];
  }
  words_counted_to_ = cycle;
}

// Words of a link counted up to and including the edge of a cycle
bool Harness::words_at(int kind, int link, uint64_t cycle, uint64_t& words) const {
  if (cycle > words_counted_to_ || words_counted_to_ - cycle >= kWordHistory) return false;
  words = word_history_[((cycle % kWordHistory) * 2 + static_cast<uint64_t>(kind)) * kNumLinks +
                        static_cast<uint64_t>(link)];
  return true;
}

// The CNT_SELECT write takes the snapshot, which is ready at most 30 cycles
// later, so it holds no word taken after the completion of the LO read. A
// word reaches its counter's RAM row within the input register and one sweep
// of the 24 links, 25 cycles. The link's own pipeline from the PCS to its
// event pulse is not given, so the snapshot must hold every word taken
// kSnapshotLag cycles before the write.
void Harness::read_link_words(int link, int kind, std::function<void(uint64_t seen, uint64_t low, uint64_t high)> done) {
  unsigned counter = kind == 0 ? ALN_LINK_CNT_WORDS_SENT : ALN_LINK_CNT_WORDS_RECEIVED;
  uint32_t select = static_cast<uint32_t>(link) << ALN_CNT_SELECT_ENTRY_LSB | counter << ALN_CNT_SELECT_COUNTER_LSB;
  auto selected_at = std::make_shared<uint64_t>(0);
  auto low_half = std::make_shared<uint32_t>(0);
  auto ready_at = std::make_shared<uint64_t>(0);
  apb_.write(ALN_CNT_SELECT_OFFSET, select, [selected_at](uint32_t, bool, uint64_t at) { *selected_at = at; });
  apb_.read(ALN_CNT_VALUE_LO_OFFSET, [low_half, ready_at](uint32_t data, bool, uint64_t at) {
    *low_half = data;
    *ready_at = at;
  });
  apb_.read(ALN_CNT_VALUE_HI_OFFSET, [this, link, kind, selected_at, low_half, ready_at, done](uint32_t data, bool,
                                                                                               uint64_t) {
    uint64_t seen = static_cast<uint64_t>(data & ALN_CNT_VALUE_HI_VALUE_MASK) << 32 | *low_half;
    uint64_t low = 0;
    uint64_t high = 0;
    if (*selected_at < kSnapshotLag || !words_at(kind, link, *selected_at - kSnapshotLag, low) ||
        !words_at(kind, link, *ready_at, high)) {
      std::string line = "counter link " + std::to_string(link) + (kind == 0 ? " WORDS_SENT" : " WORDS_RECEIVED") +
                         " snapshot outside the harness's word history";
      counter_lines_.push_back(line);
      if (counter_failure_.empty()) counter_failure_ = line;
      return;
    }
    done(seen, low, high);
  });
}

// WORDS_SENT and WORDS_RECEIVED of every link, twice. Each snapshot holds
// the words since initialization ended, because the counters take no event
// before, and may hold those of its last kSnapshotLag cycles, which were
// still in the link's pipeline. Otherwise only the snapshot timing is open.
void Harness::check_link_words() {
  struct Snapshot {
    uint64_t seen = 0;
    uint64_t low = 0;
    uint64_t high = 0;
  };
  auto first = std::make_shared<std::vector<Snapshot>>(2 * kNumLinks);
  for (int pass = 0; pass < 2; ++pass) {
    for (int link = 0; link < kNumLinks; ++link) {
      for (int kind = 0; kind < 2; ++kind) {
        std::string name = "link " + std::to_string(link) + (kind == 0 ? " WORDS_SENT" : " WORDS_RECEIVED");
        size_t slot = static_cast<size_t>(2 * link + kind);
        read_link_words(link, kind, [this, pass, link, kind, name, slot, first](uint64_t seen, uint64_t low,
                                                                                 uint64_t high) {
          uint64_t since_init = words_at_init_[kind][link];
          uint64_t before_init = words_before_init_[kind][link];
          if (pass == 0) {
            (*first)[slot] = Snapshot{seen, low, high};
            compare_range(name + " since initialization", seen, low > since_init ? low - since_init : 0,
                          high - before_init);
            return;
          }
          const Snapshot& before = (*first)[slot];
          uint64_t grown = seen - before.seen;
          compare_range(name + " growth", grown, low > before.high ? low - before.high : 0, high - before.low);
        });
      }
    }
  }
}

// The harness's own counts since the last reset against the block's counters.
// Runs that end without a drain still have packets on their way, so they only
// get the checks that hold at any time.
void Harness::read_counters(bool drained) {
  constexpr int kLinkTable = 0;
  constexpr int kContextTable = 1;

  // Block counters
  struct Expected {
    const char* name;
    uint32_t offset;
    uint64_t value;
    bool needs_drain;
  };
  uint64_t delivered = 0;
  for (int src = 0; src < kNumCards; ++src) {
    for (int tclass = 0; tclass < kNumClasses; ++tclass) {
      ContextCounts counts = scoreboard_.own_context_counts(src, tclass);
      delivered += counts.delivered + counts.error_ended;
    }
  }
  const Expected block[] = {
      {"BLOCK_PACKETS_OUT", ALN_BLOCK_PACKETS_OUT_LO_OFFSET, delivered, true},
      {"BLOCK_PACKETS_SEGMENTED", ALN_BLOCK_PACKETS_SEGMENTED_LO_OFFSET, scoreboard_.own_packets_ordered(), true},
      {"BLOCK_DEQUEUE_COMMANDS", ALN_BLOCK_DEQUEUE_COMMANDS_LO_OFFSET, tm_->commands() - epoch_commands_, true},
      {"BLOCK_BUFFER_ECC_CORRECTED", ALN_BLOCK_BUFFER_ECC_CORRECTED_LO_OFFSET, injections(false, false), true},
      {"BLOCK_BUFFER_ECC_UNCORRECTABLE", ALN_BLOCK_BUFFER_ECC_UNCORRECTABLE_LO_OFFSET, injections(false, true), true},
      {"BLOCK_REASM_ECC_DROPS", ALN_BLOCK_REASM_ECC_DROPS_LO_OFFSET,
       injections(false, true) - scoreboard_.unnamed_error_ends(), true},
      {"BLOCK_RING_ECC_UNCORRECTABLE", ALN_BLOCK_RING_ECC_UNCORRECTABLE_LO_OFFSET, injections(true, true), true},
  };
  for (const auto& counter : block) {
    if (counter.needs_drain && !drained) continue;
    // A session change can end a packet with an error cell, which reassembly
    // treats as an ECC error, and a reset changes every session.
    if (did_reset_ && counter.offset == ALN_BLOCK_REASM_ECC_DROPS_LO_OFFSET) continue;
    std::string name = counter.name;
    uint64_t expected = counter.value;
    read_block_counter(counter.offset, [this, name, expected](uint64_t seen) { compare_count(name, seen, expected); });
  }
  // A one-bit ring error is corrected at every read of its slot, so a cell
  // that is replayed or copied counts more than once.
  if (drained) {
    uint64_t single_ring = injections(true, false);
    read_block_counter(ALN_BLOCK_RING_ECC_CORRECTED_LO_OFFSET, [this, single_ring](uint64_t seen) {
      if (single_ring == 0) {
        compare_count("BLOCK_RING_ECC_CORRECTED", seen, 0);
        return;
      }
      ++counter_checks_;
      char line[200];
      std::snprintf(line, sizeof line, "counter %-44s %10" PRIu64 "  expected at least %" PRIu64 "%s",
                    "BLOCK_RING_ECC_CORRECTED", seen, single_ring, seen >= single_ring ? "" : "  MISMATCH");
      counter_lines_.push_back(line);
      if (seen < single_ring && counter_failure_.empty()) counter_failure_ = line;
    });
  }
  if (!o_.stray_closes.empty() && !did_reset_) {
    read_block_counter(ALN_BLOCK_TM_COUNT_MISMATCHES_LO_OFFSET,
                       [this](uint64_t seen) { compare_count("BLOCK_TM_COUNT_MISMATCHES", seen, tm_->stray_closes()); });
    read_block_counter(ALN_BLOCK_TM_NO_COMMANDS_LO_OFFSET,
                       [this](uint64_t seen) { compare_count("BLOCK_TM_NO_COMMANDS", seen, 0); });
  }
  auto malformed_total = std::make_shared<uint64_t>(0);
  if (malformed_base_due_) {
    std::string line = "malformed counters: bases never read after configuration";
    counter_lines_.push_back(line);
    if (counter_failure_.empty()) counter_failure_ = line;
  }
  for (int kind = 0; kind < 3; ++kind) {
    read_block_counter(kMalformedOffsets[kind], [this, kind, malformed_total](uint64_t seen) {
      uint64_t since = seen - malformed_base_[kind];
      *malformed_total += since;
      compare_count(std::string(kMalformedNames[kind]) + " since configuration", since,
                    o_.scenario.malformed_sent(kind));
    });
  }

  // Credit counters against the credit seen at the ports. Our VOQs' counts
  // are exact while every destination kept one session with us since our
  // reset, because an adoption drops balances without returning them.
  if (drained) {
    read_block_counter(ALN_BLOCK_CREDIT_RECEIVED_BYTES_LO_OFFSET, [this](uint64_t seen) {
      CreditTotals totals = peers_->credit_totals();
      if (totals.one_session) {
        compare_count("BLOCK_CREDIT_RECEIVED_BYTES", seen, totals.received_bytes);
      } else {
        note_count("BLOCK_CREDIT_RECEIVED_BYTES", seen, "a destination changed session");
      }
    });
    read_block_counter(ALN_BLOCK_CREDIT_RETURN_BYTES_LO_OFFSET, [this](uint64_t seen) {
      CreditTotals totals = peers_->credit_totals();
      if (totals.one_session) {
        compare_count("BLOCK_CREDIT_RETURN_BYTES", seen, totals.returned_bytes);
      } else {
        note_count("BLOCK_CREDIT_RETURN_BYTES", seen, "a destination changed session");
      }
    });
    // Every raise of a source's count seen at the ports is a grant of its
    // own, and a grant is at least one quantum. The upper bound needs every
    // credit cell delivered, so no control-cell drops, resets or restarts.
    bool every_credit_cell = !o_.scenario.drops_control() && !did_reset_ && o_.peer_restarts.empty();
    read_block_counter(ALN_BLOCK_CREDIT_ISSUED_LO_OFFSET, [this, every_credit_cell](uint64_t seen) {
      CreditTotals totals = peers_->credit_totals();
      if (seen < totals.grant_updates) {
        compare_count("BLOCK_CREDIT_ISSUED at least", seen, totals.grant_updates);
      } else {
        compare_count("BLOCK_CREDIT_ISSUED", seen, every_credit_cell ? totals.quanta : ~0ull, true);
      }
    });
  }
  if (drained) account_cells();

  // The pool holds nothing at the end of a drained run but the bytes of lost
  // cells the audit has not released yet, and a two-bit error in the reorder
  // buffer can keep up to a cell's bytes until the next session.
  if (drained) {
    apb_.read(ALN_POOL_HELD_OFFSET, [this](uint32_t data, bool, uint64_t) {
      uint64_t held = data & ALN_POOL_HELD_BYTES_MASK;
      if (o_.require_pool_return) {
        compare_count("POOL_HELD", held, 0);
      } else if (o_.scenario.drops_voq_state()) {
        note_count("POOL_HELD", held, "returns in dropped VOQ-state cells wait for the refresh");
      } else {
        uint64_t damaged = 240 * (injections(false, true) + injections(true, true));
        compare_count("POOL_HELD", held, pool_lost_bytes() + damaged, true);
      }
    });
  }
  for (int kind = 0; kind < 2; ++kind) {
    uint32_t offset = kind == 0 ? ALN_BLOCK_CONTROL_DROPPED_LO_OFFSET : ALN_BLOCK_STATE_DROPPED_LO_OFFSET;
    std::string name = kind == 0 ? "BLOCK_CONTROL_DROPPED" : "BLOCK_STATE_DROPPED";
    read_block_counter(offset, [this, name, kind](uint64_t seen) {
      if (o_.require_control_kept && dropped_base_asked_) {
        note_count(name, seen, "");
        compare_count(name + " inside the measure window", seen - dropped_base_[kind], 0);
      } else if (o_.require_control_kept) {
        compare_count(name, seen, 0);
      } else {
        note_count(name, seen, "");
      }
    });
  }

  // Per-link counters. A receiver overruns a peer that honours XOFF only when
  // a flow-control word toward it was lost, so a link on which the fabric saw
  // no such loss must show no overrun and no overrun Nak.
  for (int link = 0; link < kNumLinks; ++link) {
    std::string prefix = "link " + std::to_string(link) + " ";
    // The links together must count what the block counts by reason.
    read_table_counter(kLinkTable, link, ALN_LINK_CNT_MALFORMED, [this, link, malformed_total](uint64_t seen) {
      link_malformed_ += seen;
      if (link + 1 < kNumLinks) return;
      uint64_t base = malformed_base_[0] + malformed_base_[1] + malformed_base_[2];
      compare_count("MALFORMED of every link since configuration", link_malformed_ - base, *malformed_total);
    });
    if (fabric_->overrun_excusable(link)) continue;
    read_table_counter(kLinkTable, link, ALN_LINK_CNT_NAKS_SENT_OVERRUN,
                       [this, prefix](uint64_t seen) { compare_count(prefix + "NAKS_SENT_OVERRUN", seen, 0); });
    read_table_counter(kLinkTable, link, ALN_LINK_CNT_OVERRUNS,
                       [this, prefix](uint64_t seen) { compare_count(prefix + "OVERRUNS", seen, 0); });
  }
  // Link events of the links a scenario watches, printed for the record
  for (int link : o_.scenario.watched_links()) {
    static const std::pair<unsigned, const char*> kEvents[] = {
        {ALN_LINK_CNT_RETRAINS_ERROR_RATE, "RETRAINS_ERROR_RATE"},
        {ALN_LINK_CNT_RETRAINS_ROLLOVER, "RETRAINS_ROLLOVER"},
        {ALN_LINK_CNT_RETRAINS_PEER, "RETRAINS_PEER"},
        {ALN_LINK_CNT_FAILURES, "FAILURES"},
        {ALN_LINK_CNT_ALIGNMENT_LOSSES, "ALIGNMENT_LOSSES"},
        {ALN_LINK_CNT_CRC32_ERRORS, "CRC32_ERRORS"},
        {ALN_LINK_CNT_LINK_UPS, "LINK_UPS"}};
    for (const auto& event : kEvents) {
      std::string name = "link " + std::to_string(link) + " " + event.second;
      read_table_counter(kLinkTable, link, event.first, [this, name](uint64_t seen) {
        char line[120];
        std::snprintf(line, sizeof line, "counter %-44s %10" PRIu64 "  (not compared)", name.c_str(), seen);
        counter_lines_.push_back(line);
      });
    }
  }
  if (!drained) return;

  // Per-context counters of the contexts that carried traffic to us. A full
  // read takes about 30 cycles a counter, so a run with many sources reads our
  // own contexts, those of the lowest four sending peers and every context
  // with a loss.
  // Copies the fabric end made toward us, and our own copies of cells to
  // ourselves, reach our reorder unit twice
  bool no_disruption = scoreboard_.disruptions().empty();
  uint64_t copied = 0;
  for (int link = 0; link < kNumLinks; ++link) copied += fabric_->link_status(link).cells_copied;
  int peers_read = 0;
  for (int src = 0; src < kNumCards; ++src) {
    bool any = false;
    for (int tclass = 0; tclass < kNumClasses; ++tclass) {
      ContextCounts counts = scoreboard_.own_context_counts(src, tclass);
      any = any || counts.delivered + counts.lost_any + counts.fabric_lost > 0;
    }
    if (!any) continue;
    bool sampled = src == o_.own_card || peers_read < 4;
    if (src != o_.own_card && sampled) ++peers_read;
    for (int tclass = 0; tclass < kNumClasses; ++tclass) {
      ContextCounts counts = scoreboard_.own_context_counts(src, tclass);
      uint64_t lost_any = counts.lost_any + counts.fabric_lost;
      if (counts.delivered + lost_any == 0) continue;
      if (!sampled && lost_any == 0) continue;
      int entry = src * kNumClasses + tclass;
      std::string prefix = "context " + std::to_string(src) + "." + std::to_string(tclass) + " ";
      read_table_counter(kContextTable, entry, ALN_CTX_CNT_PACKETS_DELIVERED, [this, prefix, counts](uint64_t seen) {
        compare_count(prefix + "PACKETS_DELIVERED", seen, counts.delivered + counts.error_ended);
      });
      // After a block reset, packets of the old session may be declared lost
      // or dropped for their session, so the count is only bounded. A packet
      // that lost a cell in the fabric is declared lost by the destination
      // whether or not a later packet has passed it yet.
      // A restart of the source flushes its contexts, so a doomed packet of
      // the old session may never time out.
      bool flushed = did_reset_ || peers_->restarted(src);
      uint64_t declared = flushed ? 0 : counts.fabric_lost - counts.fabric_lost_silent;
      read_table_counter(kContextTable, entry, ALN_CTX_CNT_PACKETS_LOST,
                         [this, prefix, counts, declared, flushed](uint64_t seen) {
                           uint64_t most = counts.lost + counts.fabric_lost;
                           if (flushed) {
                             compare_count(prefix + "PACKETS_LOST", seen, counts.lost_any + counts.fabric_lost, true);
                           } else if (seen < counts.lost + declared || counts.fabric_lost_silent == 0) {
                             compare_count(prefix + "PACKETS_LOST", seen, counts.lost + declared);
                           } else {
                             compare_count(prefix + "PACKETS_LOST", seen, most, true);
                           }
                         });
      // A lost EOP cell can leave the discard flag set, and the next packet
      // then waits for a second timeout, so each loss may count two.
      read_table_counter(kContextTable, entry, ALN_CTX_CNT_TIMEOUTS, [this, prefix, counts, declared](uint64_t seen) {
        if (seen < declared) {
          compare_count(prefix + "TIMEOUTS at least", seen, declared);
        } else {
          compare_count(prefix + "TIMEOUTS", seen, counts.lost_any + 2 * counts.fabric_lost, true);
        }
      });
      if (no_disruption) {
        uint64_t allowed = copied + (src == o_.own_card ? peers_->looped_duplicates() : 0);
        read_table_counter(kContextTable, entry, ALN_CTX_CNT_DUPLICATES, [this, prefix, allowed](uint64_t seen) {
          compare_count(prefix + "DUPLICATES", seen, allowed, allowed > 0);
        });
      }
    }
  }
}

void Harness::check_reset_outputs(uint64_t cycle, uint32_t tx_strobe, const LinkWords tx_bytes) {
  const char* which = nullptr;
  if (top_->s_axis_tready_o) which = "s_axis_tready";
  else if (top_->tm_report_ready_o) which = "tm_report_ready";
  else if (top_->pready_o && in_reset_) which = "pready";
  else if (top_->m_axis_tvalid_o) which = "m_axis_tvalid";
  else if (top_->tm_dequeue_valid_o) which = "tm_dequeue_valid";
  if (which) {
    char text[128];
    std::snprintf(text, sizeof text, "cycle %" PRIu64 ": %s high %s", cycle, which,
                  in_reset_ ? "while rst_ni is low" : "before initialization finished");
    scoreboard_.fail(text);
    return;
  }

  // Every link is held in DOWN and sends idle words only
  for (int link = 0; link < kNumLinks; ++link) {
    if (!(tx_strobe >> link & 1)) continue;
    uint8_t unit = tx_bytes[link][0];
    int step = tx_bytes[link][1] & 3;
    bool fresh = (tx_bytes[link][1] >> 2 & 1) != 0;
    if (unit == kUnitIdle) continue;
    char what[48];
    if (unit >> 4 == 1) std::snprintf(what, sizeof what, "a cell (type 0x%02x)", unit);
    else if (unit == kUnitAck) std::snprintf(what, sizeof what, "an Ack");
    else if (unit == kUnitNak) std::snprintf(what, sizeof what, "a Nak");
    else if (unit == kUnitFlow) std::snprintf(what, sizeof what, "a flow-control word");
    else if (unit == kUnitAlign) std::snprintf(what, sizeof what, "an alignment word");
    else if (unit == kUnitLinkMgmt && step == 0)
      std::snprintf(what, sizeof what, "an LmTrain with fresh = %d", fresh ? 1 : 0);
    else if (unit == kUnitLinkMgmt && step == 1) std::snprintf(what, sizeof what, "an LmTrainAck");
    else if (unit == kUnitLinkMgmt && step == 2) std::snprintf(what, sizeof what, "an LmConfirm");
    else std::snprintf(what, sizeof what, "a word of type 0x%02x", unit);
    char text[160];
    std::snprintf(text, sizeof text, "cycle %" PRIu64 ": link %d sent %s %s", cycle, link, what,
                  in_reset_ ? "while rst_ni is low" : "before initialization finished");
    scoreboard_.fail(text);
    return;
  }
}

// After a block reset every link trains again. Each one must read UP in
// LINK_STATE within a handshake of its first alignment word after
// initialization, with a round trip and the polling on top.
void Harness::poll_links_up(uint64_t cycle) {
  constexpr uint32_t kAllLinks = (1u << kNumLinks) - 1;
  if (links_up_mask_ == kAllLinks || initializing_ || in_reset_) return;
  uint64_t bound = reg_value("ALIGN_INTERVAL", ALN_ALIGN_INTERVAL_RESET) +
                   reg_value("HANDSHAKE_TIMEOUT", ALN_HANDSHAKE_TIMEOUT_RESET) +
                   2 * static_cast<uint64_t>(o_.latency) + 100;
  if (cycle > init_done_cycle_ + bound) {
    std::string down;
    for (int link = 0; link < kNumLinks; ++link) {
      if (!(links_up_mask_ >> link & 1)) down += " " + std::to_string(link);
    }
    scoreboard_.fail("cycle " + std::to_string(cycle) + ": links" + down + " not UP in LINK_STATE " +
                     std::to_string(bound) + " cycles after initialization");
    return;
  }
  if (!configured_ || !apb_.idle() || cycle < next_link_poll_) return;
  next_link_poll_ = cycle + 32;
  for (uint32_t reg = 0; reg < (kNumLinks + 7) / 8; ++reg) {
    apb_.read(ALN_LINK_STATE_0_OFFSET + 4 * reg, [this, reg](uint32_t data, bool, uint64_t at) {
      for (uint32_t i = 0; i < 8; ++i) {
        if ((data >> (4 * i) & 0xf) == 3) links_up_mask_ |= 1u << (8 * reg + i);
      }
      links_up_mask_ &= kAllLinks;
      if (links_up_mask_ == kAllLinks && links_up_cycle_ == 0) {
        links_up_cycle_ = at;
        std::printf("cycle %" PRIu64 ": every link reads UP, %" PRIu64 " cycles after initialization\n", at,
                    at - init_done_cycle_);
      }
    });
  }
}

// A packet that lost a cell in the fabric stays outstanding until a later
// packet of its context passes it. If it was the last one, the run waits out
// the reorder timeout so that the counters see the loss.
bool Harness::quiescent(uint64_t cycle) const {
  uint64_t excused =
      scoreboard_.doomed() + scoreboard_.unnamed_allowance_left() + scoreboard_.loss_allowed_outstanding();
  return scoreboard_.outstanding() <= excused && cycle >= doomed_until_ && tm_->idle() && peers_->sources_idle();
}

void Harness::note_fabric_loss(const LostData& lost) {
  std::printf("cycle %" PRIu64 ": the fabric lost cell %d%s%s of packet %" PRIu64 " from card %d class %d\n",
              lost.cycle, lost.ctx_seq, lost.sop ? " (SOP)" : "", lost.eop ? " (EOP)" : "", lost.packet_id,
              lost.src_card, lost.tclass);
  fabric_losses_.push_back(lost);
  if (!scoreboard_.lose_in_fabric(lost.packet_id)) {
    scoreboard_.fail("cycle " + std::to_string(lost.cycle) + ": the fabric lost a cell of packet " +
                     std::to_string(lost.packet_id) + ", which is not on its way");
  }
  uint64_t timeout = ALN_REORDER_TIMEOUT_RESET;
  for (const auto& setting : o_.regs) {
    if (setting.first == "REORDER_TIMEOUT") timeout = setting.second;
  }
  // Timeout, one sweep of 512 contexts, the rest of the packet's cells in flight
  uint64_t until = lost.cycle + timeout + 512 + 2 * static_cast<uint64_t>(o_.latency) + 500;
  doomed_until_ = std::max(doomed_until_, until);
  o_.irq.expect_index(lost.src_card * kNumClasses + lost.tclass);

  // The timeout moves E from the packet's SOP past its EOP, or only up to a
  // lost EOP cell when no later packet is there yet.
  int cells = packet_cells(scoreboard_.record(lost.packet_id).length);
  TimeoutDetail detail;
  detail.before = static_cast<uint32_t>(lost.sop_seq);
  detail.after = static_cast<uint32_t>(lost.sop_seq + cells) & kCtxSeqMask;
  detail.after_alone = lost.eop && !lost.sop ? static_cast<uint32_t>(lost.ctx_seq) : detail.after;
  timeout_details_.push_back(detail);
}

// Field values are arbitrary data and check bits of word 1, which every cell has
void Harness::inject(EccInjection& injection, uint64_t cycle) {
  injection.done = true;
  uint32_t value = 5u << ALN_ECC_INJECT_BIT0_LSB | 77u << ALN_ECC_INJECT_BIT1_LSB | 1u << ALN_ECC_INJECT_WORD_LSB |
                   static_cast<uint32_t>(injection.link) << ALN_ECC_INJECT_LINK_LSB;
  if (injection.two_bits) value |= ALN_ECC_INJECT_DOUBLE_MASK;
  apb_.write(ALN_ECC_INJECT_OFFSET, value);
  apb_.write(ALN_ECC_INJECT_ARM_OFFSET, injection.ring ? ALN_ECC_INJECT_ARM_RING_MASK : ALN_ECC_INJECT_ARM_BUFFER_MASK);
  std::printf("cycle %" PRIu64 ": ECC_INJECT 0x%08x, %s%s\n", cycle, value,
              injection.ring ? ("ring of link " + std::to_string(injection.link)).c_str() : "reorder buffer",
              injection.two_bits ? ", two bits" : ", one bit");
  // The victim is the next data cell written, which only the block knows.
  // Two bits cost exactly its packet, at our egress for the reorder buffer
  // and at the destination's reorder timeout for a ring.
  if (injection.two_bits) scoreboard_.allow_unnamed_losses(injection.ring ? -1 : o_.own_card, 1);
}

uint64_t Harness::injections(bool ring, bool two_bits) const {
  uint64_t count = 0;
  for (const auto& injection : o_.injections) count += injection.done && injection.ring == ring && injection.two_bits == two_bits;
  return count;
}

void Harness::set_detail_check() {
  int bit = o_.irq.class_bit();
  if (bit < 0 || o_.irq.has_detail_check()) return;
  if (bit == ALN_ERR_CONTEXT_TIMEOUT) {
    o_.irq.set_detail_check([this](uint32_t detail, size_t round) -> std::string {
      if (round >= timeout_details_.size()) return "the fabric lost no cell for this capture";
      const TimeoutDetail& want = timeout_details_[round];
      uint32_t before = detail & kCtxSeqMask;
      uint32_t after = (detail >> 16) & kCtxSeqMask;
      if (detail & 0xc000c000u) return "reserved bits set";
      if (before == want.before && (after == want.after || after == want.after_alone)) return "";
      return "expected E before " + std::to_string(want.before) + " and E after " + std::to_string(want.after) +
             (want.after_alone != want.after ? " or " + std::to_string(want.after_alone) : "");
    });
  } else if (bit == ALN_ERR_LINK_RETRAIN) {
    // At most the 64 cells of the ring are outstanding when a retrain starts.
    o_.irq.set_detail_check([](uint32_t detail, size_t) -> std::string {
      uint32_t nts = (detail >> 16) & 0xfff;
      uint32_t acked = detail & 0xfff;
      if (detail & 0xf000f000u) return "reserved bits set";
      if (((nts - 1 - acked) & 0xfff) > 64) return "more than 64 cells between ACKD_SEQ and NTS";
      return "";
    });
  } else if (bit == ALN_ERR_LINK_MALFORMED) {
    o_.irq.set_detail_check([this](uint32_t detail, size_t round) -> std::string {
      const std::vector<CellHeader>& sent = o_.scenario.malformed_headers();
      if (round >= sent.size()) return "no malformed cell was sent for this capture";
      const CellHeader& h = sent[round];
      uint32_t want = static_cast<uint32_t>(h.src_card) << 26 | static_cast<uint32_t>(h.dst_card) << 20 |
                      static_cast<uint32_t>(h.payload_bytes) << 12 | static_cast<uint32_t>(h.unit & 0xf) << 8 |
                      static_cast<uint32_t>(h.len_words);
      if (detail == want) return "";
      char text[64];
      std::snprintf(text, sizeof text, "expected the header detail 0x%08x", want);
      return text;
    });
  } else if (bit == ALN_ERR_TM_ERROR) {
    // Each round is raised by one stray closing report, in order
    o_.irq.set_detail_check([this](uint32_t detail, size_t round) -> std::string {
      if (round >= o_.stray_closes.size()) return "no stray closing report was sent for this capture";
      uint32_t want = static_cast<uint32_t>(o_.stray_closes[round].voq);
      if (detail == want) return "";
      char text[64];
      std::snprintf(text, sizeof text, "expected the VOQ 0x%04x of the stray closing report", want);
      return text;
    });
  } else if (bit == ALN_ERR_CONTROL_DROPPED) {
    o_.irq.set_detail_check([](uint32_t detail, size_t) -> std::string {
      uint32_t unit = detail & 0xff;
      uint32_t link = (detail >> 8) & 0x1f;
      if (detail & 0xffc0e000u) return "reserved bits set";
      if (unit != kUnitCredit && unit != kUnitVoqState && unit != kUnitReach) return "not a control cell type";
      if (link >= kNumLinks) return "link above 23";
      return "";
    });
  } else if (bit == ALN_ERR_BUFFER_ECC_CORRECTED || bit == ALN_ERR_BUFFER_ECC_UNCORRECTABLE ||
             bit == ALN_ERR_RING_ECC_CORRECTED || bit == ALN_ERR_RING_ECC_UNCORRECTABLE) {
    // The syndrome depends on the code, which the specification leaves to the
    // design, so only its presence is checked.
    bool ring = bit == ALN_ERR_RING_ECC_CORRECTED || bit == ALN_ERR_RING_ECC_UNCORRECTABLE;
    o_.irq.set_detail_check([ring](uint32_t detail, size_t) -> std::string {
      uint32_t address = (detail >> 16) & 0xfff;
      uint32_t word = (detail >> 12) & 0xf;
      uint32_t syndrome = detail & 0x1ff;
      if (detail & 0xf0000e00u) return "reserved bits set";
      if (word != 1) return "expected word 1, the injected one";
      if (syndrome == 0) return "no syndrome";
      if (ring && address > 63) return "ring slot above 63";
      return "";
    });
  }
}

uint32_t Harness::reg_value(const char* name, uint32_t reset) const {
  uint32_t value = reset;
  for (const auto& setting : o_.regs) {
    if (setting.first == name) value = setting.second;
  }
  return value;
}

uint64_t Harness::hold_limit() const {
  return (reg_value("REPLAY_TIMEOUT", ALN_REPLAY_TIMEOUT_RESET) + reg_value("ACK_LATENCY", ALN_ACK_LATENCY_RESET)) / 2 +
         64;
}

// A held cell has a copy leaving on another link by the sum of the error
// burst's terms of the recovery budget up to the re-spray: the hold limit's
// start of the copy (HOLD_LIMIT + 16 + 3 after the write), the 32-cycle wait
// before the ring is read, one other link ahead at the reader (68), the
// reader's pipeline (4) and the queueing on the new link (38). Counted from
// the cell's first send, which is no earlier than its write.
uint64_t Harness::held_copy_bound() const { return hold_limit() + 16 + 3 + 32 + 68 + 4 + 38; }

// Bytes the pool still holds for cells lost in the fabric in their source's
// current session, when the audit has not yet released them
uint64_t Harness::pool_lost_bytes() const {
  uint64_t bytes = 0;
  for (const LostData& lost : fabric_losses_) {
    if (lost.session == peers_->source_session(lost.src_card)) bytes += static_cast<uint64_t>(lost.payload_bytes);
  }
  return bytes;
}

// Release bound of the audit after the last data cell a context accepts:
// 2 x REORDER_TIMEOUT + 1,024 + 2P, with P the time a context's report takes to
// reach us. The peers refresh a VOQ every peer_refresh cycles and pack for 64,
// and our own card, a source of its own, refreshes every 64 x VOQ_REFRESH_STEP.
uint64_t Harness::pool_release_bound() const {
  uint64_t timeout = reg_value("REORDER_TIMEOUT", ALN_REORDER_TIMEOUT_RESET);
  uint64_t refresh = std::max<uint64_t>(o_.peer_refresh, 64 * reg_value("VOQ_REFRESH_STEP", ALN_VOQ_REFRESH_STEP_RESET));
  uint64_t pack = std::max<uint64_t>(64, reg_value("VOQ_STATE_PACK", ALN_VOQ_STATE_PACK_RESET));
  uint64_t report = 8 * (refresh + pack) + static_cast<uint64_t>(o_.latency) + 100;
  return 2 * timeout + 1024 + 2 * report;
}

void Harness::poll_pool() {
  apb_.read(ALN_POOL_HELD_OFFSET, [this](uint32_t data, bool, uint64_t at) {
    uint64_t held = data & ALN_POOL_HELD_BYTES_MASK;
    ++pool_reads_;
    pool_last_held_ = held;
    uint64_t last_loss = fabric_losses_.empty() ? 0 : fabric_losses_.back().cycle;
    if (held != 0 || at < last_loss) {
      pool_zero_since_ = 0;
    } else if (pool_zero_since_ == 0) {
      pool_zero_since_ = at;
    }
  });
}

// A link loses alignment on whichever comes first, ALIGN_LOSS cycles after
// the last alignment word or DARK_LIMIT cycles after the last word of any kind
void Harness::alignment_cause(int link, uint64_t align_loss, uint64_t& last, uint64_t& limit,
                              std::string& what) const {
  constexpr uint64_t kDarkLimit = 64;
  uint64_t align_at = rx_watch_.last_align(link);
  uint64_t word_at = rx_watch_.last_word(link);
  if (word_at != 0 && word_at + kDarkLimit < align_at + align_loss) {
    last = word_at;
    limit = kDarkLimit;
    what = "the last word (DARK_LIMIT " + std::to_string(kDarkLimit) + ")";
  } else {
    last = align_at;
    limit = align_loss;
    what = "the last alignment word (ALIGN_LOSS " + std::to_string(align_loss) + ")";
  }
}

// The specification gives no latency from a cause to its status bit, so the
// upper bounds allow the receive pipeline and the event path 16 cycles.
void Harness::set_cause_check() {
  constexpr uint64_t kEventSlack = 16;
  int bit = o_.irq.class_bit();
  if (bit == ALN_ERR_LINK_FAILED) {
    uint64_t align_loss = reg_value("ALIGN_LOSS", ALN_ALIGN_LOSS_RESET);
    o_.irq.set_cause_check([this, align_loss](size_t, int link, uint32_t, uint32_t detail, uint64_t status, std::string& note) {
      if ((detail & 0xf) != 1 || link < 0 || link >= kNumLinks) return std::string();
      uint64_t last = 0;
      uint64_t limit = 0;
      std::string what;
      alignment_cause(link, align_loss, last, limit, what);
      uint64_t latency = status - last;
      note = "alignment lost on link " + std::to_string(link) + ", status bit " + std::to_string(latency) +
             " cycles after " + what + " at cycle " + std::to_string(last);
      if (last == 0 || latency < limit || latency > limit + kEventSlack) {
        return "of LINK_FAILED: " + note + ", expected " + std::to_string(limit) + " to " +
               std::to_string(limit + kEventSlack);
      }
      return std::string();
    });
  } else if (bit == ALN_ERR_LINK_RETRAIN) {
    // Only an error-rate retrain has a cause at the ports. The run must have
    // no other errors on the link, so the count reaches the threshold with
    // the bad cell of that number.
    uint64_t threshold = reg_value("ERR_THRESHOLD", ALN_ERR_THRESHOLD_RESET);
    o_.irq.set_cause_check([this, threshold](size_t, int link, uint32_t kinds, uint32_t, uint64_t status,
                                             std::string& note) {
      if (!(kinds & 2u) || link < 0 || link >= kNumLinks || threshold == 0) return std::string();
      const std::vector<uint64_t>& bad = rx_watch_.bad_cells(link);
      if (bad.size() < threshold) {
        return "of LINK_RETRAIN: an error-rate retrain of link " + std::to_string(link) + " after " +
               std::to_string(bad.size()) + " bad cells, ERR_THRESHOLD " + std::to_string(threshold);
      }
      uint64_t cause = bad[threshold - 1];
      note = "error-rate retrain of link " + std::to_string(link) + ", status bit " + std::to_string(status - cause) +
             " cycles after bad cell " + std::to_string(threshold) + " at cycle " + std::to_string(cause);
      if (status < cause || status - cause > kEventSlack) {
        return "of LINK_RETRAIN: " + note + ", expected 0 to " + std::to_string(kEventSlack);
      }
      return std::string();
    });
  } else if (bit == ALN_ERR_LINK_DAMPED) {
    // The damping runs flap a link dark, so the failure behind each
    // suppression is an alignment loss, and the suppression follows it.
    uint64_t align_loss = reg_value("ALIGN_LOSS", ALN_ALIGN_LOSS_RESET);
    o_.irq.set_cause_check([this, align_loss](size_t, int link, uint32_t, uint32_t, uint64_t status, std::string& note) {
      if (link < 0 || link >= kNumLinks) return std::string("shows no link");
      uint64_t last = 0;
      uint64_t limit = 0;
      std::string what;
      alignment_cause(link, align_loss, last, limit, what);
      uint64_t latency = status - last;
      note = "link " + std::to_string(link) + " suppressed, status bit " + std::to_string(latency) +
             " cycles after " + what + " at cycle " + std::to_string(last);
      if (last == 0 || latency <= limit || latency > limit + kEventSlack) {
        return "of LINK_DAMPED: " + note + ", expected " + std::to_string(limit + 1) + " to " +
               std::to_string(limit + kEventSlack);
      }
      return std::string();
    });
  } else if (bit == ALN_ERR_CONTEXT_TIMEOUT) {
    // A cell still in the receivers or the merge when the timer fires is not
    // yet accepted, so the earliest-firing bound is taken from the cells that
    // reached the ports kEventSlack cycles before the status bit. The latest
    // firing adds one sweep of 512 contexts and the merge's head bound of 243
    // cycles, since the cell may have waited that long to be accepted.
    uint64_t timeout = reg_value("REORDER_TIMEOUT", ALN_REORDER_TIMEOUT_RESET);
    o_.irq.set_cause_check([this, timeout](size_t, int context, uint32_t, uint32_t, uint64_t status, std::string& note) {
      if (context < 0 || context >= kNumCards * kNumClasses) return std::string();
      uint64_t last = rx_watch_.last_cell(context, status);
      uint64_t settled = rx_watch_.last_cell(context, status - kEventSlack);
      uint64_t latest = timeout + 512 + 243 + kEventSlack;
      note = "reorder timeout of context " + std::to_string(context) + ", status bit " +
             std::to_string(status - last) + " cycles after its last cell at the ports, cycle " + std::to_string(last) +
             " (REORDER_TIMEOUT " + std::to_string(timeout) + ")";
      if (last == 0 || status - settled < timeout || status - last > latest) {
        return "of CONTEXT_TIMEOUT: " + note + ", expected " + std::to_string(timeout) + " to " +
               std::to_string(latest);
      }
      return std::string();
    });
  }
}

int Harness::run() {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(o_.seed & 0x7fffffff));
  context_->fatalOnError(false);
  top_ = std::make_unique<Valn_top>(context_.get(), "aln_top");

  FabricConfig fabric_config;
  fabric_config.own_card = o_.own_card;
  fabric_config.seed = o_.seed * 1000003 + 17;
  fabric_config.latency = o_.latency;
  fabric_config.cell_error_rate = o_.cell_err;
  fabric_config.ack_latency = static_cast<int>(reg_value("ACK_LATENCY", ALN_ACK_LATENCY_RESET));
  fabric_config.replay_timeout = static_cast<int>(reg_value("REPLAY_TIMEOUT", ALN_REPLAY_TIMEOUT_RESET));
  fabric_config.align_interval = static_cast<int>(reg_value("ALIGN_INTERVAL", ALN_ALIGN_INTERVAL_RESET));
  fabric_config.align_loss = static_cast<int>(reg_value("ALIGN_LOSS", ALN_ALIGN_LOSS_RESET));
  fabric_config.flow_refresh = static_cast<int>(reg_value("FLOW_REFRESH", ALN_FLOW_REFRESH_RESET));
  fabric_config.handshake_timeout = static_cast<int>(reg_value("HANDSHAKE_TIMEOUT", ALN_HANDSHAKE_TIMEOUT_RESET));
  fabric_config.err_window = static_cast<int>(reg_value("ERR_WINDOW", ALN_ERR_WINDOW_RESET));
  fabric_config.err_threshold = static_cast<int>(reg_value("ERR_THRESHOLD", ALN_ERR_THRESHOLD_RESET));
  fabric_ = make_fabric(fabric_config);
  for (const auto& kill : o_.kills) {
    fabric_->kill_link(kill.first, kill.second);
    scoreboard_.add_disruption(kill.second);
    disruption_causes_.push_back("kill of link " + std::to_string(kill.first));
    disruption_links_.push_back(kill.first);
  }
  o_.scenario.apply(*fabric_);
  ResprayCheck::Params respray;
  respray.reach_age = reg_value("REACH_AGE", ALN_REACH_AGE_RESET);
  if (o_.require_held_copies) {
    respray.held_copy_bound = held_copy_bound();
    respray.hold_limit = hold_limit();
    // After an early end the next copy falls due HOLD_LIMIT + 1 later and
    // shows full 2 cycles after that. Its read-out counts in full (64 cells
    // and 4 cycles, as after a kill), because that copy falls due at the
    // same cycle whenever its cells were written.
    respray.copy_terms = 3 + 32 + 68 + 64 + 4 + 38;
    std::printf("held copies: a copy on another link within %" PRIu64 " cycles of a cell's first send, or %" PRIu64
                " cycles after an early end of its link's copy\n",
                respray.held_copy_bound, respray.hold_limit + respray.copy_terms);
  }
  respray_ = std::make_unique<ResprayCheck>(respray, [this](const std::string& text) { scoreboard_.fail(text); });

  // Runs with a disruption follow the cells and link states for the stage
  // printout. LINK_STATE is read over APB whenever the bus is free, except in
  // runs whose own APB accesses are timed (interrupt rounds, ECC injection).
  tracing_ = !o_.kills.empty() || o_.scenario.disrupts();
  poll_states_ = tracing_ && !o_.irq.enabled() && o_.injections.empty() && o_.timed_writes.empty();
  if (tracing_) fabric_->set_trace(trace_.fabric_hooks());
  set_detail_check();
  set_cause_check();
  size_t scenario_disruptions = 0;

  TmOptions tm_options;
  for (const auto& setting : o_.regs) {
    if (setting.first == "ALLOWANCE_CAP") tm_options.allowance_cap = setting.second;
  }
  tm_ = std::make_unique<IngressTm>(o_.own_card, tm_options, scoreboard_, o_.seed * 31 + 1);
  sink_ = std::make_unique<EgressSink>(o_.own_card, scoreboard_, o_.seed * 31 + 2);
  sink_->set_backpressure(o_.backpressure);
  sink_->set_hold(o_.hold, o_.hold_period);

  PeerParams peer_params;
  peer_params.own_card = o_.own_card;
  peer_params.quiet = o_.loopback_only;
  peer_params.voq_refresh_step = o_.peer_refresh;
  // The credit quantum, the window, the VOQ thresholds, the reorder timeout
  // and the audit interval are the same on every card of the chassis.
  for (const auto& setting : o_.regs) {
    if (setting.first == "CREDIT_QUANTUM") peer_params.quantum_log2 = static_cast<int>(setting.second);
    if (setting.first == "WINDOW_CELLS") peer_params.window_cells = setting.second;
    if (setting.first == "NEED_CAP") peer_params.need_cap = setting.second;
    if (setting.first == "LEVEL_HIGH_ON") peer_params.level_high_on = setting.second;
    if (setting.first == "LEVEL_HIGH_OFF") peer_params.level_high_off = setting.second;
    if (setting.first == "REORDER_TIMEOUT") peer_params.reorder_timeout = setting.second;
    if (setting.first == "AUDIT_INTERVAL") peer_params.audit_interval = setting.second;
  }
  peer_params.source_mask = 0;
  for (int card : o_.src_cards) peer_params.source_mask |= 1ull << card;
  peers_ = std::make_unique<PeerSet>(peer_params, *fabric_, scoreboard_, o_.seed * 31 + 3);

  TrafficConfig ingress;
  ingress.load = o_.load;
  ingress.packet_min = o_.packet_min;
  ingress.packet_max = o_.packet_max;
  ingress.cards = o_.dst_cards;
  ingress.ports = o_.ports;
  ingress.classes = o_.classes;
  ingress_traffic_ = std::make_unique<TrafficSource>(ingress, o_.seed * 31 + 4);
  TrafficConfig egress = ingress;
  egress.load = o_.peer_load;
  egress.cards = o_.src_cards;
  egress.ports = o_.peer_ports;
  peer_traffic_ = std::make_unique<TrafficSource>(egress, o_.seed * 31 + 5);
  flow_rng_.reseed(o_.seed * 31 + 6);
  flow_packets_.assign(o_.peer_flows.size(), 0);
  // A peer flow stays above its need cap by one packet, so that the need it
  // reports never drops below the cap while a packet is being replaced
  const uint64_t flow_floor = peer_params.need_cap + static_cast<uint64_t>(o_.packet_max);

  const uint64_t power_on_reset = 8;
  uint64_t traffic_start = 0;
  uint64_t traffic_end = o_.cycles;
  // A run that checks the pool waits the audit's release bound once quiet
  uint64_t settle = o_.require_pool_return ? std::max(o_.settle, pool_release_bound()) : o_.settle;
  uint64_t watchdog = o_.watchdog ? o_.watchdog : o_.cycles + o_.drain + settle + 20000;
  uint32_t tx_words[kNumLinks * 4];
  uint32_t rx_words[kNumLinks * 4];
  LinkWords rx_bytes;
  LinkWords tx_bytes;
  TmPortsOut tm_out;
  TmPortsIn tm_in;
  ApbPins pins;
  uint32_t egress_data[kBeatWords32];
  uint32_t egress_keep[8];
  bool traffic_on = false;
  bool draining = false;
  uint64_t drain_start = 0;
  uint64_t quiet_since = 0;
  bool quiet = false;
  bool stopping = false;
  bool reading = false;
  uint64_t reading_since = 0;
  std::string failure;
  uint64_t cycle = 0;

  // A falling edge on rst_ni at time zero, so the asynchronous reset acts
  // before the first clock edge and no random initial value reaches a port.
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
  in_reset_ = true;
  reset_release_ = power_on_reset;
  for (; cycle < watchdog; ++cycle) {
    // Resets
    if (o_.reset_at > 0 && cycle == o_.reset_at) start_reset(cycle);
    if (in_reset_ && cycle >= reset_release_) {
      in_reset_ = false;
      configure(!did_reset_);
    }

    // Traffic
    if (configured_ && !traffic_on && !draining && cycle < traffic_end) {
      traffic_on = true;
      traffic_start = cycle;
      uint64_t from = cycle + o_.warmup;
      if (o_.window > 0) {
        traffic_end = from + o_.window;
        if (!o_.watchdog) watchdog = traffic_end + o_.drain + settle + 20000;
      } else if (from >= traffic_end) {
        from = cycle;
      }
      measure_ = Window{from, traffic_end};
      scoreboard_.set_measure(measure_);
      std::printf("cycle %" PRIu64 ": configured, traffic until %" PRIu64 ", measured from %" PRIu64 "\n",
                  cycle, traffic_end, from);
    }
    // Control drops count from the open of the measure window. Every link
    // comes up after initialization, and the peers' first VOQ-state cells
    // arrive together and may overflow the credit intake, which asks for
    // them again.
    if (o_.require_control_kept && traffic_on && !dropped_base_asked_ && cycle >= measure_.from) {
      dropped_base_asked_ = true;
      read_block_counter(ALN_BLOCK_CONTROL_DROPPED_LO_OFFSET, [this](uint64_t value) { dropped_base_[0] = value; });
      read_block_counter(ALN_BLOCK_STATE_DROPPED_LO_OFFSET, [this](uint64_t value) { dropped_base_[1] = value; });
    }
    if (traffic_on && cycle >= traffic_end) {
      traffic_on = false;
      if (o_.end_after_window) {
        stopping = true;
      } else {
        draining = true;
        drain_start = cycle;
      }
    }
    for (const auto& restart : o_.peer_restarts) {
      if (restart.second != cycle) continue;
      std::printf("cycle %" PRIu64 ": peer %d restarts its source side\n", cycle, restart.first);
      peers_->restart_source(restart.first, cycle);
    }
    if (traffic_on) {
      ingress_traffic_->tick([&](int card, int port, int tclass, int length) {
        tm_->add_packet(card, port, tclass, length, cycle);
      });
      peer_traffic_->tick([&](int card, int port, int tclass, int length) {
        peers_->add_packet(card, port, tclass, length, cycle);
      });
      for (size_t i = 0; i < o_.peer_flows.size(); ++i) {
        const PeerFlow& flow = o_.peer_flows[i];
        if (cycle < flow.start) continue;
        while (peers_->queued_bytes(flow.card, flow.port, flow.tclass) < flow_floor) {
          peers_->add_packet(flow.card, flow.port, flow.tclass, flow_rng_.range(o_.packet_min, o_.packet_max), cycle);
          ++flow_packets_[i];
        }
      }
    }

    // Drive before the edge
    top_->clk_i = 0;
    top_->rst_ni = in_reset_ ? 0 : 1;
    peers_->tick(cycle);
    if (configured_) {
      tm_->drive(tm_out, cycle);
    } else {
      tm_out = TmPortsOut();
    }
    top_->tm_report_valid_i = tm_out.report_valid;
    for (int w = 0; w < 3; ++w) top_->tm_report_i[w] = tm_out.report[w];
    top_->tm_dequeue_ready_i = tm_out.dequeue_ready;
    top_->s_axis_tvalid_i = tm_out.tvalid;
    for (int w = 0; w < kBeatWords32; ++w) top_->s_axis_tdata_i[w] = tm_out.tdata[w];
    for (int w = 0; w < 8; ++w) top_->s_axis_tkeep_i[w] = tm_out.tkeep[w];
    top_->s_axis_tlast_i = tm_out.tlast;
    top_->s_axis_tuser_i = static_cast<uint16_t>(tm_out.tuser);
    bool egress_ready = sink_->tready(cycle);
    top_->m_axis_tready_i = egress_ready;
    if (did_reset_ && !tracing_ && o_.timed_writes.empty() && !reading && !stopping) poll_links_up(cycle);
    if (poll_states_ && configured_ && !reading && !stopping && apb_.idle()) {
      int reg = next_state_reg_;
      next_state_reg_ = (next_state_reg_ + 1) % ((kNumLinks + 7) / 8);
      apb_.read(ALN_LINK_STATE_0_OFFSET + 4u * static_cast<uint32_t>(reg),
                [this, reg](uint32_t data, bool, uint64_t at) { trace_.link_states(at, reg, data); });
    }
    apb_.drive(pins, cycle);
    top_->psel_i = pins.psel;
    top_->penable_i = pins.penable;
    top_->pwrite_i = pins.pwrite;
    top_->paddr_i = static_cast<uint16_t>(pins.paddr);
    top_->pwdata_i = pins.pwdata;
    top_->pstrb_i = static_cast<uint8_t>(pins.pstrb);
    top_->pprot_i = static_cast<uint8_t>(pins.pprot);
    uint32_t rx_valid = 0;
    uint32_t tx_strobe = 0;
    std::memset(rx_bytes, 0, sizeof rx_bytes);
    o_.scenario.tick(cycle, *fabric_);
    std::vector<uint64_t> disruptions = o_.scenario.disruption_cycles();
    for (; scenario_disruptions < disruptions.size(); ++scenario_disruptions) {
      scoreboard_.add_disruption(disruptions[scenario_disruptions]);
      disruption_causes_.push_back(o_.scenario.disruption_notes()[scenario_disruptions]);
      disruption_links_.push_back(o_.scenario.disruption_links()[scenario_disruptions]);
    }
    fabric_->drive(cycle, &rx_valid, rx_bytes, &tx_strobe);
    if (tracing_) trace_.sample_rx(cycle, rx_valid, rx_bytes);
    respray_->sample_rx(cycle, rx_valid, rx_bytes);
    // Failures and retrains at the fabric end are printed for the record
    for (int link = 0; link < kNumLinks; ++link) {
      FabricLinkStatus status = fabric_->link_status(link);
      if (configured_) {
        if (status.retrains > fabric_retrains_[link]) {
          std::printf("cycle %" PRIu64 ": link %d retrains at the fabric end\n", cycle, link);
        }
        if (status.failures > fabric_failures_[link]) {
          std::printf("cycle %" PRIu64 ": link %d fails at the fabric end\n", cycle, link);
        }
      }
      fabric_failures_[link] = status.failures;
      fabric_retrains_[link] = status.retrains;
    }
    LostData lost;
    while (fabric_->pop_lost_data(lost)) note_fabric_loss(lost);
    rx_watch_.sample(cycle, rx_valid, rx_bytes);
    link_bytes_to_words(rx_bytes, rx_words);
    top_->pcs_rx_valid_i = rx_valid;
    top_->pcs_tx_strobe_i = tx_strobe;
    for (int w = 0; w < kNumLinks * 4; ++w) top_->pcs_rx_word_i[w] = rx_words[w];
    top_->eval();

    // Sample what the edge takes
    bool pready_now = top_->pready_o;
    if (initializing_ && !in_reset_ && pready_now) {
      initializing_ = false;
      init_done_cycle_ = cycle;
      std::memcpy(words_at_init_, words_, sizeof words_);
      for (int kind = 0; kind < 2; ++kind) {
        for (int link = 0; link < kNumLinks; ++link) {
          if (!words_at(kind, link, cycle - kSnapshotLag, words_before_init_[kind][link])) {
            scoreboard_.fail("initialization ended outside the harness's word history");
          }
        }
      }
      std::printf("cycle %" PRIu64 ": initialization done after %" PRIu64 " cycles\n", cycle,
                  cycle - reset_release_);
      if (cycle - reset_release_ > 10000) {
        scoreboard_.fail("initialization took more than 10,000 cycles");
      }
      // Credit cells sent before a reset have all arrived by now, and the
      // block sends none before it is initialized.
      if (did_reset_) peers_->start_epoch();
    }
    // The stream and report outputs may rise a few cycles after pready
    if (!initializing_ && cycle > init_done_cycle_ + 4 && !top_->tm_report_ready_o) {
      scoreboard_.fail("cycle " + std::to_string(cycle) + ": tm_report_ready low after initialization");
    }
    tm_in.report_ready = top_->tm_report_ready_o;
    tm_in.dequeue_valid = top_->tm_dequeue_valid_o;
    tm_in.dequeue = top_->tm_dequeue_o;
    tm_in.tready = top_->s_axis_tready_o;
    EgressPortsIn egress_in;
    egress_in.tvalid = top_->m_axis_tvalid_o;
    for (int w = 0; w < kBeatWords32; ++w) egress_data[w] = top_->m_axis_tdata_o[w];
    for (int w = 0; w < 8; ++w) egress_keep[w] = top_->m_axis_tkeep_o[w];
    egress_in.tdata = egress_data;
    egress_in.tkeep = egress_keep;
    egress_in.tlast = top_->m_axis_tlast_o;
    egress_in.tuser = top_->m_axis_tuser_o;
    bool pready = top_->pready_o;
    uint32_t prdata = top_->prdata_o;
    bool pslverr = top_->pslverr_o;
    for (int w = 0; w < kNumLinks * 4; ++w) tx_words[w] = top_->pcs_tx_word_o[w];
    words_to_link_bytes(tx_words, tx_bytes);
    if (initializing_) check_reset_outputs(cycle, tx_strobe, tx_bytes);
    if (tracing_) trace_.sample_tx(cycle, tx_strobe, tx_bytes);
    respray_->sample_tx(cycle, tx_strobe, tx_bytes);
    respray_->settle(cycle);

    // Edge
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    count_words(cycle, tx_strobe, rx_valid);

    // Models see the handshakes of the edge
    if (!in_reset_) {
      if (configured_) tm_->edge(tm_in, cycle);
      sink_->edge(egress_in, egress_ready, cycle);
      if (tracing_) trace_.sample_egress(cycle, egress_in.tvalid && egress_ready);
      // A counter window read may wait for its snapshot, up to 28 cycles.
      bool window_read = pins.paddr == ALN_CNT_VALUE_LO_OFFSET || pins.paddr == ALN_CNT_VALUE_HI_OFFSET;
      uint64_t allowed_wait = window_read ? 28 : 0;
      if (pins.penable && pready && !initializing_ && apb_.setup_cycle() > init_done_cycle_ &&
          apb_.wait_cycles() > allowed_wait) {
        scoreboard_.fail("cycle " + std::to_string(cycle) + ": APB access with " + std::to_string(apb_.wait_cycles()) +
                         " wait states after initialization");
      }
      apb_.edge(pready, prdata, pslverr, cycle);
      if (configured_) o_.irq.tick(cycle, top_->irq_o, apb_);
      for (auto& injection : o_.injections) {
        if (configured_ && !injection.done && cycle >= injection.cycle) inject(injection, cycle);
      }
      for (auto& write : o_.timed_writes) {
        if (configured_ && !write.done && cycle >= write.cycle) {
          write.done = true;
          apb_.write(find_reg(write.name)->offset, write.value);
          std::printf("cycle %" PRIu64 ": %s written with 0x%08x\n", cycle, write.name.c_str(), write.value);
        }
      }
      if (malformed_base_due_ && configured_ && cycle >= configured_at_ + kSnapshotLag) {
        malformed_base_due_ = false;
        for (int kind = 0; kind < 3; ++kind) {
          read_block_counter(kMalformedOffsets[kind], [this, kind](uint64_t value) { malformed_base_[kind] = value; });
        }
      }
      for (auto& resend : o_.credit_resends) {
        if (configured_ && !resend.done && cycle >= resend.cycle) {
          resend.done = true;
          uint64_t cells = peers_->resend_credit(cycle);
          std::printf("cycle %" PRIu64 ": every destination re-sends its counts, %" PRIu64 " credit cells\n", cycle,
                      cells);
        }
      }
      for (auto& stray : o_.stray_closes) {
        if (configured_ && !stray.done && cycle >= stray.cycle) {
          stray.done = true;
          tm_->stray_close(stray.voq, cycle);
        }
      }
    }
    fabric_->sample(cycle, tx_bytes);
    if (o_.require_pool_return && configured_ && !reading && !fabric_losses_.empty() && cycle % 512 == 0 &&
        apb_.idle()) {
      poll_pool();
    }
    if (measure_.contains(cycle) && cycle % 16 == 0) {
      double t = static_cast<double>(cycle - measure_.from);
      ingress_backlog_.add(t, static_cast<double>(scoreboard_.ingress_backlog()));
      egress_backlog_.add(t, static_cast<double>(scoreboard_.egress_backlog()));
      if (o_.share_port >= 0) {
        for (int card : o_.src_cards) {
          share_fits_[static_cast<size_t>(card)].add(
              t, static_cast<double>(scoreboard_.source_port_bytes(card, o_.share_port)));
        }
      }
      if (o_.class_share_port >= 0) {
        for (int tclass = 0; tclass < kNumClasses; ++tclass) {
          class_fits_[static_cast<size_t>(tclass)].add(
              t, static_cast<double>(scoreboard_.class_port_bytes(o_.class_share_port, tclass)));
        }
      }
    }

    if (o_.progress > 0 && cycle % o_.progress == 0) {
      std::printf("cycle %" PRIu64 ": %" PRIu64 " delivered, %" PRIu64 " outstanding, TM holds %" PRIu64
                  " packets (%" PRIu64 " bytes), peers hold %" PRIu64 " packets, %" PRIu64 " commands\n",
                  cycle, scoreboard_.delivered_total(), scoreboard_.outstanding(), tm_->queued_packets(),
                  tm_->queued_bytes(), peers_->queued_packets(), tm_->commands());
      // Credit we granted that is neither returned nor delivered bounds our pool from above.
      PeerCounters totals = peers_->totals();
      uint64_t settled = totals.returned_bytes_out + scoreboard_.egress_bytes_total();
      std::printf("cycle %" PRIu64 ": peers received %" PRIu64 " bytes of credit from us, returned %" PRIu64
                  ", our pool holds at most %" PRIu64 " bytes\n",
                  cycle, totals.credit_bytes_in, totals.returned_bytes_out,
                  totals.credit_bytes_in > settled ? totals.credit_bytes_in - settled : 0);
    }

    // Stop conditions
    if (context_->gotError() || context_->gotFinish()) {
      failure = "simulation stopped by an assertion or $stop at cycle " + std::to_string(cycle);
      break;
    }
    if (fabric_->errors() > 0) {
      failure = "fabric model reports link protocol errors (see stats)";
      break;
    }
    if (scoreboard_.error_count() > 0 && !failure.size()) {
      failure = scoreboard_.first_error();
      break;
    }
    if (!configured_ && !in_reset_ && apb_.wait_cycles() > 40000) {
      failure = "pready never rose after reset (init sweeps or register file)";
      break;
    }
    if (traffic_on || draining) {
      uint64_t last = std::max(scoreboard_.last_progress(), configured_at_);
      // Packets that lost a cell in the fabric are never delivered
      uint64_t excused =
          scoreboard_.doomed() + scoreboard_.unnamed_allowance_left() + scoreboard_.loss_allowed_outstanding();
      if (scoreboard_.outstanding() > excused && cycle > last + o_.stall_limit && !in_reset_) {
        failure = "no packet delivered for " + std::to_string(o_.stall_limit) + " cycles (last at cycle " +
                  std::to_string(last) + ") with " + std::to_string(scoreboard_.outstanding()) + " outstanding";
        break;
      }
    }
    // The counters are read once the run is over, so they see every event.
    auto finished = [&](bool drained) {
      if (!reading) {
        reading = true;
        reading_since = cycle;
        read_counters(drained);
        check_link_words();
      }
      return apb_.idle();
    };
    if (reading && cycle > reading_since + 100000) {
      failure = "counter readout did not finish";
      break;
    }
    if (stopping && finished(false)) break;
    if (draining) {
      if (quiescent(cycle)) {
        if (!quiet) {
          quiet = true;
          quiet_since = cycle;
        }
        if (cycle >= quiet_since + settle && finished(true)) break;
      } else {
        quiet = false;
      }
      if (!reading && cycle > drain_start + o_.drain) {
        failure = "traffic did not drain within " + std::to_string(o_.drain) + " cycles";
        break;
      }
    }
  }
  if (failure.empty() && cycle >= watchdog) failure = "cycle watchdog at " + std::to_string(watchdog);
  respray_->settle(cycle, true);
  if (failure.empty() && scoreboard_.error_count() > 0) failure = scoreboard_.first_error();
  if (failure.empty() && !configured_at_) failure = "block never configured";

  std::printf("%s", scoreboard_.waiting_contexts(16).c_str());

  // End-of-run checks
  bool drained = !o_.end_after_window;
  uint64_t never_sent = drained ? scoreboard_.finish() : 0;
  std::string credit_summary = "credit invariant not checked";
  if (failure.empty() && never_sent > 0) {
    failure = std::to_string(never_sent) + " packets never left their source";
  }
  std::string flow_summary = "credit invariant of the flows toward us not checked";
  if (failure.empty() && drained) {
    if (!peers_->check_credit_invariant(*tm_, credit_summary)) failure = "credit invariant: " + scoreboard_.first_error();
  }
  if (failure.empty() && drained) {
    if (!peers_->check_source_flows(flow_summary)) failure = "credit invariant: " + scoreboard_.first_error();
  }
  std::string report_summary = "context reports not checked";
  if (failure.empty() && drained) {
    if (!peers_->check_context_reports(report_summary)) failure = scoreboard_.first_error();
  }

  // Pool bytes still held at the end: the payload of cells lost in the
  // fabric in their source's current session. Nothing else is in flight or
  // buffered once the run has drained.
  char pool_summary[400];
  uint64_t last_loss = fabric_losses_.empty() ? 0 : fabric_losses_.back().cycle;
  if (o_.require_pool_return && pool_zero_since_ > 0) {
    std::snprintf(pool_summary, sizeof pool_summary,
                  "pool: %zu cells lost in the fabric (%" PRIu64 " bytes in their source's current session), "
                  "POOL_HELD 0 from cycle %" PRIu64 ", %" PRIu64 " cycles after the last loss (bound %" PRIu64
                  " after the last cell a context accepts)",
                  fabric_losses_.size(), pool_lost_bytes(), pool_zero_since_, pool_zero_since_ - last_loss,
                  pool_release_bound());
  } else if (pool_reads_ > 0) {
    std::snprintf(pool_summary, sizeof pool_summary,
                  "pool: %zu cells lost in the fabric (%" PRIu64 " bytes in their source's current session), "
                  "POOL_HELD %" PRIu64 " at the last of %" PRIu64 " readings after the first loss",
                  fabric_losses_.size(), pool_lost_bytes(), pool_last_held_, pool_reads_);
  } else {
    std::snprintf(pool_summary, sizeof pool_summary,
                  "pool: %zu cells lost in the fabric (%" PRIu64 " bytes in their source's current session), "
                  "POOL_HELD not read while the run went on",
                  fabric_losses_.size(), pool_lost_bytes());
  }
  if (failure.empty() && o_.require_pool_return && fabric_losses_.empty()) {
    failure = "the pool check asked for needs a loss in the fabric, and none happened";
  }
  uint64_t fabric_lost = 0;
  for (int card = 0; card < kNumCards; ++card) fabric_lost += fabric_->lost_cells(card);
  if (failure.empty() && scoreboard_.lost_not_allowed() > fabric_lost) {
    failure = std::to_string(scoreboard_.lost_not_allowed()) + " packets lost where the specification allows none";
  }
  if (failure.empty() && scoreboard_.failed()) failure = scoreboard_.first_error();
  uint64_t damaging = injections(false, true) + injections(true, true);
  if (failure.empty() && drained && scoreboard_.unnamed_losses() != damaging) {
    failure = "two-bit ECC injections cost " + std::to_string(scoreboard_.unnamed_losses()) + " packets, expected " +
              std::to_string(damaging);
  }
  if (failure.empty() && !did_reset_ && peers_->max_adoptions() > 1) {
    failure = "a peer had to adopt a second session although nothing was reset";
  }
  uint64_t clean_naks = 0;
  std::string clean_nak_links;
  for (int link = 0; link < kNumLinks; ++link) {
    uint64_t naks = fabric_->clean_link_naks(link);
    if (naks == 0) continue;
    clean_naks += naks;
    clean_nak_links += " " + std::to_string(link) + ":" + std::to_string(naks);
  }
  if (failure.empty() && clean_naks > 0) {
    failure = "our receivers sent " + std::to_string(clean_naks) + " Naks on clean links (link:Naks" +
              clean_nak_links + ")";
  }
  uint64_t xoff_overruns = 0;
  std::string xoff_overrun_links;
  for (int link = 0; link < kNumLinks; ++link) {
    uint64_t naks = fabric_->xoff_overrun_naks(link);
    if (naks == 0) continue;
    xoff_overruns += naks;
    xoff_overrun_links += " " + std::to_string(link) + ":" + std::to_string(naks);
  }
  if (failure.empty() && xoff_overruns > 0) {
    failure = "our receivers sent " + std::to_string(xoff_overruns) +
              " overrun Naks to a fabric end that honoured XOFF (link:Naks" + xoff_overrun_links + ")";
  }
  if (failure.empty() && !counter_failure_.empty()) failure = counter_failure_;
  std::string scenario_failure = o_.scenario.check(*fabric_);
  if (failure.empty() && !scenario_failure.empty()) failure = scenario_failure;
  std::string irq_failure = o_.irq.check();
  if (failure.empty() && !irq_failure.empty()) failure = irq_failure;

  // Report
  std::printf("%s", scoreboard_.context_table().c_str());
  std::printf("packets: %" PRIu64 " created, %" PRIu64 " delivered, %" PRIu64 " lost (%" PRIu64
              " not allowed, %" PRIu64 " of them still on their way when the run ended), %" PRIu64
              " duplicated\n",
              scoreboard_.packets(), scoreboard_.delivered_total(), scoreboard_.lost_total(),
              scoreboard_.lost_not_allowed(), scoreboard_.undelivered_at_end(), scoreboard_.duplicated());
  if (!drained) {
    std::printf("packets: %" PRIu64 " outstanding when the run ended after the window, not drained\n",
                scoreboard_.outstanding());
  }

  uint64_t window = measure_.to > measure_.from ? measure_.to - measure_.from : 0;
  auto ratio = [](uint64_t part, uint64_t whole) {
    return whole ? static_cast<double>(part) / static_cast<double>(whole) : 0.0;
  };
  double ingress_goodput = ratio(scoreboard_.ingress_delivered_bytes(), scoreboard_.ingress_offered_bytes());
  double egress_goodput = ratio(scoreboard_.egress_delivered_bytes(), scoreboard_.egress_offered_bytes());
  std::printf("measure window: cycles %" PRIu64 "..%" PRIu64 " (%" PRIu64 " cycles) after a warm-up of %" PRIu64
              " cycles, traffic from cycle %" PRIu64 "\n",
              measure_.from, measure_.to, window, measure_.from - traffic_start, traffic_start);
  if (drained) {
    auto print_goodput = [&](const char* direction, uint64_t delivered, uint64_t offered) {
      if (offered == 0) {
        std::printf("target %s goodput: nothing offered in the window\n", direction);
        return;
      }
      std::printf("target %s goodput: %" PRIu64 " of %" PRIu64 " bytes offered in the window delivered, "
                  "offered %.1f Gb/s, %.3f%%\n",
                  direction, delivered, offered, gbps(offered, window), 100.0 * ratio(delivered, offered));
    };
    print_goodput("ingress", scoreboard_.ingress_delivered_bytes(), scoreboard_.ingress_offered_bytes());
    print_goodput("egress", scoreboard_.egress_delivered_bytes(), scoreboard_.egress_offered_bytes());
  } else {
    std::printf("goodput not measured, the run was not drained\n");
  }
  // Carried rate: the offer less the growth of the backlog over the window
  auto throughput = [&](const BacklogFit& fit, uint64_t offered) {
    if (offered == 0 || window == 0) return 0.0;
    return 1.0 - fit.slope() * static_cast<double>(window) / static_cast<double>(offered);
  };
  double ingress_throughput = throughput(ingress_backlog_, scoreboard_.ingress_offered_bytes());
  double egress_throughput = throughput(egress_backlog_, scoreboard_.egress_offered_bytes());
  auto print_throughput = [&](const char* direction, const BacklogFit& fit, double carried, uint64_t delivered,
                              uint64_t offered) {
    if (offered == 0) return;
    std::printf("%s throughput: %.1f of %.1f Gb/s offered in the window, backlog growing %.2f bytes a cycle, "
                "%.3f%% (%" PRIu64 " bytes delivered inside the window)\n",
                direction, carried * gbps(offered, window), gbps(offered, window), fit.slope(), 100.0 * carried,
                delivered);
  };
  print_throughput("ingress", ingress_backlog_, ingress_throughput, scoreboard_.ingress_window_bytes(),
                   scoreboard_.ingress_offered_bytes());
  print_throughput("egress", egress_backlog_, egress_throughput, scoreboard_.egress_window_bytes(),
                   scoreboard_.egress_offered_bytes());
  for (int port = 0; port < kNumPorts; ++port) {
    if (scoreboard_.port_delivered_bytes(port) == 0) continue;
    std::printf("egress port %2d: %.1f Gb/s delivered in the window\n", port,
                gbps(scoreboard_.port_delivered_bytes(port), window));
  }
  // A source is served in whole grants, 2,048 bytes at the share runs' NEED_CAP
  // and 7% of a weight-1 source's bytes in the window. Counting the bytes
  // inside the window therefore moves a share by up to one grant with the
  // place of the window's edges, so the share is taken from each source's
  // delivery rate over the window (least-squares slope of its bytes).
  double worst_share_error = 0.0;
  double worst_count_error = 0.0;
  if (o_.share_port >= 0) {
    int port = o_.share_port;
    uint64_t total = scoreboard_.port_delivered_bytes(port);
    int weight_sum = 0;
    double rate_sum = 0.0;
    for (int card : o_.src_cards) {
      weight_sum += source_weight(o_.regs, card);
      rate_sum += share_fits_[static_cast<size_t>(card)].slope();
    }
    std::printf("source shares at egress port %d over the window, %.1f Gb/s in all\n", port, gbps(total, window));
    std::printf("source  weight       bytes    Gb/s  weighted   count   error    rate   error\n");
    for (int card : o_.src_cards) {
      int weight = source_weight(o_.regs, card);
      uint64_t bytes = scoreboard_.source_port_bytes(card, port);
      double weighted = weight_sum ? static_cast<double>(weight) / weight_sum : 0.0;
      double count_share = ratio(bytes, total);
      double rate_share = rate_sum > 0.0 ? share_fits_[static_cast<size_t>(card)].slope() / rate_sum : 0.0;
      // The error is relative to the weighted share, so 3% of a 2.5% share is 0.075 points.
      double count_error = weighted > 0.0 ? (count_share - weighted) / weighted : 0.0;
      double rate_error = weighted > 0.0 ? (rate_share - weighted) / weighted : 0.0;
      worst_count_error = std::max(worst_count_error, std::fabs(count_error));
      worst_share_error = std::max(worst_share_error, std::fabs(rate_error));
      std::printf("%6d  %6d  %10" PRIu64 "  %6.2f    %5.2f%%  %5.2f%% %+6.2f%%  %5.2f%% %+6.2f%%\n", card, weight,
                  bytes, gbps(bytes, window), 100.0 * weighted, 100.0 * count_share, 100.0 * count_error,
                  100.0 * rate_share, 100.0 * rate_error);
    }
    std::printf("source shares by bytes inside the window: worst error %.2f%% of the weighted share\n",
                100.0 * worst_count_error);
    std::printf("target source shares: worst error %.2f%% of the weighted share (target 3%%)\n",
                100.0 * worst_share_error);
  }
  // Class shares of one port. Two non-strict classes that stay backlogged
  // are charged bytes that, over their weights, differ by at most
  // 2L/w_i + 2L/w_j, with L the largest grant. The bytes of each class are
  // its delivery rate times the window, as for the source shares.
  std::string class_share_failure;
  if (o_.class_share_port >= 0) {
    int port = o_.class_share_port;
    std::string prefix = "CLASS_WEIGHT_" + std::to_string(port);
    uint64_t weights_lo = reg_value((prefix + "_LO").c_str(), find_reg(prefix + "_LO")->reset);
    uint64_t weights_hi = reg_value((prefix + "_HI").c_str(), find_reg(prefix + "_HI")->reset);
    std::string strict_name = "CLASS_STRICT_" + std::to_string(port);
    uint32_t strict = reg_value(strict_name.c_str(), find_reg(strict_name)->reset);
    uint64_t quantum = 1ull << reg_value("CREDIT_QUANTUM", ALN_CREDIT_QUANTUM_RESET);
    uint64_t largest = (reg_value("NEED_CAP", ALN_NEED_CAP_RESET) + quantum - 1) / quantum * quantum;
    std::vector<int> classes;
    std::vector<double> weights(kNumClasses, 1.0);
    std::vector<double> per_weight(kNumClasses, 0.0);
    double rate_sum = 0.0;
    double weight_sum = 0.0;
    for (int tclass : o_.classes) {
      uint64_t weight = (tclass < 4 ? weights_lo >> (8 * tclass) : weights_hi >> (8 * (tclass - 4))) & 0xff;
      weights[static_cast<size_t>(tclass)] = weight == 0 ? 1.0 : static_cast<double>(weight);
      if (strict >> tclass & 1) continue;
      classes.push_back(tclass);
      rate_sum += class_fits_[static_cast<size_t>(tclass)].slope();
      weight_sum += weights[static_cast<size_t>(tclass)];
    }
    std::printf("class shares at egress port %d over the window, %.1f Gb/s in all, largest grant %" PRIu64 " bytes\n",
                port, gbps(scoreboard_.port_delivered_bytes(port), window), largest);
    std::printf("class  weight       bytes    Gb/s  weighted    rate  bytes/weight\n");
    for (int tclass : classes) {
      size_t c = static_cast<size_t>(tclass);
      double rate = class_fits_[c].slope();
      per_weight[c] = rate * static_cast<double>(window) / weights[c];
      uint64_t bytes = scoreboard_.class_port_bytes(port, tclass);
      std::printf("%5d  %6.0f  %10" PRIu64 "  %6.2f    %5.2f%%  %5.2f%%  %12.0f\n", tclass, weights[c], bytes,
                  gbps(bytes, window), 100.0 * weights[c] / weight_sum,
                  rate_sum > 0.0 ? 100.0 * rate / rate_sum : 0.0, per_weight[c]);
    }
    double worst = 0.0;
    std::string worst_text = "fewer than two classes";
    for (size_t a = 0; a < classes.size(); ++a) {
      for (size_t b = a + 1; b < classes.size(); ++b) {
        size_t i = static_cast<size_t>(classes[a]);
        size_t j = static_cast<size_t>(classes[b]);
        double gap = std::fabs(per_weight[i] - per_weight[j]);
        double bound = 2.0 * static_cast<double>(largest) * (1.0 / weights[i] + 1.0 / weights[j]);
        char text[200];
        std::snprintf(text, sizeof text, "classes %zu and %zu of port %d differ by %.0f bytes per unit of weight, bound %.0f",
                      i, j, port, gap, bound);
        if (a == 0 && b == 1) worst_text = text;
        if (gap / bound > worst) {
          worst = gap / bound;
          worst_text = text;
        }
        if (gap > bound && class_share_failure.empty()) class_share_failure = std::string("class shares: ") + text;
      }
    }
    std::printf("target class shares: worst pair at %.2f of the share bound, %s\n", worst, worst_text.c_str());
  }
  const std::vector<uint64_t>& disruptions = scoreboard_.disruptions();
  for (size_t i = 0; i < disruptions.size(); ++i) {
    std::printf("recovery after the disruption at cycle %" PRIu64 " (%s): longest stall of a busy context %" PRIu64
                " cycles\n",
                disruptions[i], disruption_causes_[i].c_str(), scoreboard_.recovery(i));
    if (scoreboard_.recovery(i) > 0) std::printf("  longest wait: %s\n", scoreboard_.recovery_worst(i).c_str());
  }
  if (!disruptions.empty()) {
    std::printf("target kill-link recovery: %" PRIu64 " cycles, worst of %zu disruptions (target 1275)\n",
                scoreboard_.worst_recovery(), disruptions.size());
    size_t worst = scoreboard_.worst_disruption();
    const RecoveryCharge& charge = scoreboard_.recovery_charge(worst);
    if (charge.wait > 0) {
      std::printf("%s", trace_.stages(charge, scoreboard_.record(charge.packet).length, disruptions[worst],
                                      disruption_links_[worst], disruption_causes_[worst], cycle)
                            .c_str());
    }
  }
  for (const auto& line : counter_lines_) std::printf("%s\n", line.c_str());
  std::printf("counters: %" PRIu64 " compared with the harness's counts\n", counter_checks_);
  std::printf("Naks on clean links: %" PRIu64 "%s\n", clean_naks, clean_nak_links.c_str());
  std::printf("overrun Naks under XOFF: %" PRIu64 "%s\n", xoff_overruns, xoff_overrun_links.c_str());
  std::printf("%s\n", credit_summary.c_str());
  std::printf("%s\n", flow_summary.c_str());
  std::printf("%s\n", report_summary.c_str());
  std::printf("%s\n", pool_summary);
  std::printf("%s", respray_->report().c_str());
  std::printf("ingress TM: %" PRIu64 " commands, %" PRIu64 " reports, deepest VOQ %" PRIu64
              " bytes, %" PRIu64 " beats, %" PRIu64 " cycles with a beat waiting for tready, "
              "%.1f commands open on average, %" PRIu64 " cycles with a report waiting for ready, "
              "%" PRIu64 " cycles with a command offered\n",
              tm_->commands(), tm_->reports(), tm_->max_depth(), tm_->beats(), tm_->stalled_cycles(),
              cycle > 0 ? static_cast<double>(tm_->open_command_cycles()) / static_cast<double>(cycle) : 0.0,
              tm_->report_stalls(), tm_->dequeue_offers());
  std::printf("egress sink: %" PRIu64 " packets (%" PRIu64 " with error flag)\n", sink_->packets(),
              sink_->error_packets());
  std::printf("%s", peers_->stats().c_str());
  for (size_t i = 0; i < o_.peer_flows.size(); ++i) {
    const PeerFlow& flow = o_.peer_flows[i];
    std::printf("peer flow %d,%d,%d from cycle %" PRIu64 ": %" PRIu64 " packets offered, %" PRIu64
                " delivered in context %d->%d c%d, last credit at cycle %" PRIu64 "\n",
                flow.card, flow.port, flow.tclass, flow.start, flow_packets_[i],
                scoreboard_.own_context_counts(flow.card, flow.tclass).delivered, flow.card, o_.own_card, flow.tclass,
                peers_->last_credit(flow.card, flow.port, flow.tclass));
  }
  std::printf("fabric: %s\n", fabric_->stats().c_str());
  std::string scenario_report = o_.scenario.report(*fabric_);
  if (!scenario_report.empty()) std::printf("%s\n", scenario_report.c_str());
  std::printf("%s", o_.irq.report().c_str());
  std::printf("ran %" PRIu64 " cycles\n", cycle);

  // Targets
  // Every target is checked once the end checks pass, and each one missed
  // gets a FAIL line of its own, so that a known issue can name them all.
  std::vector<std::string> failures;
  if (!failure.empty()) failures.push_back(failure);
  const bool end_checks_passed = failures.empty();
  auto target = [&](bool missed, const char* text) {
    if (end_checks_passed && missed) failures.push_back(text);
  };
  if (o_.require_goodput > 0.0) {
    target(!drained, "goodput needs a drained run");
    target(drained && scoreboard_.ingress_offered_bytes() > 0 && ingress_goodput < o_.require_goodput,
           "ingress goodput below the target");
    target(drained && scoreboard_.egress_offered_bytes() > 0 && egress_goodput < o_.require_goodput,
           "egress goodput below the target");
  }
  if (o_.require_throughput > 0.0) {
    target(scoreboard_.ingress_offered_bytes() > 0 && ingress_throughput < o_.require_throughput,
           "ingress throughput below the target");
    target(scoreboard_.egress_offered_bytes() > 0 && egress_throughput < o_.require_throughput,
           "egress throughput below the target");
  }
  if (o_.require_kill_recovery > 0) {
    target(disruptions.empty(), "kill-link recovery asked for, but no link left service");
    target(!disruptions.empty() && scoreboard_.worst_recovery() > o_.require_kill_recovery,
           "kill-link recovery above the target");
  }
  if (o_.require_share_error > 0.0) {
    bool nothing = scoreboard_.port_delivered_bytes(o_.share_port) == 0;
    target(nothing, "nothing delivered at the share port");
    target(!nothing && worst_share_error > o_.require_share_error,
           "a source share is further from its weighted share than the target");
  }
  if (o_.require_class_share) {
    bool nothing = scoreboard_.port_delivered_bytes(o_.class_share_port) == 0;
    target(nothing, "nothing delivered at the class share port");
    if (!nothing && !class_share_failure.empty()) target(true, class_share_failure.c_str());
  }
  if (o_.require_port >= 0) {
    double measured = gbps(scoreboard_.port_delivered_bytes(o_.require_port), window);
    target(measured < static_cast<double>(o_.require_port_bytes), "port throughput below the requirement");
  }

  top_->final();
#if VM_COVERAGE
  const char* coverage_file = std::getenv("ALN_COVERAGE_FILE");
  context_->coveragep()->write(coverage_file ? coverage_file : "coverage.dat");
#endif
  if (failures.empty()) {
    std::printf("PASS %s\n", o_.name.c_str());
    return 0;
  }
  for (const auto& text : failures) std::printf("FAIL %s: %s\n", o_.name.c_str(), text.c_str());
  return 1;
}

// The worked example of the interface specification: a 64-byte packet from
// card 5 to card 9, port 3, class 2, context sequence 0x42, session 1, link
// sequence 0x123, payload bytes 0x00 to 0x3F.
bool wire_format_matches_example() {
  static const uint8_t kExpected[80] = {
      0x11, 0x05, 0x23, 0x11, 0xc5, 0x09, 0x23, 0x42, 0x00, 0x40, 0x00, 0x00, 0x00, 0x01, 0x02, 0x03,
      0x04, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0a, 0x0b, 0x0c, 0x0d, 0x0e, 0x0f, 0x10, 0x11, 0x12, 0x13,
      0x14, 0x15, 0x16, 0x17, 0x18, 0x19, 0x1a, 0x1b, 0x1c, 0x1d, 0x1e, 0x1f, 0x20, 0x21, 0x22, 0x23,
      0x24, 0x25, 0x26, 0x27, 0x28, 0x29, 0x2a, 0x2b, 0x2c, 0x2d, 0x2e, 0x2f, 0x30, 0x31, 0x32, 0x33,
      0x34, 0x35, 0x36, 0x37, 0x38, 0x39, 0x3a, 0x3b, 0x3c, 0x3d, 0x3e, 0x3f, 0xb1, 0xfd, 0xa1, 0x48};
  WireCell cell;
  CellHeader h;
  h.unit = kUnitData;
  h.payload_bytes = 64;
  h.len_words = cell_words(64);
  h.link_seq = 0x123;
  h.session = 1;
  h.src_card = 5;
  h.sop = true;
  h.eop = true;
  h.dst_card = 9;
  h.dst_port = 3;
  h.tclass = 2;
  h.ctx_seq = 0x42;
  encode_header(cell, h);
  for (int i = 0; i < 64; ++i) cell.bytes[static_cast<size_t>(kHeaderBytes + i)] = static_cast<uint8_t>(i);
  seal_cell(cell);
  if (cell.len_words != 5 || std::memcmp(cell.bytes.data(), kExpected, sizeof kExpected) != 0) return false;
  CellHeader back = decode_header(cell);
  return back.ctx_seq == 0x42 && back.session == 1 && back.link_seq == 0x123 && back.dst_port == 3 &&
         back.tclass == 2 && back.sop && back.eop && check_cell(cell, 9).empty() &&
         cell_words(240) == 16 && cell_words(48) == 4 && packet_cells(500) == 3;
}

}  // namespace

int main(int argc, char** argv) {
  if (!wire_format_matches_example()) {
    std::printf("FAIL aln_sim: the harness's cell format disagrees with the worked example\n");
    return 1;
  }
  Options options = parse(argc, argv);
  Harness harness(options);
  return harness.run();
}
