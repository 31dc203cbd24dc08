// Start permission on the cycles next to a write that changes the start rule, from the
// scheduler and from APB

#include "start_edge_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kPatterns = 4;
constexpr int kLength = 8;

}  // namespace

// The scheduler's attempt against an APB write of COMPARE_ENABLE, CHECK_CFG, ERR_INJECT
// or a flipped seed word, served 3 edges before the attempt to 2 edges after it. A
// write before the attempt decides it, a locked write in the attempt's cycle or later
// fails once a session has started, and a flip during the session aborts it.
WKL_TEST(sched_after_config_write) {
  const env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), kPatterns, kLength);
  predict_passing(test, config, setup);

  Findings findings(test);
  scheduler_sweep(test, harness, findings, rule_edits(config, false), setup);
  test.note(std::to_string(findings.seen("started")) + " attempts started a session, " +
            std::to_string(findings.seen("skipped")) + " were skipped");
  findings.finish();
  check_accelerator(test, harness);
}

// CTRL.START from APB on the first access after such a write and one or two cycles
// later, and on the accesses before it. START_ALLOWED read on the first access after
// the write follows the write.
WKL_TEST(start_apb_after_config_write) {
  const env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), kPatterns, kLength);
  predict_passing(test, config, setup);

  Findings findings(test);
  apb_start_sweep(test, harness, findings, rule_edits(config, false), setup);
  test.note(std::to_string(findings.seen("started")) + " starts accepted, " + std::to_string(findings.seen("refused")) +
            " refused");
  findings.finish();
  check_accelerator(test, harness);
}

// The acknowledge term of the start rule. A release timeout leaves the acknowledge high,
// the accelerator lets it go, and an APB start or a scheduler attempt is served 2 edges
// before to 2 edges after the first edge that samples it low. A start needs the
// acknowledge low in the cycle before its own, so only the starts served after that
// first low edge are accepted.
WKL_TEST(start_after_ack_fall) {
  const env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), kPatterns, kLength);
  config.quiesce_timeout = 20;
  const Session expected = predict_passing(test, config, setup);
  program(test, harness, config);

  AccelConfig stuck = harness.accel().config();
  stuck.ack_delay_min = 4;
  stuck.ack_delay_max = 4;
  stuck.ack_hold_min = 0;
  stuck.ack_hold_max = 0;
  stuck.ack_stuck = true;
  AccelConfig normal = stuck;
  normal.ack_stuck = false;

  // The accelerator is let go after the edge let_go, so its acknowledge is first
  // sampled low two edges later
  uint64_t let_go = 0;
  uint64_t ack_low = 0;
  const int watch = harness.add_callback([&](Harness& h) {
    if (let_go == 0) return;
    if (h.cycle() == let_go) h.accel().configure(normal);
    if (ack_low == 0 && h.cycle() > let_go && !h.ports().quiesce_ack) ack_low = h.cycle();
  });

  constexpr uint32_t kPeriod = 40;
  Findings findings(test);
  BusyWatch busy(harness);
  for (int source = 0; source < 2; ++source) {
    for (int offset = -2; offset <= 2; ++offset) {
      const std::string what = std::string(source == 0 ? "APB start" : "scheduler attempt") + " served " +
                               std::to_string(offset) + " edges after the first edge with the acknowledge low";
      let_go = 0;
      ack_low = 0;
      harness.accel().configure(stuck);
      start_session(test, harness);
      wait_idle(test, harness, session_cycle_bound(config));
      test.check(harness.accel().ack(), what + ": the acknowledge did not stay high");
      write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
      write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
      write_ok(test, harness, WKL_REG_COUNTER_CLEAR, 0xF);
      test.check(!(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK),
                 what + ": START_ALLOWED with the acknowledge high");

      let_go = harness.cycle() + 60;
      const uint64_t first_low = let_go + 2;
      const uint64_t served = uint64_t(int64_t(first_low) + offset);
      busy.arm();
      bool accepted = false;
      if (source == 0) {
        ApbHandle start = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK, 0xF, served - 1);
        harness.wait(start);
        accepted = !start->error;
      } else {
        ApbHandle arm = harness.queue_write(WKL_REG_SCHED_PERIOD, kPeriod, 0xF, served - kPeriod - 1);
        harness.wait(arm);
        harness.step(served + 4 - std::min<uint64_t>(harness.cycle(), served + 4));
        write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
        accepted = read_ok(test, harness, WKL_REG_COUNT_SKIP) == 0;
      }
      harness.step(first_low + 2 - std::min<uint64_t>(harness.cycle(), first_low + 2));
      test.check_eq(ack_low, first_low, what + ": edge that first sampled the acknowledge low");

      const bool expect_start = offset >= 1;
      findings.check(accepted == expect_start, what + ": start " + (accepted ? "accepted" : "refused"));
      if (expect_start)
        findings.check(busy.rise() == served, what + ": BUSY rose on edge " + std::to_string(busy.rise()));
      else
        findings.check(busy.rise() == 0, what + ": BUSY rose after a refused start");
      findings.run(what, [&]() {
        if (busy.rise() != 0) {
          wait_idle(test, harness, session_cycle_bound(config));
          check_session(test, harness, expected);
        }
        test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), busy.rise() != 0 ? 1u : 0u, what + ": COUNT_RUN");
      });
      findings.count(expect_start ? "accepted" : "refused");
    }
  }
  harness.remove_callback(watch);
  findings.finish();
  check_accelerator(test, harness);
}
