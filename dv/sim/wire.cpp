// Cell and control-cell formats as seen on the wire
#include "wire.h"

#include <zlib.h>

#include <cstdio>
#include <cstring>

namespace aln {

int g_trace_voq = -1;

uint64_t get_bits(const uint8_t* bytes, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((bytes[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

void put_bits(uint8_t* bytes, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint8_t mask = static_cast<uint8_t>(1u << (bit & 7));
    if ((value >> i) & 1) {
      bytes[bit >> 3] |= mask;
    } else {
      bytes[bit >> 3] &= static_cast<uint8_t>(~mask);
    }
  }
}

// Header field positions in word 0
namespace {
constexpr int kUnitLsb = 0;
constexpr int kLenWordsLsb = 8;
constexpr int kLinkSeqLsb = 16;
constexpr int kSessionLsb = 28;
constexpr int kSrcCardLsb = 32;
constexpr int kSopBit = 38;
constexpr int kEopBit = 39;
constexpr int kDstCardLsb = 40;
constexpr int kDstPortLsb = 48;
constexpr int kClassLsb = 52;
constexpr int kCtxSeqLsb = 56;
constexpr int kPayloadBytesLsb = 72;

constexpr int kFlagsLsb = 96;
constexpr int kNumEntriesLsb = 104;
constexpr int kWindowRowLsb = 128;
constexpr int kCreditEntryLsb = 256;
constexpr int kVoqStateEntryLsb = 128;
}  // namespace

CellHeader decode_header(const WireCell& cell) {
  const uint8_t* b = cell.bytes.data();
  CellHeader h;
  h.unit = static_cast<int>(get_bits(b, kUnitLsb, 8));
  h.len_words = static_cast<int>(get_bits(b, kLenWordsLsb, 5));
  h.link_seq = static_cast<int>(get_bits(b, kLinkSeqLsb, 12));
  h.session = static_cast<int>(get_bits(b, kSessionLsb, 4));
  h.src_card = static_cast<int>(get_bits(b, kSrcCardLsb, 6));
  h.sop = get_bits(b, kSopBit, 1) != 0;
  h.eop = get_bits(b, kEopBit, 1) != 0;
  h.dst_card = static_cast<int>(get_bits(b, kDstCardLsb, 6));
  h.dst_port = static_cast<int>(get_bits(b, kDstPortLsb, 4));
  h.tclass = static_cast<int>(get_bits(b, kClassLsb, 3));
  h.ctx_seq = static_cast<int>(get_bits(b, kCtxSeqLsb, 14));
  h.payload_bytes = static_cast<int>(get_bits(b, kPayloadBytesLsb, 8));
  return h;
}

void encode_header(WireCell& cell, const CellHeader& h) {
  uint8_t* b = cell.bytes.data();
  std::memset(b, 0, kHeaderBytes);
  put_bits(b, kUnitLsb, 8, static_cast<uint64_t>(h.unit));
  put_bits(b, kLenWordsLsb, 5, static_cast<uint64_t>(h.len_words));
  put_bits(b, kLinkSeqLsb, 12, static_cast<uint64_t>(h.link_seq));
  put_bits(b, kSessionLsb, 4, static_cast<uint64_t>(h.session));
  put_bits(b, kSrcCardLsb, 6, static_cast<uint64_t>(h.src_card));
  put_bits(b, kSopBit, 1, h.sop ? 1 : 0);
  put_bits(b, kEopBit, 1, h.eop ? 1 : 0);
  put_bits(b, kDstCardLsb, 6, static_cast<uint64_t>(h.dst_card));
  put_bits(b, kDstPortLsb, 4, static_cast<uint64_t>(h.dst_port));
  put_bits(b, kClassLsb, 3, static_cast<uint64_t>(h.tclass));
  put_bits(b, kCtxSeqLsb, 14, static_cast<uint64_t>(h.ctx_seq));
  put_bits(b, kPayloadBytesLsb, 8, static_cast<uint64_t>(h.payload_bytes));
  cell.len_words = h.len_words;
}

int cell_words(int payload_bytes) {
  int words = (payload_bytes + 15) / 16 + 1;
  return words < 4 ? 4 : words;
}

int packet_cells(int bytes) { return (bytes + kCellPayloadBytes - 1) / kCellPayloadBytes; }

uint32_t wire_crc(const WireCell& cell) {
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, cell.bytes.data(), static_cast<uInt>(16 * cell.len_words - 4));
  return static_cast<uint32_t>(crc);
}

void seal_cell(WireCell& cell) {
  uint32_t crc = wire_crc(cell);
  int at = 16 * cell.len_words - 4;
  for (int i = 0; i < 4; ++i) cell.bytes[at + i] = static_cast<uint8_t>(crc >> (8 * i));
}

bool crc_ok(const WireCell& cell) {
  if (cell.len_words < 4 || cell.len_words > 16) return false;
  uint32_t crc = wire_crc(cell);
  int at = 16 * cell.len_words - 4;
  uint32_t stored = 0;
  for (int i = 0; i < 4; ++i) stored |= static_cast<uint32_t>(cell.bytes[at + i]) << (8 * i);
  return crc == stored;
}

std::string check_cell(const WireCell& cell, int expected_dst) {
  char text[160];
  if (cell.len_words < 4 || cell.len_words > 16) {
    std::snprintf(text, sizeof text, "cell length %d words", cell.len_words);
    return text;
  }
  if (!crc_ok(cell)) return "CRC-32 mismatch";
  CellHeader h = decode_header(cell);
  if (h.len_words != cell.len_words) {
    std::snprintf(text, sizeof text, "len_words %d in a %d-word cell", h.len_words, cell.len_words);
    return text;
  }
  if (h.unit < kUnitData || h.unit > kUnitNull) {
    std::snprintf(text, sizeof text, "unknown cell unit 0x%02x", h.unit);
    return text;
  }
  if (h.dst_card != expected_dst) {
    std::snprintf(text, sizeof text, "dst_card %d, expected %d", h.dst_card, expected_dst);
    return text;
  }
  if (cell_words(h.payload_bytes) != h.len_words) {
    std::snprintf(text, sizeof text, "payload_bytes %d in a %d-word cell", h.payload_bytes,
                  h.len_words);
    return text;
  }
  if (h.unit == kUnitData) {
    if (h.payload_bytes == 0) return "data cell without payload";
    if (!h.eop && h.payload_bytes != kCellPayloadBytes) {
      std::snprintf(text, sizeof text, "non-EOP data cell with %d payload bytes", h.payload_bytes);
      return text;
    }
  }
  const uint8_t* b = cell.bytes.data();
  if (get_bits(b, 13, 3) || get_bits(b, 46, 2) || get_bits(b, 55, 1) || get_bits(b, 70, 2) ||
      get_bits(b, 80, 16)) {
    return "reserved header bits set";
  }
  if (h.unit != kUnitData && h.unit != kUnitNull &&
      (h.sop || h.eop || h.ctx_seq != 0 || h.dst_port != 0 || h.tclass != 0)) {
    return "control cell with sop, eop, ctx_seq, dst_port or tclass set";
  }
  if (h.unit == kUnitCredit) {
    if (get_bits(b, kFlagsLsb + 2, 6) || get_bits(b, kFlagsLsb + 16, 16)) return "reserved credit flags set";
    for (int c = 0; c < kNumClasses; ++c) {
      if (get_bits(b, kWindowRowLsb + 16 * c + 14, 1)) return "reserved window entry bit set";
    }
    int count = static_cast<int>(get_bits(b, kNumEntriesLsb, 8));
    if (h.payload_bytes != 20 + 4 * count) {
      std::snprintf(text, sizeof text, "credit cell with %d entries has payload_bytes %d", count,
                    h.payload_bytes);
      return text;
    }
    for (int i = 0; i < count; ++i) {
      if (get_bits(b, kCreditEntryLsb + 32 * i + 31, 1)) return "reserved credit entry bit set";
    }
  }
  if (h.unit == kUnitVoqState) {
    if (get_bits(b, kFlagsLsb + 1, 7) || get_bits(b, kFlagsLsb + 16, 16)) return "reserved VOQ-state flags set";
    int count = static_cast<int>(get_bits(b, kNumEntriesLsb, 8));
    if (h.payload_bytes != 4 + 16 * count) {
      std::snprintf(text, sizeof text, "VOQ-state cell with %d entries has payload_bytes %d", count,
                    h.payload_bytes);
      return text;
    }
    for (int i = 0; i < count; ++i) {
      int lsb = kVoqStateEntryLsb + 128 * i;
      if (get_bits(b, lsb + 7, 1) || get_bits(b, lsb + 10, 6) || get_bits(b, lsb + 56, 8) ||
          get_bits(b, lsb + 88, 8)) {
        return "reserved VOQ-state entry bits set";
      }
    }
  }
  // A VOQ-state cell carries its context report in word L-1 bits [95:0]
  int report_byte = 16 * (cell.len_words - 1);
  if (h.unit == kUnitVoqState) {
    int lsb = 8 * report_byte;
    bool valid = get_bits(b, lsb + 63, 1) != 0;
    if (get_bits(b, lsb + 46, 2) || get_bits(b, lsb + 51, 12) || get_bits(b, lsb + 64, 32)) {
      return "reserved context report bits set";
    }
    if (!valid && (get_bits(b, lsb, 32) || get_bits(b, lsb + 32, 14) || get_bits(b, lsb + 48, 3))) {
      return "context report fields without its valid bit";
    }
  }
  for (int i = kHeaderBytes + h.payload_bytes; i < 16 * cell.len_words - 4; ++i) {
    if (h.unit == kUnitVoqState && i >= report_byte) continue;
    if (cell.bytes[i] != 0) {
      std::snprintf(text, sizeof text, "nonzero padding byte %d", i);
      return text;
    }
  }
  return "";
}

// Credit cells

WireCell build_credit_cell(const CreditCell& credit) {
  WireCell cell;
  int count = static_cast<int>(credit.entries.size());
  CellHeader h;
  h.unit = kUnitCredit;
  h.payload_bytes = 4 + 16 + 4 * count;
  h.len_words = cell_words(h.payload_bytes);
  h.session = credit.session;
  h.src_card = credit.src_card;
  h.dst_card = credit.dst_card;
  encode_header(cell, h);
  uint8_t* b = cell.bytes.data();
  put_bits(b, kFlagsLsb, 1, credit.session_answer ? 1 : 0);
  put_bits(b, kFlagsLsb + 1, 1, credit.resend ? 1 : 0);
  put_bits(b, kNumEntriesLsb, 8, static_cast<uint64_t>(count));
  for (int c = 0; c < kNumClasses; ++c) {
    put_bits(b, kWindowRowLsb + 16 * c, 14, credit.window[c] & kCtxSeqMask);
    put_bits(b, kWindowRowLsb + 16 * c + 15, 1, credit.window_valid[c] ? 1 : 0);
  }
  for (int i = 0; i < count; ++i) {
    const CreditEntry& e = credit.entries[i];
    int lsb = kCreditEntryLsb + 32 * i;
    put_bits(b, lsb, 24, e.granted & kQuantaMask);
    put_bits(b, lsb + 24, 3, static_cast<uint64_t>(e.tclass));
    put_bits(b, lsb + 27, 4, static_cast<uint64_t>(e.port));
  }
  seal_cell(cell);
  return cell;
}

std::string parse_credit_cell(const WireCell& cell, CreditCell& credit) {
  const uint8_t* b = cell.bytes.data();
  CellHeader h = decode_header(cell);
  credit = CreditCell();
  credit.src_card = h.src_card;
  credit.dst_card = h.dst_card;
  credit.session = h.session;
  credit.session_answer = get_bits(b, kFlagsLsb, 1) != 0;
  credit.resend = get_bits(b, kFlagsLsb + 1, 1) != 0;
  int count = static_cast<int>(get_bits(b, kNumEntriesLsb, 8));
  if (count > kCreditEntriesPerCell || 20 + 4 * count > h.payload_bytes) {
    char text[96];
    std::snprintf(text, sizeof text, "credit cell with %d entries in %d payload bytes", count,
                  h.payload_bytes);
    return text;
  }
  for (int c = 0; c < kNumClasses; ++c) {
    credit.window[c] = static_cast<uint32_t>(get_bits(b, kWindowRowLsb + 16 * c, 14));
    credit.window_valid[c] = get_bits(b, kWindowRowLsb + 16 * c + 15, 1) != 0;
  }
  for (int i = 0; i < count; ++i) {
    int lsb = kCreditEntryLsb + 32 * i;
    CreditEntry e;
    e.granted = static_cast<uint32_t>(get_bits(b, lsb, 24));
    e.tclass = static_cast<int>(get_bits(b, lsb + 24, 3));
    e.port = static_cast<int>(get_bits(b, lsb + 27, 4));
    credit.entries.push_back(e);
  }
  return "";
}

// VOQ-state cells

WireCell build_voq_state_cell(const VoqStateCell& state) {
  WireCell cell;
  int count = static_cast<int>(state.entries.size());
  CellHeader h;
  h.unit = kUnitVoqState;
  h.payload_bytes = 4 + 16 * count;
  h.len_words = cell_words(h.payload_bytes);
  h.session = state.session;
  h.src_card = state.src_card;
  h.dst_card = state.dst_card;
  encode_header(cell, h);
  uint8_t* b = cell.bytes.data();
  put_bits(b, kFlagsLsb, 1, state.fresh ? 1 : 0);
  put_bits(b, kNumEntriesLsb, 8, static_cast<uint64_t>(count));
  for (int i = 0; i < count; ++i) {
    const VoqStateEntry& e = state.entries[i];
    int lsb = kVoqStateEntryLsb + 128 * i;
    put_bits(b, lsb, 4, static_cast<uint64_t>(e.port));
    put_bits(b, lsb + 4, 3, static_cast<uint64_t>(e.tclass));
    put_bits(b, lsb + 8, 2, static_cast<uint64_t>(e.level));
    put_bits(b, lsb + 16, 16, e.stamp & 0xffff);
    put_bits(b, lsb + 32, 24, e.need & 0xffffff);
    put_bits(b, lsb + 64, 24, e.received & kQuantaMask);
    put_bits(b, lsb + 96, 32, e.returned_bytes);
  }
  if (state.report.valid) {
    int lsb = 128 * (h.len_words - 1);
    put_bits(b, lsb, 32, state.report.bytes);
    put_bits(b, lsb + 32, 14, state.report.ctx_seq & kCtxSeqMask);
    put_bits(b, lsb + 48, 3, static_cast<uint64_t>(state.report.tclass));
    put_bits(b, lsb + 63, 1, 1);
  }
  seal_cell(cell);
  return cell;
}

std::string parse_voq_state_cell(const WireCell& cell, VoqStateCell& state) {
  const uint8_t* b = cell.bytes.data();
  CellHeader h = decode_header(cell);
  state = VoqStateCell();
  state.src_card = h.src_card;
  state.dst_card = h.dst_card;
  state.session = h.session;
  state.fresh = get_bits(b, kFlagsLsb, 1) != 0;
  int count = static_cast<int>(get_bits(b, kNumEntriesLsb, 8));
  if (count > kVoqStateEntriesPerCell || 4 + 16 * count > h.payload_bytes) {
    char text[96];
    std::snprintf(text, sizeof text, "VOQ-state cell with %d entries in %d payload bytes", count,
                  h.payload_bytes);
    return text;
  }
  for (int i = 0; i < count; ++i) {
    int lsb = kVoqStateEntryLsb + 128 * i;
    VoqStateEntry e;
    e.port = static_cast<int>(get_bits(b, lsb, 4));
    e.tclass = static_cast<int>(get_bits(b, lsb + 4, 3));
    e.level = static_cast<int>(get_bits(b, lsb + 8, 2));
    e.stamp = static_cast<uint32_t>(get_bits(b, lsb + 16, 16));
    e.need = static_cast<uint32_t>(get_bits(b, lsb + 32, 24));
    e.received = static_cast<uint32_t>(get_bits(b, lsb + 64, 24));
    e.returned_bytes = static_cast<uint32_t>(get_bits(b, lsb + 96, 32));
    if (e.level > kLevelHigh) return "VOQ-state entry with level 3";
    state.entries.push_back(e);
  }
  int lsb = 128 * (h.len_words - 1);
  state.report.valid = get_bits(b, lsb + 63, 1) != 0;
  state.report.bytes = static_cast<uint32_t>(get_bits(b, lsb, 32));
  state.report.ctx_seq = static_cast<uint32_t>(get_bits(b, lsb + 32, 14));
  state.report.tclass = static_cast<int>(get_bits(b, lsb + 48, 3));
  return "";
}

// Packet contents

namespace {
uint64_t splitmix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}
}  // namespace

void packet_bytes(uint64_t id, int length, uint8_t* out) {
  for (int i = 0; i < 8 && i < length; ++i) out[i] = static_cast<uint8_t>(id >> (8 * i));
  if (length > 8) out[8] = static_cast<uint8_t>(length);
  if (length > 9) out[9] = static_cast<uint8_t>(length >> 8);
  uint64_t block = 0;
  for (int i = 10; i < length; ++i) {
    if (i == 10 || (i & 7) == 0) block = splitmix64(id * 0x2545f4914f6cdd1dull + static_cast<uint64_t>(i >> 3));
    out[i] = static_cast<uint8_t>(block >> (8 * (i & 7)));
  }
}

bool packet_id_of(const uint8_t* data, int length, uint64_t& id) {
  if (length < 10) return false;
  id = 0;
  for (int i = 0; i < 8; ++i) id |= static_cast<uint64_t>(data[i]) << (8 * i);
  int stated = data[8] | (data[9] << 8);
  return stated == length;
}

std::string hex_cell(const WireCell& cell) {
  std::string text;
  char part[4];
  for (int i = 0; i < 16 * cell.len_words && i < 256; ++i) {
    std::snprintf(part, sizeof part, "%02x", cell.bytes[i]);
    text += part;
    if ((i & 15) == 15) text += ' ';
  }
  return text;
}

}  // namespace aln
