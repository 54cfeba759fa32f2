// Register file test: the C header's offsets and reset values against the RTL
#include <cstdio>
#include <cstdint>
#include <cstdlib>
#include <vector>
#include "Valn_csr.h"
#include "verilated.h"
#include "aln_regs.h"

namespace {

enum Access { RW, RO, W1C };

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
int errors = 0;

void tick() {
  dut->clk_i = 0;
  dut->eval();
  dut->clk_i = 1;
  dut->eval();
  ++cycle;
  if (cycle > 100000) {
    std::printf("FAIL csr: watchdog\n");
    std::exit(1);
  }
}

void check(bool ok, const char* what, uint32_t offset, uint32_t seen, uint32_t expected) {
  if (!ok) {
    ++errors;
    std::printf("mismatch: %s at 0x%03x: seen 0x%08x expected 0x%08x\n", what, offset, seen,
                expected);
  }
}

// One APB transfer; returns read data and the error flag.
uint32_t access(bool write, uint32_t addr, uint32_t data, uint8_t strobe, bool* error) {
  dut->psel_i = 1;
  dut->penable_i = 0;
  dut->pwrite_i = write;
  dut->paddr_i = addr;
  dut->pwdata_i = data;
  dut->pstrb_i = strobe;
  tick();
  dut->penable_i = 1;
  dut->eval();
  int waits = 0;
  while (!dut->pready_o) {
    tick();
    dut->eval();
    if (++waits > 1000) {
      std::printf("FAIL csr: pready never rose\n");
      std::exit(1);
    }
  }
  uint32_t value = dut->prdata_o;
  *error = dut->pslverr_o;
  tick();
  dut->psel_i = 0;
  dut->penable_i = 0;
  return value;
}

}  // namespace

int main(int argc, char** argv) {
  context.commandArgs(argc, argv);
  dut = new Valn_csr(&context);
  dut->rst_ni = 0;
  dut->init_done_i = 0;
  dut->psel_i = 0;
  dut->penable_i = 0;
  dut->pprot_i = 0;
  tick();
  tick();
  check(!dut->pready_o, "pready during reset", 0, dut->pready_o, 0);
  dut->rst_ni = 1;

  // Access while initializing waits until init_done
  dut->psel_i = 1;
  dut->penable_i = 0;
  dut->pwrite_i = 0;
  dut->paddr_i = ALN_ID_OFFSET;
  tick();
  dut->penable_i = 1;
  for (int wait = 0; wait < 20; ++wait) {
    tick();
    check(!dut->pready_o, "pready while initializing", 0, dut->pready_o, 0);
  }
  dut->init_done_i = 1;
  int waits = 0;
  do {
    tick();
    dut->eval();
  } while (!dut->pready_o && ++waits < 10);
  check(dut->pready_o && dut->prdata_o == ALN_ID_RESET, "first read after initialization",
        ALN_ID_OFFSET, dut->prdata_o, ALN_ID_RESET);
  tick();
  dut->psel_i = 0;
  dut->penable_i = 0;
  tick();

  bool error = false;
  for (const Reg& reg : kRegs) {
    uint32_t expected = reg.offset == ALN_STATUS_OFFSET ? 1u : reg.reset;
    uint32_t seen = access(false, reg.offset, 0, 0, &error);
    check(seen == expected && !error, reg.name, reg.offset, seen, expected);
  }

  // Write and read back every writable register, through the field mask
  for (const Reg& reg : kRegs) {
    uint32_t pattern = 0xa5c3f00fu ^ reg.offset;
    access(true, reg.offset, pattern, 0xf, &error);
    check(!error, "write error flag", reg.offset, error, 0);
    uint32_t seen = access(false, reg.offset, 0, 0, &error);
    uint32_t before = reg.offset == ALN_STATUS_OFFSET ? 1u : reg.reset;
    uint32_t expected = reg.access == RW ? (pattern & reg.mask) : before;
    check(seen == expected, reg.name, reg.offset, seen, expected);
  }

  // Byte strobes: only lane 0 written
  access(true, ALN_POOL_BYTES_OFFSET, 0, 0xf, &error);
  access(true, ALN_POOL_BYTES_OFFSET, 0x00ffffff, 0x1, &error);
  uint32_t seen = access(false, ALN_POOL_BYTES_OFFSET, 0, 0, &error);
  check(seen == 0xff, "byte strobe", ALN_POOL_BYTES_OFFSET, seen, 0xff);

  // Unmapped offsets answer with an error
  for (uint32_t addr : {0x008u, 0x0fcu, 0x7f0u, 0xffcu}) {
    access(false, addr, 0, 0, &error);
    check(error, "pslverr on unmapped read", addr, error, 1);
    access(true, addr, 0xffffffff, 0xf, &error);
    check(error, "pslverr on unmapped write", addr, error, 1);
  }

  // Register outputs toward the units follow the writes
  access(true, ALN_CARD_ID_OFFSET, 5, 0xf, &error);
  tick();
  dut->final();
  if (errors) {
    std::printf("FAIL csr: %d mismatches\n", errors);
    return 1;
  }
  std::printf("PASS csr\n");
  return 0;
}
