// Stored-pattern sessions: aborts, resets with beats owed, and the scheduler

#include <map>

#include "mbist_util.h"
#include "stored_cases.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Phase of every cycle of one session, from STATUS reads served back to back
std::map<uint64_t, uint32_t> phase_timeline(TestContext& test, Harness& harness, uint64_t start) {
  std::map<uint64_t, uint32_t> timeline;
  while (true) {
    ApbHandle read = harness.queue_read(WKL_REG_STATUS);
    harness.wait(read);
    test.check(!read->error, "STATUS read failed");
    timeline[read->serve_edge - start] = status_phase(read->rdata);
    if (!(read->rdata & WKL_STATUS_BUSY_MASK)) break;
    if (timeline.size() > 400000) test.fail("the reference session never ended");
  }
  return timeline;
}

struct AbortSeen {
  uint32_t result = 0;
  uint32_t errors = 0;
  uint64_t end = 0;
  bool safe = false;
  uint64_t safe_after = 0;
};

AbortSeen finish(TestContext& test, Harness& harness, uint64_t abort_edge, uint64_t bound) {
  AbortSeen seen;
  seen.end = wait_idle(test, harness, bound);
  harness.step(2);
  seen.safe = harness.accel().functional_safe();
  seen.safe_after = harness.accel().safe_since() > abort_edge ? harness.accel().safe_since() - abort_edge : 0;
  seen.result = status_result(read_ok(test, harness, WKL_REG_STATUS));
  seen.errors = read_ok(test, harness, WKL_REG_ERROR);
  return seen;
}

const char* phase_name(uint32_t phase) {
  static const char* names[] = {"IDLE",    "QUIESCE", "HOLD",  "SWITCH",  "SEED",   "SHIFT",  "CAPTURE", "CHECK",
                                "RESTORE", "RELEASE", "SYNC",  "MARCH",   "COLLECT", "COMMIT", "HEADER",  "FILL"};
  return names[phase & 15];
}

}  // namespace

// CTRL.ABORT in every phase of a stored-pattern session, and while periods are skipped.
// Each abort reaches the functional-safe state within the bound, and after the drain a
// stored-pattern session passes.
WKL_TEST(stored_abort_phases) {
  std::mt19937_64 random(test.seed() * 0xAB0 + 1);
  const uint32_t length = 12;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 8, length);
  config.settle = 6;
  const StoredCase run = passing_case(test, setup, config, 4, 1, random());

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig fixed;
  fixed.ack_delay_min = 7;
  fixed.ack_delay_max = 7;
  fixed.ack_hold_min = 3;
  fixed.ack_hold_max = 3;
  harness.accel().configure(fixed);
  harness.reset();
  stored_memory(harness, random(), 300, &run);
  program_stored(test, harness, run);

  // Reference session with its phase timeline
  clear_outcome(test, harness);
  const uint64_t start = start_stored(test, harness);
  const std::map<uint64_t, uint32_t> timeline = phase_timeline(test, harness, start);
  harness.step(4);
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_PASS),
                "reference session result");
  std::map<uint32_t, std::vector<uint64_t>> offsets;
  for (const auto& [offset, phase] : timeline) offsets[phase].push_back(offset);
  for (uint32_t phase : {kPhaseHeader, uint32_t(WKL_PHASE_QUIESCE), uint32_t(WKL_PHASE_HOLD),
                         uint32_t(WKL_PHASE_SWITCH), kPhaseFill, uint32_t(WKL_PHASE_SHIFT),
                         uint32_t(WKL_PHASE_CAPTURE), uint32_t(WKL_PHASE_CHECK), uint32_t(WKL_PHASE_RESTORE),
                         uint32_t(WKL_PHASE_RELEASE)})
    test.check(offsets.count(phase) != 0, std::string("the reference session never showed ") + phase_name(phase));

  // Offsets to abort at: first, middle and last read of each phase, and every cycle from
  // the end of QUIESCE to the start of FILL, where SWITCH and SEED are short
  std::vector<std::pair<uint64_t, uint32_t>> aborts;
  for (const auto& [phase, list] : offsets) {
    if (phase == WKL_PHASE_IDLE) continue;
    for (uint64_t offset : {list.front(), list[list.size() / 2], list.back()}) aborts.push_back({offset, phase});
  }
  const uint64_t hold_begin = offsets[WKL_PHASE_HOLD].front();
  const uint64_t fill_begin = offsets[kPhaseFill].front();
  for (uint64_t offset = hold_begin; offset <= fill_begin + 2; ++offset) {
    auto found = timeline.upper_bound(offset);
    aborts.push_back({offset, found == timeline.begin() ? 0u : std::prev(found)->second});
  }

  int checked = 0;
  StoredCases log(test, harness);
  for (const auto& [offset, phase] : aborts) log.run([&, offset = offset, phase = phase] {
    wait_drained(test, harness, 20000);
    clear_outcome(test, harness);
    harness.axi().clear_log();
    HandshakeEdges handshakes(harness);
    const uint64_t requests = harness.accel().requests();
    const uint64_t begin = start_stored(test, harness);
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, begin + offset);
    harness.wait(abort);
    test.check(!abort->error, "CTRL.ABORT failed");
    const uint64_t at = abort->serve_edge - begin;
    const std::string what = std::string("abort ") + std::to_string(at) + " cycles after the start, near " +
                             phase_name(phase);
    const AbortSeen seen = finish(test, harness, abort->serve_edge, stored_cycle_bound(run, 300));
    const bool completes = phase == WKL_PHASE_RESTORE || phase == WKL_PHASE_RELEASE;
    if (seen.result == WKL_RESULT_PASS) {
      test.check(completes || at >= offsets[WKL_PHASE_RESTORE].front() - 3,
                 what + ": the session passed although aborted before RESTORE");
      test.check_eq(seen.errors, 0u, what + ": ERROR");
    } else {
      test.check(!completes || at <= offsets[WKL_PHASE_RESTORE].front() + 3,
                 what + ": aborted from RESTORE or later");
      test.check_eq(seen.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
      test.check_eq(seen.errors, kStoredErrorAbort, what + ": ERROR");
      test.check(seen.safe, what + ": not functional-safe after the session");
      test.check(seen.safe_after <= kStoredSafeBound,
                 what + ": functional-safe " + std::to_string(seen.safe_after) + " cycles after the abort");
    }
    if (phase == kPhaseHeader && at < offsets[kPhaseHeader].back()) {
      test.check_eq(harness.accel().requests(), requests, what + ": the accelerator was requested");
      test.check(seen.end <= abort->serve_edge + 4,
                 what + ": BUSY fell " + std::to_string(seen.end - abort->serve_edge) + " cycles after the abort");
    }
    // No new burst after the abort, beyond an address offered by edge A + 4
    for (uint64_t edge : handshakes.edges())
      test.check(edge <= abort->serve_edge + 5 || seen.result == WKL_RESULT_PASS,
                 what + ": a burst was handshaken " + std::to_string(edge - abort->serve_edge) +
                     " edges after the abort");
    harness.axi().check(test);
    check_accelerator(test, harness);
    if (++checked % 6 == 0) {
      wait_drained(test, harness, 20000);
      run_stored(test, harness, run, what + ": the next session", {false});
    }
  });
  log.run([&] {
    wait_drained(test, harness, 20000);
    run_stored(test, harness, run, "a session after every abort", {false});
  });
  test.note(std::to_string(aborts.size()) + " aborts");

  // While periods are skipped: a slow memory, and an abort as soon as SKIP_PERIODS grows
  Config long_config = config;
  long_config.patterns = 60;
  long_config.watchdog_limit = 0x10000;
  const StoredCase long_run = passing_case(test, setup, long_config, 4, 1, random());
  stored_memory(harness, random(), 4000, &long_run);
  program_stored(test, harness, long_run);
  for (int attempt = 0; attempt < 3; ++attempt) log.run([&] {
    wait_drained(test, harness, 100000);
    clear_outcome(test, harness);
    start_stored(test, harness);
    uint32_t skipped = 0;
    int growing = 0;
    while (true) {
      const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
      test.check((status & WKL_STATUS_BUSY_MASK) != 0, "the slow session ended before it skipped");
      const uint32_t now = read_ok(test, harness, kRegSkipPeriods);
      if (now > skipped && status_phase(status) == WKL_PHASE_SHIFT && ++growing > 2 + attempt * 40) break;
      skipped = now;
    }
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
    harness.wait(abort);
    test.check(read_ok(test, harness, kRegSkipPeriods) > skipped, "no period skipped around the abort");
    const AbortSeen seen = finish(test, harness, abort->serve_edge, 100000);
    const std::string what = "abort while skipping, attempt " + std::to_string(attempt);
    test.check_eq(seen.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
    test.check_eq(seen.errors, kStoredErrorAbort, what + ": ERROR");
    test.check(seen.safe && seen.safe_after <= kStoredSafeBound,
               what + ": functional-safe " + std::to_string(seen.safe_after) + " cycles after the abort");
    harness.axi().check(test);
    check_accelerator(test, harness);
  });
  log.run([&] {
    wait_drained(test, harness, 100000);
    run_stored(test, harness, long_run, "a slow session after the aborts while skipping", {false});
  });
  log.finish();
}

// Aborts on every cycle around an address handshake, with ARREADY held low for a while,
// from CTRL.ABORT and the abort pin. The address stays offered, the owed count follows
// the handshake in the abort cycle too, and the next session's header reads its own
// beats (design review P-05).
WKL_TEST(stored_abort_handshake) {
  std::mt19937_64 random(test.seed() * 0xF05 + 5);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 40, length);
  const StoredCase run = passing_case(test, setup, config, 4, 1, random());
  // A second image, so that a stale beat of the first would show in the header
  Config small = stored_registers(random(), 3, length);
  const StoredCase next = passing_case(test, setup, small, 4, 0, random(), kStoredBase + 0x10000);

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig fixed;
  fixed.ack_delay_min = 3;
  fixed.ack_delay_max = 3;
  harness.accel().configure(fixed);
  harness.reset();
  AxiSlaveConfig axi = harness.axi().config();
  axi.seed = random();
  axi.latency = 90;
  axi.arready_wait = 3;
  harness.axi().configure(axi);
  harness.axi().load(next.window.base, next.image.words);
  program_stored(test, harness, run);

  // Handshake edges of the reference session
  std::vector<uint64_t> handshakes;
  harness.axi().clear_log();
  clear_outcome(test, harness);
  uint64_t start = 0;
  {
    HandshakeEdges reference(harness);
    start = start_stored(test, harness);
    wait_idle(test, harness, stored_cycle_bound(run, 90));
    handshakes = reference.edges();
  }
  test.check(handshakes.size() >= 6, "fewer than six bursts in the reference session");
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_PASS), "reference result");

  int runs = 0;
  StoredCases log(test, harness);
  for (size_t burst : {size_t(0), size_t(1), size_t(4)}) {
    const uint64_t handshake = handshakes[burst] - start;
    for (int delta = -5; delta <= 2; ++delta) {
      for (bool pin : {false, true}) log.run([&] {
        const std::string what = std::string(pin ? "abort pin" : "CTRL.ABORT") + " at handshake " +
                                 std::to_string(burst) + (delta < 0 ? " - " : " + ") + std::to_string(std::abs(delta));
        wait_drained(test, harness, 20000);
        program_stored(test, harness, run);
        clear_outcome(test, harness);
        harness.axi().clear_log();
        HandshakeEdges after(harness);
        const uint64_t begin = start_stored(test, harness);
        const uint64_t target = begin + handshake + uint64_t(int64_t(delta));
        uint64_t abort_edge = 0;
        if (pin) {
          // The pin passes a two-flop synchronizer, so it is raised two edges early
          harness.step(target - 2 - harness.cycle());
          harness.set_abort_pin(true);
          harness.step(1);
          abort_edge = harness.cycle();
        } else {
          ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - 1);
          harness.wait(abort);
          abort_edge = abort->serve_edge;
        }
        const AbortSeen seen = finish(test, harness, abort_edge, stored_cycle_bound(run, 90));
        harness.set_abort_pin(false);
        test.check_eq(seen.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
        test.check(seen.safe && seen.safe_after <= kStoredSafeBound,
                   what + ": functional-safe " + std::to_string(seen.safe_after) + " cycles after the abort");
        // An address offered by edge A + 4 is taken three edges after it is first seen
        for (uint64_t edge : after.edges())
          test.check(edge <= abort_edge + 4 + 1 + 3, what + ": a burst was offered after the abort, handshake " +
                                                         std::to_string(edge - abort_edge) + " edges after it");
        harness.axi().check(test);
        check_accelerator(test, harness);
        harness.step(8);

        // The next session reads its own header
        wait_drained(test, harness, 20000);
        StoredRunOptions options;
        run_stored(test, harness, next, what + ": the next session", options);
        runs++;
      });
    }
  }
  log.finish();
  test.note(std::to_string(runs) + " aborts around address handshakes");
}

// A core reset with beats owed: the drain stage keeps them, a stored-pattern start waits
// for the drain while an LBIST session runs, and the next stored-pattern session reads
// its own header (design review P-01)
WKL_TEST(stored_core_reset_drain) {
  std::mt19937_64 random(test.seed() * 0xC0E + 7);
  const uint32_t length = 32;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 64, length);
  const StoredCase run = passing_case(test, setup, config, 4, 1, random());
  Config lbist = small_config(random(), 30, length);
  predict_passing(test, lbist, setup);

  for (bool silent : {false, true}) {
    const std::string what = silent ? "core reset with a silent memory" : "core reset at latency 1,024";
    Harness harness(test, setup);
    harness.set_apb_max_gap(0);
    harness.reset();
    AxiSlaveConfig axi = harness.axi().config();
    axi.seed = random();
    axi.latency = 1024;
    axi.arready_wait = silent ? 40 : 0;
    harness.axi().configure(axi);
    program_stored(test, harness, run);
    start_stored(test, harness);
    if (silent) {
      // Silent once the loop runs, with an address offered when the reset comes
      harness.step_until([&](const Harness&) { return harness.axi().beats().size() >= 200; }, 200000);
      harness.axi().set_silent(true);
      harness.step_until([&](const Harness&) { return harness.axi().bursts_owed() >= 3; }, 20000);
    } else {
      harness.step_until([&](const Harness&) { return harness.axi().beats_owed() >= 64; }, 200000);
    }
    test.check(harness.axi().beats_owed() > 0, what + ": nothing owed at the reset");

    // Reset, then IMAGE_STATUS and STATUS in the first cycle after it
    harness.set_reset(true);
    harness.step(3);
    harness.set_reset(false);
    const uint64_t release = harness.cycle();
    ApbHandle first = harness.queue_read(kRegImageStatus, release + 3);
    harness.wait(first);
    test.check(!first->error && first->serve_edge == release + 4, what + ": first access after the reset");
    test.check((first->rdata & kImageStatusDrain) != 0, what + ": IMAGE_STATUS.DRAIN low after the reset");
    test.check_eq(first->rdata & (kImageStatusCause | kImageStatusHeaderOk), 0u, what + ": IMAGE_STATUS after reset");
    test.check_eq(read_ok(test, harness, kRegSkipPeriods), 0u, what + ": SKIP_PERIODS after reset");
    test.check(!(read_ok(test, harness, WKL_REG_STATUS) & kStatusStoredAllowed), what + ": STORED_ALLOWED");
    test.check(!try_start_stored(harness), what + ": a stored-pattern start was accepted with beats owed");

    // An LBIST session runs while the beats are owed
    clear_outcome(test, harness);
    run_session(test, harness, lbist);
    check_session(test, harness, predict(lbist, setup));
    if (silent) {
      test.check((read_ok(test, harness, kRegImageStatus) & kImageStatusDrain) != 0, what + ": DRAIN fell");
      harness.axi().set_silent(false);
    }
    wait_drained(test, harness, 40000);
    test.check_eq(harness.axi().beats_owed(), 0, what + ": beats owed after DRAIN fell");
    run_stored(test, harness, run, what + ": the next stored-pattern session");
    test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusCause, 0u, what + ": CAUSE");
  }
}

// A bus reset alone in a stored-pattern session, in an LBIST session and while idle, and
// a start in the first cycle in which IMAGE_STATUS.BUS_RESET reads 0 again
WKL_TEST(stored_bus_reset) {
  std::mt19937_64 random(test.seed() * 0xB05 + 3);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 40, length);
  const StoredCase run = passing_case(test, setup, config, 4, 1, random());
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  stored_memory(harness, random(), 200, &run);

  for (uint32_t phase : {kPhaseHeader, kPhaseFill, uint32_t(WKL_PHASE_SHIFT), uint32_t(WKL_PHASE_CHECK)}) {
    const std::string what = std::string("bus reset in ") + phase_name(phase);
    wait_drained(test, harness, 20000);
    program_stored(test, harness, run);
    clear_outcome(test, harness);
    const StoredCounters before = stored_counters(test, harness);
    start_stored(test, harness);
    uint32_t status = 0;
    do {
      status = read_ok(test, harness, WKL_REG_STATUS);
      test.check((status & WKL_STATUS_BUSY_MASK) != 0, what + ": the session ended before the phase");
    } while (status_phase(status) != phase);
    harness.set_bus_reset(true);
    const uint64_t asserted = harness.cycle();
    harness.step(6);
    test.check((read_ok(test, harness, kRegImageStatus) & kImageStatusBusReset) != 0, what + ": BUS_RESET low");
    const AbortSeen seen = finish(test, harness, asserted + 1, 40000);
    test.check_eq(seen.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
    test.check_eq(seen.errors, kStoredErrorImage | kStoredErrorAbort, what + ": ERROR");
    test.check(seen.safe && seen.safe_after <= kStoredSafeBound,
               what + ": functional-safe " + std::to_string(seen.safe_after) + " cycles after the bus reset");
    test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusCause, uint32_t(StoredCause::kBusReset),
                  what + ": CAUSE");
    test.check_eq(bad_address(test, harness), uint64_t(0), what + ": IMAGE_BAD_ADDR");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, what + ": COUNT_ABORT");
    test.check(!try_start_stored(harness), what + ": a stored-pattern start was accepted in bus reset");

    // Release, and start in the first cycle in which BUS_RESET reads 0. The drain stage's
    // first cycle out of reset begins at the third edge after the release, and the status
    // follows one edge later.
    clear_outcome(test, harness);
    const StoredCounters second = stored_counters(test, harness);
    harness.set_bus_reset(false);
    const uint64_t release = harness.cycle();
    ApbHandle first = harness.queue_write(WKL_REG_CTRL, kCtrlStoredStart, 0xF, release + 4);
    harness.wait(first);
    test.check_eq(first->serve_edge, release + 5, what + ": serve edge of the first start");
    test.check(!first->error, what + ": the start in the first cycle after the bus reset was refused");
    wait_idle(test, harness, stored_cycle_bound(run, 200));
    harness.step(4);
    check_stored_end(test, harness, run.window.base, predict_stored(run, setup), second, what + ": next session");
    harness.axi().check(test);
    check_accelerator(test, harness);
  }

  // In an LBIST session and while idle a bus reset changes nothing
  Config lbist = small_config(random(), 40, length);
  predict_passing(test, lbist, setup);
  clear_outcome(test, harness);
  program(test, harness, lbist);
  start_session(test, harness);
  harness.step(900);
  harness.set_bus_reset(true);
  harness.step(20);
  harness.set_bus_reset(false);
  wait_idle(test, harness, session_cycle_bound(lbist));
  check_session(test, harness, predict(lbist, setup));
  harness.set_bus_reset(true);
  harness.step(5);
  harness.set_bus_reset(false);
  harness.step(5);
  test.check_eq(read_ok(test, harness, kRegImageStatus) & (kImageStatusBusReset | kImageStatusDrain), 0u,
                "IMAGE_STATUS after an idle bus reset");
  run_stored(test, harness, run, "a session after the idle bus reset");
}

// The scheduler with MBIST every second slot and a stored-pattern session every fourth,
// so that both are due at once, and then a stored-pattern slot refused by IMAGE_SIZE
WKL_TEST(stored_scheduler) {
  std::mt19937_64 random(test.seed() * 0x5CED + 1);
  const uint32_t length = 8;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config lbist = small_config(random(), 6, length);
  predict_passing(test, lbist, setup);
  Config stored = lbist;
  stored.patterns = 5;
  const StoredCase run = passing_case(test, setup, stored, 4, 1, random());
  const StoredPrediction expected_stored = predict_stored(run, setup);
  const Session expected_lbist = predict(lbist, setup);

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, random(), 64, &run);
  program_stored(test, harness, run);
  program(test, harness, lbist);
  program_mbist(apb_access(test, harness), small_mbist_config());
  clear_outcome(test, harness);
  write_ok(test, harness, WKL_REG_COUNTER_CLEAR, 0x7F);
  write_ok(test, harness, kRegMbistSched, 2);
  write_ok(test, harness, kRegStoredSched, 4);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 40000);

  auto next_session = [&](const std::string& what) {
    if (!harness.step_until([](const Harness& h) { return h.ports().busy; }, 90000))
      test.fail(what + ": no scheduled session started");
    wait_idle(test, harness, 45000);
    harness.step(4);
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    test.check_eq(status_result(status), uint32_t(WKL_RESULT_PASS), what + ": STATUS.RESULT");
    const char type = (status & kStatusMbist) ? 'M' : (status & kStatusStored) ? 'S' : 'L';
    if (type == 'S') {
      test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(0)), expected_stored.session.signature[0],
                    what + ": SIGNATURE0 of the stored-pattern session");
      test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(16)), expected_stored.session.signature[16],
                    what + ": SIGNATURE16 of the stored-pattern session");
    } else if (type == 'L') {
      test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(0)), expected_lbist.signature[0],
                    what + ": SIGNATURE0 of the LBIST session");
    }
    return type;
  };

  std::string seen;
  for (int slot = 1; slot <= 10; ++slot) seen += next_session("slot " + std::to_string(slot));
  test.check(seen == "LMLMSMLMSM", "session types " + seen + ", expected LMLMSMLMSM");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_SKIP), 0u, "COUNT_SKIP");
  test.check_eq(read_ok(test, harness, kRegCountMbist), 5u, "COUNT_MBIST");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 10u, "COUNT_RUN");

  // A refused stored-pattern slot uses its slot: L M L M (refused) M L
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  write_ok(test, harness, kRegImageSize, 0);
  write_ok(test, harness, kRegMbistSched, 2);
  write_ok(test, harness, kRegStoredSched, 4);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 40000);
  seen.clear();
  for (int slot = 1; slot <= 4; ++slot) seen += next_session("second round, slot " + std::to_string(slot));
  const uint32_t skips = read_ok(test, harness, WKL_REG_COUNT_SKIP);
  for (int slot = 6; slot <= 7; ++slot) seen += next_session("second round, slot " + std::to_string(slot));
  test.check(seen == "LMLMML", "session types " + seen + " with IMAGE_SIZE 0, expected LMLMML");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_SKIP), skips + 1, "COUNT_SKIP after the refused slot");
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  check_accelerator(test, harness);
  harness.axi().check(test);
}
