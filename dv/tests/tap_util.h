// Register access and session checks through the TAP, hybrid build

#pragma once

#include <deque>
#include <vector>

#include "session_util.h"
#include "tap_bfm.h"

namespace wkl::tests {

constexpr uint32_t kRegCompCfg = 0x0A0;
constexpr uint32_t kRegChanClusterEnable = 0x0A4;
constexpr uint32_t kBuildHybrid = 0x04001101;

inline uint32_t tap_status_phase(uint32_t status) {
  return (status & kTapStatusPhaseMask) >> kTapStatusPhaseShift;
}

inline uint32_t tap_status_result(uint32_t status) {
  return (status & kTapStatusResultMask) >> kTapStatusResultShift;
}

// Every configuration register of a session, written through the TAP
inline void program_tap(TapBfm& tap, const Config& config) {
  tap.write_ok(WKL_REG_PATTERNS, config.patterns - 1);
  tap.write_ok(WKL_REG_SHIFT_LENGTH, config.shift_length - 1);
  tap.write_ok(WKL_REG_CLOCK_CFG, config.clock_cfg());
  tap.write_ok(WKL_REG_RESEED_CFG, config.reseed_interval);
  tap.write_ok(WKL_REG_COMPARE_ENABLE, config.compare_enable);
  tap.write_ok(WKL_REG_CAPTURE_ENABLE, config.capture_enable);
  tap.write_ok(WKL_REG_MACRO_BOUND, config.macro_bound);
  tap.write_ok(WKL_REG_CHECK_CFG, config.golden_enable ? WKL_CHECK_CFG_GOLDEN_ENABLE_MASK : 0);
  tap.write_ok(WKL_REG_QUIESCE_TIMEOUT, config.quiesce_timeout);
  tap.write_ok(WKL_REG_WATCHDOG_LIMIT, config.watchdog_limit);
  for (int seed = 0; seed < model::kSeeds; ++seed) {
    tap.write_ok(WKL_REG_SEED_LO(seed), uint32_t(config.seeds[seed]));
    tap.write_ok(WKL_REG_SEED_HI(seed), uint32_t(config.seeds[seed] >> 32));
  }
  tap.write_ok(WKL_REG_GOLDEN_CLUSTER, config.golden_cluster);
  tap.write_ok(WKL_REG_GOLDEN_SHARED, config.golden_shared);
  tap.write_ok(WKL_REG_STATIC_MASK_CLU(0), uint32_t(config.static_mask_cluster));
  tap.write_ok(WKL_REG_STATIC_MASK_CLU(1), uint32_t(config.static_mask_cluster >> 32));
  tap.write_ok(WKL_REG_STATIC_MASK_SHR(0), uint32_t(config.static_mask_shared));
  tap.write_ok(WKL_REG_STATIC_MASK_SHR(1), uint32_t(config.static_mask_shared >> 32));
  for (int window = 0; window < model::kWindows; ++window)
    tap.write_ok(WKL_REG_WINDOW(window), config.windows[window]);
}

// Polls the STATUS TDR until BUSY is clear, and returns the last capture
inline uint32_t wait_idle_tap(TestContext& test, TapBfm& tap, int max_polls) {
  for (int count = 0; count < max_polls; ++count) {
    uint32_t status = tap.status_tdr();
    if (!(status & kTapStatusBusy)) return status;
    tap.idle(32);
  }
  test.fail("STATUS TDR still BUSY after " + std::to_string(max_polls) + " polls");
}

inline model::FailEntry decode_entry(uint32_t lo, uint32_t hi) {
  model::FailEntry entry;
  entry.no_majority = (lo & WKL_FAIL_LO_NO_MAJORITY_MASK) != 0;
  entry.cluster = int(WKL_FIELD_GET(lo, WKL_FAIL_LO_CLUSTER_MASK, WKL_FAIL_LO_CLUSTER_SHIFT));
  entry.mismatch = uint16_t(WKL_FIELD_GET(lo, WKL_FAIL_LO_MISMATCH_MASK, WKL_FAIL_LO_MISMATCH_SHIFT));
  entry.shift = int(WKL_FIELD_GET(lo, WKL_FAIL_LO_SHIFT_MASK, WKL_FAIL_LO_SHIFT_SHIFT));
  entry.pattern = int(WKL_FIELD_GET(hi, WKL_FAIL_HI_PATTERN_MASK, WKL_FAIL_HI_PATTERN_SHIFT));
  return entry;
}

// Everything a finished session leaves in the registers, read through the TAP alone
inline void check_session_tap(TestContext& test, TapBfm& tap, const Session& expected) {
  const uint32_t status = tap.read_ok(WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), "STATUS.BUSY through the TAP after the session");
  test.check_eq(status_result(status), uint32_t(expected.result), "STATUS.RESULT through the TAP");
  test.check_eq(tap.read_ok(WKL_REG_ERROR) & WKL_ERROR_ALL_MASK, expected.errors, "ERROR through the TAP");
  test.check_eq(tap.read_ok(WKL_REG_FENCE), uint32_t(expected.failed_clusters), "FENCE through the TAP");
  for (int partition = 0; partition < model::kPartitions; ++partition) {
    if (!expected.signature_known[partition]) continue;
    test.check_eq(tap.read_ok(WKL_REG_SIGNATURE(partition)), expected.signature[partition],
                  "SIGNATURE" + std::to_string(partition) + " through the TAP");
  }
  for (int cluster = 0; cluster < model::kClusters; ++cluster) {
    test.check_eq(tap.read_ok(WKL_REG_FIRST_FAIL(cluster)), expected.first_fail[cluster].reg(),
                  "FIRST_FAIL" + std::to_string(cluster) + " through the TAP");
    const uint32_t vote = expected.vote_fail[cluster] < 0
                              ? 0u
                              : WKL_VOTE_FAIL_VALID_MASK | uint32_t(expected.vote_fail[cluster]);
    test.check_eq(tap.read_ok(WKL_REG_VOTE_FAIL(cluster)), vote,
                  "VOTE_FAIL" + std::to_string(cluster) + " through the TAP");
  }

  // History through the TAP's own index
  const uint32_t hist_status = uint32_t(expected.history_count) |
                               (expected.unrecorded ? WKL_HIST_STATUS_UNRECORDED_MASK : 0);
  test.check_eq(tap.read_ok(WKL_REG_HIST_STATUS), hist_status, "HIST_STATUS through the TAP");
  for (int index = 0; index < expected.history_count; ++index) {
    const model::Interval& interval = expected.intervals[index];
    if (!interval.known) continue;
    tap.write_ok(WKL_REG_HIST_INDEX, uint32_t(index));
    test.check_eq(tap.read_ok(WKL_REG_HIST_DATA_LO), interval.no_majority ? 0u : interval.majority,
                  "HIST_DATA_LO of entry " + std::to_string(index) + " through the TAP");
    test.check_eq(tap.read_ok(WKL_REG_HIST_DATA_HI), interval.snapshot[model::kShared],
                  "HIST_DATA_HI of entry " + std::to_string(index) + " through the TAP");
  }

  // Fail FIFO, LO then HI
  const std::vector<model::FailEntry> fifo = expected.fifo_without_pops();
  const uint32_t fail_status = tap.read_ok(WKL_REG_FAIL_STATUS);
  test.check_eq(WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_COUNT_MASK, WKL_FAIL_STATUS_COUNT_SHIFT),
                uint32_t(fifo.size()), "FAIL_STATUS entries through the TAP");
  test.check_eq(WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_DROPPED_MASK, WKL_FAIL_STATUS_DROPPED_SHIFT),
                expected.dropped_without_pops(), "FAIL_STATUS dropped through the TAP");
  for (size_t index = 0; index <= fifo.size(); ++index) {
    const uint32_t lo = tap.read_ok(WKL_REG_FAIL_ENTRY_LO);
    const uint32_t hi = tap.read_ok(WKL_REG_FAIL_ENTRY_HI);
    if (index == fifo.size()) {
      test.check_eq(lo, 0u, "FAIL_ENTRY_LO through the TAP with the FIFO empty");
      test.check_eq(hi, 0u, "FAIL_ENTRY_HI through the TAP with the FIFO empty");
      break;
    }
    test.check_eq(lo, fifo[index].lo(), "FAIL_ENTRY_LO of entry " + std::to_string(index) + " through the TAP");
    test.check_eq(hi, fifo[index].hi(), "FAIL_ENTRY_HI of entry " + std::to_string(index) + " through the TAP");
  }
}

}  // namespace wkl::tests
