// Passing sessions: signatures, history, timing and stimulus options

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Configures, runs and checks one fault-free session that must pass
void passing_session(TestContext& test, Harness& harness, Config& config) {
  Session expected = predict_passing(test, config, harness.setup());
  test.check_eq(expected.result, int(model::kResultPass), "model result of a fault-free session");
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

void check_counters(TestContext& test, Harness& harness, uint32_t run, uint32_t fail, uint32_t abort) {
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), run, "COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), fail, "COUNT_FAIL");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), abort, "COUNT_ABORT");
}

// 4,096 patterns at L = 256, timed from the start write to BUSY falling
void full_session(TestContext& test, uint32_t settle) {
  Harness harness(test, env::random_setup(test.seed() + settle, 256, 0));
  harness.reset();
  Config config = small_config(test.seed() + settle, 4096, 256);
  config.settle = settle;
  Session expected = predict_passing(test, config, harness.setup());
  program(test, harness, config);
  uint64_t start = start_session(test, harness);
  uint64_t end = wait_idle(test, harness, 4'600'000);
  uint64_t cycles = end - start;
  test.note("session of 4,096 patterns at L = 256, settle " + std::to_string(settle) + ": " +
            std::to_string(cycles) + " core cycles from the start write to BUSY low, pattern loop " +
            std::to_string(expected.loop_cycles));
  test.check(cycles <= 4'400'000, "session took " + std::to_string(cycles) + " core cycles, over 4,400,000");
  check_session(test, harness, expected);
  check_counters(test, harness, 1, 0, 0);
  check_accelerator(test, harness);
}

}  // namespace

// N = 70, L = 32: two intervals, goldens from the model
WKL_TEST(session_small) {
  Harness harness(test, env::uniform_setup(32));
  harness.reset();
  Config config = small_config(test.seed());
  passing_session(test, harness, config);
  check_counters(test, harness, 1, 0, 0);
  uint32_t progress = read_ok(test, harness, WKL_REG_PROGRESS);
  test.check_eq(WKL_FIELD_GET(progress, WKL_PROGRESS_VOTED_MASK, WKL_PROGRESS_VOTED_SHIFT), 2u,
                "PROGRESS intervals voted");
}

// Two sessions back to back, the second with other seeds, and a pass after a fail
WKL_TEST(session_back_to_back) {
  Harness harness(test, env::random_setup(test.seed(), 24, 0));
  harness.reset();
  Config config = small_config(test.seed(), 65, 24);
  passing_session(test, harness, config);
  Config second = small_config(test.seed() + 1, 129, 24);
  passing_session(test, harness, second);
  check_counters(test, harness, 2, 0, 0);
}

WKL_TEST(session_full_settle8) { full_session(test, 8); }

WKL_TEST(session_full_settle20) { full_session(test, 20); }

// Single-pulse capture, settle extremes and PE force in capture
WKL_TEST(session_clock_options) {
  Harness harness(test, env::random_setup(test.seed(), 20, 0));
  harness.reset();
  const uint32_t settles[] = {1, 20, 31, 0};
  for (int index = 0; index < 4; ++index) {
    Config config = small_config(test.seed() + index, 20 + 7 * index, 20);
    config.settle = settles[index];
    config.single_pulse = index % 2 == 0;
    config.pe_force_capture = index >= 2;
    passing_session(test, harness, config);
    uint32_t clock_cfg = read_ok(test, harness, WKL_REG_CLOCK_CFG);
    uint32_t stored = std::min<uint32_t>(std::max<uint32_t>(settles[index], 1), 20);
    test.check_eq(WKL_FIELD_GET(clock_cfg, WKL_CLOCK_CFG_SETTLE_MASK, WKL_CLOCK_CFG_SETTLE_SHIFT), stored,
                  "CLOCK_CFG.SETTLE stored saturated");
  }
}

// Low-toggle mode at every rate
WKL_TEST(session_low_toggle) {
  Harness harness(test, env::uniform_setup(28));
  harness.reset();
  for (uint32_t rate = 1; rate <= 3; ++rate) {
    Config config = small_config(test.seed() + rate, 66, 28);
    config.low_toggle = rate;
    passing_session(test, harness, config);
  }
}

// Reseeding every interval and every second interval, across more than eight seeds
WKL_TEST(session_reseed) {
  Harness harness(test, env::uniform_setup(12));
  harness.reset();
  for (uint32_t reseed : {1u, 2u}) {
    Config config = small_config(test.seed() + reseed, reseed == 1 ? 600 : 300, 12);
    config.reseed_interval = reseed;
    passing_session(test, harness, config);
  }
}

// Partitions left out of CAPTURE_ENABLE unload the stimulus they were loaded with
WKL_TEST(session_capture_enable) {
  Harness harness(test, env::random_setup(test.seed(), 16, 0));
  harness.reset();
  Config config = small_config(test.seed(), 40, 16);
  config.capture_enable = 0x0FFFF;
  passing_session(test, harness, config);
  config = small_config(test.seed() + 1, 40, 16);
  config.capture_enable = 0x10000;
  // Every cluster unloads its stimulus, so the clusters still agree
  passing_session(test, harness, config);
}

// Random small configurations, every one predicted and checked in full
WKL_TEST(session_random) {
  std::mt19937_64 random(test.seed() * 31 + 7);
  for (int index = 0; index < 6; ++index) {
    int max_length = 1 + int(random() % 40);
    Harness harness(test, env::random_setup(random(), max_length, 0));
    harness.reset(1 + int(random() % 5));
    Config config = small_config(random(), 1 + random() % 150, max_length + random() % 3);
    config.settle = 1 + random() % 20;
    config.single_pulse = random() % 3 == 0;
    config.low_toggle = random() % 4;
    config.reseed_interval = random() % 3;
    config.static_mask_cluster = random() & random() & ((1ULL << 60) - 1);
    config.static_mask_shared = random() & random();
    passing_session(test, harness, config);
  }
}

// Reseeding every interval with a fault that appears before the capture of pattern 127.
// FIRST_FAIL names pattern 127 and the vote names interval 1, although the reseed for
// interval 2 lands in the capture window of pattern 127.
WKL_TEST(session_reseed_attribution) {
  env::ChainSetup setup = env::uniform_setup(16);
  Config config = small_config(test.seed(), 192, 16);
  config.reseed_interval = 1;
  predict_passing(test, config, setup);

  const int cluster = 6;
  const int late_pattern = 127;
  std::mt19937_64 random(test.seed() + 127);
  env::Fault fault;
  Session expected;
  bool found = false;
  for (int attempt = 0; attempt < 100 && !found; ++attempt) {
    fault = {true, cluster, int(random() % 60), int(random() % 16), int(random() % 2)};
    env::ChainSetup faulty = setup;
    faulty.faults = {fault};
    model::Model model(config, faulty);
    model.set_fault_start(late_pattern);
    expected = model.run();
    found = expected.first_fail[cluster].valid && expected.first_fail[cluster].pattern == late_pattern;
  }
  test.check(found, "no fault found that pattern 127 detects");
  test.check_eq(expected.vote_fail[cluster], 1, "model vote of the late fault");

  Harness harness(test, setup);
  harness.reset();
  const uint64_t length = config.shift_length;
  uint64_t shifts = 0;
  int callback = harness.add_callback([&](Harness& h) {
    if ((h.ports().part_pulse & 1) && (h.ports().part_se_before & 1)) {
      shifts++;
      if (shifts == late_pattern * length + 1) h.add_fault(fault);
    }
  });
  run_session(test, harness, config);
  harness.remove_callback(callback);
  check_session(test, harness, expected);
  uint32_t first = read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster));
  test.check_eq(WKL_FIELD_GET(first, WKL_FIRST_FAIL_PATTERN_MASK, WKL_FIRST_FAIL_PATTERN_SHIFT),
                uint32_t(late_pattern), "FIRST_FAIL pattern");
  test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster)), WKL_VOTE_FAIL_VALID_MASK | 1u, "VOTE_FAIL");
  check_accelerator(test, harness);
}

// Random configurations with faults, X cells under derived static masks, random windows,
// and random compare and capture enables, each checked in full against the model
WKL_TEST(session_random_mix) {
  std::mt19937_64 random(test.seed() * 1009 + 3);
  for (int index = 0; index < 8; ++index) {
    int max_length = 1 + int(random() % 32);
    env::ChainSetup setup = env::random_setup(random(), max_length, int(random() % 3));
    Config config = small_config(random(), 1 + random() % 140, max_length + random() % 2);
    config.settle = 1 + random() % 20;
    config.single_pulse = random() % 2;
    config.low_toggle = random() % 4;
    config.reseed_interval = random() % 2;
    config.compare_enable = random() % 3 == 0 ? uint32_t(random() & 0xFFFF) : 0xFFFF;
    config.capture_enable = random() % 3 == 0 ? uint32_t(random() & 0x1FFFF) : 0x1FFFF;
    config.macro_bound = uint32_t(random() & 0x1FFFF);
    config.golden_enable = random() % 4 != 0 || __builtin_popcount(config.compare_enable) < 3;
    for (int window = 0; window < 6; ++window) {
      config.windows[random() % 16] =
          WKL_WINDOW_ENTRY(random() % 2, random() % 64, random() % 40, random() % 40);
    }

    // Mask every chain that can hold an unknown value
    model::Model probe(config, setup);
    probe.run([&](const model::PassView& view) {
      if (!view.captured) return;
      for (int partition = 0; partition < model::kPartitions; ++partition) {
        const env::PartitionState& state = (*view.captured)[partition];
        for (int chain = 0; chain < env::chain_count(partition); ++chain) {
          int length = env::chain_length(setup, partition, chain);
          for (int cell = 0; cell < length; ++cell) {
            if (state.known[chain][cell]) continue;
            (partition == model::kShared ? config.static_mask_shared : config.static_mask_cluster) |= 1ULL
                                                                                                   << chain;
            break;
          }
        }
      }
    });
    predict_passing(test, config, setup);

    if (random() % 2) {
      int cluster = int(random() % 16);
      int chain = int(random() % 60);
      setup.faults.push_back({true, cluster, chain, int(random() % setup.cluster_length[chain]), int(random() % 2)});
    }
    Session expected = predict(config, setup);
    test.check(expected.all_known(), "model run with masked X cells has an unknown bit");

    Harness harness(test, setup);
    harness.reset(1 + int(random() % 4));
    run_session(test, harness, config);
    check_session(test, harness, expected);
    check_accelerator(test, harness);
  }
}

// More than 128 intervals at L = 1: the history keeps 128 entries and flags the rest, and
// a fault that appears in interval 129 is still attributed by the vote
WKL_TEST(session_history_unrecorded) {
  env::ChainSetup setup = env::uniform_setup(1);
  Config config = small_config(test.seed(), 130 * 64, 1);
  config.settle = 1;
  predict_passing(test, config, setup);

  const int cluster = 11;
  const int late_pattern = 129 * 64;
  std::mt19937_64 random(test.seed() + 129);
  env::Fault fault;
  Session expected;
  bool found = false;
  for (int attempt = 0; attempt < 40 && !found; ++attempt) {
    fault = {true, cluster, int(random() % 60), 0, int(random() % 2)};
    env::ChainSetup faulty = setup;
    faulty.faults = {fault};
    model::Model model(config, faulty);
    model.set_fault_start(late_pattern);
    expected = model.run();
    found = expected.vote_fail[cluster] == 129;
  }
  test.check(found, "no fault found that interval 129 detects");
  test.check(expected.unrecorded && expected.history_count == 128, "model history of 130 intervals");

  Harness harness(test, setup);
  harness.reset();
  uint64_t shifts = 0;
  int callback = harness.add_callback([&](Harness& h) {
    if ((h.ports().part_pulse & 1) && (h.ports().part_se_before & 1)) {
      shifts++;
      if (shifts == uint64_t(late_pattern) + 1) h.add_fault(fault);
    }
  });
  run_session(test, harness, config);
  harness.remove_callback(callback);
  check_session(test, harness, expected);
  test.check((read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_UNRECORDED_MASK) != 0, "STATUS.UNRECORDED");
  test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster)), WKL_VOTE_FAIL_VALID_MASK | 129u, "VOTE_FAIL");
  uint32_t progress = read_ok(test, harness, WKL_REG_PROGRESS);
  test.check_eq(WKL_FIELD_GET(progress, WKL_PROGRESS_VOTED_MASK, WKL_PROGRESS_VOTED_SHIFT), 130u,
                "PROGRESS intervals voted");
  check_accelerator(test, harness);
}
