// Stuck bits at the ends of the collars' spare words on the hybrid build

#include <random>

#include "mbist_spare_util.h"

using namespace wkl;
using namespace wkl::tests;

WKL_HYBRID_TEST(mbist_hybrid_spare_bit_ends_replaced) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 73 + 37);
  spare_bit_ends_replaced(test, bench, random);
}

WKL_HYBRID_TEST(mbist_hybrid_spare_bit_ends_no_free) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 79 + 41);
  spare_bit_ends_no_free(test, bench, random);
}
