// aln_crc16 against a bitwise CRC-16/IBM-3740
#include <unistd.h>

#include <csignal>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vtb_aln_crc16.h"
#include "verilated.h"

namespace {

constexpr uint32_t kSeedControlWords = 0xC16C0005u;
constexpr int kControlWords = 50000;
constexpr unsigned kWatchdogSeconds = 60;

void Fail(const std::string& reason) {
  std::printf("FAIL lib_crc16: %s\n", reason.c_str());
  std::fflush(stdout);
  std::exit(1);
}

void Watchdog(int) {
  const char message[] = "FAIL lib_crc16: watchdog expired\n";
  (void)!write(1, message, sizeof(message) - 1);
  _exit(1);
}

uint16_t Crc16Bitwise(const uint8_t* bytes, unsigned count) {
  uint16_t reg = 0xFFFF;
  for (unsigned index = 0; index < count; ++index) {
    for (int bit = 7; bit >= 0; --bit) {
      const bool feedback = ((reg >> 15) ^ (bytes[index] >> bit)) & 1;
      reg = static_cast<uint16_t>(reg << 1);
      if (feedback) reg ^= 0x1021;
    }
  }
  return reg;
}

// Byte k sits in bits 8k+7:8k of the port
template <typename Port>
void Pack(Port& port, const uint8_t* bytes, unsigned count) {
  for (unsigned index = 0; index < count; ++index) {
    const unsigned lane = index / 4;
    const unsigned shift = 8 * (index % 4);
    port[lane] = (port[lane] & ~(0xFFu << shift)) | (static_cast<uint32_t>(bytes[index]) << shift);
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::signal(SIGALRM, Watchdog);
  alarm(kWatchdogSeconds);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Vtb_aln_crc16 dut{context.get()};
  std::mt19937 rng{kSeedControlWords};

  // Check value of the model and of the nine-byte instance
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (Crc16Bitwise(check_string, 9) != 0x29B1) Fail("bitwise model misses check value 29b1");
  for (unsigned lane = 0; lane < 3; ++lane) dut.check_data_i[lane] = 0;
  Pack(dut.check_data_i, check_string, 9);
  dut.eval();
  if (dut.check_crc_o != 0x29B1) {
    char text[80];
    std::snprintf(text, sizeof(text), "check value %04x, expected 29b1", dut.check_crc_o);
    Fail(text);
  }

  // Control-word width, random bytes plus all zeros and all ones
  for (int word = 0; word < kControlWords; ++word) {
    uint8_t bytes[14];
    for (auto& value : bytes) {
      value = word == 0 ? 0x00 : word == 1 ? 0xFF : static_cast<uint8_t>(rng());
    }
    Pack(dut.control_data_i, bytes, 14);
    dut.eval();
    const uint16_t expected = Crc16Bitwise(bytes, 14);
    if (dut.control_crc_o != expected) {
      char text[80];
      std::snprintf(text, sizeof(text), "word %d: got %04x, expected %04x", word,
                    dut.control_crc_o, expected);
      Fail(text);
    }
  }

  dut.final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  std::printf("%d control words\n", kControlWords);
  std::printf("PASS lib_crc16\n");
  return 0;
}
