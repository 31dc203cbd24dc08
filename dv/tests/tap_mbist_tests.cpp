// MBIST session control through the TAP, hybrid build

#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kTapStatusMemory = 1u << 14;
constexpr uint32_t kTapStatusChainBusy = 1u << 15;

}  // namespace

WKL_HYBRID_TEST(tap_mbist_session) {
  Harness harness(test);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();

  // MBIST_START with START fails, and the compare rule does not hold an MBIST start back
  tap.write_ok(WKL_REG_COMPARE_ENABLE, 0x1);
  tap.write_ok(WKL_REG_CHECK_CFG, 0);
  test.check_eq(tap.write(WKL_REG_CTRL, WKL_CTRL_START_MASK | WKL_CTRL_MBIST_START_MASK).status,
                uint32_t(kTapError), "START and MBIST_START together through the TAP");
  test.check_eq(tap.write(WKL_REG_CTRL, WKL_CTRL_START_MASK).status, uint32_t(kTapError),
                "LBIST start with one cluster compared through the TAP");
  tap.write_ok(WKL_REG_CTRL, WKL_CTRL_MBIST_START_MASK);
  test.check_eq(tap.write(WKL_REG_MBIST_CFG, 0x13).status, uint32_t(kTapError),
                "locked MBIST_CFG write during an MBIST session");

  // The STATUS TDR follows the session through MARCH to IDLE
  uint32_t phases = 0;
  uint32_t status = 0;
  for (int poll = 0;; ++poll) {
    test.check(poll < 2000, "MBIST session still busy after 2000 polls");
    status = tap.status_tdr();
    phases |= 1u << tap_status_phase(status);
    if (!(status & kTapStatusBusy) && poll > 0) break;
  }
  test.check(phases & (1u << WKL_PHASE_MARCH), "MARCH not seen in the STATUS TDR, phases " + hex(phases));
  test.check_eq(status & (kTapStatusMemory | kTapStatusChainBusy), 0u,
                "MEMORY and CHAIN_BUSY in the STATUS TDR");
  test.check_eq(tap_status_result(status), uint32_t(WKL_RESULT_PASS), "STATUS TDR RESULT");

  // Results through REG_ACCESS
  const uint32_t reg = tap.read_ok(WKL_REG_STATUS);
  test.check(reg & WKL_STATUS_MBIST_MASK, "STATUS.MBIST through the TAP");
  test.check_eq(tap.read_ok(WKL_REG_MBIST_STATUS) & WKL_MBIST_STATUS_RESULT_MASK,
                uint32_t(WKL_MBIST_RESULT_PASS), "MBIST_STATUS.RESULT through the TAP");
  test.check_eq(tap.read_ok(WKL_REG_COUNT_MBIST), 1u, "COUNT_MBIST through the TAP");
  test.check_eq(tap.read_ok(WKL_REG_MEM_FAIL_ENTRY), 0u, "empty memory fail FIFO through the TAP");
}
