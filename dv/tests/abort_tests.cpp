// Aborts from every source and at every cycle of a short session

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint64_t kSafeBound = 192;

// Records the test pulses of partition 0 in one session. Every launch pulse in
// launch-capture mode must be followed by its capture pulse on the next edge.
struct PulseMonitor {
  bool single_pulse = false;
  uint64_t last_shift = 0;
  uint64_t first_reset = 0;
  uint64_t broken_pairs = 0;
  uint64_t capture_pulses = 0;
  uint64_t run = 0;  // length of the current run of consecutive capture pulses
  bool in_test = false;

  void reset() { *this = PulseMonitor{single_pulse}; }

  void observe(const PortSnapshot& ports) {
    if (!ports.rst_core_n) return;
    if (ports.part_se_before & 1) in_test = true;
    bool pulse = ports.part_pulse & 1;
    bool shift = pulse && (ports.part_se_before & 1);
    bool capture = pulse && !shift && in_test && first_reset == 0 && (ports.part_rst_n_before & 1);
    if (shift) last_shift = ports.cycle;
    if (first_reset == 0 && in_test && !(ports.part_rst_n & 1)) first_reset = ports.cycle;
    if (capture) {
      capture_pulses++;
      run++;
    } else {
      close_run();
    }
  }

  void close_run() {
    if (run != 0 && run != (single_pulse ? 1u : 2u)) broken_pairs++;
    run = 0;
  }
};

struct AbortOutcome {
  uint32_t result = 0;
  uint32_t errors = 0;
  uint64_t safe_after = 0;  // edges from the abort to the start of the functional-safe run
  bool safe = false;
};

// Waits for the session to end and reads what the abort left
AbortOutcome finish_aborted(TestContext& test, Harness& harness, uint64_t abort_edge) {
  wait_idle(test, harness, 100000);
  harness.step(2);
  AbortOutcome outcome;
  outcome.safe = harness.accel().functional_safe();
  outcome.safe_after = harness.accel().safe_since() > abort_edge ? harness.accel().safe_since() - abort_edge : 0;
  outcome.result = status_result(read_ok(test, harness, WKL_REG_STATUS));
  outcome.errors = read_ok(test, harness, WKL_REG_ERROR);
  return outcome;
}

void check_aborted(TestContext& test, const AbortOutcome& outcome, uint32_t errors, const std::string& what) {
  test.check_eq(outcome.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
  test.check_eq(outcome.errors, errors, what + ": ERROR");
  test.check(outcome.safe, what + ": not in the functional-safe state after the session");
  test.check(outcome.safe_after <= kSafeBound,
             what + ": functional-safe state reached " + std::to_string(outcome.safe_after) +
                 " cycles after the abort, over 192");
}

Config tiny_config(uint64_t seed, bool single_pulse, uint32_t settle) {
  Config config = small_config(seed, 3, 5);
  config.single_pulse = single_pulse;
  config.settle = settle;
  return config;
}

// One CTRL.ABORT at every offset from the start write over the whole session
void abort_sweep(TestContext& test, bool single_pulse, uint32_t settle, int stride) {
  env::ChainSetup setup = env::uniform_setup(5);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig fixed;
  fixed.ack_delay_min = 6;
  fixed.ack_delay_max = 6;
  harness.accel().configure(fixed);
  harness.reset();
  Config config = tiny_config(test.seed(), single_pulse, settle);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);

  PulseMonitor monitor;
  monitor.single_pulse = single_pulse;
  int callback = harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  // Reference run without an abort
  uint64_t start = start_session(test, harness);
  uint64_t end = wait_idle(test, harness, 100000);
  monitor.close_run();
  test.check_eq(monitor.broken_pairs, uint64_t(0), "broken launch-capture pairs without an abort");
  const uint64_t last_shift = monitor.last_shift - start;
  const uint64_t first_reset = monitor.first_reset - start;
  const uint64_t length = end - start;
  check_session(test, harness, expected);

  uint32_t runs = 1, aborts = 0;
  uint32_t broken_runs = 0;
  std::string first_broken;
  // Offset 1 would serve the abort two edges after the start, and the earliest APB access
  // after the start is served three edges after it
  for (uint64_t offset = 1 + uint64_t(stride); offset < length + 4; offset += uint64_t(stride)) {
    monitor.reset();
    harness.step(20);
    uint64_t begin = start_session(test, harness);
    runs++;
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, begin + offset);
    harness.wait(abort);
    test.check(!abort->error, "CTRL.ABORT failed with pslverr");
    uint64_t abort_offset = abort->serve_edge - begin;
    AbortOutcome outcome = finish_aborted(test, harness, abort->serve_edge);
    monitor.close_run();
    std::string what = "abort " + std::to_string(abort_offset) + " cycles after the start";
    if (monitor.broken_pairs) {
      broken_runs++;
      if (first_broken.empty()) first_broken = what;
    }

    bool must_abort = abort_offset <= last_shift;
    bool must_pass = abort_offset >= first_reset;
    if (outcome.result == WKL_RESULT_ABORTED) {
      test.check(!must_pass, what + ": session aborted from RESTORE or later");
      check_aborted(test, outcome, WKL_ERROR_ABORT_MASK, what);
      aborts++;
    } else {
      test.check(!must_abort, what + ": session not aborted, STATUS.RESULT " + std::to_string(outcome.result));
      test.check_eq(outcome.result, uint32_t(WKL_RESULT_PASS), what + ": STATUS.RESULT");
      test.check_eq(outcome.errors, 0u, what + ": ERROR");
    }
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), aborts, what + ": COUNT_ABORT");
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE");
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  }
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), runs, "COUNT_RUN");
  test.note(std::to_string(runs - 1) + " aborts placed over a session of " + std::to_string(length) +
            " cycles, " + std::to_string(aborts) + " took effect");

  test.check(broken_runs == 0, std::to_string(broken_runs) + " aborts broke a launch-capture pair, the first " +
                                  first_broken);

  // A full session still passes
  harness.remove_callback(callback);
  harness.step(10);
  start_session(test, harness);
  wait_idle(test, harness, 100000);
  check_session(test, harness, expected, {true, true, true, false});
  check_accelerator(test, harness);
}

}  // namespace

// Every cycle of a short launch-capture session, including between launch and capture
WKL_TEST(abort_every_cycle) { abort_sweep(test, false, 3, 1); }

// Single-pulse capture at the maximum settle, every second cycle
WKL_TEST(abort_every_cycle_single_pulse) { abort_sweep(test, true, 20, 2); }

// Aborts in every cycle of the quiesce phase with a random acknowledge delay and hold
WKL_TEST(abort_quiesce) {
  env::ChainSetup setup = env::uniform_setup(5);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig slow;
  slow.ack_delay_min = 1;
  slow.ack_delay_max = 30;
  harness.accel().configure(slow);
  harness.reset();
  Config config = tiny_config(test.seed(), false, 4);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  uint32_t aborts = 0;
  for (uint64_t offset = 2; offset <= 40; ++offset) {
    harness.step(5);
    uint64_t begin = start_session(test, harness);
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, begin + offset);
    // Ports as the abort is served, an edge before the write completes
    bool requested = false;
    bool isolated = false;
    const int at_serve = harness.add_callback([&](Harness& h) {
      if (h.cycle() != begin + offset + 1) return;
      requested = h.ports().quiesce_req;
      isolated = h.ports().part_iso != 0;
    });
    harness.wait(abort);
    harness.remove_callback(at_serve);
    test.check_eq(abort->serve_edge, begin + offset + 1, "edge that served the abort");
    bool in_quiesce = requested && !isolated;
    AbortOutcome outcome = finish_aborted(test, harness, abort->serve_edge);
    std::string what = "abort " + std::to_string(offset) + " cycles after the start";
    if (in_quiesce) {
      check_aborted(test, outcome, WKL_ERROR_ABORT_MASK, what);
    }
    if (outcome.result == WKL_RESULT_ABORTED) aborts++;
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), aborts, what + ": COUNT_ABORT");
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  }
  start_session(test, harness);
  wait_idle(test, harness, 100000);
  check_session(test, harness, expected, {true, true, true, false});
  check_accelerator(test, harness);
}

// The abort pin, held while a start is tried and released again
WKL_TEST(abort_pin) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 20, 16);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  start_session(test, harness);
  harness.step(900);
  test.check(harness.ports().busy, "session ended before the abort pin");
  harness.set_abort_pin(true);
  uint64_t abort_edge = harness.cycle() + 1;
  AbortOutcome outcome = finish_aborted(test, harness, abort_edge);
  check_aborted(test, outcome, WKL_ERROR_ABORT_MASK, "abort pin");
  uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check((status & WKL_STATUS_ABORT_PIN_MASK) != 0, "STATUS.ABORT_PIN with the pin high");
  test.check((status & WKL_STATUS_START_ALLOWED_MASK) == 0, "STATUS.START_ALLOWED with the pin high");
  test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "start accepted with the abort pin high");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN after a refused start");
  harness.set_abort_pin(false);
  harness.step(4);
  status = read_ok(test, harness, WKL_REG_STATUS);
  test.check((status & WKL_STATUS_ABORT_PIN_MASK) == 0, "STATUS.ABORT_PIN after the pin fell");
  test.check((status & WKL_STATUS_START_ALLOWED_MASK) != 0, "STATUS.START_ALLOWED after the pin fell");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  run_session(test, harness, config);
  check_session(test, harness, expected, {true, true, true, true});
  check_accelerator(test, harness);
}

// Loss of PLL lock in mid-session
WKL_TEST(abort_pll_lock) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 20, 16);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  start_session(test, harness);
  harness.step(1500);
  test.check(harness.ports().busy, "session ended before the lock loss");
  harness.drop_lock();
  uint64_t abort_edge = harness.cycle() + 1;
  AbortOutcome outcome = finish_aborted(test, harness, abort_edge);
  check_aborted(test, outcome, WKL_ERROR_ABORT_MASK, "lock loss");
  uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check((status & WKL_STATUS_PLL_UNLOCKED_MASK) != 0, "STATUS.PLL_UNLOCKED while unlocked");
  test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "start accepted while unlocked");
  harness.relock();
  harness.step(4);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  run_session(test, harness, config);
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT");
  check_accelerator(test, harness);
}

// The watchdog in a shift pass, and the quiesce timeout
WKL_TEST(abort_watchdog) {
  env::ChainSetup setup = env::uniform_setup(64);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 6, 64);
  config.watchdog_limit = 150;
  program(test, harness, config);
  uint64_t first_shift = 0;
  int shift_callback = harness.add_callback([&](Harness& h) {
    if (first_shift == 0 && (h.ports().part_pulse & h.ports().part_se_before & 1)) first_shift = h.cycle();
  });
  start_session(test, harness);
  // The SHIFT phase begins a few cycles before its first pulse, so the watchdog fires a
  // little before first_shift + limit and the bound below is a few cycles lenient
  AbortOutcome outcome = finish_aborted(test, harness, 0);
  harness.remove_callback(shift_callback);
  test.check_eq(outcome.result, uint32_t(WKL_RESULT_ABORTED), "watchdog: STATUS.RESULT");
  test.check_eq(outcome.errors, WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK, "watchdog: ERROR");
  test.check(outcome.safe, "watchdog: not functional-safe after the session");
  test.check(first_shift != 0, "watchdog: no shift pulse before the abort");
  uint64_t watchdog_edge = first_shift + config.watchdog_limit;
  test.check(harness.accel().safe_since() <= watchdog_edge + kSafeBound,
             "watchdog: functional-safe state " + std::to_string(harness.accel().safe_since() - watchdog_edge) +
                 " cycles after the first shift pulse plus the limit");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);

  // A limit of 0 disables the watchdog
  config.watchdog_limit = 0;
  Session expected = predict_passing(test, config, setup);
  run_session(test, harness, config);
  check_session(test, harness, expected);

  // The accelerator never acknowledges: nothing but the request may move
  AccelConfig never;
  never.ack_never = true;
  harness.accel().configure(never);
  config.quiesce_timeout = 300;
  program(test, harness, config);
  uint32_t test_controls = 0;
  int callback = harness.add_callback([&](Harness& h) {
    test_controls |= h.ports().part_se | h.ports().part_iso | h.ports().part_macro_wblock |
                     (~h.ports().part_rst_n & 0x1FFFF);
  });
  uint64_t begin = start_session(test, harness);
  uint64_t end = wait_idle(test, harness, 10000);
  harness.remove_callback(callback);
  test.check(end - begin >= 300, "quiesce timeout ended the session early");
  test.check_eq(test_controls, 0u, "test controls moved without an acknowledge");
  outcome = finish_aborted(test, harness, 0);
  test.check_eq(outcome.result, uint32_t(WKL_RESULT_ABORTED), "quiesce timeout: STATUS.RESULT");
  test.check_eq(outcome.errors, WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK, "quiesce timeout: ERROR");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 2u, "COUNT_ABORT");
  check_accelerator(test, harness);
}

// A parity error injected in mid-session aborts it and stands until the word is rewritten
WKL_TEST(abort_parity) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 30, 16);
  Session expected = predict_passing(test, config, setup);
  const uint32_t words[] = {WKL_PROTECTED_SEED_HI(3), WKL_PROTECTED_GOLDEN_CLUSTER, WKL_PROTECTED_GOLDEN_SHARED,
                            WKL_PROTECTED_SEED_LO(0)};
  uint32_t aborts = 0;
  for (uint32_t word : words) {
    program(test, harness, config);
    start_session(test, harness);
    harness.step(700);
    test.check(harness.ports().busy, "session ended before the parity error");
    ApbHandle inject = harness.queue_write(WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | word);
    harness.wait(inject);
    test.check(!inject->error, "ERR_INJECT during a session failed");
    std::string what = "parity error in word " + std::to_string(word);
    AbortOutcome outcome = finish_aborted(test, harness, inject->serve_edge);
    check_aborted(test, outcome, WKL_ERROR_PARITY_MASK | WKL_ERROR_ABORT_MASK, what);
    aborts++;
    test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 1u << word, what + ": PARITY_STATUS");
    uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    test.check((status & WKL_STATUS_PARITY_ERROR_MASK) != 0, what + ": STATUS.PARITY_ERROR");
    test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), what + ": start accepted");
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
    test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 1u << word,
                  what + ": PARITY_STATUS after ERROR was cleared");
  }

  // Rewriting the words clears the error, and a flip of an index above 17 does nothing
  program(test, harness, config);
  test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, "PARITY_STATUS after rewriting");
  write_ok(test, harness, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | 18);
  write_ok(test, harness, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | 31);
  test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, "PARITY_STATUS after flips of 18 and 31");
  start_session(test, harness);
  wait_idle(test, harness, session_cycle_bound(config));
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), aborts, "COUNT_ABORT");
  check_accelerator(test, harness);
}
