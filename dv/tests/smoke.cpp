// First contact with the in-system build: reset, identification and one register
#include "harness.h"
#include "wkl_lbist_regs.h"

namespace {

void expect_no_rule_breach(wkl::TestContext& test, wkl::Harness& harness) {
  if (harness.accel().errors() == 0) return;
  test.fail("accelerator rule breach, " + harness.accel().messages().front());
}

}  // namespace

WKL_TEST(smoke) {
  wkl::Harness harness(test);

  // pready stays low through reset and the two release cycles
  harness.set_reset(true);
  for (int count = 0; count < 6; ++count) {
    harness.step();
    test.check(!harness.ports().pready, "apb_pready high during reset");
  }
  harness.set_reset(false);
  const uint64_t release = harness.cycle();
  harness.step();
  test.check(!harness.ports().pready, "apb_pready high after the first edge of the reset release");

  // Access in the first cycle after reset: setup at the second edge, done at the third
  wkl::ApbHandle first = harness.queue_write(WKL_REG_PATTERNS, 0x0000ABCDu, 0xF, release + 2);
  harness.step();
  test.check(harness.ports().pready, "apb_pready low in the first cycle after reset");
  harness.wait(first);
  test.check(!first->error, "PSLVERR on the PATTERNS write in the first cycle after reset");
  test.check_eq(first->end_edge, release + 3, "edge that ends the first access");
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0xABCDu, "PATTERNS after the first write");

  // Identification
  bool error = true;
  test.check_eq(harness.read(WKL_REG_ID, &error), WKL_ID_VALUE, "ID");
  test.check(!error, "PSLVERR on an ID read");
  test.check_eq(harness.read(WKL_REG_BUILD, &error), (1024u << 16) | (17u << 8), "BUILD of the in-system build");
  test.check(!error, "PSLVERR on a BUILD read");

  // Reset value, write and read back, byte strobes
  harness.reset(3);
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0x0FFFu, "PATTERNS reset value");
  test.check(!harness.write(WKL_REG_PATTERNS, 0x00001234u), "PSLVERR on a PATTERNS write");
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0x1234u, "PATTERNS read back");
  test.check(!harness.write(WKL_REG_PATTERNS, 0xFFFF5678u, 0x1), "PSLVERR on a strobed PATTERNS write");
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0x1278u, "PATTERNS after a write of byte 0 only");

  // Every access outside reset takes exactly two cycles
  wkl::ApbHandle timed = harness.queue_read(WKL_REG_ID, harness.cycle() + 5);
  harness.wait(timed);
  test.check_eq(timed->end_edge - timed->setup_edge, 1u, "access length in edges after the setup edge");

  // Idle functional operation breaks no accelerator rule
  harness.step(64);
  expect_no_rule_breach(test, harness);
}
