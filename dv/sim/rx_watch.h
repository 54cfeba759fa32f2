// Arrival times of alignment words, data cells and bad cells at our receive ports
#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

#include "fabric_if.h"
#include "link_endpoint.h"
#include "wire.h"

namespace aln {

class RxWatch {
 public:
  RxWatch() : cells_(kNumCards * kNumClasses) {}

  // Every cycle, with the words the edge takes
  void sample(uint64_t cycle, uint32_t valid, const LinkWords words) {
    for (int link = 0; link < kNumLinks; ++link) {
      if (!(valid & (1u << link))) continue;
      last_word_[link] = cycle;
      Word word;
      for (int i = 0; i < kWordBytes; ++i) word[static_cast<size_t>(i)] = words[link][i];
      Parse& parse = links_[link];

      // An alignment word is a unit of its own and puts the parser on a boundary.
      if (is_align_word(word)) {
        last_align_[link] = cycle;
        parse.words_left = 0;
        continue;
      }
      if (parse.words_left > 0) {
        std::copy(word.begin(), word.end(), parse.cell.bytes.begin() + 16 * (parse.cell.len_words - parse.words_left));
        if (--parse.words_left > 0) continue;
        if (parse.data) cells_[parse.context].push_back(cycle);
        if (!crc_ok(parse.cell)) bad_cells_[link].push_back(cycle);
        continue;
      }

      // Unit boundary
      uint8_t unit = word[0];
      if (unit < 0x10 || unit > 0x1f) continue;
      WireCell& cell = parse.cell;
      std::copy(word.begin(), word.end(), cell.bytes.begin());
      CellHeader header = decode_header(cell);
      if (header.len_words < 4 || header.len_words > 16) continue;
      cell.len_words = header.len_words;
      parse.words_left = header.len_words - 1;
      parse.data = unit == kUnitData;
      parse.context = static_cast<size_t>(header.src_card * kNumClasses + header.tclass);
    }
  }

  uint64_t last_align(int link) const { return last_align_[link]; }
  uint64_t last_word(int link) const { return last_word_[link]; }

  // Cycles in which cells with a bad CRC-32 took their last word, oldest first
  const std::vector<uint64_t>& bad_cells(int link) const { return bad_cells_[link]; }

  // Cycle in which the latest data cell of a context that ended at or before
  // a cycle took its last word, 0 if none
  uint64_t last_cell(int context, uint64_t at_or_before) const {
    const std::vector<uint64_t>& ends = cells_[static_cast<size_t>(context)];
    auto after = std::upper_bound(ends.begin(), ends.end(), at_or_before);
    return after == ends.begin() ? 0 : *(after - 1);
  }

 private:
  struct Parse {
    int words_left = 0;
    bool data = false;
    size_t context = 0;
    WireCell cell;
  };

  Parse links_[kNumLinks];
  uint64_t last_align_[kNumLinks] = {};
  uint64_t last_word_[kNumLinks] = {};
  std::vector<uint64_t> bad_cells_[kNumLinks];
  std::vector<std::vector<uint64_t>> cells_;
};

}  // namespace aln
