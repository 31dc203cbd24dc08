// Parity errors that appear outside a session, and an acknowledge that never falls

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kParityAlarm = 1u << 1;

uint32_t protected_addr(int word) {
  if (word == 16) return WKL_REG_GOLDEN_CLUSTER;
  if (word == 17) return WKL_REG_GOLDEN_SHARED;
  return word % 2 ? WKL_REG_SEED_HI(word / 2) : WKL_REG_SEED_LO(word / 2);
}

// ERR_INJECT on one word. ERROR.PARITY, its alarm and the interrupt (enabled) must rise
// on the edge after the one that serves the write, which is the edge that completes it,
// or stay as they were when the error does not appear.
void inject(TestContext& test, Harness& harness, int word, bool appears, const std::string& what) {
  const bool alarm_before = harness.ports().alarm & kParityAlarm;
  ApbHandle write = harness.queue_write(WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | uint32_t(word));
  bool alarm_at_serve = alarm_before;
  const int watch = harness.add_callback([&](Harness& h) {
    if (!write->done) alarm_at_serve = h.ports().alarm & kParityAlarm;
  });
  harness.wait(write);
  harness.remove_callback(watch);
  test.check(!write->error, what + ": ERR_INJECT failed");
  test.check_eq(alarm_at_serve, alarm_before, what + ": parity alarm at the write's serve edge");
  const bool alarm = harness.ports().alarm & kParityAlarm;
  test.check_eq(alarm, appears || alarm_before, what + ": parity alarm on the edge after the write");
  test.check_eq(harness.ports().irq, alarm, what + ": interrupt beside the parity alarm");
}

// Partition-facing outputs of the functional-safe state, the acknowledge left out
bool safe_but_ack(const PortSnapshot& ports) {
  return ports.part_pulse == 0x1FFFF && ports.part_se == 0 && ports.part_iso == 0 && ports.part_macro_hold == 0 &&
         ports.part_macro_wblock == 0 && ports.pe_clk_force == 0 && ports.part_rst_n == 0x1FFFF &&
         ports.wrap_soc_out == ports.acc_wrap_out && ports.wrap_acc_in == ports.soc_wrap_in && !ports.quiesce_req;
}

}  // namespace

// A parity error that appears while idle sets ERROR.PARITY, its alarm and the
// interrupt, once per appearance. In mid-session it also aborts, and in RESTORE it only
// sets the class.
WKL_TEST(review2_parity_error_class) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), 24, 16);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  write_ok(test, harness, WKL_REG_IRQ_ENABLE, WKL_ERROR_PARITY_MASK);

  // Idle, every word class
  for (int word : {0, 7, 15, 16, 17}) {
    const std::string what = "word " + std::to_string(word) + " while idle";
    inject(test, harness, word, true, what);
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_PARITY_MASK, what + ": ERROR");
    test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 1u << word, what + ": PARITY_STATUS");
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    test.check((status & WKL_STATUS_PARITY_ERROR_MASK) && !(status & WKL_STATUS_START_ALLOWED_MASK),
               what + ": STATUS " + hex(status));
    test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), what + ": start accepted");

    // Cleared while the error stands, it does not come back by itself
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_PARITY_MASK);
    harness.step(40);
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, what + ": ERROR after the clear");
    test.check(!(harness.ports().alarm & kParityAlarm) && !harness.ports().irq, what + ": alarm after the clear");

    // A second word rises, the first goes away and comes back
    const int other = word == 17 ? 1 : word + 1;
    inject(test, harness, other, true, what + ", then word " + std::to_string(other));
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_PARITY_MASK);
    write_ok(test, harness, protected_addr(word), uint32_t(config.seeds[0] >> (word % 7)));
    harness.step(4);
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, what + ": ERROR after the rewrite");
    inject(test, harness, word, true, what + ", back again");
    inject(test, harness, word, false, what + ", flipped back");
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_PARITY_MASK);
    inject(test, harness, word, true, what + ", flipped a third time");
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_PARITY_MASK);
    program(test, harness, config);
    test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, what + ": PARITY_STATUS after the rewrite");
  }
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 0u, "COUNT_ABORT after idle errors");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, "COUNT_RUN after idle errors");

  // A scheduler that meets the error counts skips, and the alarm is up
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 40);
  inject(test, harness, 3, true, "word 3 with the scheduler on");
  harness.step(200);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  test.check(read_ok(test, harness, WKL_REG_COUNT_SKIP) >= 4, "scheduler attempts not skipped");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, "COUNT_RUN with the scheduler and the error");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  program(test, harness, config);

  // Mid-session, the error sets the class at once and aborts
  start_session(test, harness);
  harness.step(600);
  test.check(harness.ports().busy, "session over before the injection");
  inject(test, harness, 5, true, "word 5 in mid-session");
  const uint64_t abort_edge = harness.cycle() - 1;
  wait_idle(test, harness, 10000);
  harness.step(2);
  test.check(harness.accel().functional_safe() && harness.accel().safe_since() <= abort_edge + 192,
             "functional-safe state not reached within 192 cycles of the parity error");
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                "STATUS.RESULT after the parity abort");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_PARITY_MASK | WKL_ERROR_ABORT_MASK,
                "ERROR after the parity abort");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT after the parity abort");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  program(test, harness, config);

  // In RESTORE an abort changes nothing, but the class is still set
  start_session(test, harness);
  for (int poll = 0;; ++poll) {
    test.check(poll < 20000, "RESTORE never seen");
    if (status_phase(read_ok(test, harness, WKL_REG_STATUS)) == WKL_PHASE_RESTORE) break;
  }
  inject(test, harness, 9, true, "word 9 in RESTORE");
  wait_idle(test, harness, 10000);
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(expected.result),
                "STATUS.RESULT after an error in RESTORE");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_PARITY_MASK, "ERROR after an error in RESTORE");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT after an error in RESTORE");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  program(test, harness, config);
  start_session(test, harness);
  wait_idle(test, harness, 100000);
  check_session(test, harness, expected, {true, true, true, false});
  check_accelerator(test, harness);
}

// An acknowledge that stays high after the request falls. RELEASE ends exactly
// QUIESCE_TIMEOUT + 2 edges after the request fell, with result aborted and the
// watchdog class, and starts are refused until the acknowledge falls.
WKL_TEST(review2_ack_stuck) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), 10, 16);
  config.quiesce_timeout = 40;
  Session expected = predict_passing(test, config, setup);
  const uint64_t timeout = config.quiesce_timeout;
  program(test, harness, config);

  AccelConfig stuck;
  stuck.ack_delay_min = 4;
  stuck.ack_delay_max = 4;
  stuck.ack_stuck = true;
  stuck.ack_hold_max = 0;
  AccelConfig normal = stuck;
  normal.ack_stuck = false;

  // Request fall R and the end of BUSY, with the acknowledge let go at R + release
  // edges (0 keeps it high)
  uint64_t request_fall = 0;
  uint64_t busy_end = 0;
  uint64_t let_go = 0;
  bool was_requesting = false;
  harness.add_callback([&](Harness& h) {
    const PortSnapshot& ports = h.ports();
    if (was_requesting && !ports.quiesce_req && request_fall == 0) request_fall = ports.cycle;
    was_requesting = ports.quiesce_req;
    if (request_fall != 0 && busy_end == 0 && !ports.busy) busy_end = ports.cycle;
    if (request_fall != 0 && let_go != 0 && ports.cycle == request_fall + let_go) h.accel().configure(normal);
  });
  auto run = [&](uint64_t release, const std::string& what) {
    request_fall = busy_end = 0;
    let_go = release;
    harness.accel().configure(stuck);
    start_session(test, harness);
    wait_idle(test, harness, 100000);
    harness.step(2);
    test.check(request_fall != 0, what + ": request never fell");
    return busy_end - request_fall;
  };

  // Let go on edge R + T - 1: the acknowledge is low in the last cycle of the wait
  uint64_t length = run(timeout - 1, "acknowledge falling in time");
  check_session(test, harness, expected, {true, true, true, false});
  test.check(length <= timeout + 2, "RELEASE took " + std::to_string(length) + " edges");

  // Let go one edge later: the wait times out on edge R + T + 2
  length = run(timeout, "acknowledge one cycle late");
  test.check_eq(length, timeout + 2, "edges from the request fall to BUSY low, acknowledge one cycle late");
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                "STATUS.RESULT after the release timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK,
                "ERROR after the release timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT after the release timeout");
  test.check(read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK, "DONE after the timeout");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);

  // Held for good: the session ends, and every start is refused while it stays high
  length = run(0, "acknowledge stuck");
  test.check_eq(length, timeout + 2, "edges from the request fall to BUSY low, acknowledge stuck");
  test.check(harness.accel().ack(), "acknowledge fell although held");
  test.check(safe_but_ack(harness.ports()), "partition-facing outputs not functional with the acknowledge stuck");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK,
                "ERROR with the acknowledge stuck");
  test.check(!(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK),
             "START_ALLOWED with the acknowledge high");
  test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "start accepted with the acknowledge high");
  const uint32_t skipped = read_ok(test, harness, WKL_REG_COUNT_SKIP);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 30);
  harness.step(200);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  test.check(read_ok(test, harness, WKL_REG_COUNT_SKIP) >= skipped + 5, "scheduler attempts not skipped");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 3u, "COUNT_RUN with the acknowledge high");
  test.check(!harness.ports().quiesce_req, "a request rose with the acknowledge high");

  // A fault, and an abort in SHIFT, with the acknowledge stuck: the cluster is fenced,
  // nothing counts as failed, and the other outputs are safe within 192 cycles
  env::Fault fault;
  fault.active = true;
  fault.cluster = 9;
  fault.chain = 4;
  fault.cell = 3;
  fault.value = 1;
  harness.accel().configure(normal);
  harness.step(20);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  harness.add_fault(fault);
  Session faulty = predict(config, harness.setup());
  model::Model::judge(faulty, config);
  test.check(faulty.failed_clusters == 1u << 9, "the model does not fail cluster 9 alone");
  length = run(0, "acknowledge stuck after a fault");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), uint32_t(faulty.failed_clusters),
                "FENCE after a fault and the release timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), 0u, "COUNT_FAIL after the release timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK,
                "ERROR after a fault and the release timeout");
  harness.clear_faults();
  harness.accel().configure(normal);
  harness.step(20);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_FENCE, 0xFFFF);

  // Once the acknowledge falls, a start is accepted and the session passes
  harness.accel().configure(normal);
  harness.step(20);
  test.check(!harness.accel().ack(), "acknowledge still high after it was let go");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  test.check(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK,
             "START_ALLOWED after the acknowledge fell");
  start_session(test, harness);
  wait_idle(test, harness, 100000);
  check_session(test, harness, expected, {true, true, true, false});
  check_accelerator(test, harness);
}

// An abort in SHIFT with the acknowledge held high: every other output is functional
// within 192 cycles, and the session ends through the release timeout
WKL_TEST(review2_ack_stuck_abort) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig stuck;
  stuck.ack_delay_min = 4;
  stuck.ack_delay_max = 4;
  stuck.ack_stuck = true;
  stuck.ack_hold_max = 0;
  harness.accel().configure(stuck);
  harness.reset();
  Config config = small_config(test.seed(), 10, 16);
  config.quiesce_timeout = 40;
  predict_passing(test, config, setup);
  program(test, harness, config);

  start_session(test, harness);
  harness.step(400);
  test.check(harness.ports().busy, "session over before the abort");
  ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
  harness.wait(abort);
  harness.step(192);
  test.check(safe_but_ack(harness.ports()), "outputs not functional 192 cycles after an abort, acknowledge stuck");
  wait_idle(test, harness, 10000);
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                "STATUS.RESULT after an abort and the release timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK,
                "ERROR after an abort and the release timeout");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT");
  check_accelerator(test, harness);
}
