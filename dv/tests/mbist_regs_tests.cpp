// MBIST registers and session control at the ports, with fault-free memories

#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// March C- as the MARCH_ELEM reset values, elements 6 and 7 up r0
constexpr uint32_t kMarchReset[WKL_MARCH_ELEMENTS] = {0x101, 0xC02, 0x602, 0xC0A, 0x60A, 0x1, 0x1, 0x1};

void expect_error(TestContext& test, bool error, const std::string& what) {
  test.check(error, what + " without pslverr");
}

// Runs one session to IDLE, sampling the MBIST phases and the partition controls
struct MbistWatch {
  bool march = false;
  bool collect = false;
  bool commit = false;
  bool force_held = true;
  bool scan_low = true;
};

MbistWatch watch_session(TestContext& test, Harness& harness) {
  MbistWatch watch;
  for (int read = 0; read < 2000; ++read) {
    const uint32_t status = harness.read(WKL_REG_STATUS);
    if (!(status & WKL_STATUS_BUSY_MASK)) break;
    const uint32_t phase = status_phase(status);
    watch.march |= phase == WKL_PHASE_MARCH;
    watch.collect |= phase == WKL_PHASE_COLLECT;
    watch.commit |= phase == WKL_PHASE_COMMIT;
    if ((phase == WKL_PHASE_MARCH || phase == WKL_PHASE_COLLECT) && harness.ports().pe_clk_force != 0xFFFFu) {
      watch.force_held = false;
    }
    if (harness.ports().part_se != 0) watch.scan_low = false;
  }
  test.check(!(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_BUSY_MASK), "MBIST session did not end");
  return watch;
}

}  // namespace

WKL_TEST(mbist_registers) {
  Harness harness(test);
  harness.reset(3);
  bool error = false;

  // Reset values and stored saturation
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_CFG), 0x11u, "MBIST_CFG reset");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_DEPTH), 0x0FFF0FFFu, "MBIST_DEPTH reset");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_POS_CLU), 0xFFFFFFFFu, "MBIST_POS_CLU reset");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_POS_SHR), 0xFFFFFFFFu, "MBIST_POS_SHR reset");
  test.check_eq(read_ok(test, harness, WKL_REG_MARCH_LENGTH), 6u, "MARCH_LENGTH reset");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_STATUS), 0u, "MBIST_STATUS reset");
  for (int element = 0; element < int(WKL_MARCH_ELEMENTS); ++element) {
    test.check_eq(read_ok(test, harness, WKL_REG_MARCH_ELEM(element)), kMarchReset[element],
                  "MARCH_ELEM" + std::to_string(element) + " reset");
  }
  write_ok(test, harness, WKL_REG_MARCH_LENGTH, 0);
  test.check_eq(read_ok(test, harness, WKL_REG_MARCH_LENGTH), 1u, "MARCH_LENGTH 0 stored as 1");
  write_ok(test, harness, WKL_REG_MARCH_LENGTH, 15);
  test.check_eq(read_ok(test, harness, WKL_REG_MARCH_LENGTH), 8u, "MARCH_LENGTH 15 stored as 8");
  write_ok(test, harness, WKL_REG_MARCH_ELEM(7), 0xFFFFFFFFu);
  test.check_eq(read_ok(test, harness, WKL_REG_MARCH_ELEM(7)), 0x000FFF1Eu, "MARCH_ELEM OPS 7 stored as 6");
  write_ok(test, harness, WKL_REG_MARCH_ELEM(7), 0);
  test.check_eq(read_ok(test, harness, WKL_REG_MARCH_ELEM(7)), 1u, "MARCH_ELEM OPS 0 stored as 1");
  write_ok(test, harness, WKL_REG_MARCH_ELEM(7), kMarchReset[7]);
  write_ok(test, harness, WKL_REG_MARCH_LENGTH, 6);
  write_ok(test, harness, WKL_REG_MBIST_CFG, 0xFFFFFFFFu);
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_CFG), 0xF3u, "MBIST_CFG fields");
  write_ok(test, harness, WKL_REG_MBIST_CFG, 0x11);

  // Gaps, read-only registers and a CHAIN_CTRL write with both operations
  for (uint32_t addr : {0x46Cu, 0x49Cu, 0x4ACu}) {
    harness.read(addr, &error);
    expect_error(test, error, "read of unmapped " + hex(addr));
  }
  for (uint32_t addr : {WKL_REG_MBIST_FAIL_MAP(0), WKL_REG_MEM_FAIL_STATUS, WKL_REG_MEM_FAIL_ENTRY,
                        WKL_REG_MBIST_STATUS, WKL_REG_COUNT_MBIST}) {
    expect_error(test, harness.write(addr, 1), "write to read-only " + hex(addr));
  }
  expect_error(test, harness.write(WKL_REG_CHAIN_CTRL, WKL_CHAIN_CTRL_CAPTURE_MASK | WKL_CHAIN_CTRL_UPDATE_MASK),
               "CHAIN_CTRL with capture and update");

  // The compare rule does not apply to an MBIST start, and both start bits fail
  write_ok(test, harness, WKL_REG_MBIST_DEPTH, 0x000F000F);
  write_ok(test, harness, WKL_REG_COMPARE_ENABLE, 0x3);
  write_ok(test, harness, WKL_REG_CHECK_CFG, 0);
  expect_error(test, harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "LBIST start with two clusters compared");
  expect_error(test, harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK | WKL_CTRL_MBIST_START_MASK),
               "START and MBIST_START together");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, "COUNT_RUN after refused starts");
  test.check(!harness.write(WKL_REG_CTRL, WKL_CTRL_MBIST_START_MASK), "MBIST start refused");
  harness.read(WKL_REG_STATUS);
  expect_error(test, harness.write(WKL_REG_MBIST_CFG, 0x13), "MBIST_CFG write during a session");
  const MbistWatch watch = watch_session(test, harness);
  test.check(watch.march && watch.collect && watch.commit, "MARCH, COLLECT and COMMIT not all seen");
  test.check(watch.force_held, "PE clock force not on in every cluster after HOLD");
  test.check(watch.scan_low, "scan enable high in an MBIST session");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_CFG), 0x11u, "MBIST_CFG after a locked write");
  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check(status & WKL_STATUS_MBIST_MASK, "STATUS.MBIST clear after an MBIST session");
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_PASS), "STATUS.RESULT");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_STATUS) & WKL_MBIST_STATUS_RESULT_MASK,
                uint32_t(WKL_MBIST_RESULT_PASS), "MBIST_STATUS.RESULT");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_MBIST), 1u, "COUNT_MBIST");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, "ERROR after a passing MBIST session");
  test.check_eq(harness.ports().pe_clk_force, 0u, "PE clock force after the session");

  // A chain shift keeps the block busy: starts, chain writes and CHAIN_SELECT fail
  test.check(!harness.write(WKL_REG_CHAIN_DATA, 0x12345678u), "CHAIN_DATA write refused");
  test.check(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_CHAIN_BUSY_MASK, "CHAIN_BUSY clear during a shift");
  expect_error(test, harness.write(WKL_REG_CTRL, WKL_CTRL_MBIST_START_MASK), "MBIST start during a chain shift");
  expect_error(test, harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "LBIST start during a chain shift");
  expect_error(test, harness.write(WKL_REG_CHAIN_SELECT, 3), "CHAIN_SELECT during a chain shift");
  expect_error(test, harness.write(WKL_REG_CHAIN_DATA, 1), "CHAIN_DATA during a chain shift");
  harness.step(80);
  test.check(!(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_CHAIN_BUSY_MASK), "CHAIN_BUSY after the shift");
  test.check(!harness.write(WKL_REG_CHAIN_SELECT, 3), "CHAIN_SELECT refused after the shift");
  test.check_eq(read_ok(test, harness, WKL_REG_CHAIN_SELECT), 3u, "CHAIN_SELECT");
  write_ok(test, harness, WKL_REG_CHAIN_SELECT, 0);

  // An abort in MARCH ends the session aborted with ERROR.ABORT
  test.check(!harness.write(WKL_REG_CTRL, WKL_CTRL_MBIST_START_MASK), "second MBIST start refused");
  for (int read = 0; read < 200 && status_phase(harness.read(WKL_REG_STATUS)) != WKL_PHASE_MARCH; ++read) {
  }
  test.check(!harness.write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK), "abort write failed");
  wait_idle(test, harness, 2000);
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_STATUS) & WKL_MBIST_STATUS_RESULT_MASK,
                uint32_t(WKL_MBIST_RESULT_ABORTED), "MBIST_STATUS.RESULT after an abort");
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                "STATUS.RESULT after an abort");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), uint32_t(WKL_ERROR_ABORT_MASK), "ERROR after an abort");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT");

  // MBIST_SCHED.EVERY 2 makes every second scheduled start an MBIST session
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_MBIST_SCHED, 2);
  write_ok(test, harness, WKL_REG_COMPARE_ENABLE, 0xFFFF);
  write_ok(test, harness, WKL_REG_PATTERNS, 1);
  write_ok(test, harness, WKL_REG_SHIFT_LENGTH, 3);
  write_ok(test, harness, WKL_REG_COUNTER_CLEAR, 0x7F);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_MBIST), 0u, "COUNT_MBIST cleared");
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 3000);
  harness.step(4 * 3000 + 100);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  wait_idle(test, harness, 4000);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 4u, "scheduled starts");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_MBIST), 2u, "scheduled MBIST starts");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_SKIP), 0u, "scheduled starts skipped");
  test.check_eq(read_ok(test, harness, WKL_REG_MBIST_SCHED), 2u, "MBIST_SCHED");
  test.check(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_MBIST_MASK, "last scheduled session not MBIST");
}
