// Release wait and release stress in the hybrid build, with TCK running and the TAP idle

#include "release_util.h"

using namespace wkl;
using namespace wkl::tests;

WKL_HYBRID_TEST(hybrid_release_wait_small_timeout) { release_wait_sweep(test); }

WKL_HYBRID_TEST(hybrid_release_stress) { release_stress_run(test, 300, 1); }
