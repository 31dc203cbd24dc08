// Memory BIST sessions edge by edge at the block's ports and registers

#include <functional>
#include <map>
#include <random>

#include "mbist_edge_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

using Bench = EdgeBench;

// Edges of the reference session after the serve edge of its start
struct Timeline {
  uint64_t march = 0;
  uint64_t commit = 0;
};

Timeline reference_session(TestContext& test, Bench& bench, const mbist::Config& config) {
  const mbist::Session expected = bench.predict_repaired(test, config);
  bench.clear_logs();
  ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
  bench.harness.wait(start);
  test.check(!start->error, "CTRL.MBIST_START was refused");
  wait_idle(test, bench.harness, 20000);
  bench.harness.step(2);
  test.check(bench.drain.start != 0 && bench.drain.end_command != 0, "the reference session sent no START or COMMIT");
  Timeline timeline;
  timeline.march = bench.drain.start - start->serve_edge;
  timeline.commit = bench.drain.end_command - start->serve_edge;
  test.check_eq(timeline.commit - timeline.march, expected.commit_offset(bench.stages), "edges from M to COMMIT");
  bench.collar_power_on_reset();
  return timeline;
}

// First operation index of the streams that is a READ
uint64_t first_read(const mbist::Config& config) {
  uint64_t first = ~0ull;
  for (uint32_t depth : {config.depth_cluster, config.depth_shared}) {
    const std::vector<mbist::Operation> stream = mbist::class_stream(config, depth);
    for (size_t index = 0; index < stream.size(); ++index) {
      if (!stream[index].pause && !stream[index].write) {
        first = std::min<uint64_t>(first, index);
        break;
      }
    }
  }
  return first;
}

// The test controls of a session that met an abort taken on edge taken, against the
// edges of section "Abort" of "Memory BIST" and section "Command schedule". Before MARCH
// the specification gives no edge: the wrappers, PE clock force and macro write block
// are released at once and the request is withdrawn, undoing the steps in reverse
// order. So the three are checked to fall together and the request no earlier, and
// their edges are returned for the note.
std::string check_control_edges(Findings& findings, const Bench& bench, const mbist::Config& config,
                            Bench::Outcome outcome, uint64_t taken, uint64_t march, uint64_t commit,
                            const std::string& what) {
  const EdgeLog& log = bench.log;
  const Falls falls(log);
  const uint64_t k = uint64_t(bench.stages);
  const std::string seen = " (" + falls.describe(taken) + " edges from the abort's edge)";
  check_steady(findings, log, config, what);

  if (outcome == Bench::Outcome::kBeforeMarch) {
    findings.check(log.first(0, [](const EdgeLog::Edge& edge) { return edge.commands != 0 || any_active(edge); }) == 0,
                   what + ": a command or an active level before MARCH" + seen);
    findings.check(falls.request != 0, what + ": the quiesce request did not fall" + seen);
    findings.check(falls.force == falls.wrappers && falls.wblock == falls.wrappers,
                   what + ": the wrappers, PE clock force and macro write block do not fall together" + seen);
    findings.check(falls.wrappers == 0 || falls.request >= falls.wrappers,
                   what + ": the request fell before the wrappers were released" + seen);
    const std::string request = "request " + std::to_string(int64_t(falls.request - taken));
    return falls.wrappers == 0 ? "no hold, " + request
                               : "hold " + std::to_string(int64_t(falls.wrappers - taken)) + ", " + request;
  }

  const bool drained = outcome == Bench::Outcome::kDrained;
  const uint64_t end = drained ? taken + 2 : commit;
  const uint64_t release = drained ? taken + 3 * k + 16 : commit + 3 * k + 14;
  const uint64_t active_fall = drained ? taken + 2 * k + 7 : commit + 2 * k + 5;
  const EdgeLog::Edge* end_edge = log.at(end);
  const uint32_t end_op = drained ? kDiscardOp : kCommitOp;
  findings.check(end_edge != nullptr && end_edge->commands == kPartitionMask &&
                     ((end_edge->cluster_command >> 16) & 7) == end_op &&
                     ((end_edge->shared_command >> 16) & 7) == end_op,
                 what + ": " + (drained ? "DISCARD" : "COMMIT") + " not on every partition on edge " +
                     std::to_string(int64_t(end - taken)) + " from the abort's edge");
  findings.check(log.first(end + 1, [](const EdgeLog::Edge& edge) { return edge.commands != 0; }) == 0,
                 what + ": a command after " + (drained ? "DISCARD" : "COMMIT"));
  findings.check(log.at(march) != nullptr && all_active(*log.at(march), config) &&
                     log.first(0, any_active) == march,
                 what + ": the active levels did not rise on edge M");
  const EdgeLog::Edge* before_fall = log.at(active_fall - 1);
  findings.check(falls.active == active_fall && before_fall != nullptr && all_active(*before_fall, config),
                 what + ": the active levels do not fall together on edge " +
                     std::to_string(int64_t(active_fall - taken)) + seen);
  for (uint64_t fall : {falls.request, falls.wrappers, falls.force, falls.wblock})
    findings.check(fall == release, what + ": RELEASE controls not falling on edge " +
                                        std::to_string(int64_t(release - taken)) + " from the abort's edge" + seen);
  return "";
}

// The watchdog in an MBIST session at every WATCHDOG_LIMIT from 1 to 24. The count
// restarts at every phase change and in every cycle of MARCH and COLLECT that makes
// progress, and it does not act in QUIESCE, COMMIT or RELEASE, so it can only end a
// session in HOLD, or as MARCH begins when the limit is reached on edge M. HOLD begins
// no earlier than the edge that samples the acknowledge high, so a limit more than one
// beyond the edges from there to M lets the session complete, whether or not the cycle
// of the phase change counts. The bound is counted from that edge too, which is no later
// than the limit's edge.
void watchdog_sweep(TestContext& test, Bench& bench, const mbist::Config& config, uint64_t march_offset,
                    int cluster, Findings& findings) {
  int last = -1;
  int aborted = 0;
  uint32_t largest_abort = 0;
  for (uint32_t limit = 1; limit <= 24; ++limit) {
    const std::string what = "WATCHDOG_LIMIT " + std::to_string(limit);
    write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, limit);
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    const Leftover leftover = read_leftover(bench.access);
    mbist::Model predicted = bench.model;
    predicted.load_macros(macro::all());
    const mbist::Session session = predicted.run(config);
    bench.clear_logs();
    ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
    bench.harness.wait(start);
    test.check(!start->error, what + ": CTRL.MBIST_START was refused");
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(2);

    const uint64_t march = start->serve_edge + march_offset;
    const uint64_t acknowledged =
        bench.log.first(start->serve_edge, [](const EdgeLog::Edge& edge) { return edge.ports.quiesce_ack; });
    test.check(acknowledged != 0 && acknowledged < march, what + ": no acknowledge before M");
    Bench::Outcome outcome = Bench::Outcome::kCompleted;
    uint64_t taken = march + 1;
    if (bench.drain.start == 0) {
      outcome = Bench::Outcome::kBeforeMarch;
      taken = march;
    } else if (bench.drain.end_op == kDiscardOp) {
      outcome = Bench::Outcome::kDrained;
    }
    findings.check(outcome == Bench::Outcome::kBeforeMarch || bench.drain.start == march, what + ": M moved");
    findings.check(int(outcome) >= last, what + ": a larger limit ended the session earlier");
    last = int(outcome);
    if (limit >= march - acknowledged + 2)
      findings.check(outcome == Bench::Outcome::kCompleted, what + ": the watchdog ended a session that HOLD cannot");
    if (outcome != Bench::Outcome::kCompleted) {
      aborted++;
      largest_abort = limit;
    }

    const uint32_t extra = outcome == Bench::Outcome::kCompleted ? 0 : WKL_ERROR_WATCHDOG_MASK;
    check_control_edges(findings, bench, config, outcome, taken, march, march + session.commit_offset(bench.stages),
                        what);
    findings.run(what, [&]() {
      if (outcome == Bench::Outcome::kBeforeMarch) check_untouched(test, bench.access, leftover, before, what);
      const uint64_t edge = outcome == Bench::Outcome::kCompleted ? bench.drain.end_command : acknowledged;
      const std::string late = bench.check_abort(test, outcome, edge, taken, predicted, session, before, extra,
                                                 {cluster, mbist::kShared}, what);
      test.check(late.empty(), late);
    });
    bench.collar_power_on_reset();
  }
  write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, 0x1000);
  test.note("watchdog: " + std::to_string(aborted) + " limits ended the session before COMMIT" +
            (aborted > 0 ? ", the largest " + std::to_string(largest_abort) : std::string()));
}

// Every source of section "Abort" at each of the edges taken - M or taken - F that
// offsets gives, on two-pass sessions that repair a cluster and a shared bank
void abort_sweep(TestContext& test, bool around_commit) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 181 + (around_commit ? 71 : 73));
  const int cluster = int(random() % mbist::kClusters);
  place_repairable_faults(random, cluster);
  const mbist::Config config = four_word_config();
  const Timeline timeline = reference_session(test, bench, config);
  const uint64_t k = uint64_t(bench.stages);
  const uint64_t reads_from = first_read(config);

  // Offsets of the sequencer's edge from the start's serve edge
  std::vector<std::pair<std::string, uint64_t>> offsets;
  if (!around_commit) {
    for (int delta = -3; delta <= 2; ++delta)
      offsets.push_back({"M " + std::to_string(delta), uint64_t(int64_t(timeline.march) + delta)});
  } else {
    for (int delta = -3; delta <= 1; ++delta)
      offsets.push_back({"F " + std::to_string(delta), uint64_t(int64_t(timeline.commit) + delta)});
    offsets.push_back({"F + 2K + 5", timeline.commit + 2 * k + 5});
    offsets.push_back({"F + 3K + 13", timeline.commit + 3 * k + 13});
    offsets.push_back({"F + 3K + 14", timeline.commit + 3 * k + 14});
  }

  Findings findings(test);
  std::map<std::string, int> hold_release;
  for (const SourceCase& source : kSources) {
    // An abort before MARCH must find the fail map of a session before it
    if (!around_commit && fail_map_empty(read_leftover(bench.access))) {
      bench.clear_status();
      const Counters before = read_counters(bench.access);
      const mbist::Session session = run_mbist(test, bench.harness, bench.model, config);
      check_mbist(test, bench.access, session, before);
      bench.collar_power_on_reset();
    }
    for (const auto& [name, offset] : offsets) {
      const std::string what = std::string(source.name) + " taken on " + name;
      bench.clear_status();
      const Counters before = read_counters(bench.access);
      const Leftover leftover = read_leftover(bench.access);
      mbist::Model predicted = bench.model;
      predicted.load_macros(macro::all());
      const mbist::Session session = predicted.run(config);
      bench.clear_logs();
      ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
      bench.harness.wait(start);
      test.check(!start->error, what + ": CTRL.MBIST_START was refused");
      const uint64_t begin = start->serve_edge;
      const uint64_t taken = begin + offset;
      const uint64_t edge = taken - source.lag;
      test.check(edge > begin + 1, what + ": the abort would come before the start");
      raise_abort(test, bench.harness, source.source, edge, what);
      wait_idle(test, bench.harness, 20000);
      bench.harness.step(2);
      lower_abort(test, bench.harness, source.source);

      const uint64_t march = begin + timeline.march;
      const uint64_t commit = begin + timeline.commit;
      Bench::Outcome outcome = Bench::Outcome::kDrained;
      if (taken <= march)
        outcome = Bench::Outcome::kBeforeMarch;
      else if (taken + 1 >= commit)
        outcome = Bench::Outcome::kCompleted;
      findings.check(outcome == Bench::Outcome::kBeforeMarch || bench.drain.start == march,
                     what + ": MARCH began " + std::to_string(int64_t(bench.drain.start - begin)) +
                         " edges after the start, the reference " + std::to_string(timeline.march));
      const std::string released =
          check_control_edges(findings, bench, config, outcome, taken, march, commit, what);
      if (outcome == Bench::Outcome::kBeforeMarch) hold_release[name + ": " + released]++;

      const uint32_t extra = is_parity(source.source) ? WKL_ERROR_PARITY_MASK : 0;
      findings.run(what, [&]() {
        if (outcome == Bench::Outcome::kBeforeMarch) {
          test.check(!fail_map_empty(leftover), what + ": no earlier fail map to keep");
          check_untouched(test, bench.access, leftover, before, what);
        }
        if (outcome == Bench::Outcome::kDrained && taken + 1 < march + 1 + reads_from) {
          // No READ left, and the fail map, PASS2 and the FIFO cleared on edge M
          const Leftover after = read_leftover(bench.access);
          test.check(fail_map_empty(after) && after.mbist_status == uint32_t(mbist::kResultAborted) &&
                         after.fail_status == 0,
                     what + ": fail map, MBIST_STATUS or MEM_FAIL_STATUS not cleared on edge M");
        }
        const std::string late = bench.check_abort(test, outcome, edge, taken, predicted, session, before, extra,
                                                   {cluster, mbist::kShared}, what);
        test.check(late.empty(), late);
      });
      bench.collar_power_on_reset();
      findings.count(outcome == Bench::Outcome::kBeforeMarch ? "before MARCH"
                     : outcome == Bench::Outcome::kDrained   ? "drained"
                                                             : "completed");
    }
  }

  if (!around_commit) watchdog_sweep(test, bench, config, timeline.march, cluster, findings);

  std::string spread;
  for (const auto& [edges, count] : hold_release) spread += "; " + edges + " (" + std::to_string(count) + ")";
  if (!spread.empty()) spread = ". Edges from the abort's edge to the release before MARCH" + spread;
  test.note(std::to_string(findings.seen("before MARCH")) + " before MARCH, " +
            std::to_string(findings.seen("drained")) + " drained, " + std::to_string(findings.seen("completed")) +
            " completed, MBIST_STAGES " + std::to_string(k) + spread);
  findings.finish();
}

// An LBIST session started and aborted in QUIESCE, which leaves STATUS.RESULT aborted and
// STATUS.MBIST clear
void aborted_lbist_session(TestContext& test, Bench& bench) {
  write_ok(test, bench.harness, WKL_REG_CTRL, WKL_CTRL_START_MASK);
  write_ok(test, bench.harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
  wait_idle(test, bench.harness, 2000);
  bench.harness.step(4);
  const uint32_t status = read_ok(test, bench.harness, WKL_REG_STATUS);
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), "STATUS.RESULT after the LBIST session");
  test.check_eq(status & kStatusMbist, 0u, "STATUS.MBIST after the LBIST session");
}

}  // namespace

// Every abort source (CTRL.ABORT, the pin, pll_lock, a seed and a golden parity error)
// taken by the sequencer three edges before M to two edges after it, M included, on a
// session with two passes. Up to M the session ends as one aborted in HOLD: no START, no
// active level, the controls released together, nothing fenced, no memory class, and the
// fail map, PASS2 and the FIFO kept from the session before. After M the stream drains on
// the edges of the specification and the fail map holds no READ. Every abort is
// functional-safe within 192 edges of its edge A. Then the watchdog at limits 1 to 24.
WKL_TEST(mbist_edge_abort_at_march) { abort_sweep(test, false); }

// The same sources taken three edges before COMMIT to one after it, on the edge the
// active levels fall, and on the two edges around RELEASE. Up to F - 2 DISCARD leaves on
// A + 2 (F itself for F - 2), nothing commits and the outcome follows the fail map. From
// F - 1 on the session completes as the model predicts, with the repairs committed,
// COMMIT on F, the active levels falling on F + 2K + 5 and RELEASE on F + 3K + 14, and a
// parity error adds only its class.
WKL_TEST(mbist_edge_abort_at_commit) { abort_sweep(test, true); }

// STATUS read in every cycle of scheduler-started sessions, one read every three cycles
// in each of three sessions on three phases of the grid, once with repair and once
// without: IDLE up to the attempt, QUIESCE until the acknowledge and then HOLD, MARCH
// from M, COLLECT from the first query, COMMIT from COMMIT or DISCARD, RELEASE from its
// edge, and IDLE with BUSY low. BUSY, START_ALLOWED, MBIST and RESULT follow the phase:
// RESULT keeps the aborted result of an LBIST session before until the session ends.
WKL_TEST(mbist_edge_phase_every_cycle) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 193 + 11);
  const int cluster = int(random() % mbist::kClusters);
  place_repairable_faults(random, cluster);
  const uint64_t k = uint64_t(bench.stages);
  constexpr uint32_t kPeriod = 1000;
  write_ok(test, bench.harness, kRegMbistSched, 1);
  Findings findings(test);

  for (const bool repair : {true, false}) {
    mbist::Config config = four_word_config();
    config.repair = repair;
    program_mbist(bench.access, config);
    const std::string mode = repair ? "with repair" : "without repair";

    // Offsets from the attempt's edge of every edge seen, with the phase read after it
    std::map<int64_t, uint32_t> phases;
    int64_t length = 0, march_offset = 0, acknowledged_offset = 0;
    for (int round = 0; round < 4; ++round) {
      const std::string what = mode + ", session " + std::to_string(round);
      aborted_lbist_session(test, bench);
      bench.clear_status();
      const Counters before = read_counters(bench.access);
      mbist::Model predicted = bench.model;
      predicted.load_macros(macro::all());
      const mbist::Session session = predicted.run(config);
      bench.clear_logs();

      ApbHandle arm = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, kPeriod);
      bench.harness.wait(arm);
      const uint64_t attempt = arm->serve_edge + kPeriod;
      std::vector<ApbHandle> reads;
      if (round > 0)
        for (int64_t serve = int64_t(attempt) - 4 + round; serve <= int64_t(attempt) + length + 6; serve += 3)
          reads.push_back(bench.harness.queue_read(WKL_REG_STATUS, uint64_t(serve - 1)));
      test.check(bench.harness.step_until([](const Harness& h) { return h.ports().busy; }, kPeriod + 10),
                 what + ": the scheduler started nothing");
      wait_idle(test, bench.harness, 20000);
      bench.harness.step(2);
      if (!reads.empty()) bench.harness.wait(reads.back());
      write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);

      // Session edges at the ports, against the command schedule
      const EdgeLog& log = bench.log;
      const uint64_t busy_rise = log.first(0, [](const EdgeLog::Edge& edge) { return edge.ports.busy; });
      const uint64_t busy_fall = log.first(busy_rise, [](const EdgeLog::Edge& edge) { return !edge.ports.busy; });
      const uint64_t acknowledged =
          log.first(busy_rise, [](const EdgeLog::Edge& edge) { return edge.ports.quiesce_ack; });
      const DrainMonitor& drain = bench.drain;
      const uint64_t march = drain.start;
      const uint64_t collect = march + session.collect_offset(int(k));
      const uint64_t commit = march + session.commit_offset(int(k));
      const uint64_t release = march + session.release_offset(int(k));
      test.check_eq(busy_rise, attempt, what + ": edge on which BUSY rose");
      test.check(march != 0 && busy_fall != 0, what + ": no START or no end of the session");
      findings.check(drain.first_query == collect,
                     what + ": first query " + std::to_string(drain.first_query - march) + " edges after M");
      findings.check(drain.end_command == commit,
                     what + ": COMMIT or DISCARD " + std::to_string(drain.end_command - march) + " edges after M");
      findings.check(drain.release == release,
                     what + ": RELEASE " + std::to_string(drain.release - march) + " edges after M");
      findings.check(drain.end_op == (repair ? kCommitOp : kDiscardOp), what + ": COMMIT or DISCARD by REPAIR");
      if (round == 0) {
        length = int64_t(busy_fall - attempt);
        march_offset = int64_t(march - attempt);
        acknowledged_offset = int64_t(acknowledged - attempt);
      } else {
        test.check(int64_t(busy_fall - attempt) == length && int64_t(march - attempt) == march_offset &&
                       int64_t(acknowledged - attempt) == acknowledged_offset,
                   what + ": the session's edges moved against the first session");
      }
      findings.run(what, [&]() { check_mbist(test, bench.access, session, before); });

      // A read served on edge s returns what the register held after edge s - 1
      const uint32_t final_result = status_result_of(session.result);
      for (const ApbHandle& read : reads) {
        const uint64_t edge = read->serve_edge - 1;
        const int64_t offset = int64_t(edge) - int64_t(attempt);
        const std::string where = what + ", STATUS after the attempt's edge + " + std::to_string(offset);
        const uint32_t status = read->rdata;
        const uint32_t phase = status_phase(status);
        const bool busy = status & WKL_STATUS_BUSY_MASK;
        const EdgeLog::Edge* seen = log.at(edge);
        findings.check(!read->error, where + ": pslverr");
        uint32_t expected = WKL_PHASE_IDLE;
        if (edge >= attempt && edge < march)
          expected = phase == WKL_PHASE_HOLD && edge >= acknowledged ? WKL_PHASE_HOLD : WKL_PHASE_QUIESCE;
        else if (edge >= march && edge < collect)
          expected = WKL_PHASE_MARCH;
        else if (edge >= collect && edge < commit)
          expected = WKL_PHASE_COLLECT;
        else if (edge >= commit && edge < release)
          expected = WKL_PHASE_COMMIT;
        else if (edge >= release && edge < busy_fall)
          expected = WKL_PHASE_RELEASE;
        findings.check(phase == expected, where + ": PHASE " + std::to_string(phase) + ", expected " +
                                              std::to_string(expected));
        findings.check(busy == (phase != WKL_PHASE_IDLE), where + ": BUSY against PHASE " + std::to_string(phase));
        findings.check(seen != nullptr && busy == seen->ports.busy, where + ": BUSY against lbist_soc_busy");
        findings.check(((status & WKL_STATUS_START_ALLOWED_MASK) != 0) == (phase == WKL_PHASE_IDLE),
                       where + ": START_ALLOWED against PHASE");
        findings.check(((status & kStatusMbist) != 0) == (edge >= attempt), where + ": STATUS.MBIST");
        const uint32_t result = edge >= busy_fall ? final_result : uint32_t(WKL_RESULT_ABORTED);
        findings.check(status_result(status) == result, where + ": RESULT " + std::to_string(status_result(status)) +
                                                            ", expected " + std::to_string(result));
        const auto [entry, fresh] = phases.emplace(offset, phase);
        findings.check(fresh || entry->second == phase, where + ": PHASE differs from another session at this edge");
      }
      bench.collar_power_on_reset();
    }

    // Every edge from three before the attempt to two after the end was read, and the
    // wait for the acknowledge shows QUIESCE and then HOLD, each at least once
    for (int64_t offset = -3; offset <= length + 2; ++offset)
      findings.check(phases.count(offset) == 1,
                     mode + ": no read after the attempt's edge + " + std::to_string(offset));
    int quiesce = 0, hold = 0;
    for (int64_t offset = 0; offset < march_offset; ++offset) {
      const uint32_t phase = phases.count(offset) ? phases[offset] : WKL_PHASE_IDLE;
      if (phase == WKL_PHASE_QUIESCE) {
        quiesce++;
        findings.check(hold == 0, mode + ": QUIESCE after HOLD at the attempt's edge + " + std::to_string(offset));
      }
      hold += phase == WKL_PHASE_HOLD;
    }
    findings.check(quiesce > 0 && hold > 0, mode + ": QUIESCE or HOLD never shown before M");
    test.note(mode + ": QUIESCE for " + std::to_string(quiesce) + " cycles, HOLD for " + std::to_string(hold) +
              ", M " + std::to_string(march_offset) + " and BUSY low " + std::to_string(length) +
              " edges after the attempt, the acknowledge first sampled on edge " + std::to_string(acknowledged_offset));
  }
  findings.finish();
}

// Every port at every edge from COMMIT to the end of a session whose cluster collar
// without spares fails and whose shared bank is repaired. The active levels fall together
// on F + 2K + 5. On R = F + 3K + 14 the PE clock force, the macro write block and the
// quiesce request fall and the wrappers turn transparent, and nothing else changes until
// the session ends. BUSY falls once the acknowledge is low. The fence, the memory alarm
// and the interrupt rise together, not before BUSY falls, and ERROR, FENCE and
// IRQ_STATUS.DONE read on the edges around agree with them. COUNT_REPAIR read on R - 1
// to R + 2 steps on R.
WKL_TEST(mbist_edge_release_ports) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 197 + 13);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 1, stuck_at(int(random() % 4), int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(int(random() % 4), int(random() % 64), 0));
  const mbist::Config config = four_word_config();
  program_mbist(bench.access, config);
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, WKL_IRQ_ENABLE_DONE_MASK | WKL_IRQ_ENABLE_MEMORY_MASK);
  const uint64_t k = uint64_t(bench.stages);
  const uint64_t release_timeout = std::max<uint64_t>(0x1000, 16);
  Findings findings(test);

  // Rounds 1 to 4 read COUNT_REPAIR around R, the others ERROR, FENCE or IRQ_STATUS
  // around the end of the session
  const uint32_t ends[] = {WKL_REG_ERROR, WKL_REG_FENCE, WKL_REG_IRQ_STATUS};
  int64_t release_offset = 0, end_offset = 0;
  std::map<int64_t, int> busy_after_ack, posted_after_busy;
  for (int round = 0; round < 14; ++round) {
    const std::string what = "session " + std::to_string(round);
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    mbist::Model predicted = bench.model;
    predicted.load_macros(macro::all());
    const mbist::Session session = predicted.run(config);
    test.check(session.result == mbist::kResultFail && session.repairs == 1 && session.pass2,
               "the faults do not give a failed session with one repair");
    bench.clear_logs();
    const uint64_t begin = start_mbist(test, bench.harness) - 1;
    ApbHandle count, end_read;
    if (round >= 1 && round <= 4)
      count = bench.harness.queue_read(kRegCountRepair, uint64_t(int64_t(begin) + release_offset + round - 3));
    if (round >= 5)
      end_read = bench.harness.queue_read(ends[(round - 5) / 3],
                                          uint64_t(int64_t(begin) + end_offset + (round - 5) % 3 - 1));
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(4);
    findings.run(what, [&]() { check_mbist(test, bench.access, session, before); });

    const EdgeLog& log = bench.log;
    const uint64_t march = bench.drain.start;
    const uint64_t commit = march + session.commit_offset(int(k));
    const uint64_t release = commit + 3 * k + 14;
    const uint64_t busy_fall = log.first(march, [](const EdgeLog::Edge& edge) { return !edge.ports.busy; });
    test.check(march != 0 && busy_fall > release, what + ": no START, or BUSY fell before RELEASE");
    if (round == 0) {
      release_offset = int64_t(release - begin);
      end_offset = int64_t(busy_fall - begin);
    }
    test.check_eq(int64_t(busy_fall - begin), end_offset, what + ": edges from the start to the end");

    // The outcome's ports rise on one edge P, not while BUSY is high
    const uint64_t posted = log.first(march, [](const EdgeLog::Edge& edge) { return edge.ports.fence != 0; });
    test.check(posted != 0, what + ": lbist_soc_fence never rose");
    posted_after_busy[int64_t(posted) - int64_t(busy_fall)]++;
    check_steady(findings, log, config, what);

    // The wrapper output is held at one value from M until R
    test.check(log.at(march) != nullptr, what + ": edge M not logged");
    const uint32_t held = log.at(march)->ports.wrap_soc_out;
    uint64_t acknowledge_low = 0;
    for (uint64_t edge = commit; edge <= busy_fall + 3; ++edge) {
      const EdgeLog::Edge* seen = log.at(edge);
      test.check(seen != nullptr, what + ": edge " + std::to_string(edge) + " not logged");
      const PortSnapshot& ports = seen->ports;
      const std::string where = what + ", edge F + " + std::to_string(edge - commit);
      const bool released = edge >= release;
      const bool ended = edge >= busy_fall;
      findings.check(seen->commands == (edge == commit ? kPartitionMask : 0u), where + ": command valid bits");
      findings.check(edge != commit || (((seen->cluster_command >> 16) & 7) == kCommitOp &&
                                        ((seen->shared_command >> 16) & 7) == kCommitOp),
                     where + ": no COMMIT");
      findings.check(edge < commit + 2 * k + 5 ? all_active(*seen, config) : !any_active(*seen),
                     where + ": active levels, falling on F + 2K + 5");
      findings.check(seen->chain_controls == 0, where + ": a repair-chain control");
      findings.check(ports.pe_clk_force == (released ? 0u : kClusterMask), where + ": PE clock force");
      findings.check(ports.part_macro_wblock == (released ? 0u : kPartitionMask), where + ": macro write block");
      findings.check(ports.quiesce_req == !released, where + ": quiesce request");
      findings.check(released ? !wrappers_held(*seen) : ports.wrap_soc_out == held && ports.wrap_acc_in == 0,
                     where + ": wrappers, released on R");
      if (released && !ports.quiesce_ack && acknowledge_low == 0) acknowledge_low = edge;
      findings.check(ports.busy == !ended, where + ": lbist_soc_busy");
      findings.check(!ended || acknowledge_low != 0, where + ": BUSY fell before the acknowledge was low");
      const bool up = edge >= posted;
      findings.check(!up || ended, where + ": the outcome posted while BUSY is high");
      findings.check(ports.irq == up, where + ": lbist_soc_irq against lbist_soc_fence");
      findings.check(ports.alarm == (up ? kErrorMemory : 0u), where + ": lbist_soc_alarm against lbist_soc_fence");
      findings.check(ports.fence == (up ? session.fence : 0u), where + ": lbist_soc_fence");
    }

    // A register read on edge s holds what it held after edge s - 1, as the ports do
    if (end_read) {
      const uint64_t edge = end_read->serve_edge - 1;
      const EdgeLog::Edge* seen = log.at(edge);
      const std::string where = what + ", register " + hex(end_read->addr) + " read on the end of the session + " +
                                std::to_string(int64_t(end_read->serve_edge - busy_fall));
      test.check(seen != nullptr, where + ": edge not logged");
      uint32_t port = 0;
      if (end_read->addr == WKL_REG_ERROR) port = seen->ports.alarm;
      if (end_read->addr == WKL_REG_FENCE) port = seen->ports.fence;
      if (end_read->addr == WKL_REG_IRQ_STATUS) port = edge >= posted ? WKL_IRQ_STATUS_DONE_MASK : 0;
      findings.check(!end_read->error && end_read->rdata == port,
                     where + ": read " + hex(end_read->rdata) + ", the ports show " + hex(port));
    }
    findings.check(busy_fall <= release + release_timeout + 2, what + ": BUSY fell after the release timeout");
    if (acknowledge_low != 0) busy_after_ack[int64_t(busy_fall) - int64_t(acknowledge_low)]++;

    // COUNT_REPAIR grows on R, read one edge before it to two after
    if (count) {
      findings.check(!count->error, what + ": COUNT_REPAIR read failed");
      const bool counted = count->serve_edge - 1 >= release;
      findings.check(count->rdata - before.repair == (counted ? session.repairs : 0u),
                     what + ": COUNT_REPAIR read on R + " + std::to_string(int64_t(count->serve_edge - release)) +
                         " is " + std::to_string(count->rdata - before.repair) + " above the value before");
    }
    bench.collar_power_on_reset();
  }

  std::string spread;
  for (const auto& [delta, rounds] : busy_after_ack)
    spread += " " + std::to_string(delta) + " (" + std::to_string(rounds) + ")";
  test.note("BUSY fell this many edges after the first edge that sampled the acknowledge low:" + spread);
  spread.clear();
  for (const auto& [delta, rounds] : posted_after_busy)
    spread += " " + std::to_string(delta) + " (" + std::to_string(rounds) + ")";
  test.note("the fence, alarm and interrupt rose this many edges after BUSY fell:" + spread);
  findings.finish();
}

// COUNT_RUN, COUNT_MBIST and COUNT_SKIP read on the edges around a scheduler attempt that
// is taken, and around attempts refused because a session runs, a chain shift runs, the
// abort pin is high or the PLL is unlocked: each steps on the attempt's edge, by one for
// what it counts. APB starts under the same four conditions fail and count nothing, a
// taken APB start counts by the first access after it, and an APB start meeting a
// scheduler attempt in its cycle starts one session of its own type and counts the
// attempt as skipped without advancing the scheduler's type count.
WKL_TEST(mbist_edge_start_counters) {
  Bench bench(test);
  const mbist::Config config = four_word_config();
  program_mbist(bench.access, config);
  write_ok(test, bench.harness, kRegMbistSched, 1);
  const uint64_t k = uint64_t(bench.stages);
  Findings findings(test);

  struct Counted {
    uint32_t run, mbist, skip;
  };
  auto read_counted = [&]() {
    return Counted{read_ok(test, bench.harness, WKL_REG_COUNT_RUN), read_ok(test, bench.harness, kRegCountMbist),
                   read_ok(test, bench.harness, WKL_REG_COUNT_SKIP)};
  };
  const uint32_t addrs[] = {WKL_REG_COUNT_RUN, kRegCountMbist, WKL_REG_COUNT_SKIP};
  const char* names[] = {"COUNT_RUN", "COUNT_MBIST", "COUNT_SKIP"};
  auto busy_rises = [&](uint64_t from) {
    uint64_t rises = 0;
    bool last = false;
    for (const EdgeLog::Edge& edge : bench.log.edges) {
      if (edge.ports.cycle >= from && edge.ports.busy && !last) rises++;
      last = edge.ports.busy;
    }
    return rises;
  };
  auto settle = [&]() {
    wait_idle(test, bench.harness, 20000);
    bench.harness.set_abort_pin(false);
    bench.harness.relock();
    bench.harness.step(8);
    wait_chain_idle(test, bench.access);
  };

  // Scheduler attempts, taken or refused, with one counter read on an edge around it
  enum Condition { kTaken, kSession, kChain, kPin, kLock, kConditions };
  const char* conditions[] = {"taken", "refused during a session", "refused during a chain shift",
                              "refused with the pin high", "refused with the PLL unlocked"};
  for (int condition = 0; condition < kConditions; ++condition) {
    for (int counter = 0; counter < 3; ++counter) {
      for (int64_t delta = -1; delta <= 2; ++delta) {
        const std::string what = std::string("scheduler attempt ") + conditions[condition] + ", " + names[counter] +
                                 " read on the attempt's edge + " + std::to_string(delta);
        const Counted before = read_counted();
        bench.clear_logs();
        const uint32_t period = condition == kChain ? 12 : condition == kSession ? 60 : 40;
        ApbHandle arm = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, period);
        ApbHandle other;
        if (condition == kSession) other = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
        if (condition == kChain) other = bench.harness.queue_write(kRegChainData, 0x5A5A5A5A);
        bench.harness.wait(arm);
        if (other) {
          bench.harness.wait(other);
          test.check(!other->error, what + ": the session start or chain write failed");
        }
        if (condition == kPin) bench.harness.set_abort_pin(true);
        if (condition == kLock) bench.harness.drop_lock();
        const uint64_t attempt = arm->serve_edge + period;
        if (condition == kChain)
          test.check(attempt < other->serve_edge + 2 * k + 34, what + ": the attempt falls after the shift");
        ApbHandle read = bench.harness.queue_read(addrs[counter], uint64_t(int64_t(attempt) + delta - 1));
        bench.harness.wait(read);
        bench.harness.step(attempt + 4 - std::min(bench.harness.cycle(), attempt + 4));
        write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
        settle();

        const bool taken = condition == kTaken;
        const Counted increment{condition == kTaken || condition == kSession ? 1u : 0u,
                                condition == kTaken || condition == kSession ? 1u : 0u, taken ? 0u : 1u};
        const uint32_t before_value[] = {before.run, before.mbist, before.skip};
        const uint32_t step_value[] = {increment.run, increment.mbist, increment.skip};
        // The session of kSession was counted by its own APB start, long before
        const bool stepped = delta >= 1;
        uint32_t expected = before_value[counter];
        if (condition == kSession && counter < 2) expected += 1;
        else if (stepped) expected += step_value[counter];
        findings.check(!read->error && read->rdata == expected,
                       what + ": read " + std::to_string(read->rdata - before_value[counter]) +
                           " above the value before, expected " + std::to_string(expected - before_value[counter]));
        const Counted after = read_counted();
        findings.check(after.run - before.run == increment.run && after.mbist - before.mbist == increment.mbist &&
                           after.skip - before.skip == increment.skip,
                       what + ": counters after it stepped by " + std::to_string(after.run - before.run) + ", " +
                           std::to_string(after.mbist - before.mbist) + " and " +
                           std::to_string(after.skip - before.skip));
        if (taken)
          findings.check(busy_rises(0) == 1 && bench.log.first(0, [](const EdgeLog::Edge& edge) {
                                                 return edge.ports.busy;
                                               }) == attempt,
                         what + ": BUSY did not rise once, on the attempt's edge");
        else if (condition != kSession)
          findings.check(busy_rises(0) == 0, what + ": BUSY rose after a refused attempt");
        else
          findings.check(busy_rises(attempt) == 0, what + ": a second session began");
        findings.count(conditions[condition]);
      }
    }
  }

  // APB starts under the same conditions, and taken: the access before the start reads
  // the old value and the first access after it the new one
  for (int condition = 0; condition < kConditions; ++condition) {
    for (int counter = 0; counter < 3; ++counter) {
      const std::string what = std::string("APB start ") + conditions[condition] + ", " + names[counter];
      const Counted before = read_counted();
      bench.clear_logs();
      ApbHandle other;
      if (condition == kSession) other = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
      if (condition == kChain) other = bench.harness.queue_write(kRegChainData, 0xA5A5A5A5);
      if (other) {
        bench.harness.wait(other);
        test.check(!other->error, what + ": the session start or chain write failed");
        bench.harness.step(6);
      }
      if (condition == kPin) bench.harness.set_abort_pin(true);
      if (condition == kLock) bench.harness.drop_lock();
      if (condition == kPin || condition == kLock) bench.harness.step(6);
      ApbHandle first = bench.harness.queue_read(addrs[counter]);
      ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
      ApbHandle second = bench.harness.queue_read(addrs[counter]);
      bench.harness.wait(second);
      test.check_eq(second->serve_edge - start->serve_edge, uint64_t(3), what + ": reads not next to the start");
      const uint64_t served = start->serve_edge;
      settle();

      const bool taken = condition == kTaken;
      const uint32_t before_value[] = {before.run, before.mbist, before.skip};
      const uint32_t own = condition == kSession && counter < 2 ? 1u : 0u;
      findings.check(start->error == !taken, what + ": start " + (start->error ? "failed" : "accepted"));
      findings.check(first->rdata == before_value[counter] + own, what + ": read before the start");
      findings.check(second->rdata == before_value[counter] + own + (taken && counter < 2 ? 1u : 0u),
                     what + ": first read after the start");
      const Counted after = read_counted();
      findings.check(after.skip == before.skip, what + ": COUNT_SKIP moved");
      if (taken)
        findings.check(busy_rises(0) == 1 && bench.log.first(0, [](const EdgeLog::Edge& edge) {
                                               return edge.ports.busy;
                                             }) == served,
                       what + ": BUSY did not rise on the start's serve edge");
      else
        findings.check(busy_rises(condition == kSession ? served : 0) == 0, what + ": a refused start began a session");
    }
  }

  // A scheduler attempt and an APB start served on the attempt's edge: one session of the
  // APB start's type, and the attempt skipped
  for (int type = 0; type < 2; ++type) {
    const bool apb_mbist = type == 0;
    write_ok(test, bench.harness, kRegMbistSched, apb_mbist ? 0 : 1);
    for (int counter = 0; counter < 3; ++counter) {
      const std::string what = std::string(apb_mbist ? "MBIST_START" : "CTRL.START") +
                               " on the edge of a scheduler attempt for an " + (apb_mbist ? "LBIST" : "MBIST") +
                               " session, " + names[counter];
      const Counted before = read_counted();
      bench.clear_logs();
      ApbHandle arm = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, 40);
      bench.harness.wait(arm);
      const uint64_t attempt = arm->serve_edge + 40;
      ApbHandle first = bench.harness.queue_read(addrs[counter], attempt - 4);
      ApbHandle start =
          bench.harness.queue_write(WKL_REG_CTRL, apb_mbist ? kCtrlMbistStart : WKL_CTRL_START_MASK, 0xF, attempt - 1);
      ApbHandle second = bench.harness.queue_read(addrs[counter], attempt + 2);
      ApbHandle status = bench.harness.queue_read(WKL_REG_STATUS);
      bench.harness.wait(status);
      write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
      if (!apb_mbist) write_ok(test, bench.harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
      settle();

      const uint32_t before_value[] = {before.run, before.mbist, before.skip};
      const uint32_t step_value[] = {1u, apb_mbist ? 1u : 0u, 1u};
      findings.check(!start->error && start->serve_edge == attempt, what + ": start failed or off the edge");
      findings.check(first->rdata == before_value[counter], what + ": read before the edge");
      findings.check(second->rdata == before_value[counter] + step_value[counter], what + ": read after the edge");
      findings.check(((status->rdata & kStatusMbist) != 0) == apb_mbist, what + ": STATUS.MBIST");
      findings.check(busy_rises(0) == 1 && bench.log.first(0, [](const EdgeLog::Edge& edge) {
                                             return edge.ports.busy;
                                           }) == attempt,
                     what + ": BUSY did not rise once, on the edge");
      const Counted after = read_counted();
      findings.check(after.run - before.run == 1 && after.mbist - before.mbist == step_value[1] &&
                         after.skip - before.skip == 1,
                     what + ": counters after it");
    }
  }

  // With every second scheduled session an MBIST session, the attempt skipped for an
  // APB start leaves the type count, so the next two attempts start an LBIST and then an
  // MBIST session
  write_ok(test, bench.harness, kRegMbistSched, 2);
  const Counted before = read_counted();
  bench.clear_logs();
  constexpr uint32_t kPeriod = 1000;
  ApbHandle arm = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, kPeriod);
  bench.harness.wait(arm);
  const uint64_t attempt = arm->serve_edge + kPeriod;
  ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart, 0xF, attempt - 1);
  bench.harness.wait(start);
  test.check(!start->error, "MBIST_START on the attempt's edge failed");
  wait_idle(test, bench.harness, 20000);
  std::vector<bool> types;
  for (int next = 1; next <= 2; ++next) {
    bench.harness.step(attempt + uint64_t(next) * kPeriod + 1 - bench.harness.cycle());
    test.check(bench.harness.ports().busy, "scheduled session " + std::to_string(next) + " did not start");
    types.push_back((read_ok(test, bench.harness, WKL_REG_STATUS) & kStatusMbist) != 0);
    if (!types.back()) write_ok(test, bench.harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
    wait_idle(test, bench.harness, 20000);
  }
  write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
  settle();
  const Counted after = read_counted();
  findings.check(!types[0] && types[1], "MBIST_SCHED.EVERY 2 after a skipped attempt: the sessions were " +
                                            std::string(types[0] ? "MBIST" : "LBIST") + " and " +
                                            (types[1] ? "MBIST" : "LBIST"));
  findings.check(after.run - before.run == 3 && after.mbist - before.mbist == 2 && after.skip - before.skip == 1,
                 "MBIST_SCHED.EVERY 2: counters stepped by " + std::to_string(after.run - before.run) + ", " +
                     std::to_string(after.mbist - before.mbist) + " and " + std::to_string(after.skip - before.skip));
  findings.finish();
  check_accelerator(test, bench.harness);
}
