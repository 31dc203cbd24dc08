// Stored-pattern sessions in the hybrid build: TAP start, idle tester channels, and
// tester compressed sessions around them

#include "comp_util.h"
#include "stored_cases.h"
#include "tap_bfm.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Polls the STATUS TDR until BUSY is clear and returns the last capture
uint32_t wait_idle_status(TestContext& test, TapBfm& tap) {
  for (int poll = 0; poll < 20000; ++poll) {
    const uint32_t status = tap.status_tdr();
    if (!(status & kTapStatusBusy)) return status;
    tap.idle(32);
  }
  test.fail("STATUS TDR still BUSY");
}

}  // namespace

WKL_HYBRID_TEST(stored_hybrid_latency_1024) { stored_latency_case(test, 1024, 96, 48, 2, 5); }

WKL_HYBRID_TEST(stored_hybrid_faulty_cluster) { stored_faulty_cluster_case(test); }

WKL_HYBRID_TEST(stored_hybrid_record_check) { stored_record_check_case(test); }

// A tester compressed session, a stored-pattern session started through the TAP with
// junk on the input channels, and another compressed session. The output channels stay
// 0 and the strobe low through the stored-pattern session, and every result matches the
// models.
WKL_HYBRID_TEST(stored_hybrid_tap) {
  std::mt19937_64 random(test.seed() * 0x7A9 + 3);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::uniform_setup(int(length), 5);
  Harness harness(test, setup);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();

  CompConfig comp = comp_config(random(), 3, length, 1, 4);
  run_comp_session(test, harness, comp, random_words(comp, random()), "compressed session before");

  Config config = stored_registers(random(), 50, length);
  config.quiesce_timeout = comp.base.quiesce_timeout;
  const StoredCase run = passing_case(test, setup, config, 4, 2, random());
  stored_memory(harness, random(), 300, &run);
  program_stored(test, harness, run);
  // COMPRESSED stays set and has no effect; ISO_OFF refuses the start from either master
  write_ok(test, harness, kRegCompCfg, comp.comp_cfg() | WKL_COMP_CFG_ISO_OFF_MASK);
  test.check(!(tap.status_tdr() & (1u << 17)), "STATUS TDR STORED_ALLOWED with ISO_OFF set");
  test.check(!(read_ok(test, harness, WKL_REG_STATUS) & kStatusStoredAllowed), "STATUS.STORED_ALLOWED with ISO_OFF");
  test.check_eq(tap.write(WKL_REG_CTRL, kCtrlStoredStart).status, uint32_t(kTapError),
                "TAP stored-pattern start with ISO_OFF set");
  test.check(!try_start_stored(harness), "APB stored-pattern start with ISO_OFF set");
  write_ok(test, harness, kRegCompCfg, comp.comp_cfg());
  test.check((tap.status_tdr() & (1u << 17)) != 0, "STATUS TDR STORED_ALLOWED clear");

  clear_outcome(test, harness);
  const StoredCounters before = stored_counters(test, harness);
  const StoredPrediction expected = predict_stored(run, setup);
  uint64_t busy_edges = 0, channel_edges = 0, strobe_edges = 0;
  const int callback = harness.add_callback([&](Harness& h) {
    h.set_tester_channels(uint16_t(random()));
    if (!h.ports().busy) return;
    busy_edges++;
    if (h.ports().tester_chan != 0) channel_edges++;
    if (h.ports().tester_strobe) strobe_edges++;
  });
  test.note("stored-pattern session through the TAP from cycle " + std::to_string(harness.cycle()));
  test.check_eq(tap.write(WKL_REG_CTRL, kCtrlStoredStart).status, uint32_t(kTapOk), "TAP stored-pattern start");
  const uint32_t status = wait_idle_status(test, tap);
  harness.remove_callback(callback);
  harness.set_tester_channels(0);
  test.check(busy_edges > 1000, "the stored-pattern session was not seen");
  test.check_eq(channel_edges, uint64_t(0), "edges with a nonzero output channel word");
  test.check_eq(strobe_edges, uint64_t(0), "edges with the strobe high");
  test.check_eq((status & kTapStatusResultMask) >> kTapStatusResultShift, uint32_t(WKL_RESULT_PASS),
                "STATUS TDR RESULT");
  test.check_eq(status & (1u << 16), 0u, "STATUS TDR IMAGE");
  check_stored_end(test, harness, run.window.base, expected, before, "stored-pattern session through the TAP");
  test.check_eq(tap.read_ok(WKL_REG_SIGNATURE(0)), expected.session.signature[0], "SIGNATURE0 through the TAP");

  // A refused header shows ERROR.IMAGE in the STATUS TDR
  StoredCase refused = run;
  refused.image.words[0] ^= 1;
  harness.axi().load(refused.window.base, refused.image.words);
  test.note("refused header through the TAP from cycle " + std::to_string(harness.cycle()));
  test.check_eq(tap.write(WKL_REG_CTRL, kCtrlStoredStart).status, uint32_t(kTapOk), "TAP start of a bad header");
  const uint32_t refused_status = wait_idle_status(test, tap);
  test.check((refused_status & (1u << 16)) != 0, "STATUS TDR IMAGE after a refused header");
  test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusCause, uint32_t(StoredCause::kIdentifier),
                "IMAGE_STATUS.CAUSE of the bad header");
  harness.axi().load(run.window.base, run.image.words);
  write_ok(test, harness, WKL_REG_ERROR, kStoredErrorClasses);

  test.note("compressed session after from cycle " + std::to_string(harness.cycle()));
  CompConfig after = comp_config(random(), 2, length, 2, 5);
  run_comp_session(test, harness, after, random_words(after, random()), "compressed session after");
  harness.axi().check(test);
  check_accelerator(test, harness);
}
