// Register map seen through APB: reset values, field widths, access types and errors

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

struct RegisterReset {
  uint32_t addr;
  uint32_t value;
  const char* name;
};

// Registers whose reset value does not depend on the pins
const RegisterReset kResetValues[] = {
    {WKL_REG_ID, WKL_ID_VALUE, "ID"},
    {WKL_REG_CTRL, 0, "CTRL"},
    {WKL_REG_ERROR, 0, "ERROR"},
    {WKL_REG_IRQ_STATUS, 0, "IRQ_STATUS"},
    {WKL_REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
    {WKL_REG_FENCE, 0, "FENCE"},
    {WKL_REG_PATTERNS, 0x0FFF, "PATTERNS"},
    {WKL_REG_SHIFT_LENGTH, 0xFF, "SHIFT_LENGTH"},
    {WKL_REG_CLOCK_CFG, 0x208, "CLOCK_CFG"},
    {WKL_REG_RESEED_CFG, 0, "RESEED_CFG"},
    {WKL_REG_COMPARE_ENABLE, 0xFFFF, "COMPARE_ENABLE"},
    {WKL_REG_CAPTURE_ENABLE, 0x1FFFF, "CAPTURE_ENABLE"},
    {WKL_REG_MACRO_BOUND, 0x1FFFF, "MACRO_BOUND"},
    {WKL_REG_CHECK_CFG, 1, "CHECK_CFG"},
    {WKL_REG_QUIESCE_TIMEOUT, 0x1000, "QUIESCE_TIMEOUT"},
    {WKL_REG_WATCHDOG_LIMIT, 0x1000, "WATCHDOG_LIMIT"},
    {WKL_REG_SCHED_PERIOD, 0, "SCHED_PERIOD"},
    {WKL_REG_COUNTER_CLEAR, 0, "COUNTER_CLEAR"},
    {WKL_REG_COUNT_RUN, 0, "COUNT_RUN"},
    {WKL_REG_COUNT_FAIL, 0, "COUNT_FAIL"},
    {WKL_REG_COUNT_ABORT, 0, "COUNT_ABORT"},
    {WKL_REG_COUNT_SKIP, 0, "COUNT_SKIP"},
    {WKL_REG_PROGRESS, 0, "PROGRESS"},
    {WKL_REG_FAIL_STATUS, 0, "FAIL_STATUS"},
    {WKL_REG_FAIL_ENTRY_LO, 0, "FAIL_ENTRY_LO"},
    {WKL_REG_FAIL_ENTRY_HI, 0, "FAIL_ENTRY_HI"},
    {WKL_REG_HIST_INDEX, 0, "HIST_INDEX"},
    {WKL_REG_HIST_STATUS, 0, "HIST_STATUS"},
    {WKL_REG_ERR_INJECT, 0, "ERR_INJECT"},
    {WKL_REG_PARITY_STATUS, 0, "PARITY_STATUS"},
    {WKL_REG_GOLDEN_CLUSTER, 0, "GOLDEN_CLUSTER"},
    {WKL_REG_GOLDEN_SHARED, 0, "GOLDEN_SHARED"},
};

// Read-write registers: value read back after writing all ones
struct RegisterWidth {
  uint32_t addr;
  uint32_t ones;
  const char* name;
};

const RegisterWidth kWidths[] = {
    {WKL_REG_IRQ_ENABLE, 0x7F, "IRQ_ENABLE"},
    {WKL_REG_PATTERNS, 0xFFFF, "PATTERNS"},
    {WKL_REG_SHIFT_LENGTH, 0xFF, "SHIFT_LENGTH"},
    {WKL_REG_CLOCK_CFG, 0x3314, "CLOCK_CFG"},
    {WKL_REG_RESEED_CFG, 0xFF, "RESEED_CFG"},
    {WKL_REG_COMPARE_ENABLE, 0xFFFF, "COMPARE_ENABLE"},
    {WKL_REG_CAPTURE_ENABLE, 0x1FFFF, "CAPTURE_ENABLE"},
    {WKL_REG_MACRO_BOUND, 0x1FFFF, "MACRO_BOUND"},
    {WKL_REG_CHECK_CFG, 1, "CHECK_CFG"},
    {WKL_REG_QUIESCE_TIMEOUT, 0xFFFFF, "QUIESCE_TIMEOUT"},
    {WKL_REG_WATCHDOG_LIMIT, 0xFFFFF, "WATCHDOG_LIMIT"},
    {WKL_REG_HIST_INDEX, 0x7F, "HIST_INDEX"},
    {WKL_REG_SEED_LO(0), 0xFFFFFFFF, "SEED0 LO"},
    {WKL_REG_SEED_HI(7), 0xFFFFFFFF, "SEED7 HI"},
    {WKL_REG_GOLDEN_CLUSTER, 0xFFFFFFFF, "GOLDEN_CLUSTER"},
    {WKL_REG_GOLDEN_SHARED, 0xFFFFFFFF, "GOLDEN_SHARED"},
    {WKL_REG_STATIC_MASK_CLU(0), 0xFFFFFFFF, "STATIC_MASK_CLU0"},
    {WKL_REG_STATIC_MASK_CLU(1), 0x0FFFFFFF, "STATIC_MASK_CLU1"},
    {WKL_REG_STATIC_MASK_SHR(0), 0xFFFFFFFF, "STATIC_MASK_SHR0"},
    {WKL_REG_STATIC_MASK_SHR(1), 0xFFFFFFFF, "STATIC_MASK_SHR1"},
    {WKL_REG_WINDOW(0), 0x00FFFFFF, "WINDOW0"},
    {WKL_REG_WINDOW(15), 0x00FFFFFF, "WINDOW15"},
};

}  // namespace

WKL_TEST(regs_map) {
  Harness harness(test, env::uniform_setup(4));
  harness.reset();

  for (const RegisterReset& reg : kResetValues) {
    test.check_eq(read_ok(test, harness, reg.addr), reg.value, std::string(reg.name) + " reset value");
  }
  for (int index = 0; index < 16; ++index) {
    test.check_eq(read_ok(test, harness, WKL_REG_FIRST_FAIL(index)), 0u, "FIRST_FAIL reset value");
    test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(index)), 0u, "VOTE_FAIL reset value");
    test.check_eq(read_ok(test, harness, WKL_REG_WINDOW(index)), 0u, "WINDOW reset value");
  }
  for (int index = 0; index < 17; ++index) {
    test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(index)), 0u, "SIGNATURE reset value");
  }
  for (int index = 0; index < 4; ++index) {
    test.check_eq(read_ok(test, harness, WKL_REG_HIST_NO_MAJORITY(index)), 0u, "HIST_NO_MAJORITY reset value");
  }

  // Named fields only, CLOCK_CFG.SETTLE saturated to 20
  for (const RegisterWidth& reg : kWidths) {
    write_ok(test, harness, reg.addr, 0xFFFFFFFF);
    test.check_eq(read_ok(test, harness, reg.addr), reg.ones, std::string(reg.name) + " after writing all ones");
    write_ok(test, harness, reg.addr, 0);
  }
  write_ok(test, harness, WKL_REG_CLOCK_CFG, 0);
  test.check_eq(read_ok(test, harness, WKL_REG_CLOCK_CFG), 1u, "CLOCK_CFG.SETTLE after writing 0");

  // Byte strobes
  write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, 0x11223344);
  test.check(!harness.write(WKL_REG_GOLDEN_CLUSTER, 0xAABBCCDD, 0x5), "strobed write failed");
  test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER), 0x11BB33DDu, "GOLDEN_CLUSTER after strobes 0101");
  test.check(!harness.write(WKL_REG_GOLDEN_CLUSTER, 0xFFFFFFFF, 0x0), "write with no strobe failed");
  test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER), 0x11BB33DDu, "GOLDEN_CLUSTER after no strobe");
  test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, "PARITY_STATUS after strobed writes");

  // Read-only registers refuse writes and keep their value
  const uint32_t read_only[] = {WKL_REG_ID,          WKL_REG_BUILD,         WKL_REG_STATUS,
                                WKL_REG_COUNT_RUN,   WKL_REG_PROGRESS,      WKL_REG_FAIL_STATUS,
                                WKL_REG_HIST_STATUS, WKL_REG_PARITY_STATUS, WKL_REG_SIGNATURE(16),
                                WKL_REG_FIRST_FAIL(3), WKL_REG_VOTE_FAIL(15), WKL_REG_HIST_DATA_LO,
                                WKL_REG_HIST_NO_MAJORITY(2)};
  for (uint32_t addr : read_only) {
    test.check(harness.write(addr, 0xFFFFFFFF), "write to read-only " + hex(addr) + " accepted");
  }
  test.check_eq(read_ok(test, harness, WKL_REG_ID), WKL_ID_VALUE, "ID after a write");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, "COUNT_RUN after a write");

  // Unmapped offsets fail on read and write
  const uint32_t unmapped[] = {0x04C, 0x09C, 0x0A0, 0x0FC, 0x1C4, 0x1FC, 0x248, 0x2FC, 0x310, 0x33C, 0x380, 0xFFC};
  for (uint32_t addr : unmapped) {
    bool error = false;
    uint32_t value = harness.read(addr, &error);
    test.check(error, "read of unmapped " + hex(addr) + " without pslverr");
    (void)value;
    test.check(harness.write(addr, 0xFFFFFFFF), "write to unmapped " + hex(addr) + " accepted");
  }

  // Write-only registers read as 0
  test.check(!harness.write(WKL_REG_HIST_INDEX, 5), "HIST_INDEX write failed");
  for (uint32_t addr : {WKL_REG_CTRL, WKL_REG_COUNTER_CLEAR, WKL_REG_ERR_INJECT}) {
    test.check_eq(read_ok(test, harness, addr), 0u, "write-only " + hex(addr) + " read");
  }

  // ERROR is write 1 to clear, per byte strobe
  Config config = small_config(test.seed(), 20, 4);
  program(test, harness, config);
  start_session(test, harness);
  harness.step(60);
  write_ok(test, harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
  wait_idle(test, harness, 2000);
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_ABORT_MASK, "ERROR after an abort");
  test.check_eq(harness.ports().alarm, WKL_ERROR_ABORT_MASK, "lbist_soc_alarm after an abort");
  test.check(!harness.ports().irq, "lbist_soc_irq with every enable clear");
  write_ok(test, harness, WKL_REG_IRQ_ENABLE, WKL_ERROR_ABORT_MASK);
  harness.step(2);
  test.check(harness.ports().irq, "lbist_soc_irq low with ERROR.ABORT enabled");
  test.check(!harness.write(WKL_REG_ERROR, WKL_ERROR_ABORT_MASK, 0x2), "ERROR write failed");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_ABORT_MASK, "ERROR after a write without byte 0");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK & ~WKL_ERROR_ABORT_MASK);
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_ABORT_MASK, "ERROR after writing other bits");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ABORT_MASK);
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, "ERROR after writing 1");
  harness.step(2);
  test.check_eq(harness.ports().alarm, 0u, "lbist_soc_alarm after ERROR was cleared");
  test.check(!harness.ports().irq, "lbist_soc_irq after ERROR was cleared");
  test.check_eq(read_ok(test, harness, WKL_REG_IRQ_STATUS), WKL_IRQ_STATUS_DONE_MASK, "IRQ_STATUS.DONE");
  check_accelerator(test, harness);
}
