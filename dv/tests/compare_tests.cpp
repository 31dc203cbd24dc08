// Cross-cluster compare: faults, the fail FIFO, ties, the interval vote and isolation

#include <algorithm>

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Looks for a stuck-at fault in the given clusters that the model says fails the session
// with at least min_cycles failing cycles and at most max_cycles
bool find_fault(const Config& config, env::ChainSetup& setup, const std::vector<int>& clusters, uint64_t seed,
                uint64_t min_cycles, uint64_t max_cycles, Session& expected) {
  std::mt19937_64 random(seed);
  env::ChainSetup base = setup;
  for (int attempt = 0; attempt < 200; ++attempt) {
    env::ChainSetup candidate = base;
    int chain = int(random() % env::kClusterChains);
    int cell = int(random() % candidate.cluster_length[chain]);
    int value = int(random() % 2);
    for (int cluster : clusters) candidate.faults.push_back({true, cluster, chain, cell, value});
    Session session = predict(config, candidate);
    uint64_t cycles = session.failing_cycles + session.no_majority_cycles;
    if (session.result == model::kResultFail && cycles >= min_cycles && cycles <= max_cycles) {
      setup = candidate;
      expected = session;
      return true;
    }
  }
  return false;
}

// The fault in the given clusters with the most failing cycles among a fixed number tried
Session busiest_fault(const Config& config, env::ChainSetup& setup, const std::vector<int>& clusters,
                      uint64_t seed) {
  std::mt19937_64 random(seed);
  env::ChainSetup base = setup;
  Session best;
  for (int attempt = 0; attempt < 60; ++attempt) {
    env::ChainSetup candidate = base;
    int chain = int(random() % env::kClusterChains);
    int cell = int(random() % candidate.cluster_length[chain]);
    int value = int(random() % 2);
    for (int cluster : clusters) candidate.faults.push_back({true, cluster, chain, cell, value});
    Session session = predict(config, candidate);
    if (session.push_count > best.push_count) {
      best = session;
      setup = candidate;
    }
  }
  return best;
}

}  // namespace

// One faulty cluster: fail entries, first fail, vote, golden check and fence
WKL_TEST(compare_one_fault) {
  env::ChainSetup setup = env::random_setup(test.seed(), 32, 0);
  Config config = small_config(test.seed(), 140, 32);
  predict_passing(test, config, setup);
  Session expected;
  int cluster = int(test.seed() % 16);
  test.check(find_fault(config, setup, {cluster}, test.seed(), 1, 1000000, expected),
             "no detected fault found for cluster " + std::to_string(cluster));
  test.check_eq(uint32_t(expected.failed_clusters), 1u << cluster, "model fence");
  test.check(expected.first_fail[cluster].valid, "model first fail");
  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), 1u, "COUNT_FAIL");
  test.check_eq(harness.ports().alarm & WKL_ERROR_SIGNATURE_MASK, WKL_ERROR_SIGNATURE_MASK,
                "lbist_soc_alarm signature bit");
  check_accelerator(test, harness);
}

// Faults in random clusters over several sessions, with FENCE cleared by software between them
WKL_TEST(compare_fault_random) {
  std::mt19937_64 random(test.seed() * 77 + 1);
  env::ChainSetup base = env::random_setup(test.seed(), 20, 0);
  Harness harness(test, base);
  harness.reset();
  for (int index = 0; index < 4; ++index) {
    Config config = small_config(random(), 1 + random() % 130, 20);
    config.single_pulse = index % 2;
    config.compare_enable = index == 3 ? 0xF0F7 : 0xFFFF;
    predict_passing(test, config, base);
    env::ChainSetup setup = base;
    Session expected;
    std::vector<int> clusters = {int(random() % 16)};
    if (!((config.compare_enable >> clusters[0]) & 1)) clusters[0] = 0;
    if (!find_fault(config, setup, clusters, random(), 1, 1000000, expected)) continue;
    harness.set_setup(setup);
    run_session(test, harness, config);
    check_session(test, harness, expected);
    write_ok(test, harness, WKL_REG_FENCE, WKL_FENCE_MASK);
    write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
    test.check_eq(harness.ports().fence, 0u, "lbist_soc_fence after FENCE was cleared");
  }
  check_accelerator(test, harness);
}

// A fault that fails many cycles: the FIFO fills, the rest is dropped and counted
WKL_TEST(compare_fifo_overflow) {
  env::ChainSetup setup = env::random_setup(test.seed(), 32, 0);
  Config config = small_config(test.seed(), 100, 32);
  predict_passing(test, config, setup);
  Session expected = busiest_fault(config, setup, {2}, test.seed() + 5);
  test.check(expected.dropped_without_pops() > 0, "model drops nothing");
  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// More than four clusters failing in one shift cycle: slots beyond four are dropped
WKL_TEST(compare_slots_per_cycle) {
  env::ChainSetup setup = env::random_setup(test.seed(), 16, 0);
  Config config = small_config(test.seed(), 30, 16);
  predict_passing(test, config, setup);
  Session expected;
  test.check(find_fault(config, setup, {1, 4, 6, 9, 13, 14}, test.seed() + 2, 1, 60, expected),
             "no fault found for six clusters");
  test.check(expected.slot_drops > 0, "model drops no entry beyond four per cycle");
  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// Pops while the comparator pushes on a full FIFO: every entry is either read or counted
// as dropped, and the order is kept
WKL_TEST(compare_fifo_pop_during_session) {
  env::ChainSetup setup = env::random_setup(test.seed(), 16, 0);
  Config config = small_config(test.seed(), 120, 16);
  predict_passing(test, config, setup);
  Session expected = busiest_fault(config, setup, {9, 11, 13}, test.seed() + 9);
  test.check(expected.push_count > 3 * model::kFifoDepth, "model pushes too few entries");
  Harness harness(test, setup);
  harness.reset();
  harness.set_apb_max_gap(0);
  program(test, harness, config);
  start_session(test, harness);

  // Let the FIFO fill, then pop more slowly than the comparator pushes, so that pops meet
  // pushes on a full FIFO
  std::vector<model::FailEntry> popped;
  std::mt19937_64 random(test.seed() + 41);
  bool full = false;
  while (harness.ports().busy && !full) {
    uint32_t fail_status = read_ok(test, harness, WKL_REG_FAIL_STATUS);
    full = WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_COUNT_MASK, WKL_FAIL_STATUS_COUNT_SHIFT) == model::kFifoDepth;
    harness.step(7);
  }
  test.check(full, "the fail FIFO never filled");
  while (harness.ports().busy) {
    std::vector<model::FailEntry> entries = drain_fifo(test, harness, 1);
    popped.insert(popped.end(), entries.begin(), entries.end());
    harness.step(random() % 24);
  }
  wait_idle(test, harness, 1000);
  uint32_t fail_status = read_ok(test, harness, WKL_REG_FAIL_STATUS);
  uint32_t dropped = WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_DROPPED_MASK, WKL_FAIL_STATUS_DROPPED_SHIFT);
  std::vector<model::FailEntry> rest = drain_fifo(test, harness);
  popped.insert(popped.end(), rest.begin(), rest.end());

  test.note(std::to_string(popped.size()) + " entries read, " + std::to_string(dropped) + " dropped of " +
            std::to_string(expected.push_count) + " pushed");
  test.check_eq(uint64_t(popped.size()) + dropped, expected.push_count + expected.slot_drops,
                "entries read plus entries dropped");
  size_t next = 0;
  for (const model::FailEntry& entry : popped) {
    while (next < expected.pushes.size() && !(expected.pushes[next] == entry)) next++;
    test.check(next < expected.pushes.size(), "entry read out of order or not predicted: " + describe(entry));
    next++;
  }
  test.check(popped.size() > size_t(model::kFifoDepth), "pops did not keep up with the pushes at all");
  test.check(dropped > 0, "no entry met a full FIFO");
  check_accelerator(test, harness);
}

// Fewer than three clusters enabled: every cycle is a no-majority entry, and only the
// golden check attributes
WKL_TEST(compare_two_clusters) {
  env::ChainSetup setup = env::random_setup(test.seed(), 12, 0);
  Config config = small_config(test.seed(), 20, 12);
  config.compare_enable = 0x0204;
  predict_passing(test, config, setup);
  Session expected;
  test.check(find_fault(config, setup, {9}, test.seed(), 1, 1000000, expected), "no fault found for cluster 9");
  test.check_eq(uint32_t(expected.failed_clusters), 1u << 9, "model fence with two clusters");
  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);
  check_session(test, harness, expected);

  // The golden check off with two clusters is refused
  config.golden_enable = false;
  program(test, harness, config);
  test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "start with two clusters and no golden check");
  test.check((read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK) == 0,
             "STATUS.START_ALLOWED with two clusters and no golden check");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN after a refused start");
  check_accelerator(test, harness);
}

// Four clusters with the same fault in two: ties, no attribution by compare or vote
WKL_TEST(compare_ties) {
  env::ChainSetup setup = env::random_setup(test.seed(), 16, 0);
  Config config = small_config(test.seed(), 70, 16);
  config.compare_enable = 0x1111;
  predict_passing(test, config, setup);
  Session expected;
  test.check(find_fault(config, setup, {4, 8}, test.seed(), 1, 1000000, expected), "no fault found");
  test.check(expected.no_majority_cycles > 0, "model sees no tie");
  test.check_eq(expected.compare_failed, uint16_t(0), "model attributes a tie");
  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// The same fault in clusters 0 to 7 splits the clusters 8/8. Nothing is attributed by the
// compare or the vote, and the golden check fences clusters 0 to 7.
WKL_TEST(compare_split_8_8) {
  env::ChainSetup setup = env::random_setup(test.seed(), 20, 0);
  Config config = small_config(test.seed(), 130, 20);
  predict_passing(test, config, setup);
  Session expected;
  test.check(find_fault(config, setup, {0, 1, 2, 3, 4, 5, 6, 7}, test.seed(), 1, 1000000, expected),
             "no fault found");
  test.check_eq(uint32_t(expected.failed_clusters), 0x00FFu, "model fence of the split");
  test.check(expected.vote_failed == 0 && expected.compare_failed == 0, "model attributes within the split");
  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);
  check_session(test, harness, expected);

  // The same split made by leaving clusters 0 to 7 out of CAPTURE_ENABLE
  setup.faults.clear();
  harness.set_setup(setup);
  write_ok(test, harness, WKL_REG_FENCE, WKL_FENCE_MASK);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  Config split = small_config(test.seed() + 1, 70, 20);
  predict_passing(test, split, setup);
  split.capture_enable = 0x1FF00;
  expected = predict(split, setup);
  test.check_eq(uint32_t(expected.failed_clusters), 0x00FFu, "model fence with capture off in 0 to 7");
  run_session(test, harness, split);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// The shared partition drives every cluster differently, but with isolation on during the
// session the clusters agree
WKL_TEST(compare_isolation) {
  env::ChainSetup setup = env::random_setup(test.seed(), 24, 0);
  // The harness setup really does split clusters without isolation
  std::array<env::PartitionState, env::kPartitions> states;
  std::mt19937_64 random(test.seed());
  for (int partition = 0; partition < env::kPartitions; ++partition) {
    for (int chain = 0; chain < env::kSharedChains; ++chain) {
      for (int cell = 0; cell < env::kMaxLength; ++cell) {
        if (partition < env::kClusters && partition > 0) {
          states[partition].value[chain][cell] = states[0].value[chain][cell];
        } else {
          states[partition].value[chain][cell] = random() & 1;
        }
      }
      states[partition].known[chain].set();
    }
  }
  env::PartitionState zero = states[0];
  env::PartitionState three = states[3];
  env::capture(setup, 0, false, zero, nullptr, states.data());
  env::capture(setup, 3, false, three, nullptr, states.data());
  test.check(zero.value != three.value, "capture with isolation off does not split the clusters");

  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 100, 24);
  Session expected = predict_passing(test, config, setup);
  test.check(expected.pushes.empty(), "model has fail entries in a fault-free session");
  // Isolation must be high at every capture pulse
  uint64_t pulses_without_isolation = 0;
  uint64_t capture_pulses = 0;
  int callback = harness.add_callback([&](Harness& h) {
    const PortSnapshot& ports = h.ports();
    uint32_t capture = ports.part_pulse & ~ports.part_se_before & ports.part_rst_n_before;
    if (h.ports().busy && (ports.part_wblock_before & 1) && capture) {
      capture_pulses++;
      if (capture & ~ports.part_iso_before) pulses_without_isolation++;
    }
  });
  run_session(test, harness, config);
  harness.remove_callback(callback);
  test.check(capture_pulses > 0, "no capture pulse seen");
  test.check_eq(pulses_without_isolation, uint64_t(0), "capture pulses with isolation off");
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}
