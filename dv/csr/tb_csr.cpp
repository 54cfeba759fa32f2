// Register block test against the generated header and a cycle model of the counters
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Valn_csr.h"
#include "aln_regs.h"
#include "verilated.h"

namespace {

// Sizes of the build under test
#ifdef ALN_REDUCED
constexpr int kLinks = 4;
constexpr int kContexts = 32;
constexpr int kContextBits = 5;
#else
constexpr int kLinks = 24;
constexpr int kContexts = 512;
constexpr int kContextBits = 9;
#endif
constexpr int kDropContext = kContexts - 12;
constexpr int kTimeoutContext = kContexts - 11;
constexpr int kKindBits = 8;
constexpr int kIncrementBits = 24;
constexpr int kLinkStateBits = 3;

enum Access { RW, RO, W1C, WO };

struct Reg {
  const char* name;
  uint32_t offset;
  uint32_t mask;
  uint32_t reset;
  Access access;
};

const std::vector<Reg> kRegs = {
#define ALN_REG_ROW(name, offset, mask, reset, access) {#name, offset, mask, reset, access},
    ALN_REGISTER_LIST(ALN_REG_ROW)
#undef ALN_REG_ROW
};

VerilatedContext context;
Valn_csr* dut;
uint64_t cycle = 0;
uint64_t reset_end_cycle = 0;
int errors = 0;
std::mt19937_64 rng(20261220);

// Packed-array bit access for plain and wide ports
template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int at = lsb + bit;
    uint64_t one = (value >> bit) & 1u;
    if constexpr (std::is_integral_v<T>) {
      port = (port & ~(T(1) << at)) | (T(one) << at);
    } else {
      uint32_t& word = port[at / 32];
      word = (word & ~(1u << (at % 32))) | (uint32_t(one) << (at % 32));
    }
  }
}

template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int at = lsb + bit;
    uint64_t one;
    if constexpr (std::is_integral_v<T>) {
      one = (port >> at) & 1u;
    } else {
      one = (port[at / 32] >> (at % 32)) & 1u;
    }
    value |= one << bit;
  }
  return value;
}

template <typename T>
void clear_port(T& port) {
  if constexpr (std::is_integral_v<T>) {
    port = 0;
  } else {
    for (size_t word = 0; word < T::Words; ++word) port[word] = 0;
  }
}

void clear_events() {
  clear_port(dut->link_events_i);
  clear_port(dut->link_errors_i);
  clear_port(dut->ctx_cell_index_i);
  clear_port(dut->ctx_cell_events_i);
  clear_port(dut->ctx_timeout_index_i);
  clear_port(dut->ctx_timeout_events_i);
  clear_port(dut->ctx_release_index_i);
  clear_port(dut->ctx_release_events_i);
  clear_port(dut->block_events_i);
  clear_port(dut->block_errors_i);
  clear_port(dut->link_details_i);
  clear_port(dut->ctx_cell_details_i);
  clear_port(dut->ctx_timeout_detail_i);
  clear_port(dut->block_details_i);
}

// Cycle model of what the RTL counts
struct Model {
  std::vector<uint64_t> link = std::vector<uint64_t>(kLinks * ALN_NUM_LINK_CNT);
  std::vector<uint64_t> ctx = std::vector<uint64_t>(kContexts * ALN_NUM_CTX_CNT);
  std::vector<uint64_t> block = std::vector<uint64_t>(ALN_NUM_BLOCK_CNT);
  std::vector<uint64_t> block_increment = std::vector<uint64_t>(ALN_NUM_BLOCK_CNT);
} model;

// The per-cycle driver sets this cycle's event inputs and records them in
// the model; nullptr leaves the inputs quiet.
std::function<void()> driver;

void tick() {
  clear_events();
  if (driver) driver();
  dut->clk_i = 0;
  dut->eval();

  // Block counters add the increments registered one cycle earlier
  for (int counter = 0; counter < int(ALN_NUM_BLOCK_CNT); ++counter) {
    model.block[counter] += model.block_increment[counter];
    model.block_increment[counter] =
        dut->rst_ni ? get_bits(dut->block_events_i, counter * kIncrementBits, kIncrementBits) : 0;
  }
  dut->clk_i = 1;
  dut->eval();
  ++cycle;
  if (cycle > 3000000) {
    std::printf("FAIL csr: watchdog\n");
    std::exit(1);
  }
}

void check(bool ok, const char* what, uint32_t offset, uint64_t seen, uint64_t expected) {
  if (!ok) {
    ++errors;
    if (errors < 40) {
      std::printf("mismatch at cycle %llu: %s at 0x%03x: seen 0x%llx expected 0x%llx\n",
                  (unsigned long long)cycle, what, offset, (unsigned long long)seen,
                  (unsigned long long)expected);
    }
  }
}

// One APB transfer. The access phase is sampled before each edge, and a read
// without wait states returns the register as it was in the setup cycle.
struct Result {
  uint32_t data;
  bool error;
  int waits;
  uint64_t done_cycle;
  std::vector<uint64_t> block_at_sample;
};

Result access(bool write, uint32_t addr, uint32_t data = 0, uint8_t strobe = 0xf) {
  dut->psel_i = 1;
  dut->penable_i = 0;
  dut->pwrite_i = write;
  dut->paddr_i = addr;
  dut->pwdata_i = write ? data : 0;
  dut->pstrb_i = write ? strobe : 0;
  // Read data is registered from the setup cycle
  std::vector<uint64_t> block_at_setup = model.block;
  tick();
  dut->penable_i = 1;
  dut->eval();
  Result result{0, false, 0, 0, {}};
  while (!dut->pready_o) {
    tick();
    dut->eval();
    if (++result.waits > 20000) {
      std::printf("FAIL csr: pready never rose at 0x%03x\n", addr);
      std::exit(1);
    }
  }
  result.data = dut->prdata_o;
  result.error = dut->pslverr_o;
  result.done_cycle = cycle;
  result.block_at_sample = block_at_setup;
  tick();
  dut->psel_i = 0;
  dut->penable_i = 0;
  dut->eval();
  return result;
}

uint32_t read(uint32_t addr) { return access(false, addr).data; }
void write(uint32_t addr, uint32_t data) { access(true, addr, data); }

void idle(int cycles) {
  for (int count = 0; count < cycles; ++count) tick();
}

uint64_t read_window(int table, int entry, int counter) {
  Result select = access(true, ALN_CNT_SELECT_OFFSET,
                         (uint32_t(table) << ALN_CNT_SELECT_TABLE_LSB) |
                             (uint32_t(entry) << ALN_CNT_SELECT_ENTRY_LSB) |
                             (uint32_t(counter) << ALN_CNT_SELECT_COUNTER_LSB));
  Result first = access(false, ALN_CNT_VALUE_LO_OFFSET);
  uint64_t low = first.data;
  // The specification's bound on the snapshot wait
  check(first.done_cycle - select.done_cycle <= uint64_t(kLinks) + 6, "snapshot wait",
        ALN_CNT_VALUE_LO_OFFSET, first.done_cycle - select.done_cycle, kLinks + 6);
  uint64_t high = read(ALN_CNT_VALUE_HI_OFFSET);
  return (high << 32) | low;
}

uint32_t select_value(int table, int entry, int counter) {
  return (uint32_t(table) << ALN_CNT_SELECT_TABLE_LSB) | (uint32_t(entry) << ALN_CNT_SELECT_ENTRY_LSB) |
         (uint32_t(counter) << ALN_CNT_SELECT_COUNTER_LSB);
}

uint32_t block_offset(int counter) { return ALN_BLOCK_MALFORMED_LENGTH_LO_OFFSET + 8 * counter; }
uint32_t capture_offset(int error) { return ALN_CAPTURE_LINK_CRC_INFO_OFFSET + 8 * error; }

// Reset, and an access that starts in the first cycle after reset ends
void reset_and_first_access(int units_ready_after) {
  driver = nullptr;
  dut->rst_ni = 0;
  dut->init_done_i = 0;
  dut->psel_i = 0;
  dut->penable_i = 0;
  dut->pprot_i = 0;
  for (int count = 0; count < 3; ++count) {
    tick();
    check(!dut->pready_o, "pready during reset", 0, dut->pready_o, 0);
  }
  std::fill(model.block.begin(), model.block.end(), 0);
  std::fill(model.block_increment.begin(), model.block_increment.end(), 0);
  std::fill(model.link.begin(), model.link.end(), 0);
  std::fill(model.ctx.begin(), model.ctx.end(), 0);
  dut->rst_ni = 1;
  reset_end_cycle = cycle;

  dut->psel_i = 1;
  dut->penable_i = 0;
  dut->pwrite_i = 0;
  dut->paddr_i = ALN_ID_OFFSET;
  tick();
  dut->penable_i = 1;
  int waits = 0;
  for (;;) {
    if (waits == units_ready_after) dut->init_done_i = 1;
    dut->eval();
    if (dut->pready_o) break;
    check(dut->init_done_i || waits < units_ready_after, "pready before the units", 0, 1, 0);
    tick();
    if (++waits > 20000) {
      std::printf("FAIL csr: first access never completed\n");
      std::exit(1);
    }
  }
  check(waits >= kContexts, "pready before the counter clear", 0, waits, kContexts);
  check(waits > units_ready_after, "pready before the units' init_done", 0, waits,
        units_ready_after);
  check(dut->prdata_o == ALN_ID_RESET && !dut->pslverr_o, "first read after reset",
        ALN_ID_OFFSET, dut->prdata_o, ALN_ID_RESET);
  tick();
  dut->psel_i = 0;
  dut->penable_i = 0;
  tick();
}

void test_reset_values() {
  for (const Reg& reg : kRegs) {
    uint32_t expected = reg.offset == ALN_STATUS_OFFSET ? 1u : reg.reset;
    Result result = access(false, reg.offset);
    check(result.data == expected && !result.error, reg.name, reg.offset, result.data, expected);
    check(result.waits == 0, "wait state on a register read", reg.offset, result.waits, 0);
  }
}

void test_write_read() {
  for (const Reg& reg : kRegs) {
    uint32_t before = reg.offset == ALN_STATUS_OFFSET ? 1u : reg.reset;
    uint32_t pattern = 0xa5c3f00fu ^ (reg.offset * 0x01010101u);
    Result written = access(true, reg.offset, pattern);
    check(!written.error, "write error flag", reg.offset, written.error, 0);
    uint32_t seen = read(reg.offset);
    uint32_t expected = reg.access == RW ? (pattern & reg.mask) : (reg.access == WO ? 0 : before);
    if (reg.offset == ALN_CNT_VALUE_LO_OFFSET || reg.offset == ALN_CNT_VALUE_HI_OFFSET) continue;
    check(seen == expected, reg.name, reg.offset, seen, expected);
  }
  for (const Reg& reg : kRegs) {
    if (reg.access == RW) write(reg.offset, reg.reset);
  }

  // Byte strobes
  write(ALN_POOL_BYTES_OFFSET, 0);
  access(true, ALN_POOL_BYTES_OFFSET, 0x00ffffff, 0x1);
  check(read(ALN_POOL_BYTES_OFFSET) == 0xff, "byte strobe", ALN_POOL_BYTES_OFFSET,
        read(ALN_POOL_BYTES_OFFSET), 0xff);
  write(ALN_POOL_BYTES_OFFSET, ALN_POOL_BYTES_RESET);

  // Every address that is not in the table answers with an error
  std::vector<bool> mapped(1024, false);
  for (const Reg& reg : kRegs) mapped[reg.offset / 4] = true;
  for (uint32_t word = 0; word < 1024; ++word) {
    if (mapped[word]) continue;
    Result result = access(false, word * 4);
    check(result.error, "pslverr on unmapped read", word * 4, result.error, 1);
    if (word % 16 == 3) {
      result = access(true, word * 4, 0xffffffffu);
      check(result.error, "pslverr on unmapped write", word * 4, result.error, 1);
    }
  }
}

// Block counters: the low half is read while the counter moves every
// cycle, and the high half read later must belong to the same value.
void test_block_counters() {
  const int counter = ALN_BLOCK_CNT_CREDIT_RECEIVED_BYTES;
  driver = [counter] {
    put_bits(dut->block_events_i, counter * kIncrementBits, kIncrementBits, 0xfff000);
  };
  idle(300);
  for (int round = 0; round < 400; ++round) {
    Result low = access(false, block_offset(counter));
    uint64_t at_read = low.block_at_sample[counter];
    idle(int(rng() % 5));
    Result high = access(false, block_offset(counter) + 4);
    uint64_t seen = (uint64_t(high.data) << 32) | low.data;
    check(low.data == uint32_t(at_read), "block counter low half at the read", block_offset(counter),
          low.data, uint32_t(at_read));
    check(seen == at_read, "block counter read as a pair", block_offset(counter), seen, at_read);
  }
  driver = nullptr;
  idle(4);

  // Every counter, with the high half read alone
  for (int index = 0; index < int(ALN_NUM_BLOCK_CNT); ++index) {
    uint64_t high = read(block_offset(index) + 4);
    uint64_t low = read(block_offset(index));
    uint64_t seen = (uint64_t(read(block_offset(index) + 4)) << 32) | low;
    check(seen == model.block[index], "block counter", block_offset(index), seen,
          model.block[index]);
    check(high == (model.block[index] >> 32), "block counter high half alone",
          block_offset(index) + 4, high, model.block[index] >> 32);
  }
}

// Per-link counters under random events, snapshots taken during traffic
void test_link_counters() {
  driver = [] {
    for (int link = 0; link < kLinks; ++link) {
      uint64_t bits = rng() & rng();
      for (int counter = 0; counter < int(ALN_NUM_LINK_CNT); ++counter) {
        bool pulse = (counter == ALN_LINK_CNT_WORDS_SENT) ? true : ((bits >> counter) & 1u);
        if (pulse) {
          put_bits(dut->link_events_i, link * ALN_NUM_LINK_CNT + counter, 1, 1);
          ++model.link[link * ALN_NUM_LINK_CNT + counter];
        }
      }
    }
  };
  idle(200);
  for (int round = 0; round < 200; ++round) {
    int link = int(rng() % kLinks);
    int counter = int(rng() % ALN_NUM_LINK_CNT);
    uint64_t before = model.link[link * ALN_NUM_LINK_CNT + counter];
    uint64_t seen = read_window(0, link, counter);
    uint64_t after = model.link[link * ALN_NUM_LINK_CNT + counter];
    check(seen >= before && seen <= after, "link counter snapshot in traffic", 0x304, seen, before);
  }
  driver = nullptr;
  idle(2 * kLinks + 8);
  for (int link = 0; link < kLinks; ++link) {
    for (int counter = 0; counter < int(ALN_NUM_LINK_CNT); ++counter) {
      uint64_t expected = model.link[link * ALN_NUM_LINK_CNT + counter];
      uint64_t seen = read_window(0, link, counter);
      check(seen == expected, "link counter", uint32_t(link << 8 | counter), seen, expected);
    }
  }
  // Counters beyond the table read as zero
  check(read_window(0, kLinks, 0) == 0, "link beyond the table", 0x304, 1, 0);
  check(read_window(0, 0, ALN_NUM_LINK_CNT) == 0, "counter beyond the table", 0x304, 1, 0);
}

// A second CNT_SELECT right behind the first abandons the first snapshot.
// The pair is written at every phase of the sweep, and the window must show
// the second counter within the usual wait.
void test_select_again() {
  const int link = 2;
  const int first = ALN_LINK_CNT_WORDS_SENT;
  const int second = ALN_LINK_CNT_LINK_UPS;
  int pulses = 0;
  driver = [&pulses] {
    put_bits(dut->link_events_i, link * ALN_NUM_LINK_CNT + first, 1, 1);
    ++model.link[link * ALN_NUM_LINK_CNT + first];
    if (pulses++ % 3 == 0) {
      put_bits(dut->link_events_i, link * ALN_NUM_LINK_CNT + second, 1, 1);
      ++model.link[link * ALN_NUM_LINK_CNT + second];
    }
  };
  idle(5 * kLinks);
  driver = nullptr;
  idle(2 * kLinks + 8);

  const uint64_t expected = model.link[link * ALN_NUM_LINK_CNT + second];
  for (int phase = 0; phase <= 2 * kLinks; ++phase) {
    idle(phase);
    access(true, ALN_CNT_SELECT_OFFSET, select_value(0, link, first));
    Result again = access(true, ALN_CNT_SELECT_OFFSET, select_value(0, link, second));
    Result low = access(false, ALN_CNT_VALUE_LO_OFFSET);
    Result high = access(false, ALN_CNT_VALUE_HI_OFFSET);
    uint64_t seen = (uint64_t(high.data) << 32) | low.data;
    check(seen == expected, "snapshot after a second select", uint32_t(phase), seen, expected);
    check(low.done_cycle - again.done_cycle <= uint64_t(kLinks) + 6, "wait after a second select",
          ALN_CNT_VALUE_LO_OFFSET, low.done_cycle - again.done_cycle, kLinks + 6);
  }
}

// Per-context counters, with runs of one context on one lane to exercise
// the forwarding of the read-modify-write pipeline
void test_context_counters() {
  int hot = 17;
  driver = [&hot] {
    int first = (rng() % 4 == 0) ? hot : int(rng() % kContexts);
    int second = int(rng() % kContexts);
    if (second == first) second = (first + 1) % kContexts;
    if (rng() % 64 == 0) hot = int(rng() % kContexts);
    int contexts[2] = {first, second};
    for (int lane = 0; lane < 2; ++lane) {
      if (rng() % 8 == 0) continue;
      int column = int(rng() % ALN_NUM_CTX_CELL);
      put_bits(dut->ctx_cell_index_i, lane * kContextBits, kContextBits, contexts[lane]);
      put_bits(dut->ctx_cell_events_i, lane * ALN_NUM_CTX_CELL + column, 1, 1);
      static const int kCellCounter[] = {ALN_CTX_CNT_ACCEPTED, ALN_CTX_CNT_DUPLICATES,
                                         ALN_CTX_CNT_OUT_OF_WINDOW, ALN_CTX_CNT_WRONG_SESSION};
      ++model.ctx[contexts[lane] * ALN_NUM_CTX_CNT + kCellCounter[column]];
    }
    int timeout = (rng() % 2) ? hot : int(rng() % kContexts);
    uint32_t timeout_bits = uint32_t(rng() % 8);
    dut->ctx_timeout_index_i = timeout;
    dut->ctx_timeout_events_i = timeout_bits;
    static const int kTimeoutCounter[] = {ALN_CTX_CNT_TIMEOUTS, ALN_CTX_CNT_PACKETS_LOST,
                                          ALN_CTX_CNT_DISCARDED};
    for (int column = 0; column < int(ALN_NUM_CTX_TIMEOUT); ++column) {
      if ((timeout_bits >> column) & 1u) ++model.ctx[timeout * ALN_NUM_CTX_CNT + kTimeoutCounter[column]];
    }
    if (rng() % 3) {
      int release = (rng() % 2) ? hot : int(rng() % kContexts);
      dut->ctx_release_index_i = release;
      dut->ctx_release_events_i = 1;
      ++model.ctx[release * ALN_NUM_CTX_CNT + ALN_CTX_CNT_PACKETS_DELIVERED];
    }
  };
  idle(20000);
  // Snapshots during traffic lie between the counts at the select and at the read
  for (int round = 0; round < 100; ++round) {
    int entry = (round % 2) ? hot : int(rng() % kContexts);
    int counter = int(rng() % ALN_NUM_CTX_CNT);
    uint64_t before = model.ctx[entry * ALN_NUM_CTX_CNT + counter];
    uint64_t seen = read_window(1, entry, counter);
    uint64_t after = model.ctx[entry * ALN_NUM_CTX_CNT + counter];
    check(seen + 4 >= before && seen <= after, "context counter snapshot in traffic", 0x304, seen,
          before);
  }
  driver = nullptr;
  idle(8);
  for (int entry = 0; entry < kContexts; ++entry) {
    for (int counter = 0; counter < int(ALN_NUM_CTX_CNT); ++counter) {
      uint64_t expected = model.ctx[entry * ALN_NUM_CTX_CNT + counter];
      uint64_t seen = read_window(1, entry, counter);
      check(seen == expected, "context counter", uint32_t(entry << 4 | counter), seen, expected);
    }
  }
}

void pulse_link_error(std::initializer_list<int> links, int error, uint32_t kinds) {
  driver = [links, error, kinds] {
    for (int link : links) {
      put_bits(dut->link_errors_i, (link * ALN_NUM_LINK_ERR + error) * kKindBits, kKindBits, kinds);
      put_bits(dut->link_details_i, (link * ALN_NUM_LINK_ERR + error) * 32, 32,
               0xd0000000u | (error << 8) | link);
    }
  };
  tick();
  driver = nullptr;
  idle(3);
}

// Capture, overflow, re-arm, and the interrupt registers
void test_capture_and_interrupts() {
  const uint32_t crc = 1u << ALN_ERR_LINK_CRC;
  write(ALN_INT_ENABLE_OFFSET, 0);
  write(ALN_INT_STATUS_OFFSET, 0xffffffffu);
  write(ALN_CAPTURE_VALID_OFFSET, 0xffffffffu);
  check(read(ALN_INT_STATUS_OFFSET) == 0, "status after clear", ALN_INT_STATUS_OFFSET, 1, 0);

  // First error of the class, two links in one cycle
  uint64_t fired = cycle - reset_end_cycle;
  pulse_link_error({kLinks - 1, 1}, ALN_LINK_ERR_LINK_CRC, 0x2);
  uint32_t info = read(capture_offset(ALN_ERR_LINK_CRC));
  uint32_t time = read(capture_offset(ALN_ERR_LINK_CRC) + 4);
  check(info == ((0x2u << ALN_CAPTURE_LINK_CRC_INFO_KINDS_LSB) | 1u), "capture of the lowest link",
        capture_offset(ALN_ERR_LINK_CRC), info, (0x2u << 16) | 1u);
  check(time >= uint32_t(fired) && time <= uint32_t(fired) + 4, "capture time",
        capture_offset(ALN_ERR_LINK_CRC) + 4, time, fired);
  check(read(ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET) == 0xd0000001u, "capture detail",
        ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET, read(ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET), 0xd0000001u);
  check(read(ALN_CAPTURE_VALID_OFFSET) == crc, "capture valid", ALN_CAPTURE_VALID_OFFSET,
        read(ALN_CAPTURE_VALID_OFFSET), crc);
  check(read(ALN_CAPTURE_OVERFLOW_OFFSET) == crc, "overflow for the second link",
        ALN_CAPTURE_OVERFLOW_OFFSET, read(ALN_CAPTURE_OVERFLOW_OFFSET), crc);
  check(read(ALN_INT_STATUS_OFFSET) == crc, "raw status", ALN_INT_STATUS_OFFSET,
        read(ALN_INT_STATUS_OFFSET), crc);
  check(read(ALN_INT_PENDING_OFFSET) == 0 && !dut->irq_o, "no interrupt while disabled",
        ALN_INT_PENDING_OFFSET, dut->irq_o, 0);

  // A later error keeps the capture
  pulse_link_error({2}, ALN_LINK_ERR_LINK_CRC, 0x1);
  check((read(capture_offset(ALN_ERR_LINK_CRC)) & 0x1ff) == 1, "capture kept",
        capture_offset(ALN_ERR_LINK_CRC), read(capture_offset(ALN_ERR_LINK_CRC)), 1);

  // Re-arm, then a single error
  write(ALN_CAPTURE_VALID_OFFSET, crc);
  check(read(ALN_CAPTURE_VALID_OFFSET) == 0 && read(ALN_CAPTURE_OVERFLOW_OFFSET) == 0, "re-arm",
        ALN_CAPTURE_VALID_OFFSET, read(ALN_CAPTURE_VALID_OFFSET), 0);
  pulse_link_error({kLinks - 1}, ALN_LINK_ERR_LINK_CRC, 0x1);
  uint32_t rearmed = (0x1u << 16) | uint32_t(kLinks - 1);
  check(read(capture_offset(ALN_ERR_LINK_CRC)) == rearmed, "capture after re-arm",
        capture_offset(ALN_ERR_LINK_CRC), read(capture_offset(ALN_ERR_LINK_CRC)), rearmed);
  check(read(ALN_CAPTURE_OVERFLOW_OFFSET) == 0, "no overflow after re-arm",
        ALN_CAPTURE_OVERFLOW_OFFSET, read(ALN_CAPTURE_OVERFLOW_OFFSET), 0);

  // Enable, pending, irq_o as a level, write one to clear
  write(ALN_INT_ENABLE_OFFSET, crc);
  check(read(ALN_INT_PENDING_OFFSET) == crc, "pending", ALN_INT_PENDING_OFFSET,
        read(ALN_INT_PENDING_OFFSET), crc);
  check(dut->irq_o, "irq_o with an enabled status bit", 0, dut->irq_o, 1);
  write(ALN_INT_STATUS_OFFSET, crc);
  tick();
  check(!dut->irq_o && read(ALN_INT_STATUS_OFFSET) == 0, "irq_o after the clear", 0, dut->irq_o, 0);

  // An error in the cycle of the clear keeps the bit
  dut->psel_i = 1;
  dut->penable_i = 0;
  dut->pwrite_i = 1;
  dut->paddr_i = ALN_INT_STATUS_OFFSET;
  dut->pwdata_i = crc;
  dut->pstrb_i = 0xf;
  tick();
  dut->penable_i = 1;
  // The event input is registered once inside the block, so it is driven one
  // cycle ahead of the access phase.
  driver = [] { put_bits(dut->link_errors_i, (2 * ALN_NUM_LINK_ERR + ALN_LINK_ERR_LINK_CRC) * kKindBits, kKindBits, 1); };
  tick();
  driver = nullptr;
  dut->psel_i = 0;
  dut->penable_i = 0;
  idle(3);
  check(read(ALN_INT_STATUS_OFFSET) == crc, "error in the cycle of the clear", ALN_INT_STATUS_OFFSET,
        read(ALN_INT_STATUS_OFFSET), crc);
  write(ALN_INT_STATUS_OFFSET, crc);
  write(ALN_INT_ENABLE_OFFSET, 0);

  // Every error class raises its own status bit and capture
  write(ALN_CAPTURE_VALID_OFFSET, 0xffffffffu);
  for (int error = 0; error < int(ALN_NUM_LINK_ERR); ++error) {
    pulse_link_error({kLinks - 1}, error, 0x1);
  }
  driver = [] {
    put_bits(dut->ctx_cell_index_i, 1 * kContextBits, kContextBits, kDropContext);
    put_bits(dut->ctx_cell_events_i, 1 * ALN_NUM_CTX_CELL + ALN_CTX_CELL_DUPLICATES, 1, 1);
    put_bits(dut->ctx_cell_details_i, 32, 32, 0xc1000000u);
    dut->ctx_timeout_index_i = kTimeoutContext;
    dut->ctx_timeout_events_i = 1u << ALN_CTX_TIMEOUT_TIMEOUTS;
    dut->ctx_timeout_detail_i = 0xc2000000u;
    for (int error = 0; error < int(ALN_NUM_BLOCK_ERR); ++error) {
      put_bits(dut->block_errors_i, error * kKindBits, kKindBits, 0x4);
      put_bits(dut->block_details_i, error * 32, 32, 0xb0000000u | error);
    }
  };
  tick();
  driver = nullptr;
  idle(3);
  uint32_t all = (1u << ALN_NUM_ERR) - 1;
  check(read(ALN_INT_STATUS_OFFSET) == all, "every class raises status", ALN_INT_STATUS_OFFSET,
        read(ALN_INT_STATUS_OFFSET), all);
  check(read(ALN_CAPTURE_VALID_OFFSET) == all, "every class captures", ALN_CAPTURE_VALID_OFFSET,
        read(ALN_CAPTURE_VALID_OFFSET), all);
  check((read(capture_offset(ALN_ERR_CONTEXT_DROP)) & 0x1ff) == kDropContext,
        "context of a dropped cell", capture_offset(ALN_ERR_CONTEXT_DROP),
        read(capture_offset(ALN_ERR_CONTEXT_DROP)), kDropContext);
  check((read(capture_offset(ALN_ERR_CONTEXT_TIMEOUT)) & 0x1ff) == kTimeoutContext,
        "context of a timeout", capture_offset(ALN_ERR_CONTEXT_TIMEOUT),
        read(capture_offset(ALN_ERR_CONTEXT_TIMEOUT)), kTimeoutContext);
  check(read(capture_offset(ALN_ERR_TM_ERROR)) == (0x4u << 16), "block capture kinds",
        capture_offset(ALN_ERR_TM_ERROR), read(capture_offset(ALN_ERR_TM_ERROR)), 0x4u << 16);
  for (int error = 0; error < int(ALN_NUM_ERR); ++error) {
    uint32_t detail = read(ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET + 4 * error);
    uint32_t expected = 0;
    static const int kLinkErrors[] = {ALN_ERR_LINK_CRC,      ALN_ERR_LINK_FRAMING,
                                      ALN_ERR_LINK_PROTOCOL, ALN_ERR_LINK_MALFORMED,
                                      ALN_ERR_RING_ECC_CORRECTED, ALN_ERR_RING_ECC_UNCORRECTABLE,
                                      ALN_ERR_LINK_RETRAIN,  ALN_ERR_LINK_FAILED,
                                      ALN_ERR_LINK_DAMPED};
    static_assert(sizeof(kLinkErrors) / sizeof(kLinkErrors[0]) == ALN_NUM_LINK_ERR,
                  "link classes of the header");
    for (int link_error = 0; link_error < int(ALN_NUM_LINK_ERR); ++link_error) {
      if (kLinkErrors[link_error] == error) {
        expected = 0xd0000000u | (uint32_t(link_error) << 8) | uint32_t(kLinks - 1);
      }
    }
    if (error == int(ALN_ERR_CONTEXT_DROP)) expected = 0xc1000000u;
    if (error == int(ALN_ERR_CONTEXT_TIMEOUT)) expected = 0xc2000000u;
    static const int kBlockErrors[] = {ALN_ERR_SPRAY_DROP, ALN_ERR_TM_ERROR, ALN_ERR_CREDIT_ERROR,
                                       ALN_ERR_BUFFER_ECC_CORRECTED,
                                       ALN_ERR_BUFFER_ECC_UNCORRECTABLE, ALN_ERR_REASM_ERROR,
                                       ALN_ERR_CONTROL_DROPPED};
    for (int block = 0; block < int(ALN_NUM_BLOCK_ERR); ++block) {
      if (kBlockErrors[block] == error) expected = 0xb0000000u | uint32_t(block);
    }
    check(detail == expected, "detail of every class", ALN_CAPTURE_LINK_CRC_DETAIL_OFFSET + 4 * error,
          detail, expected);
  }
  write(ALN_INT_ENABLE_OFFSET, all);
  tick();
  check(dut->irq_o, "irq_o for every class", 0, dut->irq_o, 1);
  write(ALN_INT_STATUS_OFFSET, all);
  tick();
  check(!dut->irq_o, "irq_o after clearing every class", 0, dut->irq_o, 0);
  write(ALN_INT_ENABLE_OFFSET, 0);
}

// Both merge lanes drop a cell in one cycle: lane 0 is captured with its own
// kinds and detail, and lane 1 sets the overflow.
void test_context_lanes() {
  const uint32_t drop = 1u << ALN_ERR_CONTEXT_DROP;
  write(ALN_CAPTURE_VALID_OFFSET, 0xffffffffu);
  driver = [] {
    put_bits(dut->ctx_cell_index_i, 0, kContextBits, kContexts - 1);
    put_bits(dut->ctx_cell_events_i, ALN_CTX_CELL_OUT_OF_WINDOW, 1, 1);
    put_bits(dut->ctx_cell_details_i, 0, 32, 0xc0000007u);
    put_bits(dut->ctx_cell_index_i, kContextBits, kContextBits, 3);
    put_bits(dut->ctx_cell_events_i, ALN_NUM_CTX_CELL + ALN_CTX_CELL_DUPLICATES, 1, 1);
    put_bits(dut->ctx_cell_details_i, 32, 32, 0xc1000003u);
  };
  tick();
  driver = nullptr;
  idle(3);
  uint32_t expected = (1u << (ALN_CTX_CELL_OUT_OF_WINDOW + ALN_CAPTURE_CONTEXT_DROP_INFO_KINDS_LSB)) |
                      uint32_t(kContexts - 1);
  check(read(capture_offset(ALN_ERR_CONTEXT_DROP)) == expected, "lane 0 captured",
        capture_offset(ALN_ERR_CONTEXT_DROP), read(capture_offset(ALN_ERR_CONTEXT_DROP)), expected);
  check(read(ALN_CAPTURE_CONTEXT_DROP_DETAIL_OFFSET) == 0xc0000007u, "lane 0 detail",
        ALN_CAPTURE_CONTEXT_DROP_DETAIL_OFFSET, read(ALN_CAPTURE_CONTEXT_DROP_DETAIL_OFFSET),
        0xc0000007u);
  check((read(ALN_CAPTURE_OVERFLOW_OFFSET) & drop) != 0, "lane 1 sets the overflow",
        ALN_CAPTURE_OVERFLOW_OFFSET, read(ALN_CAPTURE_OVERFLOW_OFFSET), drop);
  write(ALN_CAPTURE_VALID_OFFSET, 0xffffffffu);
  write(ALN_INT_STATUS_OFFSET, 0xffffffffu);
}

// The injection fields sit at the bottom of regs_o, and each arm bit of
// ECC_INJECT_ARM gives a pulse of exactly one cycle.
constexpr int kInjectWidth = 28;

uint64_t inject_port() { return get_bits(dut->regs_o, 0, kInjectWidth); }

void test_ecc_inject() {
  const uint32_t fields = (136u << ALN_ECC_INJECT_BIT0_LSB) | (0x5au << ALN_ECC_INJECT_BIT1_LSB) |
                          (0x9u << ALN_ECC_INJECT_WORD_LSB) | ALN_ECC_INJECT_DOUBLE_MASK |
                          (uint32_t(kLinks - 1) << ALN_ECC_INJECT_LINK_LSB);
  write(ALN_ECC_INJECT_OFFSET, fields);
  uint64_t held = uint64_t(136) | (uint64_t(0x5a) << 8) | (uint64_t(0x9) << 16) | (uint64_t(1) << 20) |
                  (uint64_t(kLinks - 1) << 21);
  check(inject_port() == held, "injection fields toward the units", ALN_ECC_INJECT_OFFSET,
        inject_port(), held);
  for (uint32_t arm = 1; arm <= 3; ++arm) {
    write(ALN_ECC_INJECT_ARM_OFFSET, arm);
    // The access phase has just completed, so the pulse is visible now
    int pulses = 0;
    for (int count = 0; count < 6; ++count) {
      uint64_t port = inject_port();
      uint64_t bits = port >> 26;
      if (bits) {
        ++pulses;
        uint64_t expected = ((arm & 1u) ? 2u : 0u) | ((arm & 2u) ? 1u : 0u);
        check(bits == expected, "arm bits", ALN_ECC_INJECT_ARM_OFFSET, bits, expected);
      }
      check((port & ((uint64_t(1) << 26) - 1)) == held, "fields held while armed",
            ALN_ECC_INJECT_OFFSET, port, held);
      tick();
    }
    check(pulses == 1, "one arm pulse per write", ALN_ECC_INJECT_ARM_OFFSET, pulses, 1);
  }
  // A write with the byte lane disabled arms nothing
  access(true, ALN_ECC_INJECT_ARM_OFFSET, 3, 0xe);
  int pulses = 0;
  for (int count = 0; count < 4; ++count) {
    if (inject_port() >> 26) ++pulses;
    tick();
  }
  check(pulses == 0, "arm with its byte strobe low", ALN_ECC_INJECT_ARM_OFFSET, pulses, 0);
  check(read(ALN_ECC_INJECT_ARM_OFFSET) == 0, "arm reads zero", ALN_ECC_INJECT_ARM_OFFSET,
        read(ALN_ECC_INJECT_ARM_OFFSET), 0);
  write(ALN_ECC_INJECT_OFFSET, 0);
}

void test_link_state() {
  for (int link = 0; link < kLinks; ++link) {
    put_bits(dut->link_state_i, link * kLinkStateBits, kLinkStateBits, uint64_t((link * 5) % 6));
  }
  for (int reg = 0; reg < 3; ++reg) {
    uint32_t expected = 0;
    for (int slot = 0; slot < 8 && reg * 8 + slot < kLinks; ++slot) {
      expected |= uint32_t(((reg * 8 + slot) * 5) % 6) << (4 * slot);
    }
    uint32_t offset = ALN_LINK_STATE_0_OFFSET + 4 * reg;
    check(read(offset) == expected, "link states", offset, read(offset), expected);
  }
  clear_port(dut->link_state_i);
}

}  // namespace

int main(int argc, char** argv) {
  context.commandArgs(argc, argv);
  dut = new Valn_csr(&context);

  // --test select_again runs that test alone after a reset
  for (int index = 1; index < argc; ++index) {
    if (std::string(argv[index]) != "--test") continue;
    if (index + 1 >= argc || std::string(argv[index + 1]) != "select_again") {
      std::printf("FAIL csr: unknown test\n");
      return 1;
    }
    reset_and_first_access(40);
    test_select_again();
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif
    if (errors) {
      std::printf("FAIL csr select_again: %d mismatches\n", errors);
      return 1;
    }
    std::printf("PASS csr select_again\n");
    return 0;
  }

  reset_and_first_access(40);
  test_reset_values();
  test_write_read();
  test_block_counters();
  test_link_counters();
  test_context_counters();
  test_capture_and_interrupts();
  test_context_lanes();
  test_ecc_inject();
  test_link_state();

  // A second reset under traffic clears every counter; this time the units
  // finish after the counter tables.
  driver = [] {
    put_bits(dut->block_events_i, 0, kIncrementBits, 3);
    put_bits(dut->link_events_i, 0, 1, 1);
  };
  idle(50);
  reset_and_first_access(3000);
  test_reset_values();
  check(read(block_offset(0)) == 0, "block counter after reset", block_offset(0), 1, 0);
  check(read_window(0, 0, 0) == 0, "link counter after reset", 0x304, 1, 0);
  check(read_window(1, 17, ALN_CTX_CNT_PACKETS_DELIVERED) == 0, "context counter after reset",
        0x304, 1, 0);

  dut->final();
#if VM_COVERAGE
  context.coveragep()->write();
#endif
  if (errors) {
    std::printf("FAIL csr: %d mismatches\n", errors);
    return 1;
  }
  std::printf("PASS csr\n");
  return 0;
}
