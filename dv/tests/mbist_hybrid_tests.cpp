// Memory BIST sessions started and read through the TAP, hybrid build

#include "mbist_util.h"
#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kTapStatusMemory = 1u << 14;

Access tap_access(TapBfm& tap) {
  return {[&tap](uint32_t addr) { return tap.read_ok(addr); },
          [&tap](uint32_t addr, uint32_t data) { tap.write_ok(addr, data); }};
}

// One session programmed, started and checked through the TAP alone
mbist::Session run_tap_session(TestContext& test, Harness& harness, TapBfm& tap, mbist::Model& model,
                               const mbist::Config& config) {
  const Access access = tap_access(tap);
  access.write(WKL_REG_ERROR, kErrorAll);
  access.write(WKL_REG_FENCE, 0xFFFF);
  program_mbist(access, config);
  const Counters before = read_counters(access);
  model.load_macros(macro::all());
  const mbist::Session expected = model.run(config);
  test.check(!expected.unknown_read, "the model read a spare word that it does not know");
  access.write(WKL_REG_CTRL, kCtrlMbistStart);
  const uint32_t status = wait_idle_tap(test, tap, 400);
  test.check_eq((status & kTapStatusMemory) != 0, expected.memory_error, "STATUS TDR MEMORY");
  check_mbist(test, access, expected, before);
  check_macros(test, model);
  return expected;
}

}  // namespace

// A session with a repairable stuck-at cell and a transient, then one with an unrepairable
// collar, both started by a TAP register write. The repaired word is then served by its
// spare, and the chain of the repaired cluster is read through the TAP.
WKL_HYBRID_TEST(mbist_tap_session) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  mbist::Model model(harness_layout());
  const Access access = tap_access(tap);

  add_macro_fault(4, 2, stuck_at(6, 17, 1));
  macro::Fault transient;
  transient.kind = macro::FaultKind::kTransient;
  transient.address = 3;
  transient.mask = 0x100;
  add_macro_fault(mbist::kShared, 3, transient);
  mbist::Session expected = run_tap_session(test, harness, tap, model, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the first session");
  const std::vector<bool> chain = model.chain(4);
  const std::vector<bool> seen = read_chain(test, access, 4, int(chain.size()));
  test.check(seen == chain, "repair chain of cluster 4 through the TAP:" + describe_segment(model.layout(), 4, seen));

  func_write(harness, 4, 2, 6, 0);
  model.functional_write(4, 2, 6, 0);
  test.check_eq(func_read(harness, 4, 2, 6), model.functional_read(4, 2, 6), "repaired word through the collar");
  test.check_eq(model.functional_read(4, 2, 6), 0u, "model read of the repaired word");

  for (int address : {1, 9}) add_macro_fault(11, 1, stuck_at(address, 3, 0));
  expected = run_tap_session(test, harness, tap, model, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultFail), "model result of the second session");
  test.check_eq(expected.fence, 1u << 11, "model fence of the second session");
}
