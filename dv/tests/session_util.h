// Session helpers shared by the top-level tests

#pragma once

#include <cstdint>
#include <random>
#include <sstream>
#include <string>

#include "harness.h"
#include "test_registry.h"
#include "wkl_lbist_regs.h"
#include "wkl_model.h"

namespace wkl::tests {

using model::Config;
using model::Session;

inline std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

// Register access that must succeed
inline void write_ok(TestContext& test, Harness& harness, uint32_t addr, uint32_t data) {
  if (harness.write(addr, data)) test.fail("write to " + hex(addr) + " failed with pslverr");
}

inline uint32_t read_ok(TestContext& test, Harness& harness, uint32_t addr) {
  bool error = false;
  uint32_t value = harness.read(addr, &error);
  if (error) test.fail("read of " + hex(addr) + " failed with pslverr");
  return value;
}

inline uint32_t status_phase(uint32_t status) {
  return WKL_FIELD_GET(status, WKL_STATUS_PHASE_MASK, WKL_STATUS_PHASE_SHIFT);
}

inline uint32_t status_result(uint32_t status) {
  return WKL_FIELD_GET(status, WKL_STATUS_RESULT_MASK, WKL_STATUS_RESULT_SHIFT);
}

// A small session with seeds drawn from the test seed
inline Config small_config(uint64_t seed, uint32_t patterns = 70, uint32_t length = 32) {
  std::mt19937_64 random(seed * 0x9E3779B97F4A7C15ULL + 17);
  Config config;
  config.patterns = patterns;
  config.shift_length = length;
  for (auto& value : config.seeds) value = random();
  return config;
}

// Sets both goldens to the model's fault-free prediction
inline Session predict_passing(TestContext& test, Config& config, const env::ChainSetup& setup) {
  env::ChainSetup clean = setup;
  clean.faults.clear();
  model::Model model(config, clean);
  Session session = model.run();
  config.golden_cluster = session.signature[0];
  config.golden_shared = session.signature[model::kShared];
  model::Model::judge(session, config);
  test.check(session.all_known(), "fault-free model run has an unmasked unknown bit");
  return session;
}

inline Session predict(const Config& config, const env::ChainSetup& setup) {
  model::Model model(config, setup);
  return model.run();
}

// Writes every configuration register
inline void program(TestContext& test, Harness& harness, const Config& config) {
  write_ok(test, harness, WKL_REG_PATTERNS, config.patterns - 1);
  write_ok(test, harness, WKL_REG_SHIFT_LENGTH, config.shift_length - 1);
  write_ok(test, harness, WKL_REG_CLOCK_CFG, config.clock_cfg());
  write_ok(test, harness, WKL_REG_RESEED_CFG, config.reseed_interval);
  write_ok(test, harness, WKL_REG_COMPARE_ENABLE, config.compare_enable);
  write_ok(test, harness, WKL_REG_CAPTURE_ENABLE, config.capture_enable);
  write_ok(test, harness, WKL_REG_MACRO_BOUND, config.macro_bound);
  write_ok(test, harness, WKL_REG_CHECK_CFG,
           config.golden_enable ? WKL_CHECK_CFG_GOLDEN_ENABLE_MASK : 0);
  write_ok(test, harness, WKL_REG_QUIESCE_TIMEOUT, config.quiesce_timeout);
  write_ok(test, harness, WKL_REG_WATCHDOG_LIMIT, config.watchdog_limit);
  for (int seed = 0; seed < model::kSeeds; ++seed) {
    write_ok(test, harness, WKL_REG_SEED_LO(seed), uint32_t(config.seeds[seed]));
    write_ok(test, harness, WKL_REG_SEED_HI(seed), uint32_t(config.seeds[seed] >> 32));
  }
  write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, config.golden_cluster);
  write_ok(test, harness, WKL_REG_GOLDEN_SHARED, config.golden_shared);
  write_ok(test, harness, WKL_REG_STATIC_MASK_CLU(0), uint32_t(config.static_mask_cluster));
  write_ok(test, harness, WKL_REG_STATIC_MASK_CLU(1), uint32_t(config.static_mask_cluster >> 32));
  write_ok(test, harness, WKL_REG_STATIC_MASK_SHR(0), uint32_t(config.static_mask_shared));
  write_ok(test, harness, WKL_REG_STATIC_MASK_SHR(1), uint32_t(config.static_mask_shared >> 32));
  for (int window = 0; window < model::kWindows; ++window) {
    write_ok(test, harness, WKL_REG_WINDOW(window), config.windows[window]);
  }
}

// Writes CTRL.START and returns the edge that ended the access
inline uint64_t start_session(TestContext& test, Harness& harness) {
  ApbHandle transfer = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
  harness.wait(transfer);
  if (transfer->error) test.fail("CTRL.START was refused");
  return transfer->serve_edge;
}

// Steps until lbist_soc_busy falls, returns the edge at which it was seen low
inline uint64_t wait_idle(TestContext& test, Harness& harness, uint64_t max_cycles) {
  if (!harness.step_until([](const Harness& h) { return !h.ports().busy; }, max_cycles)) {
    test.fail("session still busy after " + std::to_string(max_cycles) + " cycles");
  }
  return harness.cycle();
}

inline uint64_t session_cycle_bound(const Config& config) {
  Config copy = config;
  uint64_t settle = std::min<uint32_t>(std::max<uint32_t>(copy.settle & 0x1F, 1), 20);
  return uint64_t(copy.patterns + 1) * 4 * copy.shift_length + uint64_t(copy.patterns) * 2 * settle +
         copy.quiesce_timeout + 4000;
}

// Pops every FIFO entry through the register file
inline std::vector<model::FailEntry> drain_fifo(TestContext& test, Harness& harness, int limit = 128) {
  std::vector<model::FailEntry> entries;
  for (int count = 0; count < limit; ++count) {
    // HI is read only after a valid LO, since a push between the two reads would be
    // popped unseen during a session
    uint32_t lo = read_ok(test, harness, WKL_REG_FAIL_ENTRY_LO);
    if (!(lo & WKL_FAIL_LO_VALID_MASK)) {
      test.check(lo == 0, "FAIL_ENTRY_LO nonzero with the FIFO empty");
      break;
    }
    uint32_t hi = read_ok(test, harness, WKL_REG_FAIL_ENTRY_HI);
    test.check((hi & WKL_FAIL_HI_VALID_MASK) != 0, "FAIL_ENTRY_HI not valid while LO was");
    model::FailEntry entry;
    entry.no_majority = (lo & WKL_FAIL_LO_NO_MAJORITY_MASK) != 0;
    entry.cluster = int(WKL_FIELD_GET(lo, WKL_FAIL_LO_CLUSTER_MASK, WKL_FAIL_LO_CLUSTER_SHIFT));
    entry.mismatch = uint16_t(WKL_FIELD_GET(lo, WKL_FAIL_LO_MISMATCH_MASK, WKL_FAIL_LO_MISMATCH_SHIFT));
    entry.shift = int(WKL_FIELD_GET(lo, WKL_FAIL_LO_SHIFT_MASK, WKL_FAIL_LO_SHIFT_SHIFT));
    entry.pattern = int(WKL_FIELD_GET(hi, WKL_FAIL_HI_PATTERN_MASK, WKL_FAIL_HI_PATTERN_SHIFT));
    entries.push_back(entry);
  }
  return entries;
}

inline std::string describe(const model::FailEntry& entry) {
  std::ostringstream text;
  text << (entry.no_majority ? "no-majority" : "cluster " + std::to_string(entry.cluster))
       << " mismatch " << hex(entry.mismatch) << " pattern " << entry.pattern << " shift "
       << entry.shift;
  return text.str();
}

struct CheckOptions {
  bool signatures = true;  // compare every SIGNATURE whose model value is known
  bool fifo = true;        // pop and compare the FIFO (nothing popped during the session)
  bool history = true;
  bool result = true;
};

// Compares everything a finished session leaves in the registers with the model
inline void check_session(TestContext& test, Harness& harness, const Session& expected,
                          const CheckOptions& options = {}) {
  uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), "STATUS.BUSY still set after the session");
  test.check_eq(status_phase(status), WKL_PHASE_IDLE, "STATUS.PHASE after the session");

  if (options.signatures) {
    for (int partition = 0; partition < model::kPartitions; ++partition) {
      if (!expected.signature_known[partition]) continue;
      test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(partition)), expected.signature[partition],
                    "SIGNATURE" + std::to_string(partition));
    }
  }

  if (options.result) {
    test.check_eq(status_result(status), uint32_t(expected.result), "STATUS.RESULT");
    uint32_t error = read_ok(test, harness, WKL_REG_ERROR);
    test.check_eq(error & WKL_ERROR_ALL_MASK, expected.errors, "ERROR");
    test.check_eq(harness.ports().alarm, error & WKL_ERROR_ALL_MASK, "lbist_soc_alarm against ERROR");
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), uint32_t(expected.failed_clusters), "FENCE");
    test.check_eq(harness.ports().fence, uint32_t(expected.failed_clusters), "lbist_soc_fence");
    test.check((read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK) != 0,
               "IRQ_STATUS.DONE not set after the session");
    test.check_eq((status & WKL_STATUS_NO_MAJORITY_MASK) != 0, expected.no_majority_seen,
                  "STATUS.NO_MAJORITY");
    test.check_eq((status & WKL_STATUS_UNRECORDED_MASK) != 0, expected.unrecorded, "STATUS.UNRECORDED");
    test.check_eq((status & WKL_STATUS_FIFO_OVERFLOW_MASK) != 0,
                  expected.dropped_without_pops() != 0, "STATUS.FIFO_OVERFLOW");
  }

  for (int cluster = 0; cluster < model::kClusters; ++cluster) {
    test.check_eq(read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster)), expected.first_fail[cluster].reg(),
                  "FIRST_FAIL" + std::to_string(cluster));
    uint32_t vote = expected.vote_fail[cluster] < 0
                        ? 0u
                        : WKL_VOTE_FAIL_VALID_MASK | uint32_t(expected.vote_fail[cluster]);
    test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster)), vote,
                  "VOTE_FAIL" + std::to_string(cluster));
  }

  if (options.history) {
    uint32_t hist_status = read_ok(test, harness, WKL_REG_HIST_STATUS);
    uint32_t expected_status = uint32_t(expected.history_count) |
                               (expected.unrecorded ? WKL_HIST_STATUS_UNRECORDED_MASK : 0);
    test.check_eq(hist_status, expected_status, "HIST_STATUS");
    for (int word = 0; word < 4; ++word) {
      test.check_eq(read_ok(test, harness, WKL_REG_HIST_NO_MAJORITY(word)), expected.history_no_majority[word],
                    "HIST_NO_MAJORITY" + std::to_string(word));
    }
    for (int index = 0; index < expected.history_count; ++index) {
      const model::Interval& interval = expected.intervals[index];
      if (!interval.known) continue;
      write_ok(test, harness, WKL_REG_HIST_INDEX, uint32_t(index));
      test.check_eq(read_ok(test, harness, WKL_REG_HIST_DATA_LO), interval.no_majority ? 0u : interval.majority,
                    "HIST_DATA_LO of entry " + std::to_string(index));
      test.check_eq(read_ok(test, harness, WKL_REG_HIST_DATA_HI), interval.snapshot[model::kShared],
                    "HIST_DATA_HI of entry " + std::to_string(index));
    }
  }

  if (options.fifo) {
    uint32_t fail_status = read_ok(test, harness, WKL_REG_FAIL_STATUS);
    std::vector<model::FailEntry> fifo = expected.fifo_without_pops();
    test.check_eq(WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_COUNT_MASK, WKL_FAIL_STATUS_COUNT_SHIFT),
                  uint32_t(fifo.size()), "FAIL_STATUS entries");
    test.check_eq(WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_DROPPED_MASK, WKL_FAIL_STATUS_DROPPED_SHIFT),
                  expected.dropped_without_pops(), "FAIL_STATUS dropped");
    std::vector<model::FailEntry> seen = drain_fifo(test, harness);
    test.check_eq(seen.size(), fifo.size(), "entries popped from the fail FIFO");
    test.check_eq(read_ok(test, harness, WKL_REG_FAIL_ENTRY_HI), 0u, "FAIL_ENTRY_HI with the FIFO empty");
    test.check_eq(read_ok(test, harness, WKL_REG_FAIL_ENTRY_LO), 0u, "FAIL_ENTRY_LO with the FIFO empty");
    for (size_t index = 0; index < fifo.size(); ++index) {
      if (!(seen[index] == fifo[index])) {
        test.fail("fail entry " + std::to_string(index) + ": expected " + describe(fifo[index]) + ", seen " +
                  describe(seen[index]));
      }
    }
  }
}

// The accelerator model saw no breach of the integration or session rules
inline void check_accelerator(TestContext& test, Harness& harness) {
  const AcceleratorModel& accel = harness.accel();
  if (accel.errors() != 0) {
    std::string text = "accelerator model saw " + std::to_string(accel.errors()) + " rule breaches";
    if (!accel.messages().empty()) text += ", first: " + accel.messages().front();
    test.fail(text);
  }
}

// Runs one session from configuration to the end, returning the start edge and the end edge
struct RunTimes {
  uint64_t start = 0;
  uint64_t end = 0;
};

inline RunTimes run_session(TestContext& test, Harness& harness, const Config& config) {
  program(test, harness, config);
  RunTimes times;
  times.start = start_session(test, harness);
  times.end = wait_idle(test, harness, session_cycle_bound(config));
  return times;
}

}  // namespace wkl::tests
