// Length of CHECK in the hybrid build, from the last shift pulse to the partition resets

#include "check_length_util.h"
#include "comp_util.h"

using namespace wkl;
using namespace wkl::tests;

WKL_HYBRID_TEST(hybrid_check_length_lbist) {
  LbistCheckCase cases[] = {{10, 4, 1, false, true}, {6, 128, 3, false, false}, {65, 1, 1, true, true},
                            {130, 2, 3, false, false}, {66, 4, 1, true, true}};
  cases[4].failing_clusters = 6;
  uint64_t seed = test.seed() * 0x4B1D + 1;
  for (const LbistCheckCase& item : cases) lbist_check_case(test, item, seed++);
  LbistCheckCase abort{10, 4, 3, false, true};
  abort.abort_at_restore = true;
  lbist_check_case(test, abort, seed);
  abort.abort_at_restore = false;
  abort.abort_after_restore = true;
  lbist_check_case(test, abort, seed);
}

WKL_HYBRID_TEST(hybrid_check_length_stored) {
  StoredCheckCase cases[] = {
      {6, 16, 4, 2, 3, false, true, 1},
      {65, 1, 4, 0, 1, true, false, 300},
      {60, 8, 4, 1, 1, false, true, 1, {5, 50, 20, false}},
      {60, 8, 4, 1, 3, false, false, 1, {5, 60, 0, true}},
  };
  uint64_t seed = test.seed() * 0x4B5D + 3;
  for (const StoredCheckCase& item : cases) stored_check_case(test, item, seed++);
}

// A compressed session has neither vote nor golden check
WKL_HYBRID_TEST(hybrid_check_length_compressed) {
  struct Case {
    uint32_t patterns, length, entries, init, settle;
  };
  const Case cases[] = {{3, 16, 1, 4, 8}, {5, 4, 0, 4, 1}, {2, 32, 2, 6, 20}, {70, 2, 1, 4, 3}};
  uint64_t seed = test.seed() * 0xC0C + 9;
  for (const Case& item : cases) {
    const std::string what = "compressed N " + std::to_string(item.patterns) + ", L " + std::to_string(item.length) +
                             ", S " + std::to_string(item.settle);
    Harness harness(test, env::uniform_setup(int(item.length)));
    harness.reset();
    const CompConfig comp = comp_config(seed, item.patterns, item.length, item.entries, item.init, item.settle);
    CheckEdges edges;
    const int callback = harness.add_callback([&edges](Harness& h) { record_check_edges(edges, h); });
    run_comp_session(test, harness, comp, random_words(comp, seed++), what);
    harness.remove_callback(callback);
    test.check_eq(edges.shift_pulses.size(), size_t(item.patterns + 1) * item.length, what + ": shift pulses");
    const uint64_t reset = edges.shift_pulses.back() + check_after_pulse(item.settle) + kCompressedRestoreAfterCheck +
                           kResetAfterRestore;
    check_reset_edge(test, edges, {reset, reset}, what);
  }
}
