// Edge of the quiesce request after a start through the TAP

#include "quiesce_edge_util.h"
#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

// REG_ACCESS writes of CTRL.START with acknowledge delays from 1 to 24 edges. The
// request rises on the edge after BUSY and stays high until the acknowledge, and every
// session matches the model.
WKL_HYBRID_TEST(quiesce_edge_tap_start) {
  const env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  Config config = small_config(test.seed(), 4, 8);
  const Session expected = predict_passing(test, config, setup);
  program(test, harness, config);

  QuiesceWatch watch;
  harness.add_callback([&](Harness& h) { watch.observe(h.ports()); });
  Findings findings(test);

  std::string offsets;
  for (int delay : {1, 3, 6, 13, 2, 24}) {
    const std::string what = "TAP start, acknowledge after " + std::to_string(delay);
    harness.accel().configure(fixed_accel(delay, 3));
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
    write_ok(test, harness, WKL_REG_COUNTER_CLEAR, 0xF);

    watch.clear();
    tap.issue(kTapOpWrite, WKL_REG_CTRL, WKL_CTRL_START_MASK);
    const uint64_t update = tap.update_cycle();
    const TapOutcome outcome = tap.wait();
    findings.check(outcome.status == kTapOk, what + ": the write completed with " + tap_status_name(outcome.status));
    wait_idle(test, harness, session_cycle_bound(config));
    harness.step(4);

    findings.check(watch.busy_rise > update, what + ": BUSY rose on " + edge_text(watch.busy_rise) +
                                                 ", not after the update on " + std::to_string(update));
    offsets += (offsets.empty() ? "" : ", ") + std::to_string(int64_t(watch.busy_rise) - int64_t(update));
    check_normal_quiesce(findings, watch, delay, what);
    findings.run(what, [&]() { check_session(test, harness, expected); });
    findings.check(read_ok(test, harness, WKL_REG_COUNT_RUN) == 1, what + ": COUNT_RUN not 1");
  }
  test.note("BUSY rose " + offsets + " core edges after the update");
  findings.finish();
  check_accelerator(test, harness);
}
