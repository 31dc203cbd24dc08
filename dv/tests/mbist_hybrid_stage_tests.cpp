// Memory BIST sessions of the hybrid build at the collar ports, for whatever
// MBIST_STAGES the harness was built with. make test builds hybrid harnesses at the
// smallest and the largest stage count for these tests alone.

#include <random>

#include "mbist_end_util.h"
#include "mbist_tap_util.h"

using namespace wkl;
using namespace wkl::tests;

// A session programmed and started through the TAP repairs a cluster filter file and a
// shared bank, and new stuck cells in the same collars then fail in every session after
// it. Sessions started through the TAP are aborted in MARCH: by a TAP write of CTRL.ABORT
// in each pass, with A read back from the DISCARD, and by an APB write at the second
// operation, while the last fail bits of pass 1 return, on the edge before PASS2 and at
// the last operation of pass 2. The drain keeps the edges of this stage count, the fail
// map, FIFO, PASS2, counters, fence and classes match the model's session cut after
// A + 1, read through the TAP after the first abort and through APB after the others,
// the committed repairs stay as the first session left them, and a last completed
// session matches the model in full.
WKL_HYBRID_TEST(mbist_hybrid_stages_tap_abort) {
  // A slow acknowledge leaves time for the TAP's start and scans before MARCH
  TapMbistBench bench(test, 2500, 3);
  std::mt19937_64 random(test.seed() * 211 + 83);
  const uint64_t k = uint64_t(bench.stages);
  test.note("MBIST_STAGES " + std::to_string(k));
  const mbist::Config config = small_mbist_config();
  const int cluster = int(random() % mbist::kClusters);
  const mbist::Layout& layout = bench.model.layout();
  const int filter_depth = layout.at(cluster, 0).depth;
  const int bank_depth = layout.at(mbist::kShared, 0).depth;

  // Repairs committed by a TAP-started session
  const int first_word = int(random() % uint64_t(filter_depth));
  const int first_bank_word = int(random() % uint64_t(bank_depth));
  add_macro_fault(cluster, 0, stuck_at(first_word, int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(first_bank_word, int(random() % 64), 0));
  const mbist::Session repaired = run_checked(test, bench.harness, bench.model, bench.monitor, bench.tap_access,
                                              config, true, &bench.apb);
  test.check_eq(repaired.result, int(mbist::kResultRepaired), "model result of the first session");

  // Fails that every later session sees
  add_macro_fault(cluster, 0, stuck_at((first_word + 1 + int(random() % 8)) % filter_depth, 3, 0));
  add_macro_fault(mbist::kShared, 0, stuck_at((first_bank_word + 1 + int(random() % 8)) % bank_depth, 9, 1));

  enum Kind { kTapPass1, kTapPass2, kApbFirst, kApbInFlight, kApbBeforePass2, kApbLastPass2 };
  const std::vector<std::pair<Kind, std::string>> rounds = {
      {kTapPass1, "TAP abort in pass 1"},
      {kApbFirst, "APB abort at the second operation"},
      {kApbInFlight, "APB abort while the fail bits of pass 1 return"},
      {kTapPass2, "TAP abort in pass 2"},
      {kApbBeforePass2, "APB abort on the edge before PASS2"},
      {kApbLastPass2, "APB abort at the last operation of pass 2"},
  };
  std::string first_late, summary;
  for (size_t round = 0; round < rounds.size(); ++round) {
    const auto& [kind, name] = rounds[round];
    const bool by_tap = kind == kTapPass1 || kind == kTapPass2;
    const Access& readback = round == 0 ? bench.tap_access : bench.apb;
    std::string what = name;

    mbist::Model completed = bench.model;
    completed.load_macros(macro::all());
    const mbist::Session full = completed.run(config);
    test.check(full.pass2 && full.dropped == 0, what + ": the model's session has no pass 2 or drops a fail");
    const StreamClock clock(config, full.stream, bench.stages);
    bench.clear_status(bench.apb);
    const Counters before = read_counters(bench.apb);
    bench.drain.clear();
    bench.tap.write_ok(WKL_REG_CTRL, kCtrlMbistStart);
    test.check(bench.drain.start == 0, what + ": MARCH began before the TAP start completed");
    if (by_tap) bench.tap.issue(kTapOpWrite, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, TapState::kPauseDr);
    test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 20000),
               what + ": MARCH never came");
    const uint64_t march = bench.drain.start;
    const uint64_t pass2 = march + clock.pass2_offset();

    uint64_t edge = 0;
    if (by_tap) {
      // The update goes in well inside the pass, since the crossing takes some cycles
      const uint64_t from = kind == kTapPass1 ? march : pass2;
      const uint64_t offset = 8 + random() % (full.stream / 2);
      bench.harness.step(from + offset - bench.harness.cycle());
      bench.tap.update_from_pause();
      const uint64_t update = bench.tap.update_cycle();
      const TapOutcome outcome = bench.tap.wait();
      test.check(outcome.status == kTapOk, what + ": CTRL.ABORT through the TAP did not complete OK");
      wait_idle(test, bench.harness, 20000);
      test.check(bench.drain.end_op == 7 && bench.drain.end_command > update + 2,
                 what + ": no DISCARD after the update");
      edge = bench.drain.end_command - 2;
      test.check(kind == kTapPass1 ? edge < march + full.stream : edge > pass2 && edge < pass2 + full.stream,
                 what + ": the abort was taken outside its pass, on M + " + std::to_string(edge - march));
    } else {
      // M is seen only once it has passed, so the earliest write is served on M + 2
      uint64_t target = march + 2;
      if (kind == kApbInFlight) target = march + full.stream + k + 3;
      if (kind == kApbBeforePass2) target = pass2 - 1;
      if (kind == kApbLastPass2) target = march + full.last_operation_offset(bench.stages);
      ApbHandle abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - 1);
      bench.harness.wait(abort);
      test.check(!abort->error, what + ": CTRL.ABORT failed with pslverr");
      test.check_eq(abort->serve_edge, target, what + ": serve edge of CTRL.ABORT");
      edge = target;
      wait_idle(test, bench.harness, 20000);
    }
    bench.harness.step(2);
    what += " on M + " + std::to_string(edge - march);

    const std::string late = check_drain(test, bench.drain, edge, bench.stages, what);
    if (!late.empty() && first_late.empty()) first_late = late;
    const uint64_t safe = bench.harness.accel().safe_since();
    test.check(bench.harness.accel().functional_safe() && safe <= edge + kMbistSafeBound,
               what + ": functional-safe " + std::to_string(int64_t(safe - edge)) + " edges after the abort");
    const AbortedPrediction prediction = predict_aborted(full, clock, edge + 1 - march);
    summary += "; M + " + std::to_string(edge - march) + ", " + std::to_string(prediction.fifo.size()) + " fails" +
               (prediction.pass2 ? " with PASS2" : "");
    check_aborted_prediction(test, readback, prediction, before, 0, what);
    test.check_eq(bench.harness.ports().fence, readback.read(WKL_REG_FENCE), what + ": lbist_soc_fence against FENCE");
    test.check_eq(bench.harness.ports().alarm, readback.read(WKL_REG_ERROR) & kErrorAll,
                  what + ": lbist_soc_alarm against ERROR");
    for (int partition : {cluster, int(mbist::kShared)})
      check_committed(test, bench.apb, bench.model, partition, what);
    abort_collar_status(bench.model, completed, config, prediction);
    forget_spare_words(bench.model);
    check_accelerator(test, bench.harness);
  }

  // Nothing of the aborted sessions is left for a completed one
  const mbist::Session last = run_checked(test, bench.harness, bench.model, bench.monitor, bench.start_by_tap(),
                                          config, true);
  test.check_eq(last.result, int(mbist::kResultRepaired), "model result of the last session");
  check_some_chains(test, bench.tap_access, bench.model, {cluster});
  check_some_chains(test, bench.apb, bench.model, {mbist::kShared});
  test.note("aborts taken" + summary.substr(1) + ", " + std::to_string(bench.harness.cycle()) + " core cycles");
  test.check(first_late.empty(), first_late);
}

// The exact drain of an MBIST abort from every source, across MARCH and COLLECT, at this
// stage count
WKL_HYBRID_TEST(mbist_hybrid_stages_drain) {
  EdgeBench bench(test);
  std::mt19937_64 random(test.seed() * 257 + 127);
  test.note("MBIST_STAGES " + std::to_string(bench.stages));
  drain_sweep(test, bench, random);
}
