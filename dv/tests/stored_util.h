// Helpers for the stored-pattern session tests: registers, images, runs and checks

#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "axi_slave.h"
#include "session_util.h"
#include "stored_image.h"
#include "wkl_model_stored.h"

namespace wkl::tests {

using model::StoredCause;
using model::StoredPrediction;

// Registers and fields of stored-pattern sessions, at their offsets in the interface
// specification
constexpr uint32_t kRegImageBaseLo = 0x4C0;
constexpr uint32_t kRegImageBaseHi = 0x4C4;
constexpr uint32_t kRegImageSize = 0x4C8;
constexpr uint32_t kRegImageCfg = 0x4CC;
constexpr uint32_t kRegImageStatus = 0x4D0;
constexpr uint32_t kRegImageBadAddrLo = 0x4D4;
constexpr uint32_t kRegImageBadAddrHi = 0x4D8;
constexpr uint32_t kRegSkipPeriods = 0x4DC;
constexpr uint32_t kRegStoredSched = 0x4E0;
constexpr uint32_t kCtrlStoredStart = 1u << 3;
constexpr uint32_t kStoredErrorSignature = 1u << 0;
constexpr uint32_t kStoredErrorParity = 1u << 1;
constexpr uint32_t kStoredErrorWatchdog = 1u << 2;
constexpr uint32_t kStoredErrorAbort = 1u << 3;
constexpr uint32_t kStoredErrorImage = 1u << 5;
constexpr uint32_t kStoredErrorClasses = 0x3F;
constexpr uint32_t kIrqEnableImage = 1u << 6;
constexpr uint32_t kImageStatusCause = 0xF;
constexpr uint32_t kImageStatusDrain = 1u << 8;
constexpr uint32_t kImageStatusBusReset = 1u << 9;
constexpr uint32_t kImageStatusHeaderOk = 1u << 10;
constexpr uint32_t kStatusStored = 1u << 17;
constexpr uint32_t kStatusStoredAllowed = 1u << 18;
constexpr uint32_t kPhaseHeader = 14;
constexpr uint32_t kPhaseFill = 15;
constexpr uint64_t kStoredSafeBound = 192;

// An image base in the middle of a 40-bit space, 8-byte aligned and 72 bytes short of a
// 4 KB boundary, so that the header is cut into two bursts there
constexpr uint64_t kStoredBase = 0x00A5'C3E0'0FB8ull;

// One stored-pattern session: registers, image and window
struct StoredCase {
  Config config;
  StoredImage image;
  model::StoredWindow window;
  uint32_t image_cfg = 0;
};

// Register configuration for an image, with random seeds and goldens (which must not act)
inline Config stored_registers(uint64_t seed, uint32_t patterns, uint32_t length) {
  Config config = small_config(seed, patterns, length);
  std::mt19937_64 random(seed * 31 + 7);
  config.golden_cluster = uint32_t(random());
  config.golden_shared = uint32_t(random());
  config.settle = 1 + uint32_t(random() % 20);
  config.watchdog_limit = 0x4000;
  return config;
}

inline model::StoredWindow stored_window_of(const StoredImage& image, uint64_t base = kStoredBase) {
  return {base, image.bytes(), 40};
}

inline StoredPrediction predict_stored(const StoredCase& run, const env::ChainSetup& setup, int fault_start = 0) {
  model::StoredModel model(run.config, setup, run.image.words, run.window);
  model.set_fault_start(fault_start);
  return model.run();
}

// Writes the trailer's goldens from the model's fault-free prediction and reseals
inline StoredPrediction seal_passing(TestContext& test, StoredCase& run, const env::ChainSetup& setup) {
  env::ChainSetup clean = setup;
  clean.faults.clear();
  StoredPrediction first = predict_stored(run, clean);
  test.check(first.header_check == StoredCause::kNone, "the model refuses the image's header");
  test.check(first.bad_record < 0, "the image has a bad record");
  test.check(first.session.all_known(), "fault-free stored session has an unmasked unknown bit");
  run.image.set_goldens(first.session.signature[0], first.session.signature[model::kShared]);
  run.image.seal_crc();
  StoredPrediction second = predict_stored(run, clean);
  test.check(second.session.result == model::kResultPass, "the sealed image does not pass in the model");
  return second;
}

// A case with random init and shift words, E mask entries of 0 and goldens that pass
inline StoredCase passing_case(TestContext& test, const env::ChainSetup& setup, const Config& config, uint32_t init,
                               uint32_t entries, uint64_t seed, uint64_t base = kStoredBase) {
  StoredCase run;
  run.config = config;
  run.image = make_stored_image(stored_header(config, init, entries), seed);
  run.window = stored_window_of(run.image, base);
  seal_passing(test, run, setup);
  return run;
}

// Every register of the session and the image window; the image goes into the memory
inline void program_stored(TestContext& test, Harness& harness, const StoredCase& run) {
  program(test, harness, run.config);
  write_ok(test, harness, kRegImageBaseLo, uint32_t(run.window.base));
  write_ok(test, harness, kRegImageBaseHi, uint32_t(run.window.base >> 32));
  write_ok(test, harness, kRegImageSize, uint32_t(run.window.size));
  write_ok(test, harness, kRegImageCfg, run.image_cfg);
  harness.axi().load(run.window.base, run.image.words);
}

// Clears the sticky state that a check compares with one session's outcome
inline void clear_outcome(TestContext& test, Harness& harness) {
  write_ok(test, harness, WKL_REG_ERROR, kStoredErrorClasses);
  write_ok(test, harness, WKL_REG_FENCE, 0xFFFF);
  write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
}

// Writes CTRL.STORED_START and returns the edge that served it
inline uint64_t start_stored(TestContext& test, Harness& harness) {
  ApbHandle transfer = harness.queue_write(WKL_REG_CTRL, kCtrlStoredStart);
  harness.wait(transfer);
  if (transfer->error) {
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    test.fail("CTRL.STORED_START was refused, STATUS " + hex(status) + ", IMAGE_STATUS " +
              hex(read_ok(test, harness, kRegImageStatus)));
  }
  return transfer->serve_edge;
}

inline bool try_start_stored(Harness& harness) {
  ApbHandle transfer = harness.queue_write(WKL_REG_CTRL, kCtrlStoredStart);
  harness.wait(transfer);
  return !transfer->error;
}

// Cycles a session can take with a memory of the given latency, skips included
inline uint64_t stored_cycle_bound(const StoredCase& run, uint64_t latency = 1) {
  const StoredHeader& header = run.image.header;
  const uint64_t periods = uint64_t(header.patterns) * (2 * header.mask_entries + header.init_cycles + header.shift_length) +
                           2 * header.mask_entries + header.shift_length;
  const uint64_t nominal = 4 * periods + uint64_t(header.patterns) * 48 + run.config.quiesce_timeout + 4000;
  // Eight bursts of 16 beats per latency at most, four periods per channel word
  const uint64_t starved = (run.image.words.size() / 128 + 2) * (latency + 200);
  return 2 * nominal + 4 * starved;
}

inline uint64_t bad_address(TestContext& test, Harness& harness) {
  return uint64_t(read_ok(test, harness, kRegImageBadAddrLo)) |
         (uint64_t(read_ok(test, harness, kRegImageBadAddrHi)) << 32);
}

// Steps until IMAGE_STATUS.DRAIN is low, reading it through APB
inline void wait_drained(TestContext& test, Harness& harness, uint64_t max_cycles) {
  const uint64_t limit = harness.cycle() + max_cycles;
  while (read_ok(test, harness, kRegImageStatus) & kImageStatusDrain) {
    if (harness.cycle() > limit) test.fail("IMAGE_STATUS.DRAIN still high after " + std::to_string(max_cycles) + " cycles");
    harness.step(16);
  }
}

struct StoredCounters {
  uint32_t run = 0;
  uint32_t fail = 0;
  uint32_t abort = 0;
};

inline StoredCounters stored_counters(TestContext& test, Harness& harness) {
  return {read_ok(test, harness, WKL_REG_COUNT_RUN), read_ok(test, harness, WKL_REG_COUNT_FAIL),
          read_ok(test, harness, WKL_REG_COUNT_ABORT)};
}

// What the image registers, the counters and the response path hold after a stored
// session that the model predicts in full
inline void check_stored_end(TestContext& test, Harness& harness, uint64_t base, const StoredPrediction& expected,
                             const StoredCounters& before, const std::string& what, bool response = true) {
  const Session& session = expected.session;
  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), what + ": STATUS.BUSY after the session");
  test.check_eq(status_phase(status), WKL_PHASE_IDLE, what + ": STATUS.PHASE");
  if (status_result(status) != uint32_t(session.result)) {
    test.fail(what + ": STATUS.RESULT: expected " + std::to_string(session.result) + ", seen " +
              std::to_string(status_result(status)) + ", with ERROR " + hex(read_ok(test, harness, WKL_REG_ERROR)) +
              ", IMAGE_STATUS " + hex(read_ok(test, harness, kRegImageStatus)) + ", IMAGE_BAD_ADDR " +
              hex(bad_address(test, harness)) + ", SKIP_PERIODS " + std::to_string(read_ok(test, harness, kRegSkipPeriods)) +
              ", PROGRESS " + hex(read_ok(test, harness, WKL_REG_PROGRESS)) + ", " +
              std::to_string(harness.axi().beats().size()) + " beats read");
  }
  test.check((status & kStatusStored) != 0, what + ": STATUS.STORED clear after a stored-pattern session");
  const uint32_t error = read_ok(test, harness, WKL_REG_ERROR);
  test.check_eq(error & kStoredErrorClasses, session.errors, what + ": ERROR");
  test.check_eq(harness.ports().alarm, error & kStoredErrorClasses, what + ": lbist_soc_alarm against ERROR");
  test.check((read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK) != 0,
             what + ": IRQ_STATUS.DONE not set");

  const uint32_t image_status = read_ok(test, harness, kRegImageStatus);
  StoredCause cause = expected.header_check;
  if (cause == StoredCause::kNone) cause = expected.record_cause;
  if (cause == StoredCause::kNone && !expected.crc_ok) cause = StoredCause::kCrc;
  test.check_eq(image_status & kImageStatusCause, uint32_t(cause), what + ": IMAGE_STATUS.CAUSE");
  test.check_eq((image_status & kImageStatusHeaderOk) != 0, expected.header_check == StoredCause::kNone,
                what + ": IMAGE_STATUS.HEADER_OK");
  const uint64_t bad = cause == StoredCause::kNone ? 0 : base + 8 * expected.bad_word;
  test.check_eq(bad_address(test, harness), bad, what + ": IMAGE_BAD_ADDR");

  const bool aborted = session.result == model::kResultAborted;
  const bool failed = session.result == model::kResultFail;
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), before.run + 1, what + ": COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), before.fail + (failed ? 1 : 0), what + ": COUNT_FAIL");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + (aborted ? 1 : 0), what + ": COUNT_ABORT");

  if (response && expected.header_check == StoredCause::kNone) {
    CheckOptions options;
    options.result = false;
    try {
      check_session(test, harness, session, options);
    } catch (const TestFailure& failure) {
      test.fail(what + ": " + failure.what());
    }
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), uint32_t(session.failed_clusters), what + ": FENCE");
    test.check_eq(harness.ports().fence, uint32_t(session.failed_clusters), what + ": lbist_soc_fence");
    test.check_eq((status & WKL_STATUS_NO_MAJORITY_MASK) != 0, session.no_majority_seen, what + ": STATUS.NO_MAJORITY");
    test.check_eq((status & WKL_STATUS_FIFO_OVERFLOW_MASK) != 0, session.dropped_without_pops() != 0,
                  what + ": STATUS.FIFO_OVERFLOW");
  }
}

struct StoredRunOptions {
  bool program = true;
  bool check_end = true;
  // Skipped periods allowed; SKIP_PERIODS must be 0 when false
  bool skips = true;
  // Called on every edge of the session
  std::function<void(Harness&)> on_edge;
  // Setup that the model predicts with, when the test changes the harness's faults
  // during the session
  const env::ChainSetup* model_setup = nullptr;
};

struct StoredRun {
  StoredPrediction expected;
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t skipped = 0;
  bool quiesced = false;
};

// Programs, runs and checks one stored-pattern session against the model
inline StoredRun run_stored(TestContext& test, Harness& harness, const StoredCase& run, const std::string& what,
                            const StoredRunOptions& options = {}, int fault_start = 0) {
  StoredRun result;
  result.expected = predict_stored(run, options.model_setup ? *options.model_setup : harness.setup(), fault_start);
  if (options.program) program_stored(test, harness, run);
  clear_outcome(test, harness);
  const StoredCounters before = stored_counters(test, harness);
  const uint64_t requests = harness.accel().requests();
  int callback = 0;
  if (options.on_edge) callback = harness.add_callback(options.on_edge);
  result.start = start_stored(test, harness);
  result.end = wait_idle(test, harness, stored_cycle_bound(run, uint64_t(harness.axi().config().latency) +
                                                                     uint64_t(harness.axi().config().latency_spread)));
  if (options.on_edge) harness.remove_callback(callback);
  harness.step(4);
  result.quiesced = harness.accel().requests() != requests;
  result.skipped = read_ok(test, harness, kRegSkipPeriods);
  if (options.check_end) {
    check_stored_end(test, harness, run.window.base, result.expected, before, what);
    if (!options.skips) test.check_eq(result.skipped, 0u, what + ": SKIP_PERIODS");
  }
  harness.axi().check(test);
  check_accelerator(test, harness);
  return result;
}

// Core edges of the address handshakes since construction, as harness cycles
class HandshakeEdges {
 public:
  explicit HandshakeEdges(Harness& harness) : harness_(harness) {
    callback_ = harness.add_callback([this](Harness& h) {
      for (; seen_ < h.axi().bursts().size(); ++seen_) edges_.push_back(h.cycle());
    });
  }
  ~HandshakeEdges() { harness_.remove_callback(callback_); }
  HandshakeEdges(const HandshakeEdges&) = delete;
  HandshakeEdges& operator=(const HandshakeEdges&) = delete;

  // The burst log was cleared
  void restart() {
    seen_ = harness_.axi().bursts().size();
    edges_.clear();
  }
  const std::vector<uint64_t>& edges() const { return edges_; }

 private:
  Harness& harness_;
  int callback_ = 0;
  size_t seen_ = 0;
  std::vector<uint64_t> edges_;
};

// Runs the cases of a test one after another, keeps going after a failed one, and fails
// the test at the end with every failed case, so that one run gives every case
class StoredCases {
 public:
  StoredCases(TestContext& test, Harness& harness) : test_(test), harness_(harness) {}

  void run(const std::function<void()>& body) {
    ++cases_;
    // A failed assertion stops the simulation, so no later case can run
    if (stopped_) return;
    try {
      recover();
      body();
    } catch (const TestFailure& failure) {
      failures_.push_back(failure.what());
      stopped_ = failures_.back().find("assertion failed") != std::string::npos;
      if (stopped_) failures_.back() += " (case " + std::to_string(cases_) + ", later cases not run)";
    }
  }

  void finish() {
    if (failures_.empty()) return;
    std::string text = std::to_string(failures_.size()) + " of " + std::to_string(cases_) + " cases failed";
    for (const std::string& failure : failures_) text += "; " + failure;
    test_.fail(text);
  }

 private:
  // A failed case may leave a session running or beats owed
  void recover() {
    if (failures_.empty()) return;
    harness_.set_abort_pin(false);
    if (harness_.bus_reset()) harness_.set_bus_reset(false);
    if (harness_.ports().busy) {
      harness_.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
      harness_.step_until([](const Harness& h) { return !h.ports().busy; }, 200000);
    }
    harness_.axi().set_silent(false);
    harness_.axi().clear_all_errors();
    harness_.step(4000);
    harness_.accel().clear_errors();
  }

  TestContext& test_;
  Harness& harness_;
  std::vector<std::string> failures_;
  int cases_ = 0;
  bool stopped_ = false;
};

// Unknown cells of each unload, [pass][class][chain] as shift cycles, from a run of the
// LBIST model with this image's stimulus and no stream masks
inline std::vector<model::PassMasks> stored_unknown_cells(const StoredCase& run, const env::ChainSetup& setup) {
  const StoredHeader& header = run.image.header;
  model::StoredModel stored(run.config, setup, run.image.words, run.window);
  model::Model lbist(stored.session_config(header), setup);
  model::PassSource source;
  source.stimulus = [&](int pass, std::array<model::Bits256, model::kClusterChains>& cluster,
                        std::array<model::Bits256, model::kSharedChains>& shared) {
    stored.stimulus(header, pass, cluster, shared);
  };
  lbist.set_source(source);
  std::vector<model::PassMasks> unknown(header.patterns + 1);
  lbist.run([&](const model::PassView& view) {
    if (!view.captured) return;
    model::PassMasks& next = unknown[size_t(view.pass) + 1];
    for (int cls = 0; cls < 2; ++cls) {
      const env::PartitionState& state = (*view.captured)[cls ? model::kShared : 0];
      for (int chain = 0; chain < (cls ? model::kSharedChains : model::kClusterChains); ++chain) {
        const int length = env::chain_length(setup, cls ? model::kShared : 0, chain);
        for (int cell = 0; cell < length; ++cell)
          if (!state.known[chain][cell]) next[cls][chain].set(cell, true);
      }
    }
  });
  return unknown;
}

}  // namespace wkl::tests
