// Random stored-pattern sessions and image faults on fixed seeds, hybrid build

#include "stored_random.h"

using namespace wkl;
using namespace wkl::tests;

WKL_HYBRID_TEST(stored_hybrid_random_sessions) { stored_random_sessions_case(test); }

WKL_HYBRID_TEST(stored_hybrid_random_errors) { stored_random_errors_case(test); }
