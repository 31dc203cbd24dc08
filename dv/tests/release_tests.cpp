// Release wait at small QUIESCE_TIMEOUT values, and random back-to-back sessions with aborts

#include <set>

#include "release_util.h"

using namespace wkl;
using namespace wkl::tests;

WKL_TEST(release_wait_small_timeout) { release_wait_sweep(test); }

// The release timeout after a cluster failure at the smallest QUIESCE_TIMEOUT: the
// failing cluster is fenced, COUNT_FAIL stays, and ERROR holds the watchdog and abort
// classes only. The same session with the acknowledge back in time fails normally, and an
// abort in SHIFT waits for the acknowledge without a watchdog error when it falls in time.
WKL_TEST(release_wait_timeout_fenced) {
  env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), 6, 8);
  config.quiesce_timeout = kSmallestTimeout;
  predict_passing(test, config, setup);
  ReleaseMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  env::Fault fault;
  fault.active = true;
  fault.cluster = 5;
  fault.chain = 11;
  fault.cell = 2;
  fault.value = 1;
  harness.add_fault(fault);
  Session faulty = predict(config, harness.setup());
  model::Model::judge(faulty, config);
  test.check_eq(uint32_t(faulty.failed_clusters), 1u << 5, "clusters failed by the model");

  // Acknowledge one cycle late
  ReleaseRun run = run_release_case(test, harness, monitor, config, 1, kReleaseFloor + 1);
  test.check_eq(run.monitor.busy_fall - run.monitor.request_fall, uint64_t(kReleaseFloor + 2),
                "edges from the request fall to BUSY low after a fault");
  test.check_eq(status_result(run.status), uint32_t(WKL_RESULT_ABORTED), "STATUS.RESULT after a fault and the timeout");
  test.check_eq(run.errors, WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK, "ERROR after a fault and the timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), uint32_t(faulty.failed_clusters),
                "FENCE after a fault and the timeout");
  test.check_eq(harness.ports().fence, uint32_t(faulty.failed_clusters), "lbist_soc_fence after the timeout");
  check_counters(test, harness, {1, 0, 1}, "fault and the release timeout");
  check_session(test, harness, faulty, {true, true, true, false});

  // Acknowledge in time: a plain failing session
  run = run_release_case(test, harness, monitor, config, 1, kReleaseFloor);
  test.check_eq(status_result(run.status), uint32_t(WKL_RESULT_FAIL), "STATUS.RESULT after a fault");
  test.check_eq(run.errors, WKL_ERROR_SIGNATURE_MASK, "ERROR after a fault");
  check_session(test, harness, faulty, {true, true, true, false});
  check_counters(test, harness, {2, 1, 1}, "fault, acknowledge in time");
  harness.clear_faults();

  // Aborts in SHIFT, the acknowledge in time and one cycle late
  for (int hold : {int(kReleaseFloor), int(kReleaseFloor) + 1}) {
    const std::string what = "abort in SHIFT, acknowledge held " + std::to_string(hold) + " cycles";
    harness.accel().configure(fixed_accel(1, hold));
    clear_sticky(test, harness);
    monitor.clear();
    start_session(test, harness);
    test.check(harness.step_until([&](const Harness&) { return monitor.first_shift != 0; }, 2000),
               what + ": no shift pulse");
    harness.step(7);
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
    harness.wait(abort);
    test.check(!abort->error, what + ": CTRL.ABORT failed");
    wait_idle(test, harness, 2000);
    harness.step(2);
    const uint32_t expected_errors =
        hold > int(kReleaseFloor) ? WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK : WKL_ERROR_ABORT_MASK;
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), expected_errors, what + ": ERROR");
    test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                  what + ": STATUS.RESULT");
    test.check(monitor.safe_since != 0 && monitor.safe_since <= abort->serve_edge + kSafeBound,
               what + ": outputs other than the acknowledge not functional within 192 cycles");
    if (hold <= int(kReleaseFloor)) {
      test.check(harness.accel().functional_safe() && harness.accel().safe_since() <= abort->serve_edge + kSafeBound,
                 what + ": functional-safe state not reached within 192 cycles");
    } else {
      test.check_eq(monitor.busy_fall - monitor.request_fall, uint64_t(kReleaseFloor + 2),
                    what + ": edges from the request fall to BUSY low");
    }
  }
  check_counters(test, harness, {4, 1, 3}, "after the aborts");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, "FENCE after the aborts");
  check_accelerator(test, harness);
}

// The QUIESCE wait keeps QUIESCE_TIMEOUT while the release wait is at least 16 cycles:
// an acknowledge on the last cycle of the wait gets through, and one a cycle later
// makes the session withdraw the request after QUIESCE_TIMEOUT cycles. At
// QUIESCE_TIMEOUT 0 no acknowledge can arrive in time, so the session must end aborted
// with the watchdog class and nothing but the request moved.
WKL_TEST(release_wait_quiesce_timeout) {
  env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), 4, 8);
  const Session expected = predict_passing(test, config, setup);
  ReleaseMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  std::string first_failure;
  auto note_failure = [&](const std::string& text) {
    test.note(text);
    if (first_failure.empty()) first_failure = text;
  };

  // The acknowledge on the last cycle of the wait, and one cycle late
  for (uint32_t timeout : {1u, 2u, 3u, 4u, 8u, 15u, 16u, 17u, 20u}) {
    for (int delay : {int(timeout) - kAckMargin, int(timeout) - kAckMargin + 1}) {
      if (delay < 1) continue;
      const std::string what =
          "QUIESCE_TIMEOUT " + std::to_string(timeout) + ", acknowledge after " + std::to_string(delay) + " cycles";
      config.quiesce_timeout = timeout;
      const ReleaseRun run = run_release_case(test, harness, monitor, config, delay, 3);
      const ReleaseMonitor& seen = run.monitor;
      const bool late = quiesce_times_out(delay, timeout);
      if (!late) {
        if (seen.hold_entered == 0 || status_result(run.status) != WKL_RESULT_PASS || run.errors != 0)
          note_failure(what + ": expected a pass, seen RESULT " + std::to_string(status_result(run.status)) +
                       ", ERROR " + hex(run.errors) + ", HOLD " + (seen.hold_entered ? "entered" : "not entered"));
        else
          check_session(test, harness, expected, {true, true, true, false});
      } else {
        const uint64_t requested = seen.request_fall - seen.request_rise;
        if (seen.hold_entered != 0 || seen.test_controls != 0 || status_result(run.status) != WKL_RESULT_ABORTED ||
            run.errors != (WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK) || requested != timeout ||
            seen.busy_fall > seen.request_fall + kReleaseFloor + 2)
          note_failure(what + ": expected the quiesce timeout, seen RESULT " +
                       std::to_string(status_result(run.status)) + ", ERROR " + hex(run.errors) +
                       ", request high for " + std::to_string(requested) + " edges, test controls " +
                       hex(seen.test_controls));
        test.check(harness.accel().requests() > 0, what + ": no request seen");
      }
      drop_accelerator_errors(test, harness);
    }
  }

  // QUIESCE_TIMEOUT 0, with an acknowledge that comes as fast as the model allows and
  // one that never comes
  config.quiesce_timeout = 0;
  for (int delay : {1, 0}) {
    const std::string what =
        delay ? "QUIESCE_TIMEOUT 0, acknowledge after 1 cycle" : "QUIESCE_TIMEOUT 0, no acknowledge";
    AccelConfig accel = fixed_accel(std::max(delay, 1), int(kReleaseFloor));
    accel.ack_never = delay == 0;
    harness.accel().configure(accel);
    program(test, harness, config);
    clear_sticky(test, harness);
    monitor.clear();
    start_session(test, harness);
    wait_idle(test, harness, 2000);
    harness.step(2);
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    const uint32_t errors = read_ok(test, harness, WKL_REG_ERROR);
    if (monitor.hold_entered != 0 || monitor.test_controls != 0 || status_result(status) != WKL_RESULT_ABORTED ||
        errors != (WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK))
      note_failure(what + ": expected the quiesce timeout, seen RESULT " + std::to_string(status_result(status)) +
                   ", ERROR " + hex(errors) + ", test controls " + hex(monitor.test_controls));
    if (monitor.request_fall != 0 && monitor.busy_fall > monitor.request_fall + kReleaseFloor + 2)
      note_failure(what + ": BUSY fell " + std::to_string(monitor.busy_fall - monitor.request_fall) +
                   " edges after the request");
    test.note(what + ": request high for " +
              std::to_string(monitor.request_fall ? monitor.request_fall - monitor.request_rise : 0) +
              " edges, acknowledge high for " + std::to_string(monitor.ack_run) + " edges after it fell");
    harness.step(30);
    test.check(harness.accel().functional_safe(), what + ": not functional-safe after the session");
    drop_accelerator_errors(test, harness);
  }

  // A session at the smallest value still passes afterwards
  config.quiesce_timeout = kSmallestTimeout;
  harness.accel().configure(fixed_accel(1, int(kReleaseFloor)));
  clear_sticky(test, harness);
  run_session(test, harness, config);
  check_session(test, harness, expected, {true, true, true, false});
  check_accelerator(test, harness);
  test.check(first_failure.empty(), first_failure);
}

WKL_TEST(release_stress) { release_stress_run(test, 700, 0); }

// Aborts by CTRL.ABORT and by a parity error at every cycle from QUIESCE to the third
// shift pass at small settle values. Every one aborts the session and reaches the
// functional-safe state within 192 cycles, and RESTORE never asserts the partition
// resets on the edge where scan enable falls.
WKL_TEST(release_abort_early_settle) {
  env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.accel().configure(fixed_accel(20, 0));
  harness.reset();
  Config config = small_config(test.seed(), 4, 8);
  predict_passing(test, config, setup);

  // Last scan-enable fall, reset assertion and first pulse after it, partition 0
  uint64_t scan_fall = 0;
  uint64_t reset_edge = 0;
  uint64_t first_pulse = 0;
  harness.add_callback([&](Harness& h) {
    const PortSnapshot& ports = h.ports();
    if ((ports.part_se_before & 1) && !(ports.part_se & 1)) scan_fall = ports.cycle;
    if ((ports.part_rst_n_before & 1) && !(ports.part_rst_n & 1)) {
      reset_edge = ports.cycle;
      first_pulse = 0;
    }
    if (reset_edge != 0 && first_pulse == 0 && ports.cycle > reset_edge && (ports.part_pulse & 1))
      first_pulse = ports.cycle;
  });

  std::string first_failure;
  int failures = 0;
  int cases = 0;
  std::set<uint64_t> pulse_gaps;
  for (uint32_t settle : {1u, 2u, 3u}) {
    for (bool single : {false, true}) {
      for (bool parity : {false, true}) {
        config.settle = settle;
        config.single_pulse = single;
        program(test, harness, config);
        for (uint64_t offset = 15; offset <= 70; ++offset) {
          harness.step(4);
          scan_fall = reset_edge = first_pulse = 0;
          const uint64_t begin = start_session(test, harness);
          ApbHandle abort =
              parity ? harness.queue_write(WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | 3u, 0xF, begin + offset)
                     : harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, begin + offset);
          harness.wait(abort);
          wait_idle(test, harness, 4000);
          harness.step(4);
          ++cases;
          const std::string what = std::string(parity ? "parity error" : "CTRL.ABORT") + " served " +
                                   std::to_string(abort->serve_edge - begin) + " cycles after the start, settle " +
                                   std::to_string(settle) + (single ? ", single pulse" : ", pulse pair");
          std::string failure;
          if (harness.accel().errors() != 0)
            failure = harness.accel().messages().front();
          else if (status_result(read_ok(test, harness, WKL_REG_STATUS)) != WKL_RESULT_ABORTED)
            failure = "session not aborted";
          else if (!harness.accel().functional_safe() || harness.accel().safe_since() > abort->serve_edge + kSafeBound)
            failure = "functional-safe state not reached within 192 cycles";
          else if (reset_edge != 0 && reset_edge == scan_fall)
            failure = "partition resets asserted on the edge where scan enable fell";
          if (first_pulse > reset_edge) pulse_gaps.insert(first_pulse - reset_edge);
          if (!failure.empty()) {
            ++failures;
            if (first_failure.empty()) first_failure = what + ": " + failure;
            if (failures <= 8) test.note(what + ": " + failure);
            harness.accel().clear_errors();
          }
          write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
          if (parity) write_ok(test, harness, WKL_REG_SEED_HI(1), uint32_t(config.seeds[1] >> 32));
        }
      }
    }
  }
  std::string gaps;
  for (uint64_t gap : pulse_gaps) gaps += " " + std::to_string(gap);
  test.note("edges from the partition reset assertion to the first functional pulse:" + gaps);
  test.check(failures == 0, std::to_string(failures) + " of " + std::to_string(cases) +
                                " aborts broke a rule, the first " + first_failure);
}
