// Length of CHECK in the hybrid build, from the last shift pulse to the partition resets

#include "check_length_util.h"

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
