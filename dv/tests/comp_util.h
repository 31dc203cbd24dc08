// Helpers for the compressed-session tests of the hybrid build

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "session_util.h"
#include "tester_bfm.h"
#include "wkl_model_comp.h"

namespace wkl::tests {

using model::CompConfig;
using model::CompSession;

constexpr uint32_t kRegCompCfg = WKL_REG_COMP_CFG;
constexpr uint32_t kRegChanClusterEnable = WKL_REG_CHAN_CLUSTER_ENABLE;
constexpr uint32_t kPhaseSync = WKL_PHASE_SYNC;

// Counters and sticky state around one session
struct Snapshot {
  uint32_t run = 0;
  uint32_t fail = 0;
  uint32_t abort = 0;
  uint32_t error = 0;
  uint32_t fence = 0;
};

inline Snapshot take_snapshot(TestContext& test, Harness& harness) {
  Snapshot snapshot;
  snapshot.run = read_ok(test, harness, WKL_REG_COUNT_RUN);
  snapshot.fail = read_ok(test, harness, WKL_REG_COUNT_FAIL);
  snapshot.abort = read_ok(test, harness, WKL_REG_COUNT_ABORT);
  snapshot.error = read_ok(test, harness, WKL_REG_ERROR);
  snapshot.fence = read_ok(test, harness, WKL_REG_FENCE);
  return snapshot;
}

// A short compressed configuration with random seeds (which must not act)
inline CompConfig comp_config(uint64_t seed, uint32_t patterns, uint32_t length, uint32_t entries = 1,
                              uint32_t init = 4, uint32_t settle = 8) {
  CompConfig config;
  config.base = small_config(seed, patterns, length);
  config.base.settle = settle;
  config.mask_entries = entries;
  config.init_cycles = init;
  return config;
}

// Random words for every period of the session and a few more, with the start word at 0
inline std::vector<uint16_t> random_words(const CompConfig& config, uint64_t seed) {
  std::mt19937_64 random(seed * 0x2545F4914F6CDD1DULL + 3);
  std::vector<uint16_t> words(model::comp_schedule(config).size() + 16);
  for (auto& word : words) word = uint16_t(random());
  words[0] = model::kStartWord;
  return words;
}

// Writes a mask-stream entry into the words of mask period 2e and 2e + 1 of one frame
inline void put_mask_entry(const CompConfig& config, std::vector<uint16_t>& words, int pass, int entry,
                           uint32_t value) {
  const auto periods = model::comp_schedule(config);
  int placed = 0;
  for (size_t index = 0; index < periods.size(); ++index) {
    const model::Period& period = periods[index];
    if (period.kind != model::PeriodKind::kMask || period.pass != pass) continue;
    if (period.index == 2 * entry) {
      words[index + 1] = uint16_t(value);
      ++placed;
    }
    if (period.index == 2 * entry + 1) {
      words[index + 1] = uint16_t(value >> 16);
      ++placed;
    }
  }
  if (placed != 2) throw TestFailure("no mask periods for entry " + std::to_string(entry) + " of pass " +
                                     std::to_string(pass));
}

// Mask window entry image
inline uint32_t window_entry(bool shared, int chain, int first, int last) {
  return 1u | (shared ? 2u : 0u) | (uint32_t(chain & 0x3F) << 2) | (uint32_t(first & 0xFF) << 8) |
         (uint32_t(last & 0xFF) << 16);
}

inline void program_comp(TestContext& test, Harness& harness, const CompConfig& config) {
  program(test, harness, config.base);
  write_ok(test, harness, kRegCompCfg, config.comp_cfg());
  write_ok(test, harness, kRegChanClusterEnable, config.chan_cluster_enable);
}

inline uint64_t comp_cycle_bound(const CompConfig& config) {
  return uint64_t(model::comp_schedule(config).size()) * 4 + config.base.quiesce_timeout + 20000;
}

// What a compressed session that ran to its end must leave: result pass, no new error
// class, fence and fail count unchanged, one more run, MISRs and the compare as SEED
// cleared them
inline void check_comp_end(TestContext& test, Harness& harness, const Snapshot& before, const std::string& what) {
  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), what + ": STATUS.BUSY after the session");
  test.check_eq(status_phase(status), WKL_PHASE_IDLE, what + ": STATUS.PHASE");
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_PASS), what + ": STATUS.RESULT");
  test.check_eq(status & (WKL_STATUS_FIFO_OVERFLOW_MASK | WKL_STATUS_NO_MAJORITY_MASK | WKL_STATUS_UNRECORDED_MASK),
                0u, what + ": STATUS bits 11 to 13");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), before.error, what + ": ERROR");
  test.check_eq(harness.ports().alarm, before.error & WKL_ERROR_ALL_MASK, what + ": lbist_soc_alarm");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), before.fence, what + ": FENCE");
  test.check_eq(harness.ports().fence, before.fence, what + ": lbist_soc_fence");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), before.run + 1, what + ": COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), before.fail, what + ": COUNT_FAIL");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort, what + ": COUNT_ABORT");
  test.check((read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK) != 0,
             what + ": IRQ_STATUS.DONE not set");
  for (int partition = 0; partition < model::kPartitions; ++partition)
    test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(partition)), 0u,
                  what + ": SIGNATURE" + std::to_string(partition));
  for (int cluster = 0; cluster < model::kClusters; ++cluster) {
    test.check_eq(read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster)), 0u,
                  what + ": FIRST_FAIL" + std::to_string(cluster));
    test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster)), 0u,
                  what + ": VOTE_FAIL" + std::to_string(cluster));
  }
  test.check_eq(read_ok(test, harness, WKL_REG_HIST_STATUS), 0u, what + ": HIST_STATUS");
  test.check_eq(read_ok(test, harness, WKL_REG_FAIL_STATUS), 0u, what + ": FAIL_STATUS");
  test.check_eq(read_ok(test, harness, WKL_REG_FAIL_ENTRY_LO), 0u, what + ": FAIL_ENTRY_LO");
}

struct CompRun {
  CompSession expected;
  uint64_t start = 0;
  uint64_t z = 0;
  uint64_t end = 0;
  uint64_t words_compared = 0;
  uint64_t unknown_bits = 0;
};

struct CompRunOptions {
  uint64_t sync_delay = 0;
  bool check_end = true;
  bool program = true;
  // Called once the start word is placed, to add checks on the grid
  std::function<void(Harness&, const TesterBfm&)> on_sync;
};

// Programs and runs one compressed session with the tester BFM, and checks every
// channel word, the strobe and the pulses against the model, then the end state
inline CompRun run_comp_session(TestContext& test, Harness& harness, const CompConfig& config,
                                const std::vector<uint16_t>& words, const std::string& what,
                                const CompRunOptions& options = {}) {
  CompRun run;
  model::CompModel model(config, harness.setup());
  run.expected = model.run(words);
  if (options.program) program_comp(test, harness, config);
  const Snapshot before = take_snapshot(test, harness);
  {
    TesterBfm bfm(harness, config, run.expected, words);
    run.start = start_session(test, harness);
    run.z = bfm.sync(options.sync_delay);
    test.check(run.z != 0, what + ": the session never reached SYNC");
    if (options.on_sync) options.on_sync(harness, bfm);
    run.end = wait_idle(test, harness, comp_cycle_bound(config));
    harness.step(12);
    try {
      bfm.check(test);
    } catch (const TestFailure& failure) {
      test.fail(what + ": " + failure.what());
    }
    run.words_compared = bfm.words_compared();
    run.unknown_bits = bfm.unknown_bits_skipped();
  }
  if (options.check_end) check_comp_end(test, harness, before, what);
  return run;
}

// Channel words of two predictions that differ in a bit both know
inline bool channels_differ(const CompSession& first, const CompSession& second) {
  for (size_t pass = 0; pass < first.channel.size(); ++pass) {
    for (size_t cycle = 0; cycle < first.channel[pass].size(); ++cycle) {
      const uint16_t known = uint16_t(~(first.channel_unknown[pass][cycle] | second.channel_unknown[pass][cycle]));
      if ((first.channel[pass][cycle] ^ second.channel[pass][cycle]) & known) return true;
    }
  }
  return false;
}

inline uint64_t unknown_channel_bits(const CompSession& session) {
  uint64_t bits = 0;
  for (const auto& pass : session.channel_unknown)
    for (uint16_t word : pass) bits += uint64_t(__builtin_popcount(word));
  return bits;
}

}  // namespace wkl::tests
