// Memory BIST sessions timed at the block's collar ports, for whatever MBIST_STAGES the
// harness was built with. make test builds harnesses at the smallest and the largest
// stage count for these tests alone.

#include <map>
#include <random>

#include "mbist_random_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Commands of cluster 0 and the shared partition, and every fail bit, edge by edge as they
// are seen at the block
struct PortLog {
  std::map<uint64_t, std::array<uint32_t, 2>> commands;
  std::map<uint64_t, std::array<uint32_t, mbist::kPartitions>> fails;
  // Quiesce request and acknowledge rising
  uint64_t request_rise = 0;
  uint64_t ack_rise = 0;
  // lbist_chain_scan_in while no session runs, and a change of it during one
  uint32_t idle_scan_in = 0;
  bool scan_in_changed = false;

  void clear() { *this = PortLog{}; }

  void observe(Harness& harness) {
    const PortSnapshot& ports = harness.ports();
    if (!ports.rst_core_n) return;
    if (!ports.busy)
      idle_scan_in = CommandMonitor::scan_in(harness);
    else if (CommandMonitor::scan_in(harness) != idle_scan_in)
      scan_in_changed = true;
    if (ports.quiesce_req && request_rise == 0) request_rise = ports.cycle;
    if (ports.quiesce_ack && ack_rise == 0) ack_rise = ports.cycle;
    const std::array<uint32_t, 2> words = {CommandMonitor::command_word(harness, 0),
                                           CommandMonitor::command_word(harness, mbist::kShared)};
    if ((words[0] | words[1]) >> 19) commands[ports.cycle] = words;
    std::array<uint32_t, mbist::kPartitions> vector{};
    bool any = false;
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      vector[partition] = harness.dut().tb_mem_fail[partition];
      any = any || vector[partition] != 0;
    }
    if (any) fails[ports.cycle] = vector;
  }

  uint32_t command(uint64_t cycle, int partition) const {
    auto found = commands.find(cycle);
    return found == commands.end() ? 0 : found->second[partition == mbist::kShared ? 1 : 0];
  }

  uint32_t fail(uint64_t cycle, int partition) const {
    auto found = fails.find(cycle);
    return found == fails.end() ? 0 : found->second[partition];
  }
};

struct Bench : AbortBench {
  CommandMonitor monitor;
  PortLog log;

  explicit Bench(TestContext& test) : AbortBench(test) {
    test.note("MBIST_STAGES " + std::to_string(stages));
    monitor.attach(harness);
    harness.add_callback([this](Harness& h) { log.observe(h); });
  }
};

// Query answer of one collar, as the specification's status queries give it
bool answer(const mbist::Answers& answers, uint32_t code) {
  if (code == 0) return answers.unrepairable;
  if (code <= 4) return answers.kept[code - 1];
  return answers.released[code - 5];
}

// Every fail bit at the block answers the READ or QUERY that left 2K + 4 edges before it.
// The READ fails give the fail map and, lowest partition and position first on each edge,
// the FIFO entries and drops of the model. The QUERY answers give the model's answers.
void check_round_trip(TestContext& test, const PortLog& log, const mbist::Config& config,
                      const mbist::Session& expected, int stages) {
  const uint64_t delay = 2 * uint64_t(stages) + 4;
  std::array<uint32_t, mbist::kPartitions> fail_map{};
  std::vector<mbist::FifoEntry> pushed;
  uint32_t dropped = 0;
  for (const auto& [cycle, vector] : log.fails) {
    bool first = true;
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      if (vector[partition] == 0) continue;
      const uint32_t word = log.command(cycle - delay, partition);
      const uint32_t op = (word >> 16) & 7;
      const std::string where = "fail bits " + hex(vector[partition]) + " of partition " + std::to_string(partition) +
                                " on edge " + std::to_string(cycle);
      test.check((word >> 19) && (op == 0 || op == 5),
                 where + " follow no READ or QUERY by 2K + 4 edges (command " + hex(word) + ")");
      if (op == 5) continue;
      fail_map[partition] |= vector[partition];
      for (int position = 0; position < mbist::kPositions; ++position) {
        if (!((vector[partition] >> position) & 1)) continue;
        if (!first || pushed.size() == size_t(mbist::kFifoDepth)) {
          ++dropped;
          continue;
        }
        first = false;
        mbist::FifoEntry entry;
        entry.partition = partition;
        entry.position = position;
        entry.address = int((word >> 4) & 0xFFF);
        entry.background = int((word >> 2) & 3);
        entry.pass2 = word & 1;
        pushed.push_back(entry);
      }
    }
  }
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    test.check_eq(fail_map[partition], expected.fail_map[partition],
                  "READ fail bits at the port of partition " + std::to_string(partition));
  test.check_eq(pushed.size(), expected.fifo.size(), "READ fails at the port that the FIFO takes");
  test.check_eq(dropped, expected.dropped, "READ fails at the port that the FIFO drops");
  for (size_t index = 0; index < pushed.size(); ++index) {
    mbist::FifoEntry want = expected.fifo[index];
    want.element = 0;
    want.operation = 0;
    if (!(pushed[index] == want))
      test.fail("READ fail " + std::to_string(index) + " at the port: expected " + describe(want) + ", seen " +
                describe(pushed[index]));
  }

  int queries = 0;
  for (const auto& [cycle, words] : log.commands) {
    for (int partition = 0; partition < mbist::kPartitions; ++partition) {
      const uint32_t word = words[partition == mbist::kShared ? 1 : 0];
      if (((word >> 16) & 7) != 5 || !(word >> 19)) continue;
      const uint32_t code = (word >> 4) & 0xF;
      const uint32_t mask = partition == mbist::kShared ? config.positions_shared : config.positions_cluster;
      uint32_t want = 0;
      for (int position = 0; position < mbist::kPositions; ++position)
        if (((mask >> position) & 1) && answer(expected.answers[partition][position], code)) want |= 1u << position;
      test.check_eq(log.fail(cycle + delay, partition), want,
                    "answer to query " + std::to_string(code) + " of partition " + std::to_string(partition) +
                        " 2K + 4 edges after it left");
      queries += partition == 0;
    }
  }
  test.check_eq(queries, mbist::kQueries, "queries to cluster 0");
}

}  // namespace

// A clean pass, then a session with stuck cells in two cluster collars and a shared bank.
// The command schedule follows the specification's edges for this stage count, every fail
// bit and query answer enters the block 2K + 4 edges after its command left, and the
// repairs are committed and serve their addresses.
WKL_TEST(mbist_stages_round_trip) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 67 + 19);
  const mbist::Config config = small_mbist_config();

  auto session = [&](const std::string& what) {
    bench.clear_status();
    bench.log.clear();
    const Counters before = read_counters(bench.access);
    const mbist::Session expected = run_mbist(test, bench.harness, bench.model, config, &bench.monitor);
    check_schedule(test, bench.monitor, config, expected, bench.stages);
    check_mbist(test, bench.access, expected, before);
    check_round_trip(test, bench.log, config, expected, bench.stages);
    check_macros(test, bench.model);
    check_accelerator(test, bench.harness);
    test.note(what + ": " + std::to_string(bench.log.fails.size()) + " edges with fail bits");
    return expected;
  };

  mbist::Session expected = session("clean pass");
  test.check_eq(expected.result, int(mbist::kResultPass), "model result of the clean pass");

  const int cluster = int(random() % mbist::kClusters);
  struct Cell {
    int partition, position, address;
  };
  std::vector<Cell> cells = {{cluster, 0, 0}, {cluster, 2, 0}, {mbist::kShared, 3, 0}};
  for (Cell& cell : cells) {
    const mbist::CollarParams& params = bench.model.layout().at(cell.partition, cell.position);
    cell.address = int(random() % uint64_t(params.depth));
    add_macro_fault(cell.partition, cell.position,
                    stuck_at(cell.address, int(random() % uint64_t(params.width)), int(random() & 1)));
  }
  expected = session("repair");
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the repair");
  test.check(expected.pass2, "model ran no second pass");
  check_chains(test, bench.access, bench.model);

  for (const Cell& cell : cells) {
    const mbist::CollarParams& params = bench.model.layout().at(cell.partition, cell.position);
    const uint64_t mask = params.width >= 64 ? ~0ull : (1ull << params.width) - 1;
    const uint64_t data = random() & mask;
    for (uint64_t word : {data, ~data & mask}) {
      func_write(bench.harness, cell.partition, cell.position, cell.address, word);
      bench.model.functional_write(cell.partition, cell.position, cell.address, word);
      test.check_eq(func_read(bench.harness, cell.partition, cell.position, cell.address), word,
                    "functional read of a repaired address");
    }
  }
}

// CTRL.ABORT once in every phase of a session with two passes: QUIESCE, HOLD, the first
// and last operation of each pass, the PASS2 edge and the edge before it, the wait for the
// last fail bits, the first and last query, the last edge that still discards, COMMIT and
// RELEASE. In MARCH and COLLECT the drain takes the specification's exact edges for this
// stage count, the fails of every operation that left by A + 1 reach the fail map and the
// FIFO, and every abort is functional-safe within the bound. An abort taken on the edge on
// which MARCH would begin keeps MARCH from beginning, as an abort wins over a start, so it
// is checked as an abort in HOLD. No session moves lbist_chain_scan_in from the value that
// an LBIST session left there.
WKL_TEST(mbist_stages_abort_phases) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 71 + 23);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(int(random() % 4), int(random() % 64), 0));
  mbist::Config config;
  config.depth_cluster = 4;
  config.depth_shared = 4;
  const uint64_t k = uint64_t(bench.stages);

  // An LBIST session first, so that the chain inputs hold values of their own
  Config lbist = small_config(test.seed(), 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  run_session(test, bench.harness, lbist);

  // Reference session, timed from the edge its start takes effect
  const mbist::Session expected = bench.predict_repaired(test, config);
  test.check_eq(expected.dropped, 0u, "fails that the reference session drops");
  const StreamClock clock(config, expected.stream, bench.stages);
  bench.drain.clear();
  bench.log.clear();
  ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
  bench.harness.wait(start);
  test.check(!start->error, "CTRL.MBIST_START was refused");
  const uint64_t begin = start->serve_edge;
  const uint64_t lag = start->serve_edge - start->setup_edge;
  wait_idle(test, bench.harness, 20000);
  bench.harness.step(2);
  const uint64_t march = bench.drain.start - begin;
  const uint64_t pass2 = bench.drain.pass2 - begin;
  const uint64_t commit = bench.drain.end_command - begin;
  test.check_eq(commit - march, expected.commit_offset(bench.stages), "edges from M to COMMIT");
  test.check_eq(bench.drain.release - bench.drain.end_command, 3 * k + 14, "edges from COMMIT to RELEASE");
  test.check(bench.log.request_rise != 0 && bench.log.ack_rise > bench.log.request_rise + 1 &&
                 bench.drain.start > bench.log.ack_rise,
             "the reference session has no QUIESCE or HOLD phase to abort in");
  bench.collar_power_on_reset();

  const uint64_t last_pass1 = march + expected.stream;
  const uint64_t last_pass2 = march + expected.last_operation_offset(bench.stages);
  const uint64_t collect = march + expected.collect_offset(bench.stages);
  const std::vector<std::pair<std::string, uint64_t>> aborts = {
      {"QUIESCE", bench.log.ack_rise - begin - 1},
      {"HOLD", march - 1},
      {"HOLD on the edge MARCH would begin", march},
      {"MARCH at the first operation", march + 1},
      {"MARCH at the last operation of pass 1", last_pass1},
      {"MARCH before PASS2", pass2 - 1},
      {"MARCH on the PASS2 edge", pass2},
      {"MARCH at the first operation of pass 2", pass2 + 1},
      {"MARCH at the last operation of pass 2", last_pass2},
      {"MARCH waiting for the last fail bits", last_pass2 + k + 3},
      {"COLLECT at the first query", collect},
      {"COLLECT at the last query", collect + mbist::kQueries - 1},
      {"COLLECT on the last edge that discards", commit - 2},
      {"COLLECT with COMMIT leaving on A + 1", commit - 1},
      {"COMMIT", commit + 2},
      {"RELEASE", commit + 3 * k + 15},
  };

  int before_march = 0, drained = 0, completed = 0;
  for (const auto& [phase, offset] : aborts) {
    const std::string what = "abort in " + phase;
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    mbist::Model predicted = bench.model;
    predicted.load_macros(macro::all());
    const mbist::Session session = predicted.run(config);
    bench.drain.clear();
    bench.log.clear();
    ApbHandle started = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
    bench.harness.wait(started);
    test.check(!started->error, what + ": CTRL.MBIST_START was refused");
    const uint64_t target = started->serve_edge + offset;
    ApbHandle abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - lag);
    bench.harness.wait(abort);
    test.check(!abort->error, what + ": CTRL.ABORT failed with pslverr");
    const uint64_t edge = abort->serve_edge;
    test.check_eq(edge - started->serve_edge, offset, what + ": edges from the start to the abort");
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(2);

    Bench::Outcome outcome = Bench::Outcome::kDrained;
    if (offset + 1 >= commit)
      outcome = Bench::Outcome::kCompleted;
    else if (offset <= march)
      outcome = Bench::Outcome::kBeforeMarch;
    before_march += outcome == Bench::Outcome::kBeforeMarch;
    drained += outcome == Bench::Outcome::kDrained;
    completed += outcome == Bench::Outcome::kCompleted;
    const std::string late =
        bench.check_abort(test, outcome, edge, edge, predicted, session, before, 0, {cluster, mbist::kShared}, what);
    test.check(late.empty(), late);

    // Fails of the operations that left by A + 1 are all in before the active levels fall
    if (outcome == Bench::Outcome::kDrained)
      check_aborted_prediction(test, bench.access, predict_aborted(session, clock, edge + 1 - bench.drain.start),
                               before, 0, what);
    test.check(!bench.log.scan_in_changed, what + ": lbist_chain_scan_in changed during the session");
  }
  test.note(std::to_string(before_march) + " aborts before MARCH, " + std::to_string(drained) + " drained, " +
            std::to_string(completed) + " after COMMIT");
}
