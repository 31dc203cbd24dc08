// Edge of the quiesce request after an APB, scheduler or stored-pattern start, and the
// quiesce timeout, measured at the ports

#include "quiesce_edge_util.h"
#include "stored_cases.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kPatterns = 4;
constexpr int kLength = 8;
constexpr uint32_t kPeriod = 40;

void clear_outcome_and_counters(TestContext& test, Harness& harness) {
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  write_ok(test, harness, WKL_REG_COUNTER_CLEAR, 0xF);
}

// What a session that timed out in QUIESCE leaves: nothing but the request moved, BUSY
// two edges after the first edge that samples the acknowledge low once the request has
// fallen, and result aborted with the watchdog and abort classes
void check_timed_out(TestContext& test, Harness& harness, Findings& findings, const QuiesceWatch& watch,
                     const std::string& what) {
  findings.check(watch.iso_rise == 0, what + ": isolation rose on " + edge_text(watch.iso_rise));
  findings.check(watch.test_controls == 0, what + ": test controls moved, " + hex(watch.test_controls));
  findings.check(!watch.wrappers_held, what + ": the wrappers held");
  findings.check(watch.request_rises == 1, what + ": " + std::to_string(watch.request_rises) + " request rises");
  findings.check(watch.busy_fall == watch.ack_low + 1, what + ": BUSY fell on " + edge_text(watch.busy_fall) +
                                                           ", the acknowledge was first sampled low on " +
                                                           edge_text(watch.ack_low));

  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  const uint32_t errors = read_ok(test, harness, WKL_REG_ERROR);
  findings.check(status_phase(status) == WKL_PHASE_IDLE,
                 what + ": STATUS.PHASE " + std::to_string(status_phase(status)));
  findings.check(status_result(status) == WKL_RESULT_ABORTED,
                 what + ": STATUS.RESULT " + std::to_string(status_result(status)));
  findings.check(errors == (WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK), what + ": ERROR " + hex(errors));
  findings.check(harness.ports().alarm == errors, what + ": lbist_soc_alarm " + hex(harness.ports().alarm));
  findings.check((read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK) != 0,
                 what + ": IRQ_STATUS.DONE clear");
  findings.check(read_ok(test, harness, WKL_REG_COUNT_RUN) == 1, what + ": COUNT_RUN not 1");
  findings.check(read_ok(test, harness, WKL_REG_COUNT_ABORT) == 1, what + ": COUNT_ABORT not 1");
  findings.check(read_ok(test, harness, WKL_REG_COUNT_FAIL) == 0, what + ": COUNT_FAIL not 0");
}

}  // namespace

// The quiesce request rises on the edge after BUSY, for a start from APB and from the
// scheduler, and stays high until the acknowledge, whose delay is swept. Every session
// matches the model.
WKL_TEST(quiesce_edge_start_sources) {
  const env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), kPatterns, kLength);
  const Session expected = predict_passing(test, config, setup);
  program(test, harness, config);

  QuiesceWatch watch;
  harness.add_callback([&](Harness& h) { watch.observe(h.ports()); });
  Findings findings(test);

  for (int source = 0; source < 2; ++source) {
    for (int delay : {1, 2, 5, 24}) {
      const std::string what = std::string(source == 0 ? "APB start" : "scheduler start") + ", acknowledge after " +
                               std::to_string(delay);
      harness.accel().configure(fixed_accel(delay, 3));
      clear_outcome_and_counters(test, harness);
      watch.clear();

      uint64_t start_edge = 0;
      if (source == 0) {
        start_edge = start_session(test, harness);
      } else {
        ApbHandle arm = harness.queue_write(WKL_REG_SCHED_PERIOD, kPeriod);
        harness.wait(arm);
        start_edge = arm->serve_edge + kPeriod;
        harness.step(start_edge + 2 - std::min<uint64_t>(harness.cycle(), start_edge + 2));
        write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
      }
      wait_idle(test, harness, session_cycle_bound(config));
      harness.step(4);

      findings.check(watch.busy_rise == start_edge, what + ": BUSY rose on " + edge_text(watch.busy_rise) +
                                                        ", the start was served on " + std::to_string(start_edge));
      check_normal_quiesce(findings, watch, delay, what);
      findings.run(what, [&]() { check_session(test, harness, expected); });
      findings.check(read_ok(test, harness, WKL_REG_COUNT_RUN) == 1, what + ": COUNT_RUN not 1");
    }
  }
  findings.finish();
  check_accelerator(test, harness);
}

// An accelerator that never acknowledges, at QUIESCE_TIMEOUT 0, 1, 2, 3, 5 and its reset
// value. The request rises on Q = BUSY + 1 and falls on Q + T, or on Q + 1 at T = 0,
// with no other output moved, and the session ends aborted with ERROR.WATCHDOG and
// ERROR.ABORT.
WKL_TEST(quiesce_edge_timeout) {
  const env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig never;
  never.ack_never = true;
  harness.accel().configure(never);
  harness.reset();
  Config config = small_config(test.seed(), kPatterns, kLength);
  predict_passing(test, config, setup);
  program(test, harness, config);

  QuiesceWatch watch;
  harness.add_callback([&](Harness& h) { watch.observe(h.ports()); });
  Findings findings(test);

  for (uint32_t timeout : {0u, 1u, 2u, 3u, 5u, 0x1000u}) {
    const std::string what = "QUIESCE_TIMEOUT " + std::to_string(timeout) + ", no acknowledge";
    write_ok(test, harness, WKL_REG_QUIESCE_TIMEOUT, timeout);
    clear_outcome_and_counters(test, harness);
    watch.clear();
    const uint64_t start_edge = start_session(test, harness);
    wait_idle(test, harness, timeout + 2000);
    harness.step(4);

    const uint64_t q = watch.busy_rise + 1;
    const uint64_t fall = q + std::max<uint64_t>(timeout, 1);
    findings.check(watch.busy_rise == start_edge, what + ": BUSY rose on " + edge_text(watch.busy_rise) +
                                                      ", the start was served on " + std::to_string(start_edge));
    findings.check(watch.request_rise == q, what + ": request rose on " + edge_text(watch.request_rise) +
                                                ", expected Q = BUSY + 1 = " + std::to_string(q));
    findings.check(watch.request_fall == fall, what + ": request fell on " + edge_text(watch.request_fall) +
                                                   ", expected " + std::to_string(fall));
    findings.check(watch.ack_high == 0, what + ": the acknowledge was sampled high");
    check_timed_out(test, harness, findings, watch, what);
  }
  findings.finish();
  check_accelerator(test, harness);
}

// The acknowledge deadline of QUIESCE at QUIESCE_TIMEOUT 3, 4, 7 and 20. An acknowledge
// first sampled on Q + T - 2 lets the session into HOLD on Q + T - 1 and it passes. One
// first sampled on Q + T - 1 is too late: the request falls on Q + T and the session
// ends aborted.
WKL_TEST(quiesce_edge_ack_deadline) {
  const env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), kPatterns, kLength);
  const Session expected = predict_passing(test, config, setup);

  QuiesceWatch watch;
  harness.add_callback([&](Harness& h) { watch.observe(h.ports()); });
  Findings findings(test);

  for (uint32_t timeout : {3u, 4u, 7u, 20u}) {
    config.quiesce_timeout = timeout;
    program(test, harness, config);
    for (bool late : {false, true}) {
      const int delay = int(timeout) - (late ? 1 : 2);
      const std::string what = "QUIESCE_TIMEOUT " + std::to_string(timeout) + ", acknowledge first sampled on Q + " +
                               std::to_string(delay);
      harness.accel().configure(fixed_accel(delay, 2));
      clear_outcome_and_counters(test, harness);
      watch.clear();
      const uint64_t start_edge = start_session(test, harness);
      wait_idle(test, harness, session_cycle_bound(config));
      harness.step(4);

      const uint64_t q = watch.busy_rise + 1;
      findings.check(watch.busy_rise == start_edge, what + ": BUSY rose on " + edge_text(watch.busy_rise) +
                                                        ", the start was served on " + std::to_string(start_edge));
      if (!late) {
        check_normal_quiesce(findings, watch, delay, what);
        findings.run(what, [&]() { check_session(test, harness, expected); });
        continue;
      }
      findings.check(watch.request_rise == q, what + ": request rose on " + edge_text(watch.request_rise) +
                                                  ", expected Q = BUSY + 1 = " + std::to_string(q));
      findings.check(watch.ack_high == q + timeout - 1, what + ": acknowledge first sampled on " +
                                                            edge_text(watch.ack_high) + ", expected Q + T - 1");
      findings.check(watch.request_fall == q + timeout, what + ": request fell on " + edge_text(watch.request_fall) +
                                                            ", expected Q + T = " + std::to_string(q + timeout));
      check_timed_out(test, harness, findings, watch, what);
    }
  }
  findings.finish();
  check_accelerator(test, harness);
}

// A stored-pattern session, where Q is the edge after the one that accepts the header.
// The specification ties that edge to no port event, so we bound it: the header can
// only be accepted once its last word has been taken, and the data reads begin no
// earlier than the cycle after the acceptance. The request must lie between the two
// and stay high until the acknowledge, and the session matches the model.
WKL_TEST(quiesce_edge_stored) {
  std::mt19937_64 random(test.seed() * 0x51E + 5);
  const uint32_t length = 8;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  constexpr int kDelay = 4;
  harness.accel().configure(fixed_accel(kDelay, 3));

  Config config = stored_registers(random(), 3, length);
  StoredCase run = passing_case(test, setup, config, 4, 1, random());
  stored_memory(harness, random(), 8, &run);
  const uint64_t data_base = run.window.base + 8 * model::kStoredHeaderWords;

  QuiesceWatch watch;
  int beats = 0;
  uint64_t header_taken = 0;
  uint64_t data_offered = 0;
  StoredRunOptions options;
  options.skips = false;
  options.on_edge = [&](Harness& h) {
    const PortSnapshot& ports = h.ports();
    watch.observe(ports);
    // Pins before the edge: a beat taken on this edge, or an address offered in the
    // cycle that it ends, which began on the edge before
    if (ports.axi_slave.rvalid && ports.axi_master.rready && ++beats == model::kStoredHeaderWords)
      header_taken = ports.cycle;
    if (ports.axi_master.arvalid && ports.axi_master.araddr >= data_base && data_offered == 0)
      data_offered = ports.cycle - 1;
  };
  const StoredRun result = run_stored(test, harness, run, "stored", options);
  test.check_eq(result.expected.session.result, int(model::kResultPass), "stored: model result");

  Findings findings(test);
  findings.check(header_taken != 0 && data_offered != 0, "stored: the header or the data reads were not seen");
  findings.check(watch.request_rise > header_taken, "stored: request rose on " + edge_text(watch.request_rise) +
                                                        ", the last header word was taken on " +
                                                        edge_text(header_taken));
  findings.check(watch.request_rise <= data_offered + 1, "stored: request rose on " + edge_text(watch.request_rise) +
                                                             ", the first data address was offered on " +
                                                             edge_text(data_offered));
  findings.check(watch.request_rises == 1, "stored: " + std::to_string(watch.request_rises) + " request rises");
  findings.check(watch.ack_high == watch.request_rise + kDelay, "stored: acknowledge first sampled on " +
                                                                   edge_text(watch.ack_high));
  findings.check(watch.request_fall > watch.ack_high, "stored: request fell on " + edge_text(watch.request_fall) +
                                                          " before the acknowledge");
  findings.check(watch.iso_rise == watch.ack_high + 2, "stored: isolation rose on " + edge_text(watch.iso_rise) +
                                                           ", expected H + 1 = " + std::to_string(watch.ack_high + 2));
  test.note("stored: BUSY on " + std::to_string(watch.busy_rise) + ", last header word taken on " +
            std::to_string(header_taken) + ", first data address on " + std::to_string(data_offered) +
            ", request on " + std::to_string(watch.request_rise));
  findings.finish();
}
