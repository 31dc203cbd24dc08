// Memory BIST sessions started through the TAP: aborts from the TAP in each phase, and
// TAP starts during a repair-chain shift

#include <random>

#include "mbist_abort_util.h"
#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

Access tap_access(TapBfm& tap) {
  return {[&tap](uint32_t addr) { return tap.read_ok(addr); },
          [&tap](uint32_t addr, uint32_t data) { tap.write_ok(addr, data); }};
}

// A TAP access takes far longer than the tiny sessions of the in-system tests, so these
// sessions run over the harness's full depths
struct TapBench {
  Harness harness;
  TapBfm tap;
  mbist::Model model;
  Access access;
  DrainMonitor drain;
  int stages = 0;

  explicit TapBench(TestContext& test, int ack_delay)
      : harness(test, env::uniform_setup(8)), tap(test, harness), model(harness_layout()), access(tap_access(tap)) {
    AccelConfig accel;
    accel.ack_delay_min = ack_delay;
    accel.ack_delay_max = ack_delay;
    harness.accel().configure(accel);
    harness.reset();
    tap.reset_by_trst();
    model.load_macros(macro::all());
    stages = harness_stages(harness);
    harness.add_callback([this](Harness& h) { drain.observe(h); });
  }

  void clear_status() {
    access.write(WKL_REG_ERROR, kErrorAll);
    access.write(WKL_REG_FENCE, 0xFFFF);
    access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  }
};

enum Point { kQuiesce, kPass1, kPass2, kCollect, kCommit, kRelease, kPoints };

const char* point_name(int point) {
  static const char* names[] = {"QUIESCE", "pass 1", "pass 2", "COLLECT", "COMMIT", "RELEASE"};
  return names[point];
}

}  // namespace

// A TAP-started session aborted by a TAP write of CTRL.ABORT in QUIESCE, in each pass, in
// COLLECT, in COMMIT and in RELEASE. The write waits in Pause-DR and is updated once the
// phase has been seen at the ports. In MARCH and COLLECT the drain follows the DISCARD on
// the edges of the specification, and the functional-safe state comes within the bound.
// From COMMIT on the abort changes nothing.
WKL_HYBRID_TEST(mbist_tap_abort_phases) {
  // A slow acknowledge keeps the session going through the start's polls and the abort's
  // scan, and for the abort in QUIESCE keeps QUIESCE that long
  TapBench bench(test, 2000);
  std::mt19937_64 random(test.seed() * 79 + 31);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 0, stuck_at(int(random() % 32), int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 3, stuck_at(int(random() % 48), int(random() % 64), 0));
  const mbist::Config config = small_mbist_config();
  program_mbist(bench.access, config);
  std::string first_late;
  uint64_t latency = 0;
  std::array<int, kPoints> outcomes{};

  // COLLECT lasts nine cycles and the TAP serve moves with the TCK phase, so it gets
  // several tries at shifted targets
  const std::vector<int> points = {kQuiesce, kPass1, kPass2, kCollect, kCollect, kCollect, kCollect, kCommit, kRelease};
  int collect_try = 0;
  for (int point : points) {
    if (point == kCollect && outcomes[kCollect] > 0) continue;
    const std::string what = std::string("TAP abort in ") + point_name(point);
    AccelConfig accel = bench.harness.accel().config();
    accel.ack_delay_min = accel.ack_delay_max = point == kQuiesce ? 3500 : 2000;
    bench.harness.accel().configure(accel);
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    mbist::Model predicted = bench.model;
    predicted.load_macros(macro::all());
    const mbist::Session session = predicted.run(config);
    test.check(session.pass2, "the faults give no pass 2");
    bench.drain.clear();

    bench.tap.write_ok(WKL_REG_CTRL, kCtrlMbistStart);
    bench.tap.issue(kTapOpWrite, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, TapState::kPauseDr);
    auto reached = [&](const Harness& h) {
      switch (point) {
        case kQuiesce: return h.ports().quiesce_req;
        case kPass1: return bench.drain.start != 0;
        case kPass2: return bench.drain.pass2 != 0;
        // COLLECT and COMMIT are timed from PASS2, below
        case kCollect: return bench.drain.pass2 != 0;
        case kCommit: return bench.drain.pass2 != 0;
        default: return bench.drain.release != 0;
      }
    };
    test.check(bench.harness.step_until(reached, 20000), what + ": the phase never came");
    // COLLECT and COMMIT are too short for the TAP, so the update is placed ahead of them
    // by the latency from the update call to the abort, measured on the first abort in
    // MARCH
    if ((point == kCollect || point == kCommit) && latency != 0) {
      const uint64_t first_query = bench.drain.pass2 + session.stream + 2 * uint64_t(bench.stages) + 8;
      const uint64_t target = point == kCollect ? first_query + uint64_t(collect_try++ * 3 % 9) : first_query + 10;
      if (target > latency + bench.harness.cycle()) bench.harness.step(target - latency - bench.harness.cycle());
    } else {
      bench.harness.step(random() % 4);
    }
    const uint64_t call = bench.harness.cycle();
    bench.tap.update_from_pause();
    const uint64_t update = bench.tap.update_cycle();
    TapOutcome outcome = bench.tap.wait();
    test.check(outcome.status == kTapOk, what + ": CTRL.ABORT through the TAP did not complete OK");
    wait_idle_tap(test, bench.tap, 400);
    const DrainMonitor& drain = bench.drain;

    if (drain.end_op == 6 || (drain.start != 0 && drain.end_op == 0)) {
      // COMMIT had left: the abort changes nothing
      outcomes[kCommit]++;
      bench.model = predicted;
      check_mbist(test, bench.access, session, before);
      check_committed(test, bench.access, bench.model, cluster, what);
      bench.harness.set_collar_por((1u << mbist::kPartitions) - 1);
      bench.harness.step(2);
      bench.harness.set_collar_por(0);
      power_on_reset_all(bench.model);
      continue;
    }
    if (drain.start == 0) {
      outcomes[kQuiesce]++;
      test.check(!drain.active_seen, what + ": an active level rose without START");
      const uint32_t status = bench.access.read(WKL_REG_STATUS);
      test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
      test.check_eq(bench.access.read(WKL_REG_ERROR) & kErrorAll, kErrorAbort, what + ": ERROR");
    } else {
      // The abort edge is read back from the DISCARD, two edges after it, and must follow
      // the update that carried it
      test.check(drain.end_op == 7 && drain.end_command > update, what + ": no DISCARD after the update");
      const uint64_t edge = drain.end_command - 2;
      if (latency == 0) latency = edge - call;
      outcomes[drain.first_query != 0 && drain.first_query <= edge ? kCollect : drain.pass2 != 0 ? kPass2 : kPass1]++;
      const std::string late = check_drain(test, drain, edge, bench.stages, what);
      if (!late.empty() && first_late.empty()) first_late = late;
      const uint64_t safe = bench.harness.accel().safe_since();
      test.check(safe <= edge + kMbistSafeBound,
                 what + ": functional-safe " + std::to_string(safe - edge) + " edges after the abort");
      check_aborted_mbist(test, bench.access, before, 0, what);
    }
    check_committed(test, bench.access, bench.model, cluster, what);
    check_accelerator(test, bench.harness);
  }
  std::string reached;
  for (int point = 0; point <= kCommit; ++point)
    reached += std::string(" ") + point_name(point) + " " + std::to_string(outcomes[point]);
  test.note("aborts taken in" + reached + " (COMMIT counts every session that completed), COLLECT after " +
            std::to_string(collect_try) + " tries");
  test.check(outcomes[kQuiesce] > 0 && outcomes[kPass1] > 0 && outcomes[kPass2] > 0 && outcomes[kCollect] > 0 &&
                 outcomes[kCommit] > 0,
             "TAP aborts missed a phase:" + reached);
  test.check(first_late.empty(), first_late);
}

// TAP writes of CTRL.MBIST_START against an APB chain shift written at every offset
// after the TAP update. The TAP start is served some cycles after its update, so the
// sweep moves the shift across the serve. A start served while CHAIN_BUSY is high
// completes with ERROR and changes nothing. An accepted start never shows BUSY inside the
// shift, and a shift written after it fails.
WKL_HYBRID_TEST(mbist_tap_start_during_chain_shift) {
  TapBench bench(test, 6);
  std::mt19937_64 random(test.seed() * 83 + 37);
  const mbist::Config config = small_mbist_config();
  program_mbist(bench.access, config);
  const uint64_t busy = 2 * uint64_t(bench.stages) + 34;
  write_ok(test, bench.harness, kRegChainSelect, uint32_t(random() % mbist::kPartitions));
  bench.harness.set_apb_max_gap(0);
  uint64_t busy_edge = 0;
  bench.harness.add_callback([&](Harness& h) {
    if (h.ports().busy && busy_edge == 0) busy_edge = h.ports().cycle;
  });

  int refused = 0, accepted = 0, shift_refused = 0;
  for (uint64_t delay = 0; delay < 120; delay += 2) {
    const std::string what = "shift written " + std::to_string(delay) + " edges after the TAP start's update";
    const uint32_t runs = read_ok(test, bench.harness, kRegCountRun);
    bench.tap.issue(kTapOpWrite, WKL_REG_CTRL, kCtrlMbistStart, TapState::kPauseDr);
    busy_edge = 0;
    bench.tap.update_from_pause();
    const uint64_t update = bench.tap.update_cycle();
    // The TAP leaves Update-DR a TCK period later, so the earliest offsets are skipped
    const uint64_t earliest = bench.harness.cycle() + 2;
    ApbHandle shift =
        bench.harness.queue_write(kRegChainData, uint32_t(random()), 0xF, std::max(earliest, update + delay));
    const TapOutcome outcome = bench.tap.wait();
    bench.harness.wait(shift);
    if (bench.harness.ports().busy) wait_idle(test, bench.harness, 40000);
    if (outcome.status == kTapOk) {
      accepted++;
      test.check_eq(read_ok(test, bench.harness, kRegCountRun), runs + 1, what + ": COUNT_RUN after an accepted start");
      if (shift->error) {
        shift_refused++;
        test.check(busy_edge != 0 && busy_edge <= shift->serve_edge + 1, what + ": shift refused before the session");
      } else {
        test.check(busy_edge >= shift->end_edge + busy,
                   what + ": accepted with BUSY from " + std::to_string(int64_t(busy_edge - shift->end_edge)) +
                       " edges after the shift write");
      }
    } else {
      refused++;
      test.check(outcome.status == kTapError, what + ": neither OK nor ERROR");
      test.check(!shift->error, what + ": both the start and the shift refused");
      test.check_eq(read_ok(test, bench.harness, kRegCountRun), runs, what + ": COUNT_RUN after a refused start");
    }
    wait_chain_idle(test, bench.access);
  }
  test.note(std::to_string(refused) + " refused, " + std::to_string(accepted) + " accepted, of which " +
            std::to_string(shift_refused) + " refused the shift");
  test.check(refused > 0 && accepted > refused, "the sweep did not move the shift across the start");
}
