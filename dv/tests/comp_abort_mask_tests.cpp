// Channel words of the shift pulses that still fall after an abort in a compressed session

#include "abort_mask_util.h"
#include "comp_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

using model::PeriodKind;

constexpr uint32_t kPatterns = 2;
constexpr uint32_t kLength = 16;
constexpr uint32_t kEntries = 4;
constexpr uint32_t kInit = 4;
constexpr uint32_t kSettle = 2;
// An odd number of clusters, so that the cluster-class entries show on the channels
constexpr uint32_t kChannelClusters = 0x0007;

// Every shift cycle of two cluster-class and two shared chains
std::array<uint32_t, kEntries> stream_entries() {
  return {window_entry(false, 10, 0, 15), window_entry(false, 41, 0, 15), window_entry(true, 5, 0, 15),
          window_entry(true, 58, 0, 15)};
}

std::vector<uint16_t> session_words(const CompConfig& config, uint64_t seed, bool masked) {
  std::vector<uint16_t> words = random_words(config, seed);
  const auto entries = stream_entries();
  for (int pass = 0; pass <= int(kPatterns); ++pass)
    for (int entry = 0; entry < int(kEntries); ++entry)
      put_mask_entry(config, words, pass, entry, masked ? entries[entry] : 0u);
  return words;
}

}  // namespace

// CTRL.ABORT on every edge from three before to the edge of each shift pulse of passes
// 1 and 2, and on the four edges after the last pulse of each, in a session with N = 2,
// L = 16, E = 4, I = 4 and SETTLE 2 whose stream entries mask whole chains. The pulses
// up to A + 3 still fall, and the word of each must reach the channels masked by the
// stream of its frame, with no later word and no later pulse. A session without an
// abort and aborts in an init and a mask period, far from any pulse, are the controls.
WKL_HYBRID_TEST(comp_abort_mask_stream) {
  const env::ChainSetup setup = env::uniform_setup(int(kLength), test.seed() * 7 + 61);
  CompConfig config = comp_config(test.seed() * 0x3A5 + 1, kPatterns, kLength, kEntries, kInit, kSettle);
  config.chan_cluster_enable = kChannelClusters;
  const std::vector<uint16_t> words = session_words(config, test.seed(), true);
  const CompSession expected = model::CompModel(config, setup).run(words);

  // Pulses whose masked word differs from the unmasked one, which are the pulses that
  // can show a stream entry dropped too early
  const CompSession unmasked = model::CompModel(config, setup).run(session_words(config, test.seed(), false));
  int visible = 0;
  for (size_t pass = 0; pass < expected.channel.size(); ++pass)
    for (size_t cycle = 0; cycle < expected.channel[pass].size(); ++cycle)
      if (expected.channel[pass][cycle] != unmasked.channel[pass][cycle]) ++visible;
  test.check(visible >= int(3 * kPatterns * kLength / 4),
             "the stream entries change only " + std::to_string(visible) + " channel words in the model");

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  program_comp(test, harness, config);

  AbortSweep sweep(test, harness, "pass/shift cycle and A against the shift pulse");
  sweep.run("no abort", [&] {
    CompRunOptions options;
    options.program = false;
    run_comp_session(test, harness, config, words, "session without an abort", options);
  });

  // A is the edge that ends the wait cycle of the CTRL.ABORT write, at an offset from the
  // pulse edge of one period of the schedule
  auto abort_at = [&](PeriodKind kind, int pass, int index, int delta) {
    const Snapshot before = take_snapshot(test, harness);
    PulseLog pulses(harness);
    TesterBfm bfm(harness, config, expected, words);
    start_session(test, harness);
    test.check(bfm.sync() != 0, "the session never reached SYNC");
    std::vector<uint64_t> schedule;
    for (int period = 1; period <= bfm.periods(); ++period)
      if (expected.periods[size_t(period) - 1].kind == PeriodKind::kShift) schedule.push_back(bfm.pulse_edge(period));
    std::vector<uint64_t> launches;
    for (int pass_before = 0; pass_before < int(kPatterns); ++pass_before)
      launches.push_back(bfm.launch_edge(pass_before));
    const uint64_t target = uint64_t(int64_t(bfm.pulse_edge(bfm.period(kind, pass, index))) + delta);
    test.check(target > harness.cycle() + 2, "the abort edge had passed at the start word");
    bfm.cut(target);
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - 1);
    harness.wait(abort);
    test.check(!abort->error, "CTRL.ABORT failed");
    test.check_eq(abort->serve_edge, target, "edge A of CTRL.ABORT");
    wait_idle(test, harness, comp_cycle_bound(config));
    harness.step(16);

    const std::string where = " (A = edge " + std::to_string(target) + ")";
    try {
      bfm.check(test);
    } catch (const TestFailure& failure) {
      test.fail(failure.what() + where);
    }
    const std::string pulse_error = pulses.check(schedule, launches, config.base.single_pulse, target);
    test.check(pulse_error.empty(), pulse_error + where);

    test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                  "STATUS.RESULT");
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), before.error | WKL_ERROR_ABORT_MASK, "ERROR");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, "COUNT_ABORT");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), before.fail, "COUNT_FAIL");
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), before.fence, "FENCE");
    test.check(harness.accel().functional_safe(), "not functional-safe after the session");
    test.check(harness.accel().safe_since() - target <= 192,
               "functional-safe " + std::to_string(harness.accel().safe_since() - target) + " cycles after the abort");
    check_accelerator(test, harness);
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  };

  // Far from any pulse: an init period of pass 1 and a mask period of pass 2
  sweep.run("far 1", [&] { abort_at(PeriodKind::kInit, 1, 1, 0); });
  sweep.run("far 2", [&] { abort_at(PeriodKind::kMask, 2, 3, 0); });
  const int controls = sweep.failures();

  // Around every shift pulse of passes 1 and 2
  for (int pass = 1; pass <= int(kPatterns); ++pass) {
    for (int cycle = 0; cycle < int(kLength); ++cycle) {
      const int last = cycle + 1 == int(kLength) ? 4 : 0;
      for (int delta = -3; delta <= last; ++delta)
        sweep.run(run_name(pass, cycle, delta), [&] { abort_at(PeriodKind::kShift, pass, cycle, delta); });
    }
  }
  test.note(std::to_string(sweep.runs()) + " runs, " + std::to_string(sweep.failures()) + " failed, " +
            std::to_string(controls) + " of them controls, " + std::to_string(visible) +
            " channel words changed by the stream");
  sweep.finish();
}
