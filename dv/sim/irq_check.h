// Interrupt and error-capture check of one error class through APB and irq_o
#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>
#include <vector>

#include "aln_regs.h"
#include "apb.h"

namespace aln {

class IrqCheck {
 public:
  static constexpr int kNumClasses = 18;

  static const char* class_name(int bit) {
    static const char* kNames[kNumClasses] = {
        "LINK_CRC",       "LINK_FRAMING",         "LINK_PROTOCOL",        "LINK_MALFORMED",
        "RING_ECC_CORRECTED", "RING_ECC_UNCORRECTABLE", "LINK_RETRAIN",  "LINK_FAILED",
        "SPRAY_DROP",     "TM_ERROR",             "CREDIT_ERROR",         "CONTEXT_DROP",
        "CONTEXT_TIMEOUT", "BUFFER_ECC_CORRECTED", "BUFFER_ECC_UNCORRECTABLE", "REASM_ERROR",
        "CONTROL_DROPPED", "LINK_DAMPED"};
    return kNames[bit];
  }

  static const char* usage() {
    return "  --check-irq CLASS:KIND[:INDEX]  enable only CLASS, and check status, capture, irq_o and\n"
           "                                  their clear each time irq_o rises. The last capture must\n"
           "                                  show KIND (bit number) and, if given, link or context INDEX.\n"
           "                                  INDEX lost: the capture of every round shows the context of\n"
           "                                  the cell that the fabric lost in that round.\n"
           "  --irq-clear-at C,C,...          clear the status bit and re-arm the capture at each C\n"
           "  --irq-detail VALUE[:MASK]       CAPTURE_DETAIL of every capture, under MASK (default all bits)\n"
           "  --irq-companion CLASS:DELTA     every round must also hold a capture of CLASS for the same\n"
           "                                  index, DELTA cycles after the checked one (negative: before).\n"
           "                                  It is re-armed with the checked class.\n"
           "  --rearm-capture CLASS@C         re-arm the capture of CLASS at cycle C\n";
  }

  // Returns how many arguments it used, 0 if none
  int parse(int argc, char** argv, int i) {
    std::string option = argv[i];
    if (option != "--check-irq" && option != "--irq-clear-at" && option != "--irq-detail" &&
        option != "--irq-companion" && option != "--rearm-capture") {
      return 0;
    }
    if (i + 1 >= argc) bad(option, "");
    std::string value = argv[i + 1];
    if (option == "--irq-companion" || option == "--rearm-capture") {
      char separator = option == "--irq-companion" ? ':' : '@';
      std::vector<std::string> fields = split(value, separator);
      int bit = fields.size() == 2 ? class_of(fields[0]) : -1;
      if (bit < 0) bad(option, value);
      if (option == "--irq-companion") {
        companion_bit_ = bit;
        companion_delta_ = std::strtoll(fields[1].c_str(), nullptr, 0);
      } else {
        rearms_.push_back({bit, std::strtoull(fields[1].c_str(), nullptr, 0)});
      }
      return 2;
    }
    std::vector<std::string> parts = split(value, option == "--check-irq" ? ':' : ',');
    if (option == "--irq-detail") {
      std::vector<std::string> fields = split(value, ':');
      uint32_t want = static_cast<uint32_t>(std::strtoul(fields[0].c_str(), nullptr, 0));
      uint32_t under = fields.size() > 1 ? static_cast<uint32_t>(std::strtoul(fields[1].c_str(), nullptr, 0)) : ~0u;
      detail_check_ = [want, under](uint32_t detail, size_t) -> std::string {
        if ((detail & under) == (want & under)) return "";
        return "expected 0x" + hex(want & under) + " under the mask 0x" + hex(under);
      };
      return 2;
    }
    if (option == "--irq-clear-at") {
      for (const auto& part : parts) clear_at_.push_back(std::strtoull(part.c_str(), nullptr, 0));
      return 2;
    }
    if (parts.size() < 2 || parts.size() > 3) bad(option, value);
    class_bit_ = class_of(parts[0]);
    if (class_bit_ < 0) bad(option, value);
    kind_ = std::atoi(parts[1].c_str());
    if (kind_ < 0 || kind_ > 7) bad(option, value);
    if (parts.size() == 3 && parts[2] == "lost") {
      index_from_losses_ = true;
    } else if (parts.size() == 3) {
      index_ = std::atoi(parts[2].c_str());
    }
    return 2;
  }

  // The context of a cell that the fabric lost
  void expect_index(int index) { lost_indices_.push_back(index); }

  bool enabled() const { return class_bit_ >= 0; }
  int class_bit() const { return class_bit_; }

  // Judges the detail word of capture round 0, 1, ...: empty when it is right
  using DetailCheck = std::function<std::string(uint32_t detail, size_t round)>;
  void set_detail_check(DetailCheck check) { detail_check_ = std::move(check); }
  bool has_detail_check() const { return static_cast<bool>(detail_check_); }

  // Judges the cycle in which the status bit of a round was set against the
  // cause the harness saw at the ports. Returns the reason when it is out of
  // bounds, and writes the measured latency to a line of the report.
  using CauseCheck = std::function<std::string(size_t round, int index, uint32_t kinds, uint32_t detail,
                                               uint64_t status_cycle, std::string& note)>;
  void set_cause_check(CauseCheck check) { cause_check_ = std::move(check); }

  // Cycle in which rst_ni was released, where CAPTURE_TIME counts from
  void set_time_origin(uint64_t cycle) { time_origin_ = cycle; }

  // Every cycle after the clock edge, once the block is configured
  void tick(uint64_t cycle, bool irq, ApbMaster& apb) {
    if (!enabled()) return;
    now_ = cycle;
    bool was_high = irq_before_;
    irq_before_ = irq;

    // Arm
    if (state_ == kStart) {
      state_ = kArming;
      apb.write(ALN_INT_ENABLE_OFFSET, 0);
      apb.write(ALN_INT_STATUS_OFFSET, ALN_INT_STATUS_ERRORS_MASK);
      apb.write(ALN_CAPTURE_VALID_OFFSET, ALN_CAPTURE_VALID_ERRORS_MASK);
      apb.read(ALN_INT_STATUS_OFFSET, expect_bit("INT_STATUS after clearing", false));
      apb.write(ALN_INT_ENABLE_OFFSET, mask(), [this](uint32_t, bool, uint64_t at) {
        quiet_from_ = at + 2;
        state_ = kWaiting;
      });
      return;
    }
    if (state_ == kArming) return;

    // Scheduled re-arms of other classes
    for (auto& rearm : rearms_) {
      if (rearm.second == 0 || cycle < rearm.second) continue;
      rearm.second = 0;
      apb.write(ALN_CAPTURE_VALID_OFFSET, 1u << rearm.first);
      std::printf("cycle %" PRIu64 ": capture of %s re-armed\n", cycle, class_name(rearm.first));
    }

    if (state_ == kCleared && cycle >= cleared_at_ + 2) {
      if (irq) fail("irq_o still high two cycles after the INT_STATUS clear");
      state_ = kRearming;
      apb.read(ALN_INT_STATUS_OFFSET, expect_bit("INT_STATUS after its clear", false));
      apb.read(ALN_INT_PENDING_OFFSET, expect_bit("INT_PENDING after the clear", false));
      apb.read(ALN_CAPTURE_VALID_OFFSET, expect_bit("CAPTURE_VALID before the re-arm", true));
      apb.write(ALN_CAPTURE_VALID_OFFSET, mask() | companion_mask());
      apb.read(ALN_CAPTURE_VALID_OFFSET, expect_bit("CAPTURE_VALID after the re-arm", false));
      apb.read(ALN_CAPTURE_OVERFLOW_OFFSET,
               expect_bit("CAPTURE_OVERFLOW after the re-arm", false, [this](uint64_t) { state_ = kWaiting; }));
      return;
    }

    // First rise of a round
    if (state_ == kWaiting && irq && cycle >= quiet_from_) {
      state_ = kCaptured;
      ++rises_;
      uint64_t rise = cycle;
      // A rise seen late, because the status bit was set again while the
      // capture was being re-armed, gives no timing.
      bool timed = !was_high;
      apb.read(ALN_INT_STATUS_OFFSET, expect_bit("INT_STATUS with irq_o high", true));
      apb.read(ALN_INT_PENDING_OFFSET, expect_bit("INT_PENDING with irq_o high", true));
      apb.read(ALN_CAPTURE_VALID_OFFSET, expect_bit("CAPTURE_VALID with irq_o high", true));
      apb.read(info_offset(), [this](uint32_t data, bool slverr, uint64_t) {
        last_index_ = static_cast<int>((data & ALN_CAPTURE_LINK_CRC_INFO_INDEX_MASK) >>
                                       ALN_CAPTURE_LINK_CRC_INFO_INDEX_LSB);
        last_kinds_ = (data & ALN_CAPTURE_LINK_CRC_INFO_KINDS_MASK) >> ALN_CAPTURE_LINK_CRC_INFO_KINDS_LSB;
        captured_indices_.push_back(last_index_);
        if (slverr) fail("CAPTURE_INFO read with PSLVERR");
        if (last_kinds_ == 0) fail("CAPTURE_INFO shows no kind");
      });
      apb.read(time_offset(), [this, rise, timed](uint32_t data, bool slverr, uint64_t) {
        // The time register counts from the release of reset, the harness from time zero.
        if (slverr || data <= last_time_ || data > rise) {
          fail("CAPTURE_TIME reads " + std::to_string(data) + " for an error seen at cycle " + std::to_string(rise) +
               ", the capture before read " + std::to_string(last_time_));
        }
        last_time_ = data;

        // irq_o rises one cycle after the status bit, which is set with the
        // capture. Where the time count starts after the release of rst_ni
        // is left to the design, so the distance from the time to the rise
        // is not known, but it must be the same in every round.
        if (!timed) return;
        int64_t offset = static_cast<int64_t>(rise) - static_cast<int64_t>(time_origin_ + data);
        std::printf("cycle %" PRIu64 ": CAPTURE_TIME %u, irq_o rose %" PRId64 " cycles after it\n", rise, data,
                    offset);
        if (time_offset_ >= 0 && offset != time_offset_) {
          fail("irq_o rose " + std::to_string(offset) + " cycles after CAPTURE_TIME " + std::to_string(data) +
               ", " + std::to_string(time_offset_) + " in the first round");
        }
        if (time_offset_ < 0) time_offset_ = offset;
      });
      apb.read(ALN_CAPTURE_OVERFLOW_OFFSET,
               [this](uint32_t data, bool, uint64_t) { last_overflow_ = (data & mask()) != 0; });
      size_t round = static_cast<size_t>(rises_ - 1);
      apb.read(detail_offset(), [this, round, rise, timed](uint32_t data, bool slverr, uint64_t) {
        last_detail_ = data;
        if (slverr) fail("CAPTURE_DETAIL read with PSLVERR");
        std::string why = detail_check_ ? detail_check_(data, round) : "no expected detail word for this class";
        if (!why.empty()) fail("CAPTURE_DETAIL of capture " + std::to_string(round + 1) + " reads 0x" + hex(data) + ": " + why);
        if (!cause_check_) return;
        if (!timed) {
          std::printf("capture %zu of %s: irq_o was already high, no cause latency\n", round + 1,
                      class_name(class_bit_));
          return;
        }
        std::string note;
        std::string late = cause_check_(round, last_index_, last_kinds_, data, rise - 1, note);
        if (!note.empty()) std::printf("capture %zu of %s: %s\n", round + 1, class_name(class_bit_), note.c_str());
        if (!late.empty()) fail("capture " + std::to_string(round + 1) + " " + late);
      });
      if (companion_bit_ >= 0) read_companion(apb, round);
      std::printf("cycle %" PRIu64 ": irq_o rose for %s\n", cycle, class_name(class_bit_));
      return;
    }

    // Clear at the scheduled cycles
    if (next_clear_ < clear_at_.size() && cycle >= clear_at_[next_clear_]) {
      ++next_clear_;
      if (state_ != kCaptured) {
        fail("no rise of irq_o before the clear at cycle " + std::to_string(cycle));
        return;
      }
      state_ = kClearing;
      apb.write(ALN_INT_STATUS_OFFSET, mask(), [this](uint32_t, bool, uint64_t at) {
        cleared_at_ = at;
        quiet_from_ = at + 2;
        state_ = kCleared;
      });
    }
  }

  // End of run: empty when every check held
  std::string check() const {
    if (!enabled()) return "";
    if (!failure_.empty()) return failure_;
    if (rises_ != clear_at_.size() + 1) {
      return std::string("irq_o rose ") + std::to_string(rises_) + " times for " + class_name(class_bit_) +
             ", expected " + std::to_string(clear_at_.size() + 1);
    }
    if (state_ != kCaptured) return "the last capture was never read";
    if (!(last_kinds_ & (1u << kind_))) {
      return std::string("last ") + class_name(class_bit_) + " capture shows kinds 0x" + hex(last_kinds_) +
             ", expected bit " + std::to_string(kind_);
    }
    if (index_from_losses_) {
      for (size_t round = 0; round < captured_indices_.size(); ++round) {
        if (round >= lost_indices_.size()) {
          return std::string("capture ") + std::to_string(round + 1) + " of " + class_name(class_bit_) +
                 " shows index " + std::to_string(captured_indices_[round]) + ", but the fabric lost no cell for it";
        }
        if (captured_indices_[round] != lost_indices_[round]) {
          return std::string("capture ") + std::to_string(round + 1) + " of " + class_name(class_bit_) +
                 " shows index " + std::to_string(captured_indices_[round]) + ", the fabric lost a cell of context " +
                 std::to_string(lost_indices_[round]);
        }
      }
    }
    if (index_ >= 0 && last_index_ != index_) {
      return std::string("last ") + class_name(class_bit_) + " capture shows index " + std::to_string(last_index_) +
             ", expected " + std::to_string(index_);
    }
    return "";
  }

  std::string report() const {
    if (!enabled()) return "";
    return std::string("irq ") + class_name(class_bit_) + ": " + std::to_string(rises_) +
           " rises, last capture index " + std::to_string(last_index_) + " kinds 0x" + hex(last_kinds_) +
           " detail 0x" + hex(last_detail_) +
           (last_overflow_ ? ", overflow set\n" : ", no overflow\n");
  }

 private:
  enum State { kStart, kArming, kWaiting, kCaptured, kClearing, kCleared, kRearming };

  uint32_t mask() const { return 1u << class_bit_; }
  uint32_t companion_mask() const { return companion_bit_ >= 0 ? 1u << companion_bit_ : 0u; }

  static int class_of(const std::string& name) {
    for (int bit = 0; bit < kNumClasses; ++bit) {
      if (name == class_name(bit)) return bit;
    }
    return -1;
  }

  // The companion capture of a round: same index, its time a fixed distance
  // from the checked class's time
  void read_companion(ApbMaster& apb, size_t round) {
    std::string what = std::string(class_name(companion_bit_)) + " beside capture " + std::to_string(round + 1);
    apb.read(ALN_CAPTURE_VALID_OFFSET, [this, what](uint32_t data, bool, uint64_t) {
      if (!(data & companion_mask())) fail("no capture of " + what);
    });
    uint32_t info = ALN_CAPTURE_LINK_CRC_INFO_OFFSET + 8u * companion_bit_;
    apb.read(info, [this, what](uint32_t data, bool, uint64_t) {
      int index = static_cast<int>((data & ALN_CAPTURE_LINK_CRC_INFO_INDEX_MASK) >> ALN_CAPTURE_LINK_CRC_INFO_INDEX_LSB);
      if (index != last_index_) {
        fail("capture of " + what + " shows index " + std::to_string(index) + ", expected " +
             std::to_string(last_index_));
      }
    });
    apb.read(info + 4u, [this, what](uint32_t data, bool, uint64_t) {
      int64_t delta = static_cast<int64_t>(data) - static_cast<int64_t>(last_time_);
      std::printf("capture of %s at CAPTURE_TIME %u, %" PRId64 " cycles from it\n", what.c_str(), data, delta);
      if (delta != companion_delta_) {
        fail("capture of " + what + " " + std::to_string(delta) + " cycles from it, expected " +
             std::to_string(companion_delta_));
      }
    });
  }
  uint32_t info_offset() const { return ALN_CAPTURE_LINK_CRC_INFO_OFFSET + 8u * class_bit_; }
  uint32_t time_offset() const { return ALN_CAPTURE_LINK_CRC_TIME_OFFSET + 8u * class_bit_; }
  uint32_t detail_offset() const { return ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET + 4u * class_bit_; }
  static_assert(ALN_CAPTURE_LINK_DAMPED_DETAIL_OFFSET == ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET + 4u * 17,
                "detail words sit at 4-byte steps");
  static_assert(ALN_CAPTURE_LINK_DAMPED_INFO_OFFSET == ALN_CAPTURE_LINK_CRC_INFO_OFFSET + 8u * 17,
                "capture info and time sit at 8-byte steps");

  ApbMaster::Done expect_bit(const char* what, bool set) {
    return [this, what, set](uint32_t data, bool slverr, uint64_t at) {
      if (slverr || ((data & mask()) != 0) != set) {
        fail(std::string(what) + " reads 0x" + hex(data) + (slverr ? " with PSLVERR" : "") + " at cycle " +
             std::to_string(at));
      }
    };
  }

  // Same, then moves on
  template <typename Next>
  ApbMaster::Done expect_bit(const char* what, bool set, Next next) {
    ApbMaster::Done check = expect_bit(what, set);
    return [check, next](uint32_t data, bool slverr, uint64_t at) {
      check(data, slverr, at);
      next(at);
    };
  }

  void fail(const std::string& reason) {
    if (failure_.empty()) failure_ = "cycle " + std::to_string(now_) + ": " + class_name(class_bit_) + " " + reason;
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "%x", value);
    return text;
  }

  static std::vector<std::string> split(const std::string& text, char separator) {
    std::vector<std::string> parts;
    size_t start = 0;
    for (;;) {
      size_t end = text.find(separator, start);
      parts.push_back(text.substr(start, end - start));
      if (end == std::string::npos) break;
      start = end + 1;
    }
    return parts;
  }

  [[noreturn]] static void bad(const std::string& option, const std::string& value) {
    std::fprintf(stderr, "bad value '%s' for %s\n%s", value.c_str(), option.c_str(), usage());
    std::exit(2);
  }

  int class_bit_ = -1;
  int companion_bit_ = -1;
  int64_t companion_delta_ = 0;
  std::vector<std::pair<int, uint64_t>> rearms_;
  int kind_ = 0;
  int index_ = -1;
  bool index_from_losses_ = false;
  std::vector<int> lost_indices_;
  std::vector<int> captured_indices_;
  std::vector<uint64_t> clear_at_;
  size_t next_clear_ = 0;
  State state_ = kStart;
  uint64_t now_ = 0;
  uint64_t quiet_from_ = 0;
  uint64_t cleared_at_ = 0;
  uint32_t last_time_ = 0;
  uint64_t rises_ = 0;
  int last_index_ = -1;
  uint32_t last_kinds_ = 0;
  uint32_t last_detail_ = 0;
  DetailCheck detail_check_;
  CauseCheck cause_check_;
  uint64_t time_origin_ = 0;
  int64_t time_offset_ = -1;
  bool irq_before_ = false;
  bool last_overflow_ = false;
  std::string failure_;
};

}  // namespace aln
