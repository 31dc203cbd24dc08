// Starting a session: refusals, locking, races with the scheduler and skipped starts

#include <cstdlib>

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Watches BUSY and counts the shift pulses of partition 0 in the session
struct SessionMonitor {
  uint64_t busy_rise = 0;  // first edge with BUSY high, the edge that accepted the start
  uint64_t busy_fall = 0;
  uint64_t shifts = 0;
  std::vector<std::pair<uint64_t, uint64_t>> busy_windows;
  bool busy = false;

  void observe(const PortSnapshot& ports) {
    if (ports.busy && !busy) {
      busy_rise = ports.cycle;
      shifts = 0;
    }
    if (!ports.busy && busy) {
      busy_fall = ports.cycle;
      busy_windows.emplace_back(busy_rise, busy_fall);
    }
    busy = ports.busy;
    if ((ports.part_pulse & 1) && (ports.part_se_before & 1)) shifts++;
  }
};

void expect_refused(TestContext& test, Harness& harness, uint32_t ctrl, const std::string& what) {
  uint32_t runs = read_ok(test, harness, WKL_REG_COUNT_RUN);
  test.check((read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK) == 0 ||
                 (ctrl & WKL_CTRL_ABORT_MASK),
             what + ": STATUS.START_ALLOWED set");
  test.check(harness.write(WKL_REG_CTRL, ctrl), what + ": start accepted without pslverr");
  harness.step(3);
  test.check(!harness.ports().busy, what + ": BUSY after a refused start");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), runs, what + ": COUNT_RUN");
}

}  // namespace

// A start is refused during every refusing level, and a start with an abort in the same
// write is refused as well
WKL_TEST(start_refused) {
  env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 10, 8);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  test.check((read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK) != 0,
             "STATUS.START_ALLOWED after programming");

  harness.set_abort_pin(true);
  harness.step(4);
  expect_refused(test, harness, WKL_CTRL_START_MASK, "abort pin high");
  harness.set_abort_pin(false);

  harness.drop_lock();
  harness.step(4);
  expect_refused(test, harness, WKL_CTRL_START_MASK, "PLL unlocked");
  harness.relock();
  harness.step(4);

  write_ok(test, harness, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | WKL_PROTECTED_SEED_LO(5));
  expect_refused(test, harness, WKL_CTRL_START_MASK, "standing parity error");
  write_ok(test, harness, WKL_REG_SEED_LO(5), uint32_t(config.seeds[5]));

  // The injected error raised the parity class while idle
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), uint32_t(WKL_ERROR_PARITY_MASK),
                "ERROR after a parity error while idle");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_PARITY_MASK);

  expect_refused(test, harness, WKL_CTRL_START_MASK | WKL_CTRL_ABORT_MASK, "start and abort in one write");

  // Abort while idle does nothing
  test.check(!harness.write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK), "CTRL.ABORT while idle failed");
  harness.step(3);
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, "ERROR after an abort while idle");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 0u, "COUNT_ABORT after an abort while idle");
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_NONE),
                "STATUS.RESULT after an abort while idle");

  // With every level gone a session passes
  start_session(test, harness);
  wait_idle(test, harness, session_cycle_bound(config));
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// A start while busy, also in RESTORE, and writes to locked registers during a session
WKL_TEST(start_while_busy) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 24, 16);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  start_session(test, harness);
  harness.step(300);
  test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "start while busy accepted");
  test.check(harness.write(WKL_REG_PATTERNS, 5), "write to a locked register during a session accepted");
  test.check(harness.write(WKL_REG_SEED_LO(0), 0x1234), "write to a locked seed during a session accepted");
  test.check(harness.write(WKL_REG_WINDOW(3), 0x1), "write to a locked window during a session accepted");
  test.check_eq(read_ok(test, harness, WKL_REG_PATTERNS), config.patterns - 1, "PATTERNS after a locked write");
  test.check_eq(read_ok(test, harness, WKL_REG_SEED_LO(0)), uint32_t(config.seeds[0]),
                "SEED0 LO after a locked write");
  // Registers without a lock stay writable
  write_ok(test, harness, WKL_REG_IRQ_ENABLE, WKL_IRQ_ENABLE_DONE_MASK);
  write_ok(test, harness, WKL_REG_HIST_INDEX, 1);

  // Poll the phase until RESTORE and try again there. A start that lands after BUSY has
  // fallen is accepted and runs a second session with the same configuration.
  uint64_t idle_since = 0;
  int callback = harness.add_callback([&](Harness& h) {
    if (!h.ports().busy && idle_since == 0) idle_since = h.cycle();
  });
  bool restore_seen = false;
  uint32_t runs = 1;
  while (harness.ports().busy) {
    uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    uint32_t phase = status_phase(status);
    if (phase == WKL_PHASE_RESTORE || phase == WKL_PHASE_RELEASE) {
      restore_seen = restore_seen || phase == WKL_PHASE_RESTORE;
      ApbHandle again = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
      harness.wait(again);
      if (!again->error) {
        test.check(idle_since != 0 && idle_since < again->serve_edge,
                   "start accepted in phase " + std::to_string(phase) + " before BUSY fell");
        runs++;
        break;
      }
    }
  }
  harness.remove_callback(callback);
  test.check(restore_seen, "RESTORE never seen in STATUS");
  wait_idle(test, harness, session_cycle_bound(config));
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), runs, "COUNT_RUN");
  test.check(harness.ports().irq, "lbist_soc_irq low with DONE enabled and set");
  write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  harness.step(2);
  test.check(!harness.ports().irq, "lbist_soc_irq high after DONE was cleared");

  // START with ABORT while busy fails, and its ABORT still aborts the session
  start_session(test, harness);
  harness.step(400);
  test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK | WKL_CTRL_ABORT_MASK),
             "start with abort while busy accepted");
  wait_idle(test, harness, 1000);
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                "STATUS.RESULT after start with abort while busy");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), runs + 1, "COUNT_RUN after start with abort while busy");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT after start with abort while busy");
  check_accelerator(test, harness);
}

// A PATTERNS write that meets a scheduler start. Written before the start it is used;
// written in the start cycle or later it fails and the session uses the old value.
WKL_TEST(start_config_race) {
  env::ChainSetup setup = env::uniform_setup(4);
  Harness harness(test, setup);
  harness.reset();
  harness.set_apb_max_gap(0);
  Config config = small_config(test.seed(), 3, 4);
  program(test, harness, config);
  SessionMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  const uint32_t period = 40;
  bool race_seen = false;
  for (int delta = -4; delta <= 4; ++delta) {
    write_ok(test, harness, WKL_REG_PATTERNS, config.patterns - 1);
    ApbHandle arm = harness.queue_write(WKL_REG_SCHED_PERIOD, period);
    harness.wait(arm);
    test.check(!arm->error, "SCHED_PERIOD write failed");
    uint64_t attempt = arm->serve_edge + period;
    ApbHandle write = harness.queue_write(WKL_REG_PATTERNS, 5 - 1, 0xF, attempt + delta - 1);
    harness.wait(write);
    test.check(harness.step_until([](const Harness& h) { return h.ports().busy; }, 200),
               "scheduler did not start a session");
    write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
    wait_idle(test, harness, 10000);

    uint64_t start = monitor.busy_rise;
    uint32_t used = uint32_t(monitor.shifts / config.shift_length) - 1;
    uint32_t held = read_ok(test, harness, WKL_REG_PATTERNS) + 1;
    std::string what = "PATTERNS write served " + std::to_string(int64_t(write->serve_edge) - int64_t(start)) +
                       " cycles after the scheduler start";
    if (write->serve_edge < start) {
      test.check(!write->error, what + ": failed");
      test.check_eq(used, 5u, what + ": patterns used");
    } else {
      test.check(write->error, what + ": accepted");
      test.check_eq(used, config.patterns, what + ": patterns used");
      race_seen = race_seen || write->serve_edge == start;
    }
    test.check_eq(held, write->error ? config.patterns : 5u, what + ": PATTERNS read back");
  }
  test.check(race_seen, "no write landed in the cycle of the scheduler start");
  check_accelerator(test, harness);
}

// An APB start that meets a scheduler start: one session, and the scheduler counts a skip
// unless it started first
WKL_TEST(start_apb_meets_scheduler) {
  env::ChainSetup setup = env::uniform_setup(4);
  Harness harness(test, setup);
  harness.reset();
  harness.set_apb_max_gap(0);
  Config config = small_config(test.seed(), 2, 4);
  program(test, harness, config);
  SessionMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  const uint32_t period = 50;
  uint32_t runs = 0;
  uint32_t skips = 0;
  bool same_cycle_seen = false;
  for (int delta = -3; delta <= 3; ++delta) {
    ApbHandle arm = harness.queue_write(WKL_REG_SCHED_PERIOD, period);
    harness.wait(arm);
    uint64_t attempt = arm->serve_edge + period;
    ApbHandle start = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK, 0xF, attempt + delta - 1);
    harness.wait(start);
    test.check(harness.step_until([](const Harness& h) { return h.ports().busy; }, 200) || harness.ports().busy,
               "no session started");
    write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
    wait_idle(test, harness, 10000);
    runs++;
    uint64_t session_start = monitor.busy_rise;
    std::string what = "APB start served " + std::to_string(int64_t(start->serve_edge) - int64_t(session_start)) +
                       " cycles after the session start";
    if (!start->error) {
      test.check_eq(start->serve_edge, session_start, what + ": session start edge");
      skips++;
      if (std::abs(int64_t(start->serve_edge) - int64_t(attempt)) <= 1) same_cycle_seen = true;
    }
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), runs, what + ": COUNT_RUN");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_SKIP), skips, what + ": COUNT_SKIP");
  }
  test.check(same_cycle_seen, "no APB start met the scheduler attempt");
  check_accelerator(test, harness);
}

// The scheduler fires during sessions and counts each attempt it could not start
WKL_TEST(start_scheduler_skip) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 6, 16);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  SessionMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  const uint32_t period = 97;
  ApbHandle arm = harness.queue_write(WKL_REG_SCHED_PERIOD, period);
  harness.wait(arm);
  const uint64_t armed = arm->serve_edge;
  harness.step_until([&](const Harness&) { return monitor.busy_windows.size() >= 3; }, 20000);
  ApbHandle stop = harness.queue_write(WKL_REG_SCHED_PERIOD, 0);
  harness.wait(stop);
  wait_idle(test, harness, 10000);
  harness.step(2);

  // Attempts at armed + k * period up to the stop write. An attempt within two edges of a
  // BUSY edge may fall either way.
  uint32_t expect_skips = 0, unsure = 0;
  for (uint64_t attempt = armed + period; attempt < stop->serve_edge; attempt += period) {
    bool inside = false, near = false;
    for (auto& [rise, fall] : monitor.busy_windows) {
      if (rise + 2 <= attempt && attempt + 2 <= fall) inside = true;
      if (attempt + 2 >= rise && attempt <= rise + 2) near = true;
      if (attempt + 2 >= fall && attempt <= fall + 2) near = true;
    }
    if (inside) expect_skips++;
    if (near && !inside) unsure++;
  }
  uint32_t runs = read_ok(test, harness, WKL_REG_COUNT_RUN);
  uint32_t skips = read_ok(test, harness, WKL_REG_COUNT_SKIP);
  test.note(std::to_string(runs) + " scheduled sessions, " + std::to_string(skips) + " skipped attempts");
  test.check_eq(runs, uint32_t(monitor.busy_windows.size()), "COUNT_RUN against the sessions seen");
  test.check(runs >= 3, "fewer than three scheduled sessions");
  test.check(skips + unsure >= expect_skips && skips <= expect_skips + unsure,
             "COUNT_SKIP " + std::to_string(skips) + ", expected " + std::to_string(expect_skips));
  test.check(skips > 0, "no skipped attempt counted");
  check_session(test, harness, expected, {true, false, true, true});

  // COUNTER_CLEAR
  write_ok(test, harness, WKL_REG_COUNTER_CLEAR, WKL_COUNTER_CLEAR_SKIP_MASK | WKL_COUNTER_CLEAR_RUN_MASK);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_SKIP), 0u, "COUNT_SKIP after COUNTER_CLEAR");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, "COUNT_RUN after COUNTER_CLEAR");
  check_accelerator(test, harness);
}
