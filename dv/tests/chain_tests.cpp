// Stimulus at the chains, unequal chain lengths and the first and last cells

#include <memory>

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

bool same_cells(const env::ChainSetup& setup, int partition, const env::PartitionState& seen,
                const env::PartitionState& expected, std::string& where) {
  for (int chain = 0; chain < env::chain_count(partition); ++chain) {
    int length = env::chain_length(setup, partition, chain);
    for (int cell = 0; cell < length; ++cell) {
      if (!expected.known[chain][cell]) continue;
      if (seen.value[chain][cell] != expected.value[chain][cell]) {
        where = "partition " + std::to_string(partition) + " chain " + std::to_string(chain) + " cell " +
                std::to_string(cell);
        return false;
      }
    }
  }
  return true;
}

// Single-pulse session with one stuck-at cell in cluster 5. Every error sits in that one
// cell, so every fail entry must name cluster 5 and the shift cycle that observes it.
void single_cell_fault(TestContext& test, Harness& harness, Config config, int chain, int cell) {
  env::ChainSetup setup = harness.setup();
  Session clean = predict_passing(test, config, setup);
  (void)clean;
  const int expected_shift = cell;
  Session expected;
  int value = 0;
  for (value = 0; value < 2; ++value) {
    setup.faults = {{true, 5, chain, cell, value}};
    expected = predict(config, setup);
    if (expected.failed_clusters) break;
  }
  test.check(expected.failed_clusters == (1u << 5), "model does not see the fault in cluster 5 alone");
  for (const model::FailEntry& entry : expected.pushes) {
    test.check(!entry.no_majority && entry.cluster == 5 && entry.shift == expected_shift,
               "model puts a fail entry outside cluster 5, shift " + std::to_string(expected_shift));
  }
  harness.set_setup(setup);
  run_session(test, harness, config);
  check_session(test, harness, expected);
  uint32_t first = read_ok(test, harness, WKL_REG_FIRST_FAIL(5));
  test.check_eq(WKL_FIELD_GET(first, WKL_FIRST_FAIL_SHIFT_MASK, WKL_FIRST_FAIL_SHIFT_SHIFT),
                uint32_t(expected_shift), "FIRST_FAIL5 shift cycle");
  write_ok(test, harness, WKL_REG_FENCE, WKL_FENCE_MASK);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  setup.faults.clear();
  harness.set_setup(setup);
  check_accelerator(test, harness);
}

}  // namespace

// The chain contents after every load and every capture equal the model's
WKL_TEST(chain_stimulus) {
  env::ChainSetup setup = env::random_setup(test.seed(), 24, 0);
  setup.cluster_length[3] = 1;
  setup.shared_length[9] = 1;
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 9, 26);
  config.low_toggle = 2;
  Session expected = predict_passing(test, config, setup);

  std::vector<std::array<env::PartitionState, model::kPartitions>> loaded;
  std::vector<std::array<env::PartitionState, model::kPartitions>> captured;
  model::Model model(config, setup);
  model.run([&](const model::PassView& view) {
    loaded.push_back(*view.loaded);
    if (view.captured) captured.push_back(*view.captured);
  });

  // Count shift pulses of partition 0 and compare the chains at the end of every load and
  // when scan enable rises after every capture
  uint64_t shifts = 0;
  int checked_loads = 0;
  int checked_captures = 0;
  std::string mismatch;
  const int length = int(config.shift_length);
  int callback = harness.add_callback([&](Harness& h) {
    const PortSnapshot& ports = h.ports();
    if (!mismatch.empty()) return;
    if ((ports.part_pulse & 1) && (ports.part_se_before & 1)) {
      shifts++;
      if (shifts % length == 0) {
        size_t pass = shifts / length - 1;
        if (pass < loaded.size()) {
          for (int partition = 0; partition < model::kPartitions; ++partition) {
            std::string where;
            if (!same_cells(setup, partition, h.chains(partition), loaded[pass][partition], where)) {
              mismatch = "after the load of pass " + std::to_string(pass) + ", " + where;
              return;
            }
          }
          checked_loads++;
        }
      }
    }
    if (!(ports.part_se_before & 1) && (ports.part_se & 1) && shifts > 0 && shifts % length == 0) {
      size_t pass = shifts / length - 1;
      if (pass < captured.size()) {
        for (int partition = 0; partition < model::kPartitions; ++partition) {
          std::string where;
          if (!same_cells(setup, partition, h.chains(partition), captured[pass][partition], where)) {
            mismatch = "after the capture of pass " + std::to_string(pass) + ", " + where;
            return;
          }
        }
        checked_captures++;
      }
    }
  });
  run_session(test, harness, config);
  harness.remove_callback(callback);
  test.check(mismatch.empty(), "chain contents differ from the model " + mismatch);
  test.check_eq(checked_loads, int(config.patterns) + 1, "loads compared");
  test.check_eq(checked_captures, int(config.patterns), "captures compared");
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// Chains of every length from 1 to 256 in one session
WKL_TEST(chain_unequal_lengths) {
  env::ChainSetup setup = env::random_setup(test.seed(), 256, 0);
  setup.cluster_length[0] = 1;
  setup.cluster_length[59] = 256;
  setup.shared_length[0] = 256;
  setup.shared_length[63] = 1;
  setup.cluster_length[17] = 2;
  setup.shared_length[31] = 255;
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 12, 256);
  Session expected = predict_passing(test, config, setup);
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);

  // L longer than the longest chain
  env::ChainSetup shorter = env::random_setup(test.seed() + 1, 40, 0);
  shorter.cluster_length[2] = 1;
  harness.set_setup(shorter);
  config = small_config(test.seed() + 1, 20, 47);
  expected = predict_passing(test, config, shorter);
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}

// Cell 0 is seen in shift cycle 0 and cell L-1 in shift cycle L-1, on chains of length
// L and on chains of length 1
WKL_TEST(chain_first_last_cell) {
  env::ChainSetup setup = env::random_setup(test.seed(), 40, 0);
  setup.cluster_length[10] = 40;
  setup.cluster_length[11] = 1;
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 24, 40);
  config.single_pulse = true;
  single_cell_fault(test, harness, config, 10, 0);
  single_cell_fault(test, harness, config, 10, 39);
  single_cell_fault(test, harness, config, 11, 0);
}

// An X in cell 0 masked by a window at shift cycle 0 alone
WKL_TEST(chain_x_cell0_window) {
  env::ChainSetup setup = env::random_setup(test.seed(), 30, 0);
  setup.cluster_length[7] = 30;
  setup.shared_length[12] = 30;
  setup.cluster_x = {{7, 0}};
  setup.shared_x = {{12, 0}};
  Harness harness(test, setup);
  harness.reset();
  Config config = small_config(test.seed(), 30, 30);
  config.single_pulse = true;
  config.windows[0] = WKL_WINDOW_ENTRY(0, 7, 0, 0);
  config.windows[5] = WKL_WINDOW_ENTRY(1, 12, 0, 0);
  Session expected = predict_passing(test, config, setup);
  run_session(test, harness, config);
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}
