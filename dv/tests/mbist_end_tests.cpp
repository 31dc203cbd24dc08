// The end of a session at the registers and ports: the outcome as BUSY falls

#include <algorithm>
#include <functional>
#include <map>
#include <random>

#include "mbist_end_util.h"
#include "start_edge_util.h"

using namespace wkl;
using namespace wkl::tests;

// Sessions of every outcome kind (MBIST pass with a transient, repaired, fail and aborted
// in MARCH, LBIST pass, fail and aborted), each after a session with another result and
// polled by back-to-back STATUS reads that are placed so that the first read to see BUSY
// low is served one, two or three edges after the edge D on which lbist_soc_busy falls.
// That read already shows the new RESULT. The read served straight after it returns the
// whole outcome as the model predicts it: STATUS.RESULT with BUSY low, PHASE IDLE and the
// MBIST bit, ERROR, FENCE, IRQ_STATUS.DONE, every counter and MBIST_STATUS, one register
// per session.
WKL_TEST(mbist_end_read_after_busy) {
  AbortBench bench(test);
  std::mt19937_64 random(test.seed() * 223 + 89);
  EndSessions sessions(test, bench.harness, bench.model, bench.access, random);
  sessions.program_all();
  Findings findings(test);
  const std::vector<EndRegister>& registers = end_registers();

  bool watching = false;
  uint64_t busy_fall = 0;
  bench.harness.add_callback([&](Harness& h) {
    if (watching && busy_fall == 0 && !h.ports().busy) busy_fall = h.ports().cycle;
  });

  for (const auto& [kind, name] : end_kinds()) {
    int64_t length = -1;
    for (int round = -1; round < int(registers.size()) * 3; ++round) {
      const EndRegister* reg = round >= 0 ? &registers[size_t(round / 3)] : nullptr;
      const uint64_t align = round >= 0 ? uint64_t(1 + round % 3) : 0;
      const std::string what =
          name + (reg ? ", " + reg->name + " read after a poll served on D + " + std::to_string(align) : ", reference");

      sessions.arm(kind);
      bench.clear_status();
      const EndValues before = read_end_values(bench.access);
      const EndValues expected = sessions.expect(kind, before);
      bench.drain.clear();
      watching = false;
      busy_fall = 0;
      ApbHandle start =
          bench.harness.queue_write(WKL_REG_CTRL, is_mbist(kind) ? kCtrlMbistStart : WKL_CTRL_START_MASK);
      bench.harness.wait(start);
      test.check(!start->error, what + ": the start was refused");
      watching = true;
      const uint64_t served = start->serve_edge;

      ApbHandle abort;
      if (kind == EndKind::kMbistAborted) {
        test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 5000),
                   what + ": MARCH never came");
        abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF,
                                          bench.drain.start + sessions.abort_after_march - 1);
      } else if (kind == EndKind::kLbistAborted) {
        abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF,
                                          served + sessions.lbist_abort_offset - 1);
      }

      // Polls served on D + align - 3 and D + align, and the read straight after
      ApbHandle early, poll, target;
      if (reg != nullptr) {
        const uint64_t edge = served + uint64_t(length);
        early = bench.harness.queue_read(WKL_REG_STATUS, edge + align - 4);
        poll = bench.harness.queue_read(WKL_REG_STATUS, edge + align - 1);
        target = bench.harness.queue_read(reg->addr);
      }
      wait_idle(test, bench.harness, 40000);
      if (target) bench.harness.wait(target);
      bench.harness.step(4);
      watching = false;

      if (abort) {
        test.check(!abort->error, what + ": CTRL.ABORT failed");
        if (kind == EndKind::kMbistAborted)
          test.check_eq(abort->serve_edge, bench.drain.start + sessions.abort_after_march,
                        what + ": serve edge of CTRL.ABORT");
      }
      test.check(busy_fall > served, what + ": lbist_soc_busy never fell");
      if (length < 0) length = int64_t(busy_fall - served);
      test.check_eq(int64_t(busy_fall - served), length, what + ": edges from the start to lbist_soc_busy falling");

      if (reg != nullptr) {
        const uint64_t edge = busy_fall;
        findings.check(early->serve_edge == edge + align - 3 && (early->rdata & WKL_STATUS_BUSY_MASK) != 0,
                       what + ": the poll before it saw BUSY low or moved");
        findings.check(poll->serve_edge == edge + align && !(poll->rdata & WKL_STATUS_BUSY_MASK),
                       what + ": the poll did not see BUSY low");
        findings.check(target->serve_edge == poll->serve_edge + 3, what + ": the read did not follow the poll");
        const uint32_t seen = target->rdata & reg->mask;
        findings.check(!target->error && seen == expected.at(reg->addr),
                       what + ": expected " + hex(expected.at(reg->addr)) + ", seen " + hex(seen));
        const uint32_t result = expected.at(WKL_REG_STATUS) & WKL_STATUS_RESULT_MASK;
        findings.check((poll->rdata & WKL_STATUS_RESULT_MASK) == result,
                       what + ": the poll that saw BUSY low shows RESULT " + hex(poll->rdata & WKL_STATUS_RESULT_MASK));
      }
      findings.run(what, [&]() { sessions.check_settled(expected, what); });
      if (is_aborted(kind)) forget_spare_words(bench.model);
      check_accelerator(test, bench.harness);
    }
    test.note(name + ": BUSY falls " + std::to_string(length) + " edges after the start is served");
  }
  findings.finish();
}

namespace {

// A session started by APB with STATUS reads served on the given edges, each an offset
// from the edge that serves the start, and the port log of it
struct TimedSession {
  uint64_t served = 0;
  std::vector<ApbHandle> reads;
};

TimedSession run_timed(TestContext& test, EdgeBench& bench, bool mbist, const std::vector<int64_t>& read_offsets,
                       const std::function<void(uint64_t)>& after_start = nullptr) {
  TimedSession session;
  bench.clear_logs();
  ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, mbist ? kCtrlMbistStart : WKL_CTRL_START_MASK);
  bench.harness.wait(start);
  test.check(!start->error, "the start was refused");
  session.served = start->serve_edge;
  if (after_start) after_start(session.served);
  for (int64_t offset : read_offsets)
    session.reads.push_back(bench.harness.queue_read(WKL_REG_STATUS, uint64_t(int64_t(session.served) + offset - 1)));
  wait_idle(test, bench.harness, 40000);
  for (const ApbHandle& read : session.reads) bench.harness.wait(read);
  bench.harness.step(4);
  return session;
}

// The accelerator with a fixed acknowledge delay and hold
void set_acknowledge(EdgeBench& bench, int delay, int hold) {
  AccelConfig accel = bench.harness.accel().config();
  accel.ack_delay_min = accel.ack_delay_max = delay;
  accel.ack_hold_min = accel.ack_hold_max = hold;
  bench.harness.accel().configure(accel);
}

std::string phase_name(uint32_t phase) {
  static const char* names[] = {"IDLE",    "QUIESCE", "HOLD",    "SWITCH", "SEED",    "SHIFT",  "CAPTURE", "CHECK",
                                "RESTORE", "RELEASE", "SYNC",    "MARCH",  "COLLECT", "COMMIT", "14",      "15"};
  return names[phase & 15];
}

// The release edges of a session that ended from RELEASE beginning on edge B: the
// request falls on R, the session ends on D = L + 1
void check_release_end(Findings& findings, const EndEdges& edges, uint64_t release, bool mbist,
                       const std::string& what) {
  const std::string seen = " (" + edges.describe(release) + " edges from RELEASE)";
  const uint64_t request = mbist ? release : release + 2;
  const uint64_t wrappers = mbist ? release : release + 1;
  findings.check(edges.wrappers_release == wrappers, what + ": wrappers not released on B + " +
                                                         std::to_string(wrappers - release) + seen);
  if (!mbist) findings.check(edges.iso_fall == wrappers, what + ": isolation not off on B + 1" + seen);
  findings.check(edges.request_fall == request,
                 what + ": request not falling on B + " + std::to_string(request - release) + seen);
  findings.check(edges.ack_low != 0 && edges.busy_fall == edges.ack_low + 1,
                 what + ": BUSY not falling on the edge after L" + seen);
}

}  // namespace

// HOLD and RELEASE edge by edge, in LBIST and MBIST sessions, at acknowledge delays of
// 1, 4 and 11 cycles and holds of 0, 3 and 15 cycles after the request falls. HOLD
// begins on H = E + 1, the wrappers, write block and (LBIST) isolation engage on H + 1,
// and the next phase begins on H + 3, with START on M = H + 3 in an MBIST session. An
// LBIST RELEASE releases the wrappers and isolation on B + 1 and drops the request on
// B + 2, and an MBIST RELEASE drops them all on B. BUSY falls on L + 1. STATUS reads
// served on H, H + 1, H + 3, H + 4, B, B + 1, D and D + 1 show the phase of the cycle
// before each.
WKL_TEST(mbist_end_hold_release_edges) {
  EdgeBench bench(test);
  std::mt19937_64 random(test.seed() * 229 + 101);
  const int cluster = int(random() % mbist::kClusters);
  place_repairable_faults(random, cluster);
  const mbist::Config config = four_word_config();
  program_mbist(bench.access, config);
  Config lbist = small_config(test.seed() * 3 + 1, 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  program(test, bench.harness, lbist);
  Findings findings(test);

  for (const bool mbist : {false, true}) {
    for (const int delay : {1, 4, 11}) {
      for (const int hold : {0, 3, 15}) {
        const std::string what = std::string(mbist ? "MBIST" : "LBIST") + " session, acknowledge after " +
                                 std::to_string(delay) + " and held " + std::to_string(hold);
        set_acknowledge(bench, delay, hold);

        // Reference edges, then two sessions that read STATUS around them
        bench.collar_power_on_reset();
        const TimedSession reference = run_timed(test, bench, mbist, {});
        const EndEdges edges(bench.log);
        const uint64_t acknowledged = edges.acknowledged;
        test.check(acknowledged != 0, what + ": the acknowledge was never sampled high");
        const uint64_t hold_edge = acknowledged + 1;
        const std::string seen = " (" + edges.describe(hold_edge) + " edges from H)";
        findings.check(edges.wrappers_hold == hold_edge + 1, what + ": wrappers not holding from H + 1" + seen);
        findings.check(edges.wblock_rise == hold_edge + 1, what + ": macro write block not rising on H + 1" + seen);
        findings.check(edges.iso_rise == (mbist ? 0 : hold_edge + 1),
                       what + (mbist ? ": isolation rose" : ": isolation not rising on H + 1") + seen);
        if (mbist)
          findings.check(bench.drain.start == hold_edge + 3,
                         what + ": START on H + " + std::to_string(int64_t(bench.drain.start - hold_edge)));
        const uint64_t release = mbist ? edges.force_fall : edges.wrappers_release - 1;
        check_release_end(findings, edges, release, mbist, what);
        findings.check(edges.ack_low == edges.request_fall + uint64_t(hold) + 1,
                       what + ": the accelerator model dropped its acknowledge off its hold");

        // Offsets from the start's serve edge of the edges whose phases are read
        auto at = [&](uint64_t edge) { return int64_t(edge) - int64_t(reference.served); };
        const uint64_t end = edges.busy_fall;
        const std::vector<std::pair<uint64_t, uint32_t>> wanted = {
            {hold_edge, WKL_PHASE_QUIESCE},
            {hold_edge + 1, WKL_PHASE_HOLD},
            {hold_edge + 3, WKL_PHASE_HOLD},
            {hold_edge + 4, mbist ? WKL_PHASE_MARCH : WKL_PHASE_SWITCH},
            {release, mbist ? WKL_PHASE_COMMIT : WKL_PHASE_RESTORE},
            {release + 1, WKL_PHASE_RELEASE},
            {end, WKL_PHASE_RELEASE},
            {end + 1, WKL_PHASE_IDLE}};

        // Reads are served three edges apart at the closest, and three edges after the
        // start's at the earliest, which leaves out the read on H at the shortest delay.
        // Each session takes every read that fits after the ones it already has.
        std::vector<std::vector<std::pair<uint64_t, uint32_t>>> groups;
        for (const auto& read : wanted) {
          if (at(read.first) < 3) continue;
          auto fits = [&](const auto& group) { return read.first >= group.back().first + 3; };
          auto group = std::find_if(groups.begin(), groups.end(), fits);
          if (group == groups.end())
            groups.push_back({read});
          else
            group->push_back(read);
        }
        for (const auto& group : groups) {
          const auto* reads = &group;
          std::vector<int64_t> offsets;
          for (const auto& [edge, phase] : *reads) offsets.push_back(at(edge));
          bench.collar_power_on_reset();
          const TimedSession timed = run_timed(test, bench, mbist, offsets);
          const EndEdges again(bench.log);
          test.check(int64_t(again.busy_fall) - int64_t(timed.served) == at(end) &&
                         int64_t(again.acknowledged) - int64_t(timed.served) == at(acknowledged),
                     what + ": the session moved against the reference");
          for (size_t index = 0; index < reads->size(); ++index) {
            const ApbHandle& read = timed.reads[index];
            const uint32_t phase = status_phase(read->rdata);
            const uint32_t expected = (*reads)[index].second;
            const int64_t served = int64_t(read->serve_edge) - int64_t(timed.served) - at(hold_edge);
            findings.check(read->serve_edge == timed.served + uint64_t(offsets[index]),
                           what + ": STATUS read not served on its edge");
            findings.check(phase == expected, what + ": STATUS read served on H + " + std::to_string(served) +
                                                  " shows " + phase_name(phase) + ", expected " +
                                                  phase_name(expected));
            const bool busy = read->rdata & WKL_STATUS_BUSY_MASK;
            findings.check(busy == (expected != WKL_PHASE_IDLE),
                           what + ": STATUS.BUSY read served on H + " + std::to_string(served));
          }
        }
        findings.count(mbist ? "mbist" : "lbist");
      }
    }
  }
  check_accelerator(test, bench.harness);
  findings.finish();
}

// The session-end table, for every outcome kind: a read of each outcome register served
// on D, D + 1 and D + 2, where D is the edge on which lbist_soc_busy falls. STATUS
// (BUSY, PHASE, RESULT, START_ALLOWED) and MBIST_STATUS.RESULT change on D, ERROR, FENCE,
// IRQ_STATUS.DONE, COUNT_FAIL and COUNT_ABORT on D + 1, and COUNT_RUN, COUNT_MBIST,
// COUNT_REPAIR, COUNT_TRANSIENT and MBIST_STATUS.PASS2 hold their new values before D.
// lbist_soc_alarm, lbist_soc_fence and lbist_soc_irq change on D + 1.
WKL_TEST(mbist_end_posting_edges) {
  EdgeBench bench(test);
  std::mt19937_64 random(test.seed() * 233 + 103);
  EndSessions sessions(test, bench.harness, bench.model, bench.access, random);
  sessions.program_all();
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE,
           WKL_IRQ_ENABLE_ERRORS_MASK | WKL_IRQ_ENABLE_DONE_MASK | WKL_IRQ_ENABLE_MEMORY_MASK);
  Findings findings(test);
  std::vector<EndRegister> registers = end_registers();
  registers[0].mask |= WKL_STATUS_START_ALLOWED_MASK;

  // Which value a read served on D + offset returns: the new one from D on for the first
  // row, from D + 1 on for the second, and always for the counters of the start and of
  // RELEASE
  auto posted = [](uint32_t addr, int offset) {
    if (addr == WKL_REG_ERROR || addr == WKL_REG_FENCE || addr == WKL_REG_IRQ_STATUS || addr == kRegCountFail ||
        addr == kRegCountAbort)
      return offset >= 2;
    if (addr == WKL_REG_STATUS || addr == kRegMbistStatus) return offset >= 1;
    return true;
  };

  for (const auto& [kind, name] : end_kinds()) {
    int64_t length = -1;
    for (int round = -1; round < int(registers.size()) * 3; ++round) {
      const EndRegister* reg = round >= 0 ? &registers[size_t(round / 3)] : nullptr;
      const int offset = round >= 0 ? round % 3 : 0;
      const std::string what =
          name + (reg ? ", " + reg->name + " read served on D + " + std::to_string(offset) : ", reference");
      sessions.arm(kind);
      EndValues before = read_end_values(bench.access);
      before[WKL_REG_STATUS] = bench.access.read(WKL_REG_STATUS) & registers[0].mask;
      EndValues expected = sessions.expect(kind, before);
      expected[WKL_REG_STATUS] |= WKL_STATUS_START_ALLOWED_MASK;
      bench.clear_logs();
      ApbHandle start =
          bench.harness.queue_write(WKL_REG_CTRL, is_mbist(kind) ? kCtrlMbistStart : WKL_CTRL_START_MASK);
      bench.harness.wait(start);
      test.check(!start->error, what + ": the start was refused");
      const uint64_t served = start->serve_edge;
      if (kind == EndKind::kMbistAborted) {
        test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 5000),
                   what + ": MARCH never came");
        bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF,
                                  bench.drain.start + sessions.abort_after_march - 1);
      } else if (kind == EndKind::kLbistAborted) {
        bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, served + sessions.lbist_abort_offset - 1);
      }
      ApbHandle read;
      if (reg != nullptr) read = bench.harness.queue_read(reg->addr, served + uint64_t(length) + uint64_t(offset) - 1);
      wait_idle(test, bench.harness, 40000);
      if (read) bench.harness.wait(read);
      bench.harness.step(4);
      const EndEdges edges(bench.log);
      if (length < 0) length = int64_t(edges.busy_fall - served);
      test.check_eq(int64_t(edges.busy_fall - served), length, what + ": edges from the start to the end");
      const uint64_t end = edges.busy_fall;

      // Ports on D + 1
      const EdgeLog::Edge* last = bench.log.at(end + 3);
      test.check(last != nullptr, what + ": the end was not logged");
      const uint32_t alarm = expected.at(WKL_REG_ERROR);
      findings.check(last->ports.alarm == alarm && (alarm == 0 || edges.alarm_change == end + 1),
                     what + ": lbist_soc_alarm " + hex(last->ports.alarm) + " from D + " +
                         std::to_string(int64_t(edges.alarm_change - end)) + ", expected " + hex(alarm) +
                         " from D + 1");
      const uint32_t fence = expected.at(WKL_REG_FENCE);
      findings.check(last->ports.fence == fence && (fence == 0 || edges.fence_change == end + 1),
                     what + ": lbist_soc_fence " + hex(last->ports.fence) + " from D + " +
                         std::to_string(int64_t(edges.fence_change - end)) + ", expected " + hex(fence) +
                         " from D + 1");
      findings.check(last->ports.irq && edges.irq_change == end + 1,
                     what + ": lbist_soc_irq rose on D + " + std::to_string(int64_t(edges.irq_change - end)));

      if (reg != nullptr) {
        findings.check(read->serve_edge == end + uint64_t(offset), what + ": the read was not served on its edge");
        uint32_t want = posted(reg->addr, offset) ? expected.at(reg->addr) : before.at(reg->addr);
        // PASS2 is set in MARCH, long before D
        if (reg->addr == kRegMbistStatus) want = (want & 7u) | (expected.at(reg->addr) & 8u);
        if (reg->addr == WKL_REG_STATUS && offset == 0)
          want = WKL_STATUS_BUSY_MASK | WKL_PHASE_RELEASE << WKL_STATUS_PHASE_SHIFT |
                 (before.at(reg->addr) & WKL_STATUS_RESULT_MASK) | (expected.at(reg->addr) & WKL_STATUS_MBIST_MASK);
        const uint32_t seen = read->rdata & reg->mask;
        findings.check(!read->error && seen == want,
                       what + ": expected " + hex(want) + ", seen " + hex(seen) + " (before " +
                           hex(before.at(reg->addr)) + ", after " + hex(expected.at(reg->addr)) + ")");
      }
      findings.run(what, [&]() {
        for (const EndRegister& check : registers)
          test.check_eq(bench.access.read(check.addr) & check.mask, expected.at(check.addr), check.name);
      });
      if (is_aborted(kind)) forget_spare_words(bench.model);
    }
    test.note(name + ": BUSY falls " + std::to_string(length) + " edges after the start is served");
  }
  check_accelerator(test, bench.harness);
  findings.finish();
}

namespace {

// The release of a session aborted in QUIESCE or HOLD, taken by the sequencer on edge
// taken: in QUIESCE the wrappers never engage and the request is low from taken + 1, in
// HOLD the wrappers, write block, isolation and PE force are released on taken + 1 and
// the request falls on taken + 2. The session then ends on L + 1.
void check_early_release(Findings& findings, const EndEdges& edges, uint64_t taken, bool in_hold, bool mbist,
                         const std::string& what) {
  const std::string seen = " (" + edges.describe(taken) + " edges from the abort's edge)";
  if (!in_hold) {
    findings.check(edges.wrappers_hold == 0 && edges.wblock_rise == 0 && edges.iso_rise == 0 &&
                       edges.force_rise == 0,
                   what + ": the wrappers or a test control engaged" + seen);
    findings.check(edges.request_fall == taken + 1, what + ": request not low from the abort's edge + 1" + seen);
  } else {
    findings.check(edges.wrappers_release == taken + 1 && edges.wblock_fall == taken + 1,
                   what + ": wrappers or write block not released on the abort's edge + 1" + seen);
    if (mbist)
      findings.check(edges.force_fall == taken + 1 && edges.iso_rise == 0,
                     what + ": PE force not released on the abort's edge + 1, or isolation rose" + seen);
    else
      findings.check(edges.iso_fall == taken + 1, what + ": isolation not released on the abort's edge + 1" + seen);
    findings.check(edges.request_fall == taken + 2, what + ": request not falling on the abort's edge + 2" + seen);
  }
  findings.check(edges.se_rise == 0, what + ": scan enable rose" + seen);
  findings.check(edges.ack_low != 0 && edges.busy_fall == edges.ack_low + 1,
                 what + ": BUSY not falling on the edge after L" + seen);
}

// The outcome of a session aborted before MARCH or SWITCH: result aborted, the abort
// class and the source's own, nothing fenced, the counters of a run and an abort, and in
// an MBIST session the fail map, FIFO and PASS2 of the session before
void check_early_outcome(TestContext& test, EdgeBench& bench, bool mbist, uint32_t classes, const Leftover& leftover,
                         const Counters& before, uint32_t fence_before, const std::string& what) {
  const uint32_t status = bench.access.read(WKL_REG_STATUS);
  test.check_eq(status_result(status), WKL_RESULT_ABORTED, what + ": STATUS.RESULT");
  test.check_eq(bench.access.read(WKL_REG_ERROR) & kErrorAll, classes, what + ": ERROR");
  test.check_eq(bench.access.read(WKL_REG_FENCE), fence_before, what + ": FENCE");
  test.check_eq(bench.access.read(WKL_REG_IRQ_STATUS), WKL_IRQ_STATUS_DONE_MASK, what + ": IRQ_STATUS");
  if (mbist) {
    test.check(bench.drain.start == 0 && !bench.drain.active_seen, what + ": START left or an active level rose");
    const Leftover after = read_leftover(bench.access);
    for (int partition = 0; partition < mbist::kPartitions; ++partition)
      test.check_eq(after.fail_map[partition], leftover.fail_map[partition],
                    what + ": MBIST_FAIL_MAP" + std::to_string(partition));
    test.check_eq(after.mbist_status, uint32_t(mbist::kResultAborted) | (leftover.mbist_status & 8u),
                  what + ": MBIST_STATUS");
    test.check_eq(after.fail_status, leftover.fail_status, what + ": MEM_FAIL_STATUS");
    check_aborted_counters(test, bench.access, before, what);
  } else {
    const Counters after = read_counters(bench.access);
    test.check_eq(after.run - before.run, 1u, what + ": COUNT_RUN increment");
    test.check_eq(after.abort - before.abort, 1u, what + ": COUNT_ABORT increment");
    test.check_eq(after.fail - before.fail, 0u, what + ": COUNT_FAIL increment");
    test.check_eq(after.mbist - before.mbist, 0u, what + ": COUNT_MBIST increment");
  }
}

// A session whose fails leave a fail map, FIFO entries, PASS2 and a fence behind: repair
// off, so that a stuck cell of a cluster's filter file fails in both passes
void leave_fails(TestContext& test, EdgeBench& bench, int cluster) {
  mbist::Config config = four_word_config();
  config.repair = false;
  clear_macro_faults();
  add_macro_fault(cluster, 0, stuck_at(1, 2, 1));
  program_mbist(bench.access, config);
  bench.access.write(WKL_REG_CTRL, kCtrlMbistStart);
  wait_idle(test, bench.harness, 20000);
  bench.harness.step(4);
  clear_macro_faults();
  program_mbist(bench.access, four_word_config());
  const Leftover leftover = read_leftover(bench.access);
  test.check(!fail_map_empty(leftover) && (leftover.mbist_status & 8u) && (leftover.fail_status & 0x7F) != 0,
             "the session before left no fail map, PASS2 or FIFO entries");
  test.check(bench.access.read(WKL_REG_FENCE) != 0, "the session before fenced nothing");
}

}  // namespace

// Every abort source taken by the sequencer on each edge from E - 2 to H + 3, in LBIST and
// MBIST sessions, where E is the first edge that samples the acknowledge high and
// H = E + 1 the edge on which HOLD begins. Up to H the abort is one in QUIESCE: the
// wrappers never engage and the request is low from the next edge. From H + 1 to H + 3
// it is one in HOLD: the wrappers, write block, isolation (LBIST) or PE force (MBIST) are
// released on the next edge and the request on the one after. Either way BUSY falls on
// the edge after the acknowledge is first sampled low, with the acknowledge held 0 or 9
// cycles. Nothing is fenced, an MBIST session sends no START and leaves the fail map,
// FIFO and PASS2 of the session before, and the functional-safe state comes within 192
// cycles of the abort.
WKL_TEST(mbist_end_abort_quiesce_hold) {
  EdgeBench bench(test);
  std::mt19937_64 random(test.seed() * 239 + 107);
  const int cluster = int(random() % mbist::kClusters);
  Config lbist = small_config(test.seed() * 5 + 3, 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  Findings findings(test);
  constexpr int kDelay = 10;
  std::map<std::string, int> ends;

  for (const bool mbist : {false, true}) {
    // Reference: E from the serve edge of the start, then the fails to keep
    program(test, bench.harness, lbist);
    program_mbist(bench.access, four_word_config());
    set_acknowledge(bench, kDelay, 2);
    const TimedSession reference = run_timed(test, bench, mbist, {});
    const uint64_t acknowledged = EndEdges(bench.log).acknowledged - reference.served;
    leave_fails(test, bench, cluster);
    write_ok(test, bench.harness, WKL_REG_ERROR, kErrorAll);
    write_ok(test, bench.harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
    const uint32_t fence_before = bench.access.read(WKL_REG_FENCE);

    for (const SourceCase& source : kSources) {
      for (int64_t delta = -2; delta <= 4; ++delta) {
        const int hold = (delta & 1) ? 9 : 0;
        const bool in_hold = delta >= 2;
        const std::string what = std::string(mbist ? "MBIST" : "LBIST") + ", " + source.name + " taken on E " +
                                 (delta < 0 ? "- " : "+ ") + std::to_string(std::abs(delta)) + ", held " +
                                 std::to_string(hold);
        set_acknowledge(bench, kDelay, hold);
        if (is_parity(source.source)) program(test, bench.harness, lbist);
        const Counters before = read_counters(bench.access);
        const Leftover leftover = read_leftover(bench.access);
        uint64_t taken = 0;
        run_timed(test, bench, mbist, {}, [&](uint64_t served) {
          taken = uint64_t(int64_t(served + acknowledged) + delta);
          raise_abort(test, bench.harness, source.source, taken - source.lag, what);
        });
        lower_abort(test, bench.harness, source.source);
        const EndEdges edges(bench.log);
        // An abort before E withdraws the request before the acknowledge rises
        if (delta >= 0 || edges.acknowledged != 0)
          test.check_eq(edges.acknowledged, uint64_t(int64_t(taken) - delta), what + ": E moved against the reference");
        check_early_release(findings, edges, taken, in_hold, mbist, what);
        const uint32_t classes = kErrorAbort | (is_parity(source.source) ? WKL_ERROR_PARITY_MASK : 0u);
        findings.run(what, [&]() {
          check_early_outcome(test, bench, mbist, classes, leftover, before, fence_before, what);
          const uint64_t safe = bench.harness.accel().safe_since();
          test.check(safe <= taken - source.lag + 192,
                     what + ": functional-safe " + std::to_string(int64_t(safe - taken + source.lag)) +
                         " edges after the abort");
        });
        ends[std::string(in_hold ? "HOLD" : "QUIESCE") + ", BUSY falls on the abort's edge + " +
             std::to_string(int64_t(edges.busy_fall - taken))]++;
        write_ok(test, bench.harness, WKL_REG_ERROR, kErrorAll);
        write_ok(test, bench.harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
      }
    }
  }
  std::string spread;
  for (const auto& [text, count] : ends) spread += "; " + text + " (" + std::to_string(count) + ")";
  test.note("aborts" + spread);
  check_accelerator(test, bench.harness);
  findings.finish();
}

// WATCHDOG_LIMIT 1, 2, 3, 4 and 0 in MBIST and LBIST sessions, each after a session that
// leaves a fail map, FIFO entries, PASS2 and a fence. The count restarts on the edge a
// phase begins and the cycle that begins there is not counted, so HOLD, which lasts
// three cycles from H, is aborted at limits 1 and 2 and not at 3. At 1 the watchdog's
// abort edge is H + 1 and RELEASE begins on H + 2, at 2 they are H + 2 and H + 3, and the
// release then follows the edges of an abort in HOLD. The outcome is result aborted with
// the watchdog and abort classes alone, COUNT_RUN, COUNT_ABORT (and COUNT_MBIST) one
// higher, COUNT_FAIL, COUNT_SKIP and the repair counters unchanged, FENCE unchanged and
// IRQ_STATUS.DONE set, and an MBIST session sends no START and keeps the fail map, FIFO,
// drop count and PASS2. At 3, 4 and 0 an MBIST session begins MARCH on H + 3 and
// completes as the model predicts, and an LBIST session leaves HOLD for SWITCH on
// H + 3.
WKL_TEST(mbist_end_watchdog_hold) {
  EdgeBench bench(test);
  std::mt19937_64 random(test.seed() * 241 + 109);
  const int cluster = int(random() % mbist::kClusters);
  Config lbist = small_config(test.seed() * 11 + 7, 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  program(test, bench.harness, lbist);
  set_acknowledge(bench, 10, 3);
  Findings findings(test);
  std::string lbist_notes;

  for (const bool mbist : {true, false}) {
    for (const uint32_t limit : {1u, 2u, 3u, 4u, 0u}) {
      const std::string what =
          std::string(mbist ? "MBIST" : "LBIST") + " session at WATCHDOG_LIMIT " + std::to_string(limit);
      write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, 0x1000);
      leave_fails(test, bench, cluster);
      write_ok(test, bench.harness, WKL_REG_ERROR, kErrorAll);
      write_ok(test, bench.harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
      write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, limit);
      const uint32_t fence_before = bench.access.read(WKL_REG_FENCE);
      const uint32_t skip_before = bench.access.read(WKL_REG_COUNT_SKIP);
      const Counters before = read_counters(bench.access);
      const Leftover leftover = read_leftover(bench.access);
      mbist::Model predicted = bench.model;
      predicted.load_macros(macro::all());
      const mbist::Session session = predicted.run(four_word_config());

      run_timed(test, bench, mbist, {});
      const EndEdges edges(bench.log);
      test.check(edges.acknowledged != 0, what + ": the acknowledge was never sampled high");
      const uint64_t hold = edges.acknowledged + 1;
      findings.check(edges.wrappers_hold == hold + 1, what + ": wrappers not holding from H + 1 (" +
                                                         edges.describe(hold) + " edges from H)");
      findings.run(what, [&]() {
        test.check_eq(bench.access.read(WKL_REG_COUNT_SKIP), skip_before, what + ": COUNT_SKIP");
        if (limit == 1 || limit == 2) {
          const uint64_t abort_edge = hold + limit;
          check_early_release(findings, edges, abort_edge + 1, true, mbist, what);
          check_early_outcome(test, bench, mbist, kErrorWatchdog | kErrorAbort, leftover, before, fence_before,
                              what);
          test.check_eq(bench.access.read(kRegCountRepair), before.repair, what + ": COUNT_REPAIR");
          test.check_eq(bench.access.read(kRegCountTransient), before.transient, what + ": COUNT_TRANSIENT");
          const uint64_t safe = bench.harness.accel().safe_since();
          test.check(safe <= abort_edge + 192, what + ": functional-safe " +
                                                   std::to_string(int64_t(safe - abort_edge)) +
                                                   " edges after the watchdog's abort edge");
        } else if (mbist) {
          test.check_eq(bench.drain.start, hold + 3, what + ": START not on H + 3");
          bench.model = predicted;
          check_mbist_sticky(test, bench.access, session, before, 0, fence_before);
        } else {
          const EdgeLog::Edge* later = bench.log.at(hold + 5);
          test.check(later != nullptr && wrappers_held(*later), what + ": wrappers released by H + 5");
          const uint32_t status = bench.access.read(WKL_REG_STATUS);
          const uint32_t errors = bench.access.read(WKL_REG_ERROR) & kErrorAll;
          if (limit == 0) {
            test.check_eq(status_result(status), WKL_RESULT_PASS, what + ": STATUS.RESULT");
            test.check_eq(errors, 0u, what + ": ERROR");
          }
          lbist_notes += "; limit " + std::to_string(limit) + ": result " + std::to_string(status_result(status)) +
                         ", ERROR " + hex(errors) + ", scan enable " +
                         (edges.se_rise ? "rose on H + " + std::to_string(int64_t(edges.se_rise - hold))
                                        : std::string("never rose"));
        }
      });
      check_accelerator(test, bench.harness);
    }
  }
  write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, 0x1000);
  test.note("LBIST sessions past HOLD" + lbist_notes);
  findings.finish();
}

// The exact drain of an MBIST abort from every source at the default stage count, across
// MARCH and COLLECT, to the end of the session
WKL_TEST(mbist_end_drain_sources) {
  EdgeBench bench(test);
  std::mt19937_64 random(test.seed() * 251 + 113);
  drain_sweep(test, bench, random);
}

// A repair-chain update rewrites the RETIRED bits in both directions, on a cluster's
// filter file and on a shared bank, each with two spares and two stuck words. With spare
// 0 retired and not valid, only spare 1 is free, so the second word stays unrepaired and
// the collar fails. A core reset and a fresh analysis keep the retired bit. An update
// that clears it gives the spare back for the next START, and both words are repaired.
// An update that sets VALID and RETIRED on a spare puts it in service at once: a
// functional read of its word returns the spare, and the next session reads the word
// clean through it and repairs the other word with the free spare. Every session and
// every chain is checked against the model.
WKL_TEST(mbist_end_chain_retired) {
  AbortBench bench(test);
  std::mt19937_64 random(test.seed() * 263 + 131);
  const int cluster = int(random() % mbist::kClusters);
  const mbist::Layout& layout = bench.model.layout();
  const std::vector<int> partitions = {cluster, int(mbist::kShared)};
  mbist::Config config = four_word_config();
  std::array<int, 2> first_word{}, second_word{}, bit{};
  for (size_t index = 0; index < partitions.size(); ++index) {
    const int partition = partitions[index];
    first_word[index] = int(random() % 4);
    second_word[index] = (first_word[index] + 1 + int(random() % 3)) % 4;
    bit[index] = int(random() % uint64_t(layout.at(partition, 0).width));
    add_macro_fault(partition, 0, stuck_at(first_word[index], bit[index], 1));
    add_macro_fault(partition, 0, stuck_at(second_word[index], bit[index], 1));
  }

  // Committed repairs of position 0 written through the chains
  auto update = [&](const std::string& what, const std::function<void(size_t, mbist::Repair&)>& edit) {
    for (size_t index = 0; index < partitions.size(); ++index) {
      mbist::Repair& committed = bench.model.collar(partitions[index], 0).committed;
      committed = mbist::Repair{};
      edit(index, committed);
      const std::vector<bool> bits = bench.model.chain(partitions[index]);
      write_chain(test, bench.access, partitions[index], bits);
      bench.model.update(partitions[index], bits);
      check_committed(test, bench.access, bench.model, partitions[index], what);
    }
  };
  auto session = [&](const std::string& what, int wanted) {
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    const mbist::Session expected = run_mbist(test, bench.harness, bench.model, config);
    test.check_eq(expected.result, wanted, what + ": model result");
    check_mbist(test, bench.access, expected, before);
    for (int partition : partitions) check_committed(test, bench.access, bench.model, partition, what);
    check_chains(test, bench.access, bench.model);
    check_macros(test, bench.model);
  };

  update("spare 0 retired", [](size_t, mbist::Repair& repair) { repair[0] = {false, true, 0}; });
  session("spare 0 retired", mbist::kResultFail);

  // A core reset keeps the retired bit and clears the collars' status
  bench.harness.reset();
  bench.harness.step(4);
  clear_collar_status(bench.model);
  for (int partition : partitions)
    check_committed(test, bench.access, bench.model, partition, "spare 0 retired, after a core reset");
  check_chains(test, bench.access, bench.model);

  // A fresh analysis keeps it too, and the first word alone takes spare 1
  for (size_t index = 0; index < partitions.size(); ++index) {
    macro::get(macro::macro_id(partitions[index], 0)).clear_faults();
    add_macro_fault(partitions[index], 0, stuck_at(first_word[index], bit[index], 1));
  }
  config.fresh = true;
  session("spare 0 retired, fresh analysis", mbist::kResultRepaired);
  config.fresh = false;
  for (size_t index = 0; index < partitions.size(); ++index) {
    const mbist::Repair& committed = bench.model.collar(partitions[index], 0).committed;
    test.check(committed[0].retired && !committed[0].valid && committed[1].valid,
               "model: the fresh analysis gave the first word spare 1");
    add_macro_fault(partitions[index], 0, stuck_at(second_word[index], bit[index], 1));
  }

  // Given back: both words repaired
  update("spare 0 given back", [](size_t, mbist::Repair&) {});
  session("spare 0 given back", mbist::kResultRepaired);
  for (size_t index = 0; index < partitions.size(); ++index) {
    const mbist::Repair& committed = bench.model.collar(partitions[index], 0).committed;
    test.check(committed[0].valid && committed[1].valid && !committed[0].retired,
               "model: both spares hold a word after spare 0 was given back");
  }

  // Valid and retired: in service at once
  update("spare 0 valid and retired", [&](size_t index, mbist::Repair& repair) {
    repair[0] = {true, true, first_word[index]};
  });
  for (size_t index = 0; index < partitions.size(); ++index) {
    const int partition = partitions[index];
    const mbist::CollarParams& params = layout.at(partition, 0);
    const uint64_t mask = params.width >= 64 ? ~uint64_t{0} : (uint64_t{1} << params.width) - 1;
    const uint64_t data = (random() & mask) & ~(uint64_t{1} << bit[index]);
    func_write(bench.harness, partition, 0, first_word[index], data);
    bench.model.functional_write(partition, 0, first_word[index], data);
    test.check_eq(func_read(bench.harness, partition, 0, first_word[index]), data,
                  "functional read of a word held by a valid retired spare, partition " + std::to_string(partition));
    test.check_eq(bench.model.functional_read(partition, 0, first_word[index]), data,
                  "model read of a word held by a valid retired spare");
  }
  session("spare 0 valid and retired", mbist::kResultRepaired);
  for (size_t index = 0; index < partitions.size(); ++index) {
    const mbist::Repair& committed = bench.model.collar(partitions[index], 0).committed;
    test.check(committed[0].valid && committed[0].retired && committed[1].valid &&
                   committed[1].addr == second_word[index],
               "model: the valid retired spare kept its word and spare 1 took the other");
  }
  check_accelerator(test, bench.harness);
}

// A collar power-on reset of every collar of one partition, asserted for two cycles at
// chosen edges of a session in which a stuck cell of a cluster's filter file and one of
// a shared bank are repaired. Asserted in HOLD, before START, it ends before the collars
// take START, and the session runs normally from an empty starting repair. Asserted in
// MARCH or before the collar takes query 0, the collars sit out: the fail of a READ whose
// fail bit had left the collar when the reset came (the edge after the collar registers
// it) still enters the fail map and the FIFO, the one still in the collar (the edge
// before) is dropped, nothing else comes from them, they are failed, so the session
// fails with ERROR.MEMORY and COUNT_FAIL, their cluster is fenced (a shared bank fences
// nothing), their spares count as neither kept nor released, and their chain segments
// show UNREPAIRABLE alone with an empty repair. Asserted once the collars have sent
// their last answer, the outcome stands as the model predicts it and only their
// committed repairs are lost.
WKL_TEST(mbist_end_collar_reset_in_march) {
  AbortBench bench(test);
  std::mt19937_64 random(test.seed() * 271 + 139);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(int(random() % 4), int(random() % 64), 0));
  const mbist::Config config = four_word_config();
  const uint64_t k = uint64_t(bench.stages);

  // Reference session: M from the start's serve edge, and the first fail of each
  // partition
  const mbist::Session reference = bench.predict_repaired(test, config);
  test.check(reference.dropped == 0, "the reference session drops a fail");
  const StreamClock clock(config, reference.stream, bench.stages);
  bench.drain.clear();
  ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
  bench.harness.wait(start);
  wait_idle(test, bench.harness, 20000);
  bench.harness.step(4);
  test.check(bench.drain.start != 0, "the reference session sent no START");
  const uint64_t march = bench.drain.start - start->serve_edge;
  bench.collar_power_on_reset();
  auto first_fail = [&](int partition) {
    for (const mbist::FifoEntry& entry : reference.fifo)
      if (entry.partition == partition) return march + clock.leaves(entry);
    test.fail("partition " + std::to_string(partition) + " never fails");
  };
  const uint64_t collect = march + reference.collect_offset(bench.stages);
  const uint64_t commit = march + reference.commit_offset(bench.stages);

  struct Case {
    std::string name;
    int partition;
    uint64_t edge;  // after the start's serve edge
    bool sits_out;
  };
  const std::vector<Case> cases = {
      {"in HOLD", cluster, march - 2, false},
      {"with the cluster's first failing READ still in the collar", cluster, first_fail(cluster) + k + 4, true},
      {"with the cluster's first fail on its way back", cluster, first_fail(cluster) + k + 5, true},
      {"in pass 2", cluster, march + clock.pass2_offset() + 6, true},
      {"before the collars take query 0", cluster, collect + k, true},
      {"after the collars sent their last answer", cluster, commit + k + 4, false},
      {"with the shared bank's first fail on its way back", mbist::kShared, first_fail(mbist::kShared) + k + 5,
       true},
  };

  for (const Case& item : cases) {
    const std::string what = "power-on reset of partition " + std::to_string(item.partition) + " " + item.name;
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    mbist::Model predicted = bench.model;
    if (!item.sits_out && item.edge < march)
      for (int position : collar_positions(predicted.layout(), item.partition))
        predicted.power_on_reset(item.partition, position);
    predicted.load_macros(macro::all());
    const mbist::Session full = predicted.run(config);
    test.check(full.pass2 && full.dropped == 0, what + ": the model's session has no pass 2 or drops a fail");

    bench.drain.clear();
    ApbHandle started = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
    bench.harness.wait(started);
    test.check(!started->error, what + ": CTRL.MBIST_START was refused");
    const uint64_t reset_edge = started->serve_edge + item.edge;
    bench.harness.step(reset_edge - bench.harness.cycle());
    bench.harness.set_collar_por(1u << item.partition);
    bench.harness.step(2);
    bench.harness.set_collar_por(0);
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(4);
    test.check_eq(bench.drain.start - started->serve_edge, march, what + ": M moved against the reference");

    mbist::Session expected = full;
    if (item.sits_out) {
      expected = sit_out(full, predicted, config, clock, item.partition, bench.drain.start, reset_edge, bench.stages);
      test.check_eq(expected.result, int(mbist::kResultFail), what + ": predicted result");
    } else if (item.edge > march) {
      for (int position : collar_positions(predicted.layout(), item.partition))
        predicted.power_on_reset(item.partition, position);
    }
    bench.model = predicted;
    check_mbist(test, bench.access, expected, before);
    check_chains(test, bench.access, bench.model);
    check_accelerator(test, bench.harness);
    test.note(what + ": " + std::to_string(expected.fail_map[item.partition]) + " fail-map word of the partition, " +
              std::to_string(expected.fifo.size()) + " FIFO entries, result " + std::to_string(expected.result));
    bench.collar_power_on_reset();
  }
}
