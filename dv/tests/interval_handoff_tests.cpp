// Interval snapshots handed to the vote while the fail pushes are saturated

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr int kFaultyChain = 9;
constexpr int kFaultyClusters = 4;

// Every cell of one chain captures the inverse of its fault-free value in clusters 0 to 3
void invert_chain(env::ChainSetup& setup) {
  env::ChainSetup plain = setup;
  setup.capture_override = [plain](int partition, env::PartitionState& state) {
    if (partition >= kFaultyClusters) return false;
    env::capture(plain, partition, true, state, nullptr);
    for (int cell = 0; cell < plain.cluster_length[kFaultyChain]; ++cell) {
      state.value[kFaultyChain][cell] = !state.value[kFaultyChain][cell];
    }
    return true;
  };
}

}  // namespace

// Two intervals with four clusters failing every shift cycle from pass 1 on
WKL_TEST(interval_handoff_full_push) {
  env::ChainSetup setup = env::uniform_setup(4);
  Config config = small_config(0x51A7, 66, 4);
  config.settle = 1;
  config.single_pulse = true;
  config.compare_enable = 0xFFFF;
  config.golden_enable = true;
  predict_passing(test, config, setup);
  invert_chain(setup);
  Session expected = predict(config, setup);

  // Model sanity
  test.check_eq(expected.history_count, 2, "model history entries");
  test.check_eq(expected.intervals.size(), size_t(2), "model intervals");
  for (int cluster = 0; cluster < kFaultyClusters; ++cluster) {
    test.check_eq(expected.vote_fail[cluster], 0, "model VOTE_FAIL" + std::to_string(cluster));
  }
  test.check(expected.push_count > 0, "model saw no fail push");

  Harness harness(test, setup);
  harness.reset();
  run_session(test, harness, config);

  // Interval history
  test.check_eq(read_ok(test, harness, WKL_REG_HIST_STATUS), 2u, "HIST_STATUS");
  for (int index = 0; index < 2; ++index) {
    const model::Interval& interval = expected.intervals[index];
    write_ok(test, harness, WKL_REG_HIST_INDEX, uint32_t(index));
    test.check_eq(read_ok(test, harness, WKL_REG_HIST_DATA_LO), interval.no_majority ? 0u : interval.majority,
                  "HIST_DATA_LO of entry " + std::to_string(index));
    test.check_eq(read_ok(test, harness, WKL_REG_HIST_DATA_HI), interval.snapshot[model::kShared],
                  "HIST_DATA_HI of entry " + std::to_string(index));
  }

  uint32_t progress = read_ok(test, harness, WKL_REG_PROGRESS);
  test.check_eq(WKL_FIELD_GET(progress, WKL_PROGRESS_VOTED_MASK, WKL_PROGRESS_VOTED_SHIFT), 2u,
                "PROGRESS voted intervals");
  for (int cluster = 0; cluster < kFaultyClusters; ++cluster) {
    test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster)), WKL_VOTE_FAIL_VALID_MASK | 0u,
                  "VOTE_FAIL" + std::to_string(cluster));
  }

  // Everything else the session leaves behind
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}
