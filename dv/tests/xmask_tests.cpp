// Unknown cells under static masks and window entries, and one left unmasked

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Chains that hold an unknown cell after some capture, by class
void unknown_chains(const Config& config, const env::ChainSetup& setup, uint64_t& cluster, uint64_t& shared) {
  cluster = 0;
  shared = 0;
  model::Model model(config, setup);
  model.run([&](const model::PassView& view) {
    if (!view.captured) return;
    for (int partition : {0, model::kShared}) {
      const env::PartitionState& state = (*view.captured)[partition];
      for (int chain = 0; chain < env::chain_count(partition); ++chain) {
        int length = env::chain_length(setup, partition, chain);
        env::ChainBits unknown = ~state.known[chain];
        bool any = false;
        for (int cell = 0; cell < length && !any; ++cell) any = unknown[cell];
        if (any) (partition == model::kShared ? shared : cluster) |= 1ULL << chain;
      }
    }
  });
}

}  // namespace

// X cells with launch-capture spread to the cells that read them; every chain that can
// hold an unknown value is masked statically
WKL_TEST(xmask_static) {
  env::ChainSetup setup = env::random_setup(test.seed(), 36, 5);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 80, 36);
  unknown_chains(config, setup, config.static_mask_cluster, config.static_mask_shared);
  test.check(config.static_mask_cluster != 0 && config.static_mask_shared != 0,
             "setup has no unknown chain in one of the classes");
  Session expected = predict_passing(test, config, setup);
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// X cells with single-pulse capture, each masked by a window on exactly its shift cycle
WKL_TEST(xmask_window) {
  env::ChainSetup setup = env::random_setup(test.seed() + 3, 30, 6);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 70, 30);
  config.single_pulse = true;
  int window = 0;
  for (const env::Cell& cell : setup.cluster_x) {
    config.windows[window++] = WKL_WINDOW_ENTRY(0, cell.chain, cell.cell, cell.cell);
  }
  for (const env::Cell& cell : setup.shared_x) {
    config.windows[window++] = WKL_WINDOW_ENTRY(1, cell.chain, cell.cell, cell.cell);
  }
  Session expected = predict_passing(test, config, setup);
  run_session(test, harness, config);
  check_session(test, harness, expected);

  // Windows that name no chain, or end before they start, mask nothing
  Config other = small_config(test.seed() + 1, 20, 30);
  other.single_pulse = true;
  other.static_mask_cluster = 0;
  for (const env::Cell& cell : setup.cluster_x) other.static_mask_cluster |= 1ULL << cell.chain;
  for (const env::Cell& cell : setup.shared_x) other.static_mask_shared |= 1ULL << cell.chain;
  other.windows[0] = WKL_WINDOW_ENTRY(0, 60, 0, 29);
  other.windows[1] = WKL_WINDOW_ENTRY(0, 63, 0, 29);
  other.windows[2] = WKL_WINDOW_ENTRY(0, 4, 20, 3);
  other.windows[3] = WKL_WINDOW_ENTRY(1, 9, 255, 0);
  other.windows[4] = WKL_WINDOW_ENTRY(1, 9, 0, 255) & ~WKL_WINDOW_VALID_MASK;
  expected = predict_passing(test, other, setup);
  run_session(test, harness, other);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// Shift cycles in which every chain of both classes is masked, and a session with
// everything masked, whose signatures stay 0
WKL_TEST(xmask_all_masked_cycle) {
  env::ChainSetup setup = env::random_setup(test.seed(), 20, 0);
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 30, 20);
  config.static_mask_cluster = ((1ULL << 60) - 1) & ~0xFFULL;
  config.static_mask_shared = ~0xFFULL;
  for (int chain = 0; chain < 8; ++chain) {
    config.windows[chain] = WKL_WINDOW_ENTRY(0, chain, 3, 5);
    config.windows[8 + chain] = WKL_WINDOW_ENTRY(1, chain, 5, 19);
  }
  Session expected = predict_passing(test, config, setup);
  bool seen_zero = false;
  model::Model model(config, setup);
  model.run([&](const model::PassView& view) {
    if (view.words && (*view.words)[5][0] == 0 && (*view.words)[5][model::kShared] == 0) seen_zero = true;
  });
  test.check(seen_zero, "model shows no all-masked cycle");
  run_session(test, harness, config);
  check_session(test, harness, expected);

  Config all = small_config(test.seed() + 1, 10, 20);
  all.static_mask_cluster = (1ULL << 60) - 1;
  all.static_mask_shared = ~0ULL;
  expected = predict_passing(test, all, setup);
  test.check_eq(expected.signature[0], 0u, "model signature with every chain masked");
  run_session(test, harness, all);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// An unmasked X gives signatures that the model could not predict, and the session fails
WKL_TEST(xmask_unmasked_x_seen) {
  env::ChainSetup setup = env::random_setup(test.seed(), 24, 0);
  setup.cluster_x = {{5, 3}};
  setup.shared_x = {{40, 2}};
  setup.cluster_length[5] = 24;
  setup.shared_length[40] = 24;
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 40, 24);
  config.single_pulse = true;
  Session expected = predict(config, setup);
  test.check(!expected.signature_known[0] && !expected.signature_known[model::kShared],
             "model did not mark the unmasked X");
  test.check(expected.unknown_compare_cycles > 0, "model did not mark the compare");
  config.golden_cluster = expected.signature[0];
  config.golden_shared = expected.signature[model::kShared];
  run_session(test, harness, config);

  uint32_t shared = read_ok(test, harness, WKL_REG_SIGNATURE(model::kShared));
  test.check(shared != expected.signature[model::kShared],
             "shared signature equals the prediction with every X taken as 0");
  int differing = 0;
  for (int cluster = 0; cluster < model::kClusters; ++cluster) {
    if (read_ok(test, harness, WKL_REG_SIGNATURE(cluster)) != expected.signature[cluster]) differing++;
  }
  test.check(differing > 0, "no cluster signature shows the unmasked X");
  uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_FAIL), "STATUS.RESULT with an unmasked X");
  test.check((read_ok(test, harness, WKL_REG_ERROR) & WKL_ERROR_SIGNATURE_MASK) != 0,
             "ERROR.SIGNATURE not set with an unmasked X");
  check_accelerator(test, harness);
}
