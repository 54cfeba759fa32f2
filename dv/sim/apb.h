// APB4 master for the register file
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>

namespace aln {

struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
};

class ApbMaster {
 public:
  using Done = std::function<void(uint32_t rdata, bool slverr, uint64_t cycle)>;

  void write(uint32_t address, uint32_t data, Done done = nullptr, uint32_t strobe = 0xf) {
    queue_.push_back({true, address, data, strobe, std::move(done)});
  }
  void read(uint32_t address, Done done) {
    queue_.push_back({false, address, 0, 0, std::move(done)});
  }

  // Setup phase in the cycle a transfer is taken from the queue, access
  // phase from the next cycle until pready.
  void drive(ApbPins& pins, uint64_t cycle) {
    if (phase_ == kIdle && !queue_.empty()) {
      current_ = queue_.front();
      queue_.pop_front();
      phase_ = kSetup;
      wait_ = 0;
      setup_cycle_ = cycle;
    }
    pins = ApbPins();
    if (phase_ == kIdle) return;
    pins.psel = true;
    pins.penable = phase_ == kAccess;
    pins.pwrite = current_.write;
    pins.paddr = current_.address;
    pins.pwdata = current_.write ? current_.data : 0;
    pins.pstrb = current_.write ? current_.strobe : 0;
  }

  void edge(bool pready, uint32_t prdata, bool pslverr, uint64_t cycle) {
    if (phase_ == kSetup) {
      phase_ = kAccess;
      return;
    }
    if (phase_ != kAccess) return;
    if (!pready) {
      ++wait_;
      return;
    }
    phase_ = kIdle;
    ++done_count_;
    if (current_.done) current_.done(prdata, pslverr, cycle);
  }

  // A reset of the block abandons the transfer in progress.
  void abandon() {
    phase_ = kIdle;
    queue_.clear();
  }

  bool idle() const { return phase_ == kIdle && queue_.empty(); }
  bool in_setup() const { return phase_ == kSetup; }
  uint64_t wait_cycles() const { return wait_; }
  uint64_t setup_cycle() const { return setup_cycle_; }
  uint64_t done_count() const { return done_count_; }

 private:
  struct Transfer {
    bool write;
    uint32_t address;
    uint32_t data;
    uint32_t strobe;
    Done done;
  };
  enum Phase { kIdle, kSetup, kAccess };
  std::deque<Transfer> queue_;
  Transfer current_{};
  Phase phase_ = kIdle;
  uint64_t wait_ = 0;
  uint64_t setup_cycle_ = 0;
  uint64_t done_count_ = 0;
};

}  // namespace aln
