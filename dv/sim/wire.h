// Cell and control-cell formats as seen on the wire
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "fabric_if.h"

namespace aln {

enum Unit : uint8_t {
  kUnitIdle = 0x00,
  kUnitData = 0x11,
  kUnitCredit = 0x12,
  kUnitVoqState = 0x13,
  kUnitReach = 0x14,
  kUnitNull = 0x15,
  kUnitAck = 0x21,
  kUnitNak = 0x22,
  kUnitAlign = 0x23,
  kUnitFlow = 0x24,
  kUnitLinkMgmt = 0x25,
};

// Values of the port field. The reduced build's cards have only the first
// two ports, and the harness sends to no other.
constexpr int kNumPorts = 16;
#ifdef ALN_REDUCED
constexpr int kBuildPorts = 2;
#else
constexpr int kBuildPorts = 16;
#endif
constexpr int kNumClasses = 8;
constexpr int kHeaderBytes = 12;
constexpr int kCellPayloadBytes = 240;
constexpr int kMinPacketBytes = 64;
constexpr int kMaxPacketBytes = 9216;
constexpr int kCreditEntriesPerCell = 52;
constexpr int kVoqStateEntriesPerCell = 14;
constexpr uint32_t kCtxSeqMask = 0x3fff;
constexpr uint32_t kQuantaMask = 0xffffff;

uint64_t get_bits(const uint8_t* bytes, int lsb, int width);
void put_bits(uint8_t* bytes, int lsb, int width, uint64_t value);

struct CellHeader {
  int unit = 0;
  int len_words = 0;
  int link_seq = 0;
  int session = 0;
  int src_card = 0;
  bool sop = false;
  bool eop = false;
  int dst_card = 0;
  int dst_port = 0;
  int tclass = 0;
  int ctx_seq = 0;
  int payload_bytes = 0;
};

CellHeader decode_header(const WireCell& cell);
void encode_header(WireCell& cell, const CellHeader& header);

// ceil(payload / 16) + 1, at least 4
int cell_words(int payload_bytes);
// ceil(bytes / 240), the cells of a packet
int packet_cells(int bytes);

uint32_t wire_crc(const WireCell& cell);
void seal_cell(WireCell& cell);
bool crc_ok(const WireCell& cell);

// Structure checks every receiver applies; empty string when the cell is fine
std::string check_cell(const WireCell& cell, int expected_dst);

struct CreditEntry {
  int port = 0;
  int tclass = 0;
  uint32_t granted = 0;
};

struct CreditCell {
  int src_card = 0;
  int dst_card = 0;
  int session = 0;
  bool session_answer = false;
  bool resend = false;
  bool window_valid[kNumClasses] = {};
  uint32_t window[kNumClasses] = {};
  std::vector<CreditEntry> entries;
};

struct VoqStateEntry {
  int port = 0;
  int tclass = 0;
  int level = 0;
  uint32_t stamp = 0;
  uint32_t need = 0;
  uint32_t received = 0;
  uint32_t returned_bytes = 0;
};

enum Level { kLevelEmpty = 0, kLevelLow = 1, kLevelHigh = 2 };

// Context report in word L-1 bits [95:0] of a VOQ-state cell
struct ContextReport {
  bool valid = false;
  int tclass = 0;
  uint32_t ctx_seq = 0;
  uint32_t bytes = 0;
};

struct VoqStateCell {
  int src_card = 0;
  int dst_card = 0;
  int session = 0;
  bool fresh = false;
  std::vector<VoqStateEntry> entries;
  ContextReport report;
};

WireCell build_credit_cell(const CreditCell& credit);
std::string parse_credit_cell(const WireCell& cell, CreditCell& credit);
WireCell build_voq_state_cell(const VoqStateCell& state);
std::string parse_voq_state_cell(const WireCell& cell, VoqStateCell& state);

// Packet bytes are a pure function of the packet id, so nothing is stored.
// Bytes 0..7 carry the id and bytes 8..9 the length.
void packet_bytes(uint64_t id, int length, uint8_t* out);
bool packet_id_of(const uint8_t* data, int length, uint64_t& id);

std::string hex_cell(const WireCell& cell);

// VOQ (card, port, class) whose events are printed, or -1
extern int g_trace_voq;

}  // namespace aln
