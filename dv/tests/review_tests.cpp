// Cases from the design review that no other test reaches

#include <algorithm>
#include <array>
#include <optional>

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kAllPartitions = (1u << env::kPartitions) - 1;
constexpr uint64_t kSafeBound = 192;

// Cluster cell that a shared isolation cell samples while shared isolation is off
struct SharedSource {
  int cluster = 0;
  int chain = 0;
  int cell = 0;
};

// Finds the cell by flipping every cell of each cluster in turn and capturing the shared
// partition with isolation off. The clusters start out identical, so only the flipped cell
// can make the two captures differ.
std::optional<SharedSource> find_shared_source(const env::ChainSetup& setup, uint64_t seed) {
  std::array<env::PartitionState, env::kPartitions> states;
  std::mt19937_64 random(seed);
  for (int partition = 0; partition < env::kPartitions; ++partition) {
    for (int chain = 0; chain < env::chain_count(partition); ++chain) {
      int length = env::chain_length(setup, partition, chain);
      for (int cell = 0; cell < length; ++cell) {
        bool bit = partition > 0 && partition < env::kClusters ? states[0].value[chain][cell] : bool(random() & 1);
        states[partition].value[chain][cell] = bit;
      }
      states[partition].known[chain].set();
    }
  }
  env::PartitionState reference = states[env::kSharedPartition];
  env::capture(setup, env::kSharedPartition, false, reference, nullptr, states.data());

  for (int cluster = 0; cluster < env::kClusters; ++cluster) {
    for (int chain = 0; chain < env::kClusterChains; ++chain) {
      for (int cell = 0; cell < setup.cluster_length[chain]; ++cell) {
        auto flipped = states;
        flipped[cluster].value[chain].flip(cell);
        env::PartitionState shared = flipped[env::kSharedPartition];
        env::capture(setup, env::kSharedPartition, false, shared, nullptr, flipped.data());
        if (shared.value != reference.value) return SharedSource{cluster, chain, cell};
      }
    }
  }
  return std::nullopt;
}

// Counts shared-partition capture pulses in a session and those with shared isolation off
struct SharedIsolationMonitor {
  uint64_t captures = 0;
  uint64_t without_isolation = 0;

  void observe(const PortSnapshot& ports) {
    constexpr uint32_t shared = 1u << env::kSharedPartition;
    bool capture = (ports.part_pulse & shared) && !(ports.part_se_before & shared) &&
                   (ports.part_rst_n_before & shared) && (ports.part_wblock_before & shared);
    if (!ports.busy || !capture) return;
    captures++;
    if (!(ports.part_iso_before & shared)) without_isolation++;
  }
};

struct AbortOutcome {
  uint32_t result = 0;
  uint32_t errors = 0;
  bool safe = false;
  uint64_t safe_after = 0;
};

AbortOutcome wait_aborted(TestContext& test, Harness& harness, uint64_t abort_edge) {
  wait_idle(test, harness, 100000);
  harness.step(2);
  AbortOutcome outcome;
  outcome.safe = harness.accel().functional_safe();
  uint64_t since = harness.accel().safe_since();
  outcome.safe_after = since > abort_edge ? since - abort_edge : 0;
  outcome.result = status_result(read_ok(test, harness, WKL_REG_STATUS));
  outcome.errors = read_ok(test, harness, WKL_REG_ERROR);
  return outcome;
}

void check_abort_outcome(TestContext& test, const AbortOutcome& outcome, const std::string& what) {
  test.check_eq(outcome.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
  test.check_eq(outcome.errors, WKL_ERROR_ABORT_MASK, what + ": ERROR");
  test.check(outcome.safe, what + ": not in the functional-safe state after the session");
  test.check(outcome.safe_after <= kSafeBound, what + ": functional-safe state reached " +
                                                   std::to_string(outcome.safe_after) +
                                                   " cycles after the abort, over 192");
}

}  // namespace

// A mapped-out cluster with a stuck cell that feeds the shared partition. Shared isolation
// is on during the session, so the shared signature stays at its fault-free value and the
// session passes with the cluster out of COMPARE_ENABLE.
WKL_TEST(review_shared_isolation) {
  env::ChainSetup setup = env::random_setup(test.seed() + 11, 12, 0);
  std::optional<SharedSource> source = find_shared_source(setup, test.seed());
  test.check(source.has_value(), "no cluster cell reaches the shared partition with isolation off");
  const int cluster = source->cluster;
  test.note("cluster " + std::to_string(cluster) + " chain " + std::to_string(source->chain) + " cell " +
            std::to_string(source->cell) + " feeds a shared isolation cell");

  Config config = small_config(test.seed() + 3, 70, 12);
  config.compare_enable = 0xFFFFu & ~(1u << cluster);
  Session clean = predict_passing(test, config, setup);

  // Stuck value that the model sees in the cluster's own signature
  env::ChainSetup faulty = setup;
  Session expected;
  bool visible = false;
  for (int value = 0; value < 2 && !visible; ++value) {
    faulty.faults = {{true, cluster, source->chain, source->cell, value}};
    expected = predict(config, faulty);
    model::Model::judge(expected, config);
    visible = expected.signature_known[cluster] && expected.signature[cluster] != clean.signature[cluster];
  }
  test.check(visible, "model shows the stuck cell in neither value");
  test.check_eq(expected.signature[model::kShared], clean.signature[model::kShared],
                "model shared signature with the cluster fault");
  test.check_eq(expected.result, int(model::kResultPass), "model result with the cluster mapped out");

  Harness harness(test, faulty);
  harness.reset();
  SharedIsolationMonitor monitor;
  int callback = harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });
  run_session(test, harness, config);
  harness.remove_callback(callback);
  test.check(monitor.captures > 0, "no shared capture pulse seen");
  test.check_eq(monitor.without_isolation, uint64_t(0), "shared capture pulses with isolation off");
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(model::kShared)), config.golden_shared,
                "SIGNATURE16 against GOLDEN_SHARED");
  test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(cluster)), expected.signature[cluster],
                "SIGNATURE of the mapped-out cluster");

  // With the cluster compared again it is fenced, and the shared signature still matches
  config.compare_enable = 0xFFFF;
  predict_passing(test, config, setup);
  expected = predict(config, faulty);
  model::Model::judge(expected, config);
  test.check_eq(uint32_t(expected.failed_clusters), 1u << cluster, "model fence with the cluster compared");
  test.check(!expected.shared_mismatch, "model shared mismatch with the cluster compared");
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// An abort while the accelerator takes 15,000 cycles to acknowledge, and aborts just after
// the acknowledge rises
WKL_TEST(review_abort_slow_quiesce) {
  constexpr int kAckDelay = 15000;
  env::ChainSetup setup = env::uniform_setup(5);
  HarnessOptions options;
  options.apb_max_gap = 0;
  options.accel.ack_delay_min = kAckDelay;
  options.accel.ack_delay_max = kAckDelay;
  Harness harness(test, setup, options);
  harness.reset();

  Config config = small_config(test.seed(), 3, 5);
  config.quiesce_timeout = 20000;
  // The watchdog counts in QUIESCE as well, so it is set well above the acknowledge delay
  config.watchdog_limit = 0x40000;
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);

  bool ack_seen = false;
  int callback = harness.add_callback([&](Harness& h) { ack_seen = ack_seen || h.ports().quiesce_ack; });

  // Abort in QUIESCE, long before the acknowledge
  uint64_t begin = start_session(test, harness);
  ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, begin + 100);
  bool waiting = false;
  const int at_serve = harness.add_callback([&](Harness& h) {
    if (h.cycle() == begin + 101) waiting = h.ports().quiesce_req && !h.ports().quiesce_ack;
  });
  harness.wait(abort);
  harness.remove_callback(at_serve);
  test.check(!abort->error, "CTRL.ABORT failed with pslverr");
  test.check_eq(abort->serve_edge, begin + 101, "edge that served the abort");
  test.check(waiting, "abort did not land while the request waited for the acknowledge");
  AbortOutcome outcome = wait_aborted(test, harness, abort->serve_edge);
  test.note("abort in QUIESCE: functional-safe " + std::to_string(outcome.safe_after) + " cycles after the abort");
  check_abort_outcome(test, outcome, "abort in QUIESCE");
  test.check(!ack_seen, "acknowledge rose after the request was withdrawn");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT");
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  harness.remove_callback(callback);

  // Phase in every cycle after the acknowledge rises, read in three sessions without an
  // abort, since reads in a row are served three cycles apart. The sessions are cycle for
  // cycle the same, because the acknowledge delay is fixed and the APB has no idle gaps.
  constexpr uint64_t kOffsets = 8;
  std::array<uint32_t, kOffsets + 2> phase_at{};
  for (uint64_t parity = 0; parity < 3; ++parity) {
    harness.step(3);
    start_session(test, harness);
    test.check(harness.step_until([](const Harness& h) { return h.ports().quiesce_ack; }, kAckDelay + 100),
               "acknowledge never rose");
    uint64_t ack_edge = harness.cycle();
    std::vector<std::pair<uint64_t, ApbHandle>> reads;
    for (uint64_t offset = 1 + parity; offset <= kOffsets; offset += 3) {
      reads.emplace_back(offset, harness.queue_read(WKL_REG_STATUS, ack_edge + offset));
    }
    for (auto& [offset, read] : reads) {
      harness.wait(read);
      test.check(!read->error, "STATUS read failed with pslverr");
      phase_at[offset] = status_phase(read->rdata);
    }
    wait_idle(test, harness, session_cycle_bound(config));
  }

  // Aborts a few cycles after the acknowledge rises. In HOLD the steps are undone without
  // RESTORE, so no partition reset may be asserted.
  uint32_t aborts = 1;
  int in_hold = 0;
  uint64_t slowest = 0;
  for (uint64_t offset = 1; offset <= kOffsets; ++offset) {
    harness.step(3);
    start_session(test, harness);
    test.check(harness.step_until([](const Harness& h) { return h.ports().quiesce_ack; }, kAckDelay + 100),
               "acknowledge never rose");
    uint64_t ack_edge = harness.cycle();
    abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, ack_edge + offset);
    harness.wait(abort);
    test.check(!abort->error, "CTRL.ABORT failed with pslverr");
    const uint32_t phase = phase_at[offset];
    std::string what = "abort " + std::to_string(offset) + " cycles after the acknowledge, in phase " +
                       std::to_string(phase);
    uint32_t resets = 0;
    int probe = harness.add_callback([&](Harness& h) { resets |= ~h.ports().part_rst_n & kAllPartitions; });
    outcome = wait_aborted(test, harness, abort->serve_edge);
    harness.remove_callback(probe);
    check_abort_outcome(test, outcome, what);
    if (phase == WKL_PHASE_HOLD) {
      in_hold++;
      test.check_eq(resets, 0u, what + ": partition resets asserted");
    }
    slowest = std::max(slowest, outcome.safe_after);
    aborts++;
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), aborts, what + ": COUNT_ABORT");
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  }
  std::string phases;
  for (uint64_t offset = 1; offset <= kOffsets; ++offset) phases += " " + std::to_string(phase_at[offset]);
  test.note("phases after the acknowledge:" + phases);
  test.note(std::to_string(in_hold) + " of " + std::to_string(kOffsets) +
            " aborts after the acknowledge landed in HOLD, slowest functional-safe " + std::to_string(slowest) +
            " cycles");
  test.check(in_hold > 0, "no abort landed in HOLD");

  // A whole session with the slow acknowledge still passes
  harness.step(3);
  start_session(test, harness);
  wait_idle(test, harness, session_cycle_bound(config));
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}
