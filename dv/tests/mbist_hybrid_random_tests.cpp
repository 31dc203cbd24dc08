// Memory BIST on fixed seeds in the hybrid build, with register accesses through the TAP
// for part of the runs: random sessions, repair chains saved and restored, and TAP aborts
// at random edges

#include <map>
#include <random>

#include "mbist_tap_util.h"

using namespace wkl;
using namespace wkl::tests;

using Bench = TapMbistBench;

// Three sessions in a row with random march tables, depths and position masks, and two
// random faults each, so that every hook type is met. The first is programmed, started
// and read back through the TAP, except for the bulk readback, the second through APB and
// the TAP access by access, and the third through APB with a TAP start. COMP_CFG.COMPRESSED
// is set for some of them and has no effect. After each, a cluster's chain is saved
// through one master, lost by a power-on reset of its collars and restored through the
// other, and functional traffic runs through the repairs.
WKL_HYBRID_TEST(mbist_hybrid_random_sessions) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 137 + 31);
  const mbist::Layout& layout = bench.model.layout();
  const Access mixed = bench.mixed(random);
  const Access start_by_tap = bench.start_by_tap();
  const std::array<const Access*, 3> masters = {&bench.tap_access, &mixed, &start_by_tap};
  const std::array<const char*, 3> names = {"the TAP", "APB and the TAP", "APB with a TAP start"};
  for (int session = 0; session < 3; ++session) {
    if (random() % 3 == 0)
      for (const auto& entry : macro::all()) macro::get(entry.first).clear_faults();
    for (int count = 0; count < 2; ++count) {
      const auto [partition, position] = random_collar(random, layout);
      add_macro_fault(partition, position, random_fault(random, layout.at(partition, position), 2 * session + count));
    }
    const Access& access = *masters[session];
    const bool compressed = random() % 2;
    access.write(kRegCompCfg, 0x400u | uint32_t(compressed));
    const mbist::Config config = random_mbist_config(random, 400);
    test.note("session " + std::to_string(session) + " through " + names[session] +
              (compressed ? ", COMPRESSED set: " : ": ") + describe(config));
    run_checked(test, bench.harness, bench.model, bench.monitor, access, config, random() % 3 != 0,
                session == 1 ? &mixed : &bench.apb);
    test.check_eq((bench.tap.status_tdr() & kTapStatusMemory) != 0,
                  (bench.apb.read(WKL_REG_ERROR) & kErrorMemory) != 0, "STATUS TDR MEMORY against ERROR.MEMORY");
    if (session == 0) {
      test.check_eq(bench.tap.read_ok(kRegMbistStatus), bench.apb.read(kRegMbistStatus), "MBIST_STATUS through the TAP");
      test.check_eq(bench.tap.read_ok(kRegCountMbist), bench.apb.read(kRegCountMbist), "COUNT_MBIST through the TAP");
    }
    check_some_chains(test, bench.apb, bench.model, {int(random() % mbist::kClusters), mbist::kShared});

    // Save through one master, power-on reset, restore through the other
    const int partition = int(random() % mbist::kClusters);
    const std::vector<bool> saved =
        read_chain(test, session == 0 ? bench.tap_access : bench.apb, partition, layout.chain_bits(partition));
    bench.harness.set_collar_por(1u << partition);
    bench.harness.step(2);
    bench.harness.set_collar_por(0);
    bench.harness.step(1);
    for (int position : collar_positions(layout, partition)) bench.model.power_on_reset(partition, position);
    write_chain(test, session == 1 ? bench.tap_access : bench.apb, partition, saved);
    bench.model.update(partition, saved);
    check_some_chains(test, bench.apb, bench.model, {partition});
    functional_traffic(test, bench.harness, bench.model, random, 6);
  }
  bench.apb.write(kRegCompCfg, 0x400);
}

// TAP writes of CTRL.ABORT updated at a random edge of a TAP-started session, each
// followed by a completed session. The abort edge A is read back from the DISCARD two
// edges after it. The fails of the operations that left by A + 1 are the fail map and
// the FIFO, the collars keep their committed repairs, the drain lands on the edges of the
// specification and the functional-safe state comes within the 192-cycle bound.
WKL_HYBRID_TEST(mbist_hybrid_random_aborts) {
  // A slow acknowledge leaves time for the TAP scans before MARCH
  Bench bench(test, 2500);
  std::mt19937_64 random(test.seed() * 139 + 37);
  int before_march = 0, in_march = 0, completed_count = 0;
  std::string first_late;
  for (int round = 0; round < 6; ++round) {
    for (int count = 0; count < 1 + int(random() % 2); ++count) {
      const auto [partition, position] = random_collar(random, bench.model.layout());
      add_macro_fault(partition, position, random_fault(random, bench.model.layout().at(partition, position)));
    }
    const mbist::Config config = random_mbist_config(random, 300);
    mbist::Model completed = bench.model;
    completed.load_macros(macro::all());
    mbist::Session full = completed.run(config);
    if (full.dropped != 0 || full.fifo.size() >= size_t(mbist::kFifoDepth)) {
      for (const auto& entry : macro::all()) macro::get(entry.first).clear_faults();
      completed = bench.model;
      completed.load_macros(macro::all());
      full = completed.run(config);
    }
    test.check(!full.unknown_read, "the model read a spare word that it does not know");
    const StreamClock clock(config, full.stream, bench.stages);

    bench.apb.write(WKL_REG_ERROR, kErrorAll);
    bench.apb.write(WKL_REG_FENCE, 0xFFFF);
    program_mbist(round % 2 ? bench.tap_access : bench.apb, config);
    const Counters before = read_counters(bench.apb);
    bench.drain.clear();
    bench.tap.write_ok(WKL_REG_CTRL, kCtrlMbistStart);
    bench.tap.issue(kTapOpWrite, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, TapState::kPauseDr);

    // In QUIESCE, or at a random edge from M to the end of RELEASE
    const bool early = round % 3 == 0;
    std::string what = "round " + std::to_string(round);
    if (!early) {
      test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 20000),
                 what + ": MARCH never came");
      const uint64_t span = full.release_offset(bench.stages) + 8;
      const uint64_t offset = random() % span;
      bench.harness.step(offset);
      what += ", update at M + " + std::to_string(offset);
    } else {
      what += ", update in QUIESCE";
    }
    bench.tap.update_from_pause();
    const uint64_t update = bench.tap.update_cycle();
    const TapOutcome outcome = bench.tap.wait();
    test.check(outcome.status == kTapOk, what + ": CTRL.ABORT through the TAP did not complete OK");
    if (bench.drain.start != 0)
      what += ", update on M + " + std::to_string(int64_t(update - bench.drain.start));
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(2);

    const DrainMonitor& drain = bench.drain;
    const uint64_t march = drain.start;
    if (drain.start == 0) {
      before_march++;
      test.check(!drain.active_seen && drain.end_command == 0, what + ": a collar saw an active level");
      test.check_eq(status_result(bench.apb.read(WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
      test.check_eq(bench.apb.read(WKL_REG_ERROR) & kErrorAll, kErrorAbort, what + ": ERROR");
      test.check_eq(bench.apb.read(kRegMemFailStatus) & 0x7F, 0u, what + ": MEM_FAIL_STATUS entries");
    } else if (drain.end_command == march + full.commit_offset(bench.stages)) {
      completed_count++;
      bench.model = completed;
      check_mbist(test, bench.apb, full, before);
    } else {
      in_march++;
      test.check(drain.end_op == 7 && drain.end_command > update, what + ": no DISCARD after the update");
      const uint64_t edge = drain.end_command - 2;
      const std::string late = check_drain(test, drain, edge, bench.stages, what);
      if (!late.empty() && first_late.empty()) first_late = late;
      const uint64_t safe = bench.harness.accel().safe_since();
      test.check(safe <= edge + kMbistSafeBound,
                 what + ": functional-safe " + std::to_string(int64_t(safe - edge)) + " edges after the abort");
      const AbortedPrediction prediction = predict_aborted(full, clock, edge + 1 - march);
      check_aborted_prediction(test, random() % 2 ? bench.apb : bench.tap_access, prediction, before, 0, what);
      abort_collar_status(bench.model, completed, config, prediction);
      forget_spare_words(bench.model);
    }
    check_some_chains(test, bench.apb, bench.model, {0, 5, 11, mbist::kShared});
    check_accelerator(test, bench.harness);

    // A completed session started through the TAP and read back through APB
    const mbist::Config next = random_mbist_config(random, 300);
    run_checked(test, bench.harness, bench.model, bench.monitor, bench.start_by_tap(), next, true);
  }
  test.note(std::to_string(before_march) + " aborts before MARCH, " + std::to_string(in_march) +
            " in MARCH or COLLECT, " + std::to_string(completed_count) + " after COMMIT");
  test.check(before_march > 0 && in_march > 0, "the TAP aborts missed QUIESCE or MARCH");
  test.check(first_late.empty(), first_late);
}

// MEM_FAIL_ENTRY popped by APB and the TAP at once, three sessions long, while a stuck
// column in a collar without spares fails in nearly every cycle. Every entry read by
// either master is one of those fails, none is read twice, each master sees its entries
// in fail order, and the entries read plus the drops account for every fail.
WKL_HYBRID_TEST(mbist_hybrid_fifo_two_masters) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 181 + 71);
  const int cluster = int(random() % mbist::kClusters);
  for (int word = 0; word < 12; ++word) add_macro_fault(cluster, 1, stuck_at(word, 3, 1));
  mbist::Config config;
  config.depth_cluster = 12;
  config.depth_shared = 12;
  config.backgrounds = 0xF;
  config.march_length = 8;
  config.march = {0x00000106, 0x00000006, 0x0000000E, 0x00000006, 0x0000000E, 0x00000006, 0x0000000E, 0x00000006};
  program_mbist(bench.apb, config);
  std::map<uint32_t, size_t> order;
  for (uint32_t entry : stuck_column_fails(config, 12, cluster, 1, 16, 1, 3)) order[entry] = order.size();

  size_t tap_total = 0;
  for (int session = 0; session < 3; ++session) {
    const std::string what = "session " + std::to_string(session);
    bench.apb.write(WKL_REG_CTRL, kCtrlMbistStart);
    std::vector<ApbHandle> apb_reads;
    for (int read = 0; read < 3000; ++read) apb_reads.push_back(bench.harness.queue_read(kRegMemFailEntry));
    std::vector<uint32_t> tap_seen;
    while (bench.harness.ports().busy || !bench.harness.apb_idle()) {
      const TapOutcome outcome = bench.tap.read(kRegMemFailEntry);
      test.check(outcome.status == kTapOk, what + ": TAP read of MEM_FAIL_ENTRY did not complete OK");
      if (outcome.rdata >> 31) tap_seen.push_back(outcome.rdata);
    }
    std::vector<uint32_t> apb_seen;
    for (const ApbHandle& read : apb_reads)
      if (read->rdata >> 31) apb_seen.push_back(read->rdata);
    for (uint32_t entry = bench.apb.read(kRegMemFailEntry); entry >> 31; entry = bench.apb.read(kRegMemFailEntry))
      apb_seen.push_back(entry);

    std::map<uint32_t, int> times;
    for (const std::vector<uint32_t>* seen : {&apb_seen, &tap_seen}) {
      const std::string master = what + ": " + (seen == &apb_seen ? "APB" : "TAP");
      size_t last = 0;
      bool first = true;
      for (uint32_t entry : *seen) {
        const auto found = order.find(entry);
        test.check(found != order.end(), master + " read " + hex(entry) + ", which never failed");
        test.check(first || found->second > last, master + " read " + hex(entry) + " out of fail order");
        last = found->second;
        first = false;
        times[entry]++;
      }
    }
    for (const auto& [entry, count] : times) test.check(count == 1, what + ": entry " + hex(entry) + " read twice");
    const uint32_t dropped = bench.apb.read(kRegMemFailStatus) >> 16;
    test.check_eq(apb_seen.size() + tap_seen.size() + dropped, order.size(),
                  what + ": entries read and dropped against the fails");
    tap_total += tap_seen.size();
  }
  test.note(std::to_string(tap_total) + " entries read by the TAP");
  test.check(tap_total >= 3, "the TAP read fewer than three entries");
}
