// aln_crc32_128 against zlib's crc32 over every byte count and multi-word messages
#include <csignal>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <unistd.h>
#include <zlib.h>

#include "Valn_crc32_128.h"
#include "verilated.h"

namespace {

constexpr uint32_t kSeedCrcWords = 0xC3C32004u;
constexpr int kWordsPerCount = 4000;
constexpr int kMessages = 3000;
constexpr int kMaxMessageBytes = 600;
constexpr unsigned kWatchdogSeconds = 60;

void Fail(const std::string& reason) {
  std::printf("FAIL lib_crc32: %s\n", reason.c_str());
  std::fflush(stdout);
  std::exit(1);
}

void Watchdog(int) {
  const char message[] = "FAIL lib_crc32: watchdog expired\n";
  (void)!write(1, message, sizeof(message) - 1);
  _exit(1);
}

// zlib takes and returns the register inverted
uint32_t ZlibStep(uint32_t reg, const uint8_t* bytes, unsigned count) {
  return ~static_cast<uint32_t>(crc32(~reg & 0xFFFFFFFFu, bytes, count));
}

uint32_t DutStep(Valn_crc32_128& dut, uint32_t reg, const uint8_t* bytes, unsigned count,
                 std::mt19937& rng) {
  // Bytes past the count are filled with noise that must be ignored
  uint8_t word[16];
  for (unsigned index = 0; index < 16; ++index) {
    word[index] = index < count ? bytes[index] : static_cast<uint8_t>(rng());
  }
  for (unsigned lane = 0; lane < 4; ++lane) {
    dut.data_i[lane] = word[4 * lane] | (word[4 * lane + 1] << 8) | (word[4 * lane + 2] << 16) |
                       (static_cast<uint32_t>(word[4 * lane + 3]) << 24);
  }
  dut.crc_i = reg;
  dut.nbytes_i = count;
  dut.eval();
  return dut.crc_o;
}

}  // namespace

int main(int argc, char** argv) {
  std::signal(SIGALRM, Watchdog);
  alarm(kWatchdogSeconds);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Valn_crc32_128 dut{context.get()};
  std::mt19937 rng{kSeedCrcWords};

  // Check value
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  const uint32_t check = ~DutStep(dut, 0xFFFFFFFFu, check_string, 9, rng);
  if (check != 0xCBF43926u) {
    char text[80];
    std::snprintf(text, sizeof(text), "check value %08x, expected cbf43926", check);
    Fail(text);
  }

  // One word at every byte count, random register
  for (unsigned count = 1; count <= 16; ++count) {
    for (int word = 0; word < kWordsPerCount; ++word) {
      uint8_t bytes[16];
      for (auto& value : bytes) value = static_cast<uint8_t>(rng());
      const uint32_t reg = word == 0 ? 0xFFFFFFFFu : rng();
      const uint32_t expected = ZlibStep(reg, bytes, count);
      const uint32_t got = DutStep(dut, reg, bytes, count, rng);
      if (got != expected) {
        char text[120];
        std::snprintf(text, sizeof(text), "%u bytes, register %08x: got %08x, expected %08x",
                      count, reg, got, expected);
        Fail(text);
      }
    }
  }

  // A count of zero leaves the register alone
  {
    uint8_t bytes[16] = {};
    const uint32_t reg = rng();
    if (DutStep(dut, reg, bytes, 0, rng) != reg) Fail("zero byte count changed the register");
  }

  // Multi-word messages, full words then a short tail, and random word splits
  for (int message = 0; message < kMessages; ++message) {
    const unsigned length = 1 + rng() % kMaxMessageBytes;
    std::vector<uint8_t> bytes(length);
    for (auto& value : bytes) value = static_cast<uint8_t>(rng());
    const bool random_split = message % 2 == 1;
    uint32_t reg = 0xFFFFFFFFu;
    unsigned offset = 0;
    while (offset < length) {
      unsigned count = random_split ? 1 + rng() % 16 : 16;
      if (count > length - offset) count = length - offset;
      reg = DutStep(dut, reg, bytes.data() + offset, count, rng);
      offset += count;
    }
    const uint32_t expected = static_cast<uint32_t>(crc32(0, bytes.data(), length));
    if (~reg != expected) {
      char text[120];
      std::snprintf(text, sizeof(text), "message %d of %u bytes: got %08x, expected %08x", message,
                    length, ~reg, expected);
      Fail(text);
    }
  }

  dut.final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  std::printf("%d single words, %d messages\n", 16 * kWordsPerCount, kMessages);
  std::printf("PASS lib_crc32\n");
  return 0;
}
