// Sessions of every outcome and the registers that report it, for the tests that read
// the outcome as a session ends, through APB or the TAP

#pragma once

#include <map>
#include <random>
#include <string>
#include <vector>

#include "mbist_edge_util.h"
#include "mbist_random_util.h"

namespace wkl::tests {

// The registers that hold a session's outcome, and the bits of each that do
struct EndRegister {
  std::string name;
  uint32_t addr;
  uint32_t mask;
};

inline const std::vector<EndRegister>& end_registers() {
  static const std::vector<EndRegister> registers = {
      {"STATUS", WKL_REG_STATUS,
       WKL_STATUS_BUSY_MASK | WKL_STATUS_PHASE_MASK | WKL_STATUS_RESULT_MASK | WKL_STATUS_MBIST_MASK},
      {"ERROR", WKL_REG_ERROR, kErrorAll},
      {"FENCE", WKL_REG_FENCE, 0xFFFF},
      {"IRQ_STATUS", WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK},
      {"COUNT_RUN", kRegCountRun, ~0u},
      {"COUNT_FAIL", kRegCountFail, ~0u},
      {"COUNT_ABORT", kRegCountAbort, ~0u},
      {"COUNT_MBIST", kRegCountMbist, ~0u},
      {"COUNT_REPAIR", kRegCountRepair, ~0u},
      {"COUNT_TRANSIENT", kRegCountTransient, ~0u},
      {"MBIST_STATUS", kRegMbistStatus, WKL_MBIST_STATUS_RESULT_MASK | (1u << 3)},
  };
  return registers;
}

using EndValues = std::map<uint32_t, uint32_t>;

inline EndValues read_end_values(const Access& access) {
  EndValues values;
  for (const EndRegister& reg : end_registers()) values[reg.addr] = access.read(reg.addr) & reg.mask;
  return values;
}

// Session kinds, each with an outcome of its own
enum class EndKind {
  kMbistTransient,  // pass, one spare released as transient
  kMbistRepaired,   // pass, two repairs committed
  kMbistFail,       // a collar without spares fails, a shared bank is repaired
  kMbistAborted,    // CTRL.ABORT in pass 1 after fails of a cluster and a shared bank
  kLbistPass,
  kLbistFail,       // a stuck cell in one cluster
  kLbistAborted,    // CTRL.ABORT in the pattern loop of a fault-free session
};

inline const std::vector<std::pair<EndKind, std::string>>& end_kinds() {
  static const std::vector<std::pair<EndKind, std::string>> kinds = {
      {EndKind::kMbistTransient, "MBIST pass with a transient"},
      {EndKind::kMbistRepaired, "MBIST repaired"},
      {EndKind::kMbistFail, "MBIST fail"},
      {EndKind::kMbistAborted, "MBIST aborted in MARCH"},
      {EndKind::kLbistPass, "LBIST pass"},
      {EndKind::kLbistFail, "LBIST fail"},
      {EndKind::kLbistAborted, "LBIST aborted"},
  };
  return kinds;
}

inline bool is_mbist(EndKind kind) {
  return kind == EndKind::kMbistTransient || kind == EndKind::kMbistRepaired || kind == EndKind::kMbistFail ||
         kind == EndKind::kMbistAborted;
}

inline bool is_aborted(EndKind kind) { return kind == EndKind::kMbistAborted || kind == EndKind::kLbistAborted; }

inline void clear_macro_faults() {
  for (const auto& entry : macro::all()) macro::get(entry.first).clear_faults();
}

// Configurations, faults and predictions of the session kinds on one harness. Each
// session starts from empty committed repairs, so that a kind always ends alike.
struct EndSessions {
  TestContext& test;
  Harness& harness;
  mbist::Model& model;
  const Access& access;
  int cluster = 0;
  int filter_word = 0;
  int filter_bit = 0;
  int ifmap_word = 0;
  int bank_word = 0;
  int bank_bit = 0;
  mbist::Config mbist_config = four_word_config();
  Config lbist_config;
  env::Fault lbist_fault;
  // The MBIST abort is taken this many edges after M
  uint64_t abort_after_march = 30;
  // The LBIST abort is served this many edges after the start
  uint64_t lbist_abort_offset = 60;

  EndSessions(TestContext& test_context, Harness& bench_harness, mbist::Model& bench_model,
              const Access& bench_access, std::mt19937_64& random)
      : test(test_context), harness(bench_harness), model(bench_model), access(bench_access) {
    cluster = int(random() % mbist::kClusters);
    filter_word = int(random() % 4);
    filter_bit = int(random() % 16);
    ifmap_word = int(random() % 4);
    bank_word = int(random() % 4);
    bank_bit = int(random() % 64);
    lbist_config = small_config(test.seed() * 7 + 5, 4, 8);
    predict_passing(test, lbist_config, harness.setup());

    // A stuck cell that the four patterns see
    bool found = false;
    for (int attempt = 0; attempt < 200 && !found; ++attempt) {
      lbist_fault = {true, cluster, int(random() % env::kClusterChains), int(random() % 8), int(random() % 2)};
      env::ChainSetup faulty = harness.setup();
      faulty.faults = {lbist_fault};
      Session session = predict(lbist_config, faulty);
      model::Model::judge(session, lbist_config);
      found = session.result == int(WKL_RESULT_FAIL);
    }
    test.check(found, "no stuck cell found that the LBIST session detects");
  }

  // Collars back to empty repairs, a session whose results differ from the kind's, so
  // that a stale STATUS.RESULT or MBIST_STATUS.RESULT shows, the error classes, fence and
  // interrupt cleared, and the kind's faults placed afresh, since a transient is spent
  // once it fires
  void arm(EndKind kind) {
    harness.set_collar_por((1u << mbist::kPartitions) - 1);
    harness.step(2);
    harness.set_collar_por(0);
    harness.step(1);
    power_on_reset_all(model);
    clear_macro_faults();
    harness.clear_faults();
    switch (kind) {
      case EndKind::kMbistAborted:
        access.write(WKL_REG_CTRL, kCtrlMbistStart);
        break;
      case EndKind::kLbistAborted:
        access.write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
        break;
      default:
        access.write(WKL_REG_CTRL, kCtrlMbistStart);
        access.write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
        break;
    }
    wait_idle(test, harness, 40000);
    harness.step(4);
    access.write(WKL_REG_ERROR, kErrorAll);
    access.write(WKL_REG_FENCE, 0xFFFF);
    access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
    test.check_eq(status_result(access.read(WKL_REG_STATUS)), is_aborted(kind) ? WKL_RESULT_PASS : WKL_RESULT_ABORTED,
                  "STATUS.RESULT of the session before");

    switch (kind) {
      case EndKind::kMbistTransient:
        add_macro_fault(cluster, 0, transient_at(filter_word, uint64_t{1} << filter_bit));
        break;
      case EndKind::kMbistRepaired:
      case EndKind::kMbistAborted:
        add_macro_fault(cluster, 0, stuck_at(filter_word, filter_bit, 1));
        add_macro_fault(mbist::kShared, 0, stuck_at(bank_word, bank_bit, 0));
        break;
      case EndKind::kMbistFail:
        add_macro_fault(cluster, 1, stuck_at(ifmap_word, filter_bit, 1));
        add_macro_fault(mbist::kShared, 0, stuck_at(bank_word, bank_bit, 0));
        break;
      case EndKind::kLbistFail: harness.add_fault(lbist_fault); break;
      default: break;
    }
  }

  // Both configurations, which use registers of their own
  void program_all() {
    program_mbist(access, mbist_config);
    program(test, harness, lbist_config);
  }

  // The outcome registers once the session has ended, from the values before it. A
  // completed MBIST session also leaves the model with its committed repairs.
  EndValues expect(EndKind kind, const EndValues& before) {
    EndValues after = before;
    uint32_t result = WKL_RESULT_PASS;
    uint32_t errors = 0;
    uint32_t fence = 0;
    if (is_mbist(kind)) {
      mbist::Model predicted = model;
      predicted.load_macros(macro::all());
      const mbist::Session full = predicted.run(mbist_config);
      test.check(!full.unknown_read, "the model read a spare word that it does not know");
      int mbist_result = full.result;
      bool pass2 = full.pass2;
      errors = full.memory_error ? kErrorMemory : 0;
      fence = full.fence;
      uint32_t repairs = full.repairs;
      uint32_t transients = full.transients;
      if (kind == EndKind::kMbistAborted) {
        test.check(full.dropped == 0, "the aborted session's model run drops a fail");
        const StreamClock clock(mbist_config, full.stream, harness_stages(harness));
        const AbortedPrediction cut = predict_aborted(full, clock, abort_after_march + 1);
        test.check(mbist::aborted_fence(cut.fail_map) != 0, "the abort comes before any cluster fails");
        mbist_result = mbist::kResultAborted;
        pass2 = cut.pass2;
        errors = kErrorAbort | (mbist::aborted_memory_error(cut.fail_map) ? kErrorMemory : 0);
        fence = mbist::aborted_fence(cut.fail_map);
        repairs = 0;
        transients = 0;
      } else {
        const int wanted = kind == EndKind::kMbistFail       ? mbist::kResultFail
                           : kind == EndKind::kMbistRepaired ? mbist::kResultRepaired
                                                             : mbist::kResultPass;
        test.check_eq(full.result, wanted, "model result of the session");
        if (kind == EndKind::kMbistTransient) test.check_eq(full.transients, 1u, "model transient count");
        model = predicted;
      }
      result = status_result_of(mbist_result);
      after[kRegCountMbist] += 1;
      after[kRegCountRepair] += repairs;
      after[kRegCountTransient] += transients;
      after[kRegMbistStatus] = uint32_t(mbist_result) | (pass2 ? 1u << 3 : 0u);
    } else if (kind == EndKind::kLbistAborted) {
      result = WKL_RESULT_ABORTED;
      errors = kErrorAbort;
    } else {
      env::ChainSetup setup = harness.setup();
      Session session = predict(lbist_config, setup);
      model::Model::judge(session, lbist_config);
      test.check_eq(session.result, int(kind == EndKind::kLbistFail ? WKL_RESULT_FAIL : WKL_RESULT_PASS),
                    "model result of the LBIST session");
      result = uint32_t(session.result);
      errors = session.errors;
      fence = session.failed_clusters;
    }
    after[WKL_REG_STATUS] = result << WKL_STATUS_RESULT_SHIFT | (is_mbist(kind) ? WKL_STATUS_MBIST_MASK : 0u);
    after[WKL_REG_ERROR] = errors;
    after[WKL_REG_FENCE] = fence;
    after[WKL_REG_IRQ_STATUS] = WKL_IRQ_STATUS_DONE_MASK;
    after[kRegCountRun] += 1;
    after[kRegCountFail] += result == WKL_RESULT_FAIL;
    after[kRegCountAbort] += result == WKL_RESULT_ABORTED;
    return after;
  }

  // Everything that the last session left behind, read once it has settled
  void check_settled(const EndValues& expected, const std::string& what) {
    for (const EndRegister& reg : end_registers())
      test.check_eq(access.read(reg.addr) & reg.mask, expected.at(reg.addr), what + ": " + reg.name);
  }
};

// Edges of the last session at the ports, from the port log. E is the first edge that
// samples the acknowledge high while the request is high, R the edge on which the request
// falls, L the first edge after R that samples the acknowledge low, and D the edge on
// which lbist_soc_busy falls. An edge that never came is 0.
struct EndEdges {
  uint64_t busy_rise = 0;
  uint64_t acknowledged = 0;
  uint64_t wrappers_hold = 0;
  uint64_t iso_rise = 0;
  uint64_t wblock_rise = 0;
  uint64_t force_rise = 0;
  uint64_t se_rise = 0;
  uint64_t wrappers_release = 0;
  uint64_t iso_fall = 0;
  uint64_t wblock_fall = 0;
  uint64_t force_fall = 0;
  uint64_t request_fall = 0;
  uint64_t ack_low = 0;
  uint64_t busy_fall = 0;
  uint64_t alarm_change = 0;
  uint64_t fence_change = 0;
  uint64_t irq_change = 0;

  explicit EndEdges(const EdgeLog& log) {
    busy_rise = log.first(0, [](const EdgeLog::Edge& edge) { return edge.ports.busy; });
    if (busy_rise == 0) return;
    const EdgeLog::Edge* start = log.at(busy_rise);
    for (uint64_t cycle = busy_rise; log.at(cycle) != nullptr && acknowledged == 0; ++cycle)
      if (log.at(cycle)->ports.quiesce_ack && log.at(cycle - 1) != nullptr && log.at(cycle - 1)->ports.quiesce_req)
        acknowledged = cycle;
    wrappers_hold = log.first(busy_rise, wrappers_held);
    iso_rise = log.first(busy_rise, [](const EdgeLog::Edge& edge) { return edge.ports.part_iso != 0; });
    wblock_rise = log.first(busy_rise, [](const EdgeLog::Edge& edge) { return edge.ports.part_macro_wblock != 0; });
    force_rise = log.first(busy_rise, [](const EdgeLog::Edge& edge) { return edge.ports.pe_clk_force != 0; });
    se_rise = log.first(busy_rise, [](const EdgeLog::Edge& edge) { return edge.ports.part_se != 0; });
    wrappers_release = log.fall(wrappers_held);
    iso_fall = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.part_iso != 0; });
    wblock_fall = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.part_macro_wblock != 0; });
    force_fall = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.pe_clk_force != 0; });
    request_fall = log.fall([](const EdgeLog::Edge& edge) { return edge.ports.quiesce_req; });
    if (request_fall != 0)
      ack_low = log.first(request_fall + 1, [](const EdgeLog::Edge& edge) { return !edge.ports.quiesce_ack; });
    busy_fall = log.first(busy_rise, [](const EdgeLog::Edge& edge) { return !edge.ports.busy; });
    const PortSnapshot before = start->ports;
    alarm_change = log.first(busy_rise, [&](const EdgeLog::Edge& edge) { return edge.ports.alarm != before.alarm; });
    fence_change = log.first(busy_rise, [&](const EdgeLog::Edge& edge) { return edge.ports.fence != before.fence; });
    irq_change = log.first(busy_rise, [&](const EdgeLog::Edge& edge) { return edge.ports.irq != before.irq; });
  }

  // The edges as offsets from the given one, for messages
  std::string describe(uint64_t from) const {
    auto edge = [&](uint64_t value) {
      return value == 0 ? std::string("none") : std::to_string(int64_t(value) - int64_t(from));
    };
    return "acknowledge sampled " + edge(acknowledged) + ", wrappers hold " + edge(wrappers_hold) + ", isolation " +
           edge(iso_rise) + ", write block " + edge(wblock_rise) + ", PE force " + edge(force_rise) +
           ", wrappers released " + edge(wrappers_release) + ", isolation off " + edge(iso_fall) +
           ", write block off " + edge(wblock_fall) + ", PE force off " + edge(force_fall) + ", request falls " +
           edge(request_fall) + ", acknowledge sampled low " + edge(ack_low) + ", BUSY falls " + edge(busy_fall);
  }
};

// Every abort source taken by the sequencer on edges across MARCH and COLLECT of a
// two-pass session: the first operations, one drawn at random in each pass, the last of
// each pass, while the fail bits of pass 1 return, around PASS2, the first and the fifth
// query, and the last edge that still discards (the query before the last). No operation or query leaves after
// A_s + 1, DISCARD leaves on A_s + 2, the active levels fall on A_s + 2K + 7 and RELEASE
// drops the PE force, write block, wrappers and request on A_s + 3K + 16, where A_s is the
// edge on which the sequencer takes the abort. BUSY falls on the edge after the
// acknowledge is sampled low, and the alarm (but the parity class, which rises with the
// error), fence and interrupt follow on the next edge.
// The fail map, FIFO, PASS2, counters, classes and fence match the model's session cut
// after A_s + 1, the committed repairs are untouched, and the functional-safe state
// comes within 192 cycles of the abort and by A_s + 3K + 34. Last, CTRL.ABORT and the pin
// are taken on the edge before the session's first failing READ leaves, and reads around
// it see its fail-map bit set on A_s + 2K + 7 and its FIFO entry written on A_s + 2K + 9.
inline void drain_sweep(TestContext& test, EdgeBench& bench, std::mt19937_64& random) {
  const uint64_t k = uint64_t(bench.stages);
  const int cluster = int(random() % mbist::kClusters);
  place_repairable_faults(random, cluster);
  const mbist::Config config = four_word_config();
  program_mbist(bench.access, config);
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, WKL_IRQ_ENABLE_DONE_MASK);
  Findings findings(test);

  // Reference session: M and the streams
  bench.collar_power_on_reset();
  mbist::Model reference = bench.model;
  reference.load_macros(macro::all());
  const mbist::Session full = reference.run(config);
  test.check(full.pass2 && full.dropped == 0, "the faults give no pass 2, or the session drops a fail");
  const StreamClock clock(config, full.stream, bench.stages);
  bench.clear_logs();
  ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
  bench.harness.wait(start);
  wait_idle(test, bench.harness, 20000);
  bench.harness.step(4);
  const uint64_t march = bench.drain.start - start->serve_edge;
  test.check(bench.drain.start != 0, "the reference session sent no START");

  const uint64_t pass2 = march + clock.pass2_offset();
  const uint64_t last1 = march + full.stream;
  const uint64_t last2 = march + full.last_operation_offset(bench.stages);
  const uint64_t collect = march + full.collect_offset(bench.stages);
  const uint64_t commit = march + full.commit_offset(bench.stages);
  const std::vector<std::pair<std::string, uint64_t>> points = {
      {"M + 1", march + 1},
      {"M + 2", march + 2},
      {"in pass 1", march + 3 + random() % (full.stream - 3)},
      {"at the last operation of pass 1", last1},
      {"while the fail bits of pass 1 return", last1 + k + 3},
      {"on the edge before PASS2", pass2 - 1},
      {"on PASS2", pass2},
      {"in pass 2", pass2 + 1 + random() % full.stream},
      {"at the last operation of pass 2", last2},
      {"at the first query", collect},
      {"at the fifth query", collect + 4},
      {"on the last edge that discards", commit - 2},
  };

  std::map<std::string, int> ends;
  for (const SourceCase& source : kSources) {
    for (const auto& [name, offset] : points) {
      const std::string what = std::string(source.name) + " taken " + name;
      bench.collar_power_on_reset();
      bench.clear_status();
      const Counters before = read_counters(bench.access);
      mbist::Model completed = bench.model;
      completed.load_macros(macro::all());
      const mbist::Session session = completed.run(config);
      bench.clear_logs();
      ApbHandle started = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
      bench.harness.wait(started);
      test.check(!started->error, what + ": CTRL.MBIST_START was refused");
      const uint64_t taken = started->serve_edge + offset;
      raise_abort(test, bench.harness, source.source, taken - source.lag, what);
      wait_idle(test, bench.harness, 20000);
      bench.harness.step(4);
      lower_abort(test, bench.harness, source.source);
      test.check_eq(bench.drain.start - started->serve_edge, march, what + ": M moved against the reference");

      const EndEdges edges(bench.log);
      const std::string seen = " (DISCARD " + std::to_string(int64_t(bench.drain.end_command - taken)) +
                               ", active levels fall " + std::to_string(int64_t(bench.drain.active_fall - taken)) +
                               ", " + edges.describe(taken) + " edges from A_s)";
      findings.check(bench.drain.last_operation <= taken + 1, what + ": an operation left after A_s + 1" + seen);
      findings.check(bench.drain.end_op == kDiscardOp && bench.drain.end_command == taken + 2,
                     what + ": DISCARD not on A_s + 2" + seen);
      findings.check(bench.drain.active_fall == taken + 2 * k + 7,
                     what + ": active levels not falling on A_s + 2K + 7" + seen);
      const uint64_t release = taken + 3 * k + 16;
      findings.check(edges.force_fall == release && edges.wblock_fall == release && edges.wrappers_release == release &&
                         edges.request_fall == release,
                     what + ": RELEASE not dropping its controls on A_s + 3K + 16" + seen);
      findings.check(edges.ack_low != 0 && edges.busy_fall == edges.ack_low + 1,
                     what + ": BUSY not falling on the edge after L" + seen);
      const uint64_t alarm = bench.log.first(edges.busy_rise, [](const EdgeLog::Edge& edge) {
        return (edge.ports.alarm & ~WKL_ERROR_PARITY_MASK) != 0;
      });
      findings.check(edges.irq_change == edges.busy_fall + 1 && alarm == edges.busy_fall + 1,
                     what + ": interrupt or alarm not rising on D + 1" + seen);
      ends["BUSY falls on A_s + " + std::to_string(int64_t(edges.busy_fall - taken))]++;

      const uint32_t extra = is_parity(source.source) ? WKL_ERROR_PARITY_MASK : 0u;
      findings.run(what, [&]() {
        const AbortedPrediction prediction = predict_aborted(session, clock, taken + 1 - bench.drain.start);
        check_aborted_prediction(test, bench.access, prediction, before, extra, what);
        const uint32_t fence = mbist::aborted_fence(prediction.fail_map);
        findings.check(fence == 0 || edges.fence_change == edges.busy_fall + 1,
                       what + ": lbist_soc_fence not rising on D + 1" + seen);
        for (int partition : {cluster, int(mbist::kShared)})
          check_committed(test, bench.access, bench.model, partition, what);
        // RELEASE on A_s + 3K + 16, and at most 18 more for the acknowledge and the
        // synchronizer, which is A + 58 at K = 8
        const uint64_t safe = bench.harness.accel().safe_since();
        const uint64_t edge = taken - source.lag;
        test.check(bench.harness.accel().functional_safe() && safe <= edge + kMbistSafeBound &&
                       safe <= taken + 3 * k + 34,
                   what + ": functional-safe " + std::to_string(int64_t(safe - edge)) + " edges after the abort");
      });
      forget_spare_words(bench.model);
      check_accelerator(test, bench.harness);
    }
  }
  // The session's first fail as the last operation in flight: taken on the edge before
  // its READ leaves, the fail-map bit is set on A_s + 2K + 7 and the FIFO entry written
  // on A_s + 2K + 9, each seen by a read served on the edge after
  const mbist::FifoEntry& first_fail = full.fifo.front();
  const uint64_t leaves = march + clock.leaves(first_fail);
  const uint32_t map_addr = kRegMbistFailMap + 4 * uint32_t(first_fail.partition);
  const uint32_t map_bit = 1u << first_fail.position;
  struct FailRead {
    uint32_t addr;
    uint64_t after;  // edges from A_s to the serve edge
    uint32_t mask, old_value, new_value;
  };
  const std::vector<std::vector<FailRead>> groups = {
      {{map_addr, 2 * k + 7, map_bit, 0, map_bit}, {kRegMemFailStatus, 2 * k + 10, 0x7F, 0, 1}},
      {{map_addr, 2 * k + 8, map_bit, 0, map_bit}},
      {{kRegMemFailStatus, 2 * k + 9, 0x7F, 0, 1}}};
  for (const SourceCase& source : {kSources[0], kSources[1]}) {
    for (const auto& group : groups) {
      const std::string what = std::string(source.name) + " taken on the edge before the first failing READ leaves";
      bench.collar_power_on_reset();
      bench.clear_status();
      bench.clear_logs();
      ApbHandle started = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
      bench.harness.wait(started);
      const uint64_t taken = started->serve_edge + leaves - 1;
      raise_abort(test, bench.harness, source.source, taken - source.lag, what);
      std::vector<ApbHandle> reads;
      for (const FailRead& read : group) reads.push_back(bench.harness.queue_read(read.addr, taken + read.after - 1));
      wait_idle(test, bench.harness, 20000);
      for (const ApbHandle& read : reads) bench.harness.wait(read);
      bench.harness.step(4);
      lower_abort(test, bench.harness, source.source);
      test.check_eq(bench.drain.start - started->serve_edge, march, what + ": M moved against the reference");
      findings.check(bench.drain.last_operation == taken + 1 && bench.drain.end_command == taken + 2,
                     what + ": the READ was not the last operation, or DISCARD moved");
      for (size_t index = 0; index < group.size(); ++index) {
        const FailRead& read = group[index];
        const uint32_t want = read.after >= 2 * k + (read.addr == map_addr ? 8 : 10) ? read.new_value : read.old_value;
        const uint32_t seen = reads[index]->rdata & read.mask;
        findings.check(reads[index]->serve_edge == taken + read.after && seen == want,
                       what + ": " + (read.addr == map_addr ? "MBIST_FAIL_MAP" : "MEM_FAIL_STATUS") +
                           " read served on A_s + " + std::to_string(int64_t(reads[index]->serve_edge - taken)) +
                           ": expected " + hex(want) + ", seen " + hex(seen));
      }
      check_accelerator(test, bench.harness);
    }
  }

  std::string spread;
  for (const auto& [text, count] : ends) spread += "; " + text + " (" + std::to_string(count) + ")";
  test.note("MBIST_STAGES " + std::to_string(k) + spread);
  findings.finish();
}

}  // namespace wkl::tests
