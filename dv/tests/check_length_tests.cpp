// Length of CHECK in the in-system build, from the last shift pulse to the partition resets

#include "check_length_util.h"

using namespace wkl;
using namespace wkl::tests;

// One interval and several, short and long L, settle 1 and 3, with and without the
// golden check. In N = 65, 66 and 130 the last vote waits for the one before it.
WKL_TEST(check_length_lbist) {
  LbistCheckCase cases[] = {
      {10, 4, 1, false, true},        {10, 4, 1, false, false},      {6, 256, 3, false, true},
      {6, 256, 1, true, false},       {40, 32, 3, false, false},     {65, 1, 1, true, false},
      {65, 1, 3, false, true},        {130, 2, 1, false, true},      {200, 16, 3, false, false},
      {66, 4, 3, true, true, 0x0F0F}, {150, 3, 1, false, true, 0xFFFF, 1},
  };
  uint64_t seed = test.seed() * 0xC3EC + 1;
  for (const LbistCheckCase& item : cases) lbist_check_case(test, item, seed++);
}

// Six clusters fail every shift cycle, so every push slot is taken and entries are
// dropped, with the last vote both free and waiting for the one before it
WKL_TEST(check_length_fail_push) {
  LbistCheckCase cases[] = {{66, 4, 3, false, true}, {65, 4, 1, true, true}, {130, 2, 1, false, false},
                            {20, 24, 3, false, true}};
  uint64_t seed = test.seed() * 0xF11 + 3;
  for (LbistCheckCase item : cases) {
    item.failing_clusters = 6;
    lbist_check_case(test, item, seed++);
  }
}

// CTRL.ABORT served on the edge on which RESTORE begins is one in CHECK, and one edge
// later it changes nothing
WKL_TEST(check_length_abort) {
  LbistCheckCase cases[] = {{10, 4, 1, false, true}, {10, 4, 1, false, false}, {65, 1, 1, true, true},
                            {130, 2, 3, false, false}};
  uint64_t seed = test.seed() * 0xAB0 + 5;
  for (LbistCheckCase item : cases) {
    item.abort_at_restore = true;
    lbist_check_case(test, item, seed);
    item.abort_at_restore = false;
    item.abort_after_restore = true;
    lbist_check_case(test, item, seed++);
  }
}

// A memory that has the trailer in the buffer early leaves the vote to set G, and a
// trailer held back past the last pass sets it, whether its words come one at a time or
// back to back. A CRC mismatch skips the golden check.
WKL_TEST(check_length_stored) {
  StoredCheckCase cases[] = {
      {6, 16, 4, 2, 3, false, true, 1},
      {6, 16, 4, 0, 1, false, false, 1},
      {65, 1, 4, 0, 1, true, false, 1},
      {66, 2, 4, 1, 1, true, true, 1024},
      {60, 8, 4, 1, 1, false, false, 1, {2, 60, 20, false}},
      {60, 8, 4, 1, 3, false, true, 1, {5, 50, 20, false}},
      {60, 8, 4, 1, 1, false, false, 1, {5, 60, 0, true}},
      {8, 64, 15, 4, 3, false, true, 1, {22, 40, 0, true}},
      {8, 64, 15, 4, 1, false, false, 1, {20, 10, 3, false}},
      {6, 16, 4, 2, 3, false, true, 1, {}, true},
      {60, 8, 4, 1, 1, false, true, 1, {2, 60, 20, false}, true},
  };
  uint64_t seed = test.seed() * 0x5707 + 11;
  for (const StoredCheckCase& item : cases) stored_check_case(test, item, seed++);
}

// CHECK begins S edges after the last shift pulse, so a WATCHDOG_LIMIT one below its
// length aborts the session there and one equal to it lets the session pass
WKL_TEST(check_length_watchdog) {
  LbistCheckCase cases[] = {{10, 4, 1, false, true}, {12, 4, 3, true, false}, {8, 2, 8, false, true}};
  uint64_t seed = test.seed() * 0x3D06 + 7;
  for (LbistCheckCase item : cases) {
    item.watchdog = true;
    for (int offset : {-1, 0}) {
      item.watchdog_offset = offset;
      lbist_check_case(test, item, seed);
    }
    ++seed;
  }
}
