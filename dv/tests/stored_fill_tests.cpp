// FILL of a stored-pattern session, watched through STATUS.PHASE and the memory's beats
#include "stored_cases.h"

namespace wkl::tests {

namespace {

struct FillCase {
  std::string name;
  uint32_t patterns;
  uint32_t length;
  int latency;
};

// FILL must show after SEED and last until the buffer holds 113 words or the last word of
// the image has come back, so the first SHIFT or CAPTURE that APB sees must come with at
// least that many beats returned. A beat counted at the end of the read came no earlier
// than the phase it read, so the bound can only be met late, never early.
void fill_case(TestContext& test, const FillCase& fill) {
  std::mt19937_64 random(test.seed() * 0xF111 + fill.latency);
  const env::ChainSetup setup = env::uniform_setup(int(fill.length), random());
  Harness harness(test, setup);
  quick_acknowledge(harness);
  harness.reset();

  Config config = stored_registers(random(), fill.patterns, fill.length);
  StoredCase run = passing_case(test, setup, config, 4, 1, random());
  stored_memory(harness, random(), fill.latency, &run);
  const std::string what = fill.name;
  const StoredPrediction expected = predict_stored(run, setup);
  program_stored(test, harness, run);
  clear_outcome(test, harness);
  const StoredCounters before = stored_counters(test, harness);
  harness.axi().clear_log();

  const size_t words = run.image.words.size();
  const size_t needed = std::min<size_t>(113, words);
  bool fill_seen = false;
  bool shift_seen = false;
  size_t beats_at_shift = 0;
  start_stored(test, harness);
  const uint64_t limit = harness.cycle() + stored_cycle_bound(run, uint64_t(fill.latency));
  while (true) {
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    if (!(status & WKL_STATUS_BUSY_MASK)) break;
    const uint32_t phase = status_phase(status);
    if (phase == kPhaseFill) {
      test.check(!shift_seen, what + ": FILL after SHIFT");
      fill_seen = true;
    }
    if (!shift_seen && (phase == WKL_PHASE_SHIFT || phase == WKL_PHASE_CAPTURE)) {
      shift_seen = true;
      beats_at_shift = harness.axi().beats().size();
    }
    if (harness.cycle() > limit) test.fail(what + ": the session never ended");
  }
  harness.step(4);

  test.check(fill_seen, what + ": STATUS.PHASE never showed FILL");
  test.check(shift_seen, what + ": STATUS.PHASE never showed SHIFT");
  if (beats_at_shift < needed) {
    test.fail(what + ": SHIFT shown with " + std::to_string(beats_at_shift) + " of " + std::to_string(words) +
              " image words returned, expected at least " + std::to_string(needed));
  }
  check_stored_end(test, harness, run.window.base, expected, before, what);
  check_reads(test, harness, run, what);
  harness.axi().check(test);
  test.note(what + ": " + std::to_string(words) + " image words, " + std::to_string(beats_at_shift) +
            " returned when SHIFT was first read");
}

}  // namespace

// An image far larger than the buffer, so FILL ends on the buffer level
WKL_TEST(stored_fill_phase_full) { fill_case(test, {"full buffer", 48, 24, 1024}); }

// An image smaller than the buffer, so FILL ends with its last word
WKL_TEST(stored_fill_phase_image_end) { fill_case(test, {"image end", 4, 16, 600}); }

}  // namespace wkl::tests
