// Core reset alone in every session phase and in mid-transfer

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Partition-facing outputs at their reset values
void check_reset_values(TestContext& test, const PortSnapshot& ports, const std::string& what) {
  test.check(ports.part_se == 0, what + ": scan enable high in reset");
  test.check(ports.part_rst_n == 0x1FFFF, what + ": partition reset asserted in reset");
  test.check(ports.part_iso == 0 && ports.part_macro_hold == 0 && ports.part_macro_wblock == 0 &&
                 ports.pe_clk_force == 0,
             what + ": test control high in reset");
  test.check(ports.part_pulse == 0x1FFFF, what + ": partition clock stopped in reset");
  test.check(!ports.quiesce_req, what + ": quiesce request high in reset");
  test.check(!ports.busy && ports.fence == 0 && !ports.irq && ports.alarm == 0, what + ": status output in reset");
  test.check(!ports.pready, what + ": apb_pready high in reset");
}

// Releases reset and reads STATUS with its access phase in the first cycle after reset. A late end of that
// access is returned as text, so that the rest of a sweep still runs.
std::string release_and_access(TestContext& test, Harness& harness, const std::string& what) {
  harness.set_reset(false);
  const uint64_t release = harness.cycle();
  ApbHandle first = harness.queue_read(WKL_REG_STATUS, release + 3);
  harness.step(2);
  bool early = harness.ports().pready;
  harness.wait(first);
  test.check(!first->error, what + ": pslverr on the first access after reset");
  std::string late;
  if (early || first->serve_edge != release + 4) {
    late = what + ": first access after reset served " + std::to_string(first->serve_edge - release) +
           " edges after the release, expected 4, pready after the second edge " + std::to_string(early);
  }
  test.check_eq(first->rdata & ~(WKL_STATUS_START_ALLOWED_MASK | WKL_STATUS_ABORT_PIN_MASK |
                                 WKL_STATUS_PLL_UNLOCKED_MASK),
                0u, what + ": STATUS after reset");
  return late;
}

}  // namespace

// A reset at every offset of a short session. The partitions return to functional
// operation at once, the registers to their reset values, and the next session passes.
WKL_TEST(reset_every_phase) {
  env::ChainSetup setup = env::uniform_setup(5);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig fixed;
  fixed.ack_delay_min = 5;
  fixed.ack_delay_max = 5;
  harness.accel().configure(fixed);
  harness.reset();
  Config config = small_config(test.seed(), 3, 5);
  Session expected = predict_passing(test, config, setup);

  program(test, harness, config);
  uint64_t start = start_session(test, harness);
  uint64_t length = wait_idle(test, harness, 100000) - start;
  check_session(test, harness, expected);

  std::string late;
  for (uint64_t offset = 1; offset < length + 2; ++offset) {
    std::string what = "reset " + std::to_string(offset) + " cycles after the start";
    program(test, harness, config);
    uint64_t begin = start_session(test, harness);
    harness.step(begin + offset - harness.cycle());
    harness.set_reset(true);
    harness.step(1);
    check_reset_values(test, harness.ports(), what);
    harness.step(1 + offset % 3);
    check_reset_values(test, harness.ports(), what);
    std::string text = release_and_access(test, harness, what);
    if (late.empty()) late = text;
    test.check_eq(read_ok(test, harness, WKL_REG_PATTERNS), 0x0FFFu, what + ": PATTERNS after reset");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, what + ": COUNT_RUN after reset");
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, what + ": ERROR after reset");
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE after reset");
    check_accelerator(test, harness);
  }

  // A full session after the last reset
  run_session(test, harness, config);
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN");
  check_accelerator(test, harness);
  test.check(late.empty(), late);
}

// A reset in the setup and in the access phase of APB transfers during a longer session
WKL_TEST(reset_mid_transfer) {
  env::ChainSetup setup = env::random_setup(test.seed(), 20, 0);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 40, 20);
  Session expected = predict_passing(test, config, setup);
  std::mt19937_64 random(test.seed() + 99);
  for (int round = 0; round < 6; ++round) {
    std::string what = "reset in round " + std::to_string(round);
    program(test, harness, config);
    start_session(test, harness);
    harness.step(100 + random() % 3000);
    bool write = round % 2 == 1;
    uint64_t setup_edge = harness.cycle() + 2;
    ApbHandle transfer = write ? harness.queue_write(WKL_REG_HIST_INDEX, 0x55, 0xF, setup_edge)
                               : harness.queue_read(WKL_REG_SIGNATURE(round), setup_edge);
    harness.step(2 + round / 2 % 2);
    harness.set_reset(true);
    harness.step(3);
    check_reset_values(test, harness.ports(), what);
    harness.set_reset(false);
    harness.wait(transfer);
    uint32_t index = read_ok(test, harness, WKL_REG_HIST_INDEX);
    test.check(index == 0 || index == 0x55, what + ": HIST_INDEX neither reset nor written, " + hex(index));
    test.check(!harness.ports().busy, what + ": BUSY after reset");
    check_accelerator(test, harness);
  }
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}
