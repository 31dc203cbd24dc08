// First contact with the in-system build: reset, identification and one register
#include "harness.h"
#include "wkl_lbist_regs.h"

namespace {

void expect_no_rule_breach(wkl::TestContext& test, wkl::Harness& harness) {
  if (harness.accel().errors() == 0) return;
  test.fail("accelerator rule breach, " + harness.accel().messages().front());
}

}  // namespace

WKL_TEST(smoke) {
  wkl::Harness harness(test);

  // pready stays low through reset and the two release cycles
  harness.set_reset(true);
  for (int count = 0; count < 6; ++count) {
    harness.step();
    test.check(!harness.ports().pready, "apb_pready high during reset");
  }
  harness.set_reset(false);
  const uint64_t release = harness.cycle();
  harness.step(2);
  test.check(!harness.ports().pready, "apb_pready high after the second edge of the reset release");

  // Access in the first cycle after reset: the third edge samples its setup phase, the
  // register file serves it in the cycle that ends at the fourth, and pready is high in
  // the cycle that ends at the fifth
  wkl::ApbHandle first = harness.queue_write(WKL_REG_PATTERNS, 0x0000ABCDu, 0xF, release + 3);
  harness.step();
  test.check(!harness.ports().pready, "apb_pready high in the wait cycle of the first access after reset");
  harness.step();
  test.check(harness.ports().pready, "apb_pready low in the last cycle of the first access after reset");
  harness.wait(first);
  test.check(!first->error, "PSLVERR on the PATTERNS write in the first cycle after reset");
  test.check_eq(first->serve_edge, release + 4, "edge that ends the serve cycle of the first access");
  test.check_eq(first->end_edge, release + 5, "edge that ends the first access");
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0xABCDu, "PATTERNS after the first write");

  // Identification
  bool error = true;
  test.check_eq(harness.read(WKL_REG_ID, &error), WKL_ID_VALUE, "ID");
  test.check(!error, "PSLVERR on an ID read");
  test.check_eq(harness.read(WKL_REG_BUILD, &error), (1024u << 16) | (17u << 8), "BUILD of the in-system build");
  test.check(!error, "PSLVERR on a BUILD read");

  // Reset value, write and read back, byte strobes
  harness.reset(3);
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0x0FFFu, "PATTERNS reset value");
  test.check(!harness.write(WKL_REG_PATTERNS, 0x00001234u), "PSLVERR on a PATTERNS write");
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0x1234u, "PATTERNS read back");
  test.check(!harness.write(WKL_REG_PATTERNS, 0xFFFF5678u, 0x1), "PSLVERR on a strobed PATTERNS write");
  test.check_eq(harness.read(WKL_REG_PATTERNS), 0x1278u, "PATTERNS after a write of byte 0 only");

  // Every access outside reset takes exactly three cycles, and pready is low in the
  // wait cycle
  wkl::ApbHandle timed = harness.queue_read(WKL_REG_ID, harness.cycle() + 5);
  harness.step(5);
  test.check(!harness.ports().pready, "apb_pready high in the wait cycle");
  harness.wait(timed);
  test.check_eq(timed->end_edge - timed->setup_edge, 2u, "access length in edges after the setup edge");

  // Idle functional operation breaks no accelerator rule
  harness.step(64);
  expect_no_rule_breach(test, harness);
}

// The behavioural chains on their own, without the design
WKL_TEST(chain_model) {
  using namespace wkl::env;
  const ChainSetup setup = random_setup(test.seed(), kMaxLength, 12);
  XSource random(test.seed() * 7 + 1);

  // Load every partition with random stimulus through the scan path
  std::array<PartitionState, kPartitions> loaded;
  for (int partition = 0; partition < kPartitions; ++partition) {
    loaded[partition].reset();
    std::vector<std::array<bool, kSharedChains>> driven(kMaxLength);
    for (int cycle = 0; cycle < kMaxLength; ++cycle) {
      for (auto& bit : driven[cycle]) bit = random.bit();
      shift(setup, partition, loaded[partition], driven[cycle]);
    }
    // The bit driven in shift cycle k ends in cell k - (L - Lc)
    for (int chain = 0; chain < chain_count(partition); ++chain) {
      const int length = chain_length(setup, partition, chain);
      for (int cell = 0; cell < length; ++cell)
        test.check(loaded[partition].cell(chain, cell) == driven[cell + kMaxLength - length][chain],
                   "shifted cell in the wrong place");
      for (int cell = length; cell < kMaxLength; ++cell)
        test.check(!loaded[partition].cell(chain, cell), "cell beyond the chain length set");
    }
  }

  // Three-valued capture agrees with every concrete value of the X cells
  PartitionState three_valued = loaded[0];
  capture(setup, 0, true, three_valued, nullptr);
  int unknown = 0;
  for (int trial = 0; trial < 4; ++trial) {
    PartitionState concrete = loaded[0];
    capture(setup, 0, true, concrete, &random);
    for (int chain = 0; chain < kClusterChains; ++chain) {
      const ChainBits differ = (concrete.value[chain] ^ three_valued.value[chain]) & three_valued.known[chain];
      test.check(differ.none(), "known cell of a three-valued capture differs from a concrete one");
    }
  }
  for (int chain = 0; chain < kClusterChains; ++chain) unknown += static_cast<int>(kMaxLength - three_valued.known[chain].count());
  test.check(unknown >= static_cast<int>(setup.cluster_x.size()), "X cells came out known");
  test.note(std::to_string(unknown) + " unknown cells after one capture with " +
            std::to_string(setup.cluster_x.size()) + " X cells");

  // Identical clusters split only with isolation off
  std::array<PartitionState, kPartitions> same = loaded;
  for (int cluster = 1; cluster < kClusters; ++cluster) same[cluster] = loaded[0];
  const std::array<PartitionState, kPartitions> before = same;
  ChainSetup no_x = setup;
  no_x.cluster_x.clear();
  no_x.shared_x.clear();
  std::array<PartitionState, kPartitions> isolated = same;
  std::array<PartitionState, kPartitions> open = same;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    capture(no_x, cluster, true, isolated[cluster], nullptr);
    capture(no_x, cluster, false, open[cluster], nullptr, before.data());
  }
  bool split = false;
  for (int cluster = 1; cluster < kClusters; ++cluster) {
    for (int chain = 0; chain < kClusterChains; ++chain) {
      test.check(isolated[cluster].value[chain] == isolated[0].value[chain], "isolated clusters differ");
      split = split || open[cluster].value[chain] != open[0].value[chain];
    }
  }
  test.check(split, "clusters without isolation captured the same values");

  // A stuck-at forces its cell in its own cluster only
  ChainSetup faulty = no_x;
  faulty.faults.push_back({true, 5, 3, 0, 1});
  faulty.faults.push_back({true, 5, 4, 0, 0});
  std::array<PartitionState, kPartitions> forced = same;
  for (int cluster = 0; cluster < kClusters; ++cluster) capture(faulty, cluster, true, forced[cluster], nullptr);
  test.check(forced[5].cell(3, 0) && !forced[5].cell(4, 0), "stuck-at value not forced");
  test.check(forced[6].value[3] == isolated[6].value[3], "stuck-at leaked into another cluster");
}
