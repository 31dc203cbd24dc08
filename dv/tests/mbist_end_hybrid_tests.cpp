// The end of a session read through the TAP, hybrid build

#include <map>
#include <random>

#include "mbist_end_util.h"
#include "mbist_tap_util.h"
#include "start_edge_util.h"

using namespace wkl;
using namespace wkl::tests;

// Sessions of every outcome kind, started through APB and polled until STATUS shows BUSY
// low, through the TAP's REG_ACCESS register with the next access through the TAP, through
// APB with the next access through the TAP, or through the TAP with the next access
// through APB, in turn. That next access returns the whole outcome as the model predicts
// it, one register per session. The acknowledge delay is drawn for every session, so
// that the polls meet the end of the session at different phases.
WKL_HYBRID_TEST(mbist_hybrid_end_read_after_busy) {
  TapMbistBench bench(test, 1000, 2);
  std::mt19937_64 random(test.seed() * 227 + 97);
  EndSessions sessions(test, bench.harness, bench.model, bench.apb, random);
  sessions.program_all();
  Findings findings(test);
  bench.tap.set_poll_idle(0);

  int polls_busy = 0, sessions_run = 0;
  for (const auto& [kind, name] : end_kinds()) {
    for (const EndRegister& reg : end_registers()) {
      const std::string what = name + ", " + reg.name;
      AccelConfig accel = bench.harness.accel().config();
      accel.ack_delay_min = accel.ack_delay_max = 700 + int(random() % 1000);
      bench.harness.accel().configure(accel);

      sessions.arm(kind);
      bench.clear_status(bench.apb);
      const EndValues before = read_end_values(bench.apb);
      const EndValues expected = sessions.expect(kind, before);
      bench.drain.clear();
      ApbHandle start =
          bench.harness.queue_write(WKL_REG_CTRL, is_mbist(kind) ? kCtrlMbistStart : WKL_CTRL_START_MASK);
      bench.harness.wait(start);
      test.check(!start->error, what + ": the start was refused");

      // The MBIST abort on its edge after M, the LBIST abort once scan enable has risen
      ApbHandle abort;
      if (kind == EndKind::kMbistAborted) {
        test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 5000),
                   what + ": MARCH never came");
        abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF,
                                          bench.drain.start + sessions.abort_after_march - 1);
        bench.harness.wait(abort);
      } else if (kind == EndKind::kLbistAborted) {
        test.check(bench.harness.step_until([](const Harness& h) { return h.ports().part_se != 0; }, 5000),
                   what + ": scan enable never rose");
        abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
        bench.harness.wait(abort);
      }
      test.check(!abort || !abort->error, what + ": CTRL.ABORT failed");

      const int mode = sessions_run % 3;
      const bool poll_by_tap = mode != 1;
      const bool read_by_tap = mode != 2;
      int busy_polls = 0;
      while (true) {
        uint32_t status = 0;
        if (poll_by_tap) {
          const TapOutcome outcome = bench.tap.read(WKL_REG_STATUS);
          test.check(outcome.status == kTapOk, what + ": STATUS read through the TAP did not complete OK");
          status = outcome.rdata;
        } else {
          status = bench.apb.read(WKL_REG_STATUS);
        }
        if (!(status & WKL_STATUS_BUSY_MASK)) break;
        test.check(++busy_polls < 20000, what + ": still BUSY after 20,000 polls");
      }
      TapOutcome seen;
      if (read_by_tap) {
        seen = bench.tap.read(reg.addr);
      } else {
        seen.rdata = bench.apb.read(reg.addr);
        seen.status = kTapOk;
      }
      const std::string path = std::string(poll_by_tap ? ", polled through the TAP" : ", polled through APB") +
                               (read_by_tap ? ", read through the TAP" : ", read through APB");
      findings.check(seen.status == kTapOk && (seen.rdata & reg.mask) == expected.at(reg.addr),
                     what + path + ": expected " + hex(expected.at(reg.addr)) + ", seen " +
                         hex(seen.rdata & reg.mask) + " with status " + tap_status_name(seen.status));
      findings.run(what, [&]() { sessions.check_settled(expected, what); });
      if (is_aborted(kind)) forget_spare_words(bench.model);
      check_accelerator(test, bench.harness);
      polls_busy += busy_polls > 0;
      sessions_run++;
    }
  }
  test.note(std::to_string(polls_busy) + " of " + std::to_string(sessions_run) +
            " sessions were polled while BUSY was high");
  test.check(polls_busy * 2 > sessions_run, "most sessions had ended before the first TAP poll");
  findings.finish();
}

// The TAP's STATUS register captured around the end of sessions that end with new error
// classes: LBIST sessions aborted in the pattern loop (the abort class) and MBIST
// sessions aborted in MARCH after fails (the abort and memory classes). Each capture is placed by its own
// offset from the edge on which lbist_soc_busy falls, up to 120 edges after it,
// so that the snapshot that the crossing refreshes on its own schedule is taken at many
// phases against the end. Every capture that shows BUSY low shows RESULT aborted and the
// whole set of new classes.
WKL_HYBRID_TEST(mbist_hybrid_end_status_tdr) {
  // The snapshot is up to eight TCK periods old, so every session runs well over 77
  // core cycles before its end, and a capture that shows BUSY low can only hold a
  // snapshot from after the end
  TapMbistBench bench(test, 100, 2);
  bench.harness.set_apb_max_gap(0);
  std::mt19937_64 random(test.seed() * 269 + 137);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  program_mbist(bench.apb, four_word_config());
  Findings findings(test);

  // Core edge of the last capture into the STATUS register
  uint64_t capture_edge = 0;
  TapState last_state = bench.tap.state();
  bench.harness.add_tck_callback([&](Harness& h, bool rising) {
    if (!rising) return;
    if (last_state == TapState::kCaptureDr && bench.tap.instruction() == kTapIrStatus) capture_edge = h.cycle();
    last_state = bench.tap.state();
  });

  // One session of each kind, started by APB, and the edge on which BUSY falls
  auto session = [&](bool mbist, const std::function<void(uint64_t)>& until_end) {
    bench.apb.write(WKL_REG_ERROR, kErrorAll);
    bench.apb.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
    uint64_t busy_fall = 0;
    const int watch = bench.harness.add_callback([&](Harness& h) {
      if (busy_fall == 0 && !h.ports().busy) busy_fall = h.ports().cycle;
    });
    bench.drain.clear();
    ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, mbist ? kCtrlMbistStart : WKL_CTRL_START_MASK);
    bench.harness.wait(start);
    busy_fall = 0;
    if (mbist) {
      bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 5000);
      bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, bench.drain.start + 30);
    } else {
      bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, start->serve_edge + 150);
    }
    if (until_end) until_end(start->serve_edge);
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(4);
    bench.harness.remove_callback(watch);
    return busy_fall - start->serve_edge;
  };
  const std::array<uint64_t, 2> length = {session(false, nullptr), session(true, nullptr)};
  bench.tap.status_tdr();

  int busy_low = 0;
  int64_t earliest = 1000;
  for (int round = 0; round < 120; ++round) {
    const bool mbist = round % 2;
    const int64_t offset = int64_t(random() % 121);
    const std::string what = std::string(mbist ? "MBIST" : "LBIST") + " session, STATUS captured about " +
                             std::to_string(offset) + " edges after BUSY falls";
    uint32_t status = 0;
    uint64_t end = 0;
    const uint64_t seen_length = session(mbist, [&](uint64_t served) {
      end = served + length[mbist];
      // The capture comes about three TCK periods after the call
      const uint64_t call = uint64_t(std::max<int64_t>(int64_t(end) + offset - 30, int64_t(bench.harness.cycle())));
      bench.harness.step(call - bench.harness.cycle());
      status = bench.tap.status_tdr();
    });
    test.check_eq(seen_length, length[mbist], what + ": the session moved");
    if (status & kTapStatusBusy) continue;
    busy_low++;
    earliest = std::min(earliest, int64_t(capture_edge) - int64_t(end));
    const uint32_t errors = kErrorAbort | (mbist ? kErrorMemory : 0u);
    findings.check(tap_status_result(status) == WKL_RESULT_ABORTED &&
                       ((status & kTapStatusErrorMask) >> kTapStatusErrorShift) == (errors & 0xF) &&
                       ((status & kTapStatusMemory) != 0) == mbist,
                   what + ": capture on D + " + std::to_string(int64_t(capture_edge - end)) + " shows " +
                       hex(status) + " with BUSY low");
  }
  test.note(std::to_string(busy_low) + " captures showed BUSY low, the earliest on D + " + std::to_string(earliest));
  test.check(busy_low >= 20, "too few captures with BUSY low");
  findings.finish();
}
