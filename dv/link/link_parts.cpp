// Wire helpers, the faulty channel and the scoreboard
#include <zlib.h>

#include <algorithm>
#include <cstdio>

#include "link_tb.h"

namespace linktb {

const char* state_name(int state) {
  static const char* names[] = {"DOWN", "ALIGN", "HANDSHAKE", "UP", "RETRAIN", "FAILED"};
  return (state >= 0 && state <= 5) ? names[state] : "?";
}

// Wire helpers

bool unit_is_cell(const Word& word) {
  int length = word[1] & 0x1f;
  return (word[0] >> 4) == 1 && length >= 4 && length <= 16;
}

int unit_length(const Word& word) { return unit_is_cell(word) ? (word[1] & 0x1f) : 1; }

static void seal_word(Word& word) {
  uint16_t crc = aln::crc16_ibm3740(word.data(), 14);
  word[14] = static_cast<uint8_t>(crc & 0xff);
  word[15] = static_cast<uint8_t>(crc >> 8);
}

Word control_word(uint8_t unit, uint32_t value) {
  Word word{};
  word[0] = unit;
  if (unit == aln::kUnitFlow) {
    word[1] = static_cast<uint8_t>(value & 1);
  } else {
    word[1] = static_cast<uint8_t>(value & 0xff);
    word[2] = static_cast<uint8_t>((value >> 8) & 0x0f);
  }
  seal_word(word);
  return word;
}

Word lm_word(int step, bool fresh, int card, int link, int next_rcv_seq, int id, int echo) {
  Word word{};
  word[0] = aln::kUnitLinkMgmt;
  word[1] = static_cast<uint8_t>((step & 3) | (fresh ? 4 : 0));
  word[2] = static_cast<uint8_t>(card & 0x3f);
  word[3] = static_cast<uint8_t>(link & 0x1f);
  word[4] = static_cast<uint8_t>(next_rcv_seq & 0xff);
  word[5] = static_cast<uint8_t>((next_rcv_seq >> 8) & 0x0f);
  word[6] = static_cast<uint8_t>(id);
  word[7] = static_cast<uint8_t>(echo);
  seal_word(word);
  return word;
}

bool crc16_ok(const Word& word) {
  uint16_t crc = aln::crc16_ibm3740(word.data(), 14);
  return word[14] == (crc & 0xff) && word[15] == (crc >> 8);
}

uint32_t cell_crc(const WireCell& cell) {
  return static_cast<uint32_t>(
      crc32(0L, cell.bytes.data(), static_cast<uInt>(16 * cell.len_words - 4)));
}

uint32_t stored_crc(const WireCell& cell) {
  int base = 16 * cell.len_words - 4;
  return static_cast<uint32_t>(cell.bytes[base]) | (static_cast<uint32_t>(cell.bytes[base + 1]) << 8) |
         (static_cast<uint32_t>(cell.bytes[base + 2]) << 16) |
         (static_cast<uint32_t>(cell.bytes[base + 3]) << 24);
}

std::string hex_word(const Word& word) {
  std::string text;
  char byte[4];
  for (int i = 0; i < 16; ++i) {
    snprintf(byte, sizeof(byte), "%02x%s", word[i], i == 15 ? "" : " ");
    text += byte;
  }
  return text;
}

// FNV-1a, so a seed can be named
uint64_t seed_from_name(const std::string& name) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (char c : name) {
    hash ^= static_cast<uint8_t>(c);
    hash *= 0x100000001b3ull;
  }
  return hash;
}

// Channel

void Channel::push(uint64_t arrival, const Word& word, bool unit_start) {
  queue_.push_back(Entry{arrival, word, unit_start});
}

void Channel::send(uint64_t cycle, const Word& word) {
  uint64_t arrival = cycle + static_cast<uint64_t>(latency);
  if (remaining_ == 0) {
    remaining_ = unit_length(word);
    index_ = 0;
    ++units;
    current_ = UnitFault{};
    if (filter) current_ = filter(word, remaining_);
    if (current_.fault == Fault::kNone && word[0] != aln::kUnitIdle && rng_.chance(unit_error_rate)) {
      int kind = rng_.range(0, 2);
      current_.fault = kind == 0 ? Fault::kDrop : (kind == 1 ? Fault::kCorrupt : Fault::kDuplicate);
      current_.word = rng_.range(0, remaining_ - 1);
    }
    if (current_.fault != Fault::kNone) ++faults;
  }
  bool start = index_ == 0;
  ++index_;
  --remaining_;
  if (blackout) return;
  // A lost unit on a lit link still leaves words in its place, so the
  // receiver sees idle words rather than a dark wire
  if (current_.fault == Fault::kDropUnit) {
    push(arrival, Word{}, true);
    return;
  }
  if (current_.fault == Fault::kNone || index_ - 1 != current_.word) {
    push(arrival, word, start);
    return;
  }
  switch (current_.fault) {
    case Fault::kDrop:
      break;
    case Fault::kCorrupt: {
      Word bad = word;
      int bits = rng_.range(1, 3);
      for (int i = 0; i < bits; ++i) {
        int bit = rng_.range(0, 127);
        bad[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
      }
      push(arrival, bad, start);
      break;
    }
    case Fault::kDuplicate:
      push(arrival, word, start);
      push(arrival, word, false);
      break;
    default:
      push(arrival, word, start);
      break;
  }
}

bool Channel::receive(uint64_t cycle, Word& word) {
  bool boundary = queue_.empty() ? remaining_ == 0 : queue_.front().unit_start;
  if (injecting_.empty() && !pending_.empty() && pending_.front().cycle <= cycle && boundary) {
    for (const Word& injected : pending_.front().words) injecting_.push_back(injected);
    pending_.pop_front();
  }
  if (!injecting_.empty()) {
    word = injecting_.front();
    injecting_.pop_front();
    return true;
  }
  if (queue_.empty() || queue_.front().arrival > cycle) return false;
  word = queue_.front().word;
  queue_.pop_front();
  return true;
}

void Channel::inject(const std::vector<Word>& words, uint64_t cycle) {
  pending_.push_back(Injection{cycle, words});
}

void Channel::clear() {
  queue_.clear();
  pending_.clear();
  injecting_.clear();
  remaining_ = 0;
}

// Scoreboard

void Scoreboard::fail(const std::string& text) {
  if (error) error(name_ + ": " + text);
}

bool Scoreboard::same_content(const WireCell& a, const WireCell& b, bool compare_seq) const {
  if (a.len_words != b.len_words) return false;
  int end = compare_seq ? 16 * a.len_words : 16 * a.len_words - 4;
  for (int i = 0; i < end; ++i) {
    uint8_t mask = 0xff;
    if (!compare_seq && i == 2) mask = 0x00;
    if (!compare_seq && i == 3) mask = 0xf0;
    if ((a.bytes[i] & mask) != (b.bytes[i] & mask)) return false;
  }
  return true;
}

void Scoreboard::sender_fresh(bool lost_allowed_before) {
  if (lost_allowed_before) lives_.back().lost_allowed = true;
  lives_.push_back(Life{});
}

void Scoreboard::receiver_fresh(bool lost_allowed_before) {
  if (lost_allowed_before && paired_ >= 0) lives_[static_cast<size_t>(paired_)].acked_loss_allowed = true;
  // A receiver that failed may still hold accepted cells, four in its slots
  // and up to 64 in its FIFO, which leave after the failure. A reset empties
  // its buffers.
  previous_ = lost_allowed_before ? -1 : paired_;
  previous_left_ = 4 + 64;
  paired_ = -1;
}

int Scoreboard::write(const SentCell& cell) {
  Life& life = lives_.back();
  int seq = static_cast<int>(life.cells.size()) & kSeqMask;
  SentCell stored = cell;
  aln::put_bits(stored.image.bytes.data(), 16, 12, static_cast<uint64_t>(seq));
  aln::seal_cell(stored.image);
  life.cells.push_back(stored);
  ++written_;
  return seq;
}

void Scoreboard::unwrite(int count, std::vector<SentCell>& returned) {
  Life& life = lives_.back();
  for (int i = 0; i < count && !life.cells.empty(); ++i) {
    returned.insert(returned.begin(), life.cells.back());
    life.cells.pop_back();
    --written_;
  }
}

void Scoreboard::mark_skip(int life_index, int seq) {
  Life& life = lives_[static_cast<size_t>(life_index)];
  for (size_t i = life.cells.size(); i-- > 0;) {
    if (static_cast<int>(i & kSeqMask) == seq) {
      life.cells[i].skip = true;
      life.cells[i].rescue_drop = true;
      return;
    }
  }
  fail("no cell with sequence " + std::to_string(seq) + " to mark");
}

size_t Scoreboard::outstanding() const {
  const Life& life = lives_.back();
  size_t count = 0;
  for (size_t i = life.delivered; i < life.cells.size(); ++i) {
    if (!life.cells[i].skip) ++count;
  }
  return count;
}

long Scoreboard::acked_limit() const {
  if (paired_ >= 0 && paired_ != static_cast<long>(lives_.size()) - 1) return -1;
  const Life& life = lives_.back();
  size_t index = life.delivered;
  while (index < life.cells.size() && life.cells[index].skip) ++index;
  return static_cast<long>(index);
}

void Scoreboard::deliver(const WireCell& cell) {
  if (paired_ < 0 && previous_ >= 0 && previous_left_ > 0) {
    Life& old = lives_[static_cast<size_t>(previous_)];
    size_t next = old.delivered;
    while (next < old.cells.size() && old.cells[next].skip) ++next;
    if (next < old.cells.size() && same_content(cell, old.cells[next].image, true)) {
      --previous_left_;
      deliver_to(old, next);
      return;
    }
  }
  previous_ = -1;
  if (paired_ < 0) paired_ = static_cast<long>(lives_.size()) - 1;
  Life& life = lives_[static_cast<size_t>(paired_)];
  size_t index = life.delivered;
  while (index < life.cells.size() && life.cells[index].skip) ++index;
  aln::CellHeader header = aln::decode_header(cell);
  if (index >= life.cells.size()) {
    fail("received a cell that was never written (link_seq " + std::to_string(header.link_seq) +
         ", life " + std::to_string(paired_) + ", " + std::to_string(life.cells.size()) +
         " written)\n  " + aln::hex_cell(cell));
    return;
  }
  const SentCell& expected = life.cells[index];
  if (!same_content(cell, expected.image, true)) {
    std::string where = "not among the cells written";
    for (size_t i = 0; i < life.cells.size(); ++i) {
      if (same_content(cell, life.cells[i].image, true)) {
        where = "written as index " + std::to_string(i);
        break;
      }
    }
    fail("cell " + std::to_string(index) + " of life " + std::to_string(paired_) + " expected (link_seq " +
         std::to_string(index & kSeqMask) + "), received link_seq " + std::to_string(header.link_seq) +
         ", " + where + "\n  expected " + aln::hex_cell(expected.image) + "\n  received " +
         aln::hex_cell(cell));
    life.delivered = index + 1;
    return;
  }
  deliver_to(life, index);
}

void Scoreboard::deliver_to(Life& life, size_t index) {
  const SentCell& expected = life.cells[index];
  life.delivered = index + 1;
  ++delivered_;
  int count = ++delivered_count_[expected.uid];
  if (count > rescued_count_[expected.uid] + 1) {
    fail("cell uid " + std::to_string(expected.uid) + " delivered " + std::to_string(count) +
         " times but rescued only " + std::to_string(rescued_count_[expected.uid]));
  }
}

bool Scoreboard::rescue(const WireCell& cell, SentCell& again) {
  // The last cells of a rescue may come out after the link reached DOWN and
  // a new life began, so an empty new life hands over to the one before.
  size_t target = lives_.size() - 1;
  if (target > 0 && lives_[target].cells.empty() && lives_[target].rescue_start < 0) --target;
  Life& life = lives_[target];
  if (life.handed.size() < life.cells.size()) life.handed.resize(life.cells.size(), false);

  // A copy or rescue hands back cells in sequence order. It goes on from the
  // cell after the last one handed back, or starts a new run further on,
  // after cells that were acknowledged in between.
  size_t next = life.rescue_next;
  while (next < life.cells.size() && life.cells[next].rescue_drop) ++next;
  bool continues = life.rescue_start >= 0 && next < life.cells.size() && same_content(cell, life.cells[next].image, false);
  if (!continues) {
    int seq = static_cast<int>(aln::get_bits(cell.bytes.data(), 16, 12));
    size_t from = life.cells.size() > kRingSlots ? life.cells.size() - kRingSlots : 0;
    from = std::max(from, life.rescue_next);
    long found = -1;
    for (size_t i = from; i < life.cells.size(); ++i) {
      if (static_cast<int>(i & kSeqMask) == seq && same_content(cell, life.cells[i].image, false)) {
        found = static_cast<long>(i);
        break;
      }
    }
    if (found < 0) {
      fail("handed-back cell matches none of the last 64 written after index " + std::to_string(life.rescue_next) +
           " (link_seq " + std::to_string(seq) + ")\n  " + aln::hex_cell(cell));
      return false;
    }
    life.rescue_start = found;
    next = static_cast<size_t>(found);
    ++runs_;
  }
  again = life.cells[next];
  again.image = cell;
  life.handed[next] = true;
  life.rescue_next = next + 1;
  ++rescued_;
  ++rescued_count_[again.uid];
  return true;
}

void Scoreboard::check_drained(bool require_all) {
  for (size_t index = 0; index < lives_.size(); ++index) {
    const Life& life = lives_[index];
    bool last = index + 1 == lives_.size();
    for (size_t i = 0; i < life.cells.size(); ++i) {
      if (life.cells[i].skip || i < life.delivered) continue;
      bool rescued = i < life.handed.size() && life.handed[i];
      if (rescued || life.lost_allowed) continue;
      if (life.acked_loss_allowed && (life.rescue_start < 0 || static_cast<long>(i) < life.rescue_start)) continue;
      if (last && !require_all) continue;
      fail("cell " + std::to_string(i) + " of life " + std::to_string(index) + " (link_seq " +
           std::to_string(i & kSeqMask) + ") was neither delivered nor rescued");
      return;
    }
  }
}

}  // namespace linktb
