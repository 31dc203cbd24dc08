// Smoke test of one short stored-pattern session, end to end against the model
#include "stored_cases.h"

namespace wkl::tests {

WKL_TEST(stored_smoke) {
  std::mt19937_64 random(test.seed() * 0x5E55 + 3);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Harness harness(test, setup);
  quick_acknowledge(harness);
  harness.reset();

  Config config = stored_registers(random(), 4, length);
  StoredCase run = passing_case(test, setup, config, 4, 1, random());
  stored_memory(harness, random(), 8, &run);

  StoredRunOptions options;
  options.skips = false;
  const StoredRun result = run_stored(test, harness, run, "smoke", options);
  test.check_eq(result.expected.session.result, int(model::kResultPass), "smoke: model result");
  test.check(result.quiesced, "smoke: the accelerator was never asked to quiesce");
  check_reads(test, harness, run, "smoke");
  test.note("smoke: " + std::to_string(result.end - result.start) + " cycles");
}

}  // namespace wkl::tests
