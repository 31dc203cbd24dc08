// Shift pulses that still fall after an abort in a stored-pattern session

#include "abort_mask_util.h"
#include "stored_cases.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kPatterns = 4;
constexpr uint32_t kLength = 8;
constexpr uint32_t kInit = 4;
constexpr uint32_t kEntries = 2;
constexpr uint32_t kSettle = 5;
constexpr int kUnknownChain = 10;
// Valid, cluster class, chain 10, shift cycles 0 to 7
constexpr uint32_t kStreamEntry = 0x00070029;
constexpr int kLatency = 40;

// Shift pulse and launch edges of a session in which no period is skipped, placed from
// the first shift pulse of pass 0 by the frame
struct Schedule {
  std::vector<std::vector<uint64_t>> shift;  // [pass][cycle]
  std::vector<uint64_t> launch;              // after passes 0 to N - 1

  std::vector<uint64_t> all_shift() const {
    std::vector<uint64_t> edges;
    for (const auto& pass : shift) edges.insert(edges.end(), pass.begin(), pass.end());
    return edges;
  }
};

Schedule stored_schedule(const StoredHeader& header, uint32_t settle, uint64_t first_pulse) {
  Schedule schedule;
  uint64_t period = first_pulse - 3;
  for (uint32_t pass = 0; pass <= header.patterns; ++pass) {
    std::vector<uint64_t> edges;
    for (uint32_t cycle = 0; cycle < header.shift_length; ++cycle) edges.push_back(period + 4 * cycle + 3);
    schedule.shift.push_back(edges);
    if (pass == header.patterns) break;
    const uint64_t last = edges.back();
    schedule.launch.push_back(last + 1 + settle);
    const uint64_t frame = last + 2 * settle - (header.single_pulse ? 1 : 0);
    const uint32_t periods = 2 * header.mask_entries + (pass + 1 < header.patterns ? header.init_cycles : 0);
    period = frame + 4 * periods;
  }
  return schedule;
}

// Every cell of chain 10 is an X cell, so its captured values differ between clusters.
// The capture key is chosen so that no other chain reads chain 10 at the capture pulse,
// and the unknown values stay in chain 10, where the stream masks them.
StoredCase unknown_chain_case(TestContext& test, env::ChainSetup& setup, std::mt19937_64& random) {
  Config config = stored_registers(random(), kPatterns, kLength);
  config.settle = kSettle;
  config.single_pulse = false;
  StoredCase run;
  run.config = config;
  run.image = make_stored_image(stored_header(config, kInit, kEntries), random());
  for (uint64_t pattern = 0; pattern <= kPatterns; ++pattern) run.image.set_entry(pattern, 0, kStreamEntry);
  run.image.seal();
  run.window = stored_window_of(run.image);

  bool found = false;
  for (uint64_t key = 1; key < 2000 && !found; ++key) {
    setup = env::uniform_setup(int(kLength), key);
    for (int cell = 0; cell < int(kLength); ++cell) setup.cluster_x.push_back({kUnknownChain, cell});
    found = predict_stored(run, setup).session.all_known();
  }
  test.check(found, "no capture key keeps the unknown values in chain 10");
  seal_passing(test, run, setup);

  // Without the stream the unknown values reach the MISRs
  StoredCase unmasked = run;
  for (uint64_t pattern = 0; pattern <= kPatterns; ++pattern) unmasked.image.set_entry(pattern, 0, 0);
  unmasked.image.seal();
  test.check(!predict_stored(unmasked, setup).session.all_known(), "chain 10 is known without the stream");
  return run;
}

}  // namespace

// CTRL.ABORT on every edge from three before to the edge of each shift pulse of passes
// 1 to N, and on the four edges after the last pulse of each pass, in a session whose
// only masking is the stream entry over chain 10. The pulses up to A + 3 still fall, and
// their unloads must be masked by the stream of their frame: no fail entry, no first
// fail, no fence, and the signatures of the model cut after those pulses. A session
// without an abort and aborts in init and mask periods, far from any pulse, are the
// controls.
WKL_TEST(stored_abort_mask_stream) {
  std::mt19937_64 random(test.seed() * 0xAB5 + 29);
  env::ChainSetup setup;
  const StoredCase run = unknown_chain_case(test, setup, random);
  const StoredHeader& header = run.image.header;

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  stored_memory(harness, random(), kLatency, &run);
  program_stored(test, harness, run);
  const uint64_t bound = stored_cycle_bound(run, kLatency);

  // The session without an abort places every pulse where the frame puts it
  AbortSweep sweep(test, harness, "pass/shift cycle and A against the shift pulse");
  sweep.run("no abort", [&] {
    PulseLog pulses(harness);
    StoredRunOptions options;
    options.program = false;
    options.skips = false;
    run_stored(test, harness, run, "session without an abort", options);
    test.check(!pulses.shift().empty(), "no shift pulse in the session without an abort");
    const std::vector<uint64_t> expected = stored_schedule(header, kSettle, pulses.shift().front()).all_shift();
    test.check(pulses.shift() == expected, "shift pulses of the session without an abort are off the frame");
  });

  auto abort_at = [&](int pass, int cycle, int delta) {
    wait_drained(test, harness, 20000);
    clear_outcome(test, harness);
    const StoredCounters before = stored_counters(test, harness);
    PulseLog pulses(harness);
    start_stored(test, harness);
    if (!harness.step_until([&](const Harness&) { return !pulses.shift().empty(); }, bound))
      test.fail("no shift pulse after the start");
    const Schedule schedule = stored_schedule(header, kSettle, pulses.shift().front());
    const uint64_t target = uint64_t(int64_t(schedule.shift[pass][cycle]) + delta);
    test.check(target > harness.cycle() + 2, "the abort edge had passed when the first pulse was seen");
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - 1);
    harness.wait(abort);
    test.check(!abort->error, "CTRL.ABORT failed");
    test.check_eq(abort->serve_edge, target, "edge A of CTRL.ABORT");
    wait_idle(test, harness, bound);
    harness.step(4);

    // The model cut after the shift pulses of the schedule up to A + 3
    int stop_pass = 0;
    int stop_cycles = 0;
    for (int p = 0; p <= int(kPatterns); ++p) {
      const int fallen = int(std::count_if(schedule.shift[p].begin(), schedule.shift[p].end(),
                                           [&](uint64_t edge) { return edge <= target + 3; }));
      if (fallen > 0) {
        stop_pass = p;
        stop_cycles = fallen;
      }
    }
    model::StoredModel stored(run.config, setup, run.image.words, run.window);
    stored.set_abort(stop_pass, stop_cycles);
    const StoredPrediction expected = stored.run();
    const Session& session = expected.session;
    test.check(session.all_known(), "the model lets an unknown value into a MISR");
    const std::string cut = " (model cut after " + std::to_string(stop_cycles) + " shift cycles of pass " +
                            std::to_string(stop_pass) + ")";

    const std::string pulse_error = pulses.check(schedule.all_shift(), schedule.launch, header.single_pulse, target);
    test.check(pulse_error.empty(), pulse_error);
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), "STATUS.RESULT");
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), kStoredErrorAbort, "ERROR");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, "COUNT_ABORT");
    test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusCause, 0u, "IMAGE_STATUS.CAUSE");

    // FENCE, FAIL_STATUS and the first fails, reported together
    const uint32_t fence = read_ok(test, harness, WKL_REG_FENCE);
    const uint32_t fail_status = read_ok(test, harness, WKL_REG_FAIL_STATUS);
    const uint32_t expected_fail_status = uint32_t(session.fifo_without_pops().size()) |
                                          (session.dropped_without_pops() << WKL_FAIL_STATUS_DROPPED_SHIFT);
    std::string first_fails;
    for (int cluster = 0; cluster < model::kClusters; ++cluster) {
      const uint32_t first = read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster));
      if (first != session.first_fail[cluster].reg())
        first_fails += ", FIRST_FAIL" + std::to_string(cluster) + " " + hex(first);
    }
    if (fence != session.failed_clusters || fail_status != expected_fail_status || !first_fails.empty())
      test.fail("expected FENCE " + hex(session.failed_clusters) + ", FAIL_STATUS " + hex(expected_fail_status) +
                " and no first fail, seen FENCE " + hex(fence) + ", FAIL_STATUS " + hex(fail_status) + first_fails +
                cut);

    CheckOptions options;
    options.history = false;
    try {
      check_session(test, harness, session, options);
    } catch (const TestFailure& failure) {
      test.fail(failure.what() + cut);
    }
    test.check(harness.accel().functional_safe(), "not functional-safe after the session");
    test.check(harness.accel().safe_since() - target <= kStoredSafeBound,
               "functional-safe " + std::to_string(harness.accel().safe_since() - target) + " cycles after the abort");
    harness.axi().check(test);
    check_accelerator(test, harness);
  };

  // Far from any pulse: in the last init period of passes 1 to N - 1 and in a mask period
  // of pass N
  for (int pass = 1; pass <= int(kPatterns); ++pass) {
    const std::string name = "far " + std::to_string(pass);
    sweep.run(name, [&] { abort_at(pass, 0, -9); });
  }
  const int controls = sweep.failures();

  // Around every shift pulse of passes 1 to N
  for (int pass = 1; pass <= int(kPatterns); ++pass) {
    for (int cycle = 0; cycle < int(kLength); ++cycle) {
      const int last = cycle + 1 == int(kLength) ? 4 : 0;
      for (int delta = -3; delta <= last; ++delta) {
        const std::string name = run_name(pass, cycle, delta);
        sweep.run(name, [&] { abort_at(pass, cycle, delta); });
      }
    }
  }
  test.note(std::to_string(sweep.runs()) + " runs, " + std::to_string(sweep.failures()) + " failed, " +
            std::to_string(controls) + " of them controls");
  sweep.finish();
}
