// Length of CHECK at the ports, shared by both builds

#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "stored_cases.h"

namespace wkl::tests {

constexpr uint32_t kEveryPartition = (1u << model::kPartitions) - 1;
constexpr int kSharedPartition = model::kPartitions - 1;
constexpr uint32_t kIntervalPatterns = 64;

// Port edges of one session
struct CheckEdges {
  std::vector<uint64_t> shift_pulses;
  std::vector<uint64_t> beats;
  uint64_t reset_edge = 0;
};

inline void record_check_edges(CheckEdges& edges, const Harness& harness) {
  const PortSnapshot& ports = harness.ports();
  const uint32_t shared = 1u << kSharedPartition;
  if ((ports.part_pulse & shared) && (ports.part_se_before & shared)) edges.shift_pulses.push_back(harness.cycle());
  if (edges.reset_edge == 0 && !edges.shift_pulses.empty() && (ports.part_rst_n & kEveryPartition) != kEveryPartition)
    edges.reset_edge = harness.cycle();
  if (ports.axi_slave.rvalid && ports.axi_master.rready) edges.beats.push_back(harness.cycle());
}

// The specification's CHECK length, section "Result"
constexpr uint64_t kVoteAfterPulse = 39;
constexpr uint64_t kVoteAfterPrevious = 74;
constexpr uint64_t kTrailerAfterBeat = 7;
constexpr uint64_t kResetAfterRestore = 3;
constexpr uint64_t kCompressedRestoreAfterCheck = 2;

inline uint64_t restore_after_done(bool golden) { return golden ? 19 : 1; }

// CHECK begins S edges after the last shift pulse of pass N
inline uint64_t check_after_pulse(uint32_t settle) { return std::clamp<uint32_t>(settle, 1, 20); }

// Earliest and latest reset edge that the specification allows
struct ResetWindow {
  uint64_t first = 0;
  uint64_t last = 0;
  bool exact() const { return first == last; }
};

inline uint64_t last_pulse_of_pass(TestContext& test, const CheckEdges& edges, uint32_t pass, uint32_t length,
                                   const std::string& what) {
  const size_t index = size_t(pass + 1) * length - 1;
  if (index >= edges.shift_pulses.size())
    test.fail(what + ": " + std::to_string(edges.shift_pulses.size()) + " shift pulses, pass " + std::to_string(pass) +
              " needs " + std::to_string(index + 1));
  return edges.shift_pulses[index];
}

// G from the last interval's vote
inline uint64_t vote_done(TestContext& test, const CheckEdges& edges, uint32_t patterns, uint32_t length,
                          const std::string& what) {
  uint64_t done = last_pulse_of_pass(test, edges, patterns, length, what) + kVoteAfterPulse;
  if (patterns > kIntervalPatterns) {
    const uint32_t previous = kIntervalPatterns * ((patterns - 1) / kIntervalPatterns);
    done = std::max(done, last_pulse_of_pass(test, edges, previous, length, what) + kVoteAfterPrevious);
  }
  return done;
}

inline ResetWindow lbist_reset_window(TestContext& test, const CheckEdges& edges, const Config& config,
                                      const std::string& what) {
  test.check_eq(edges.shift_pulses.size(), size_t(config.patterns + 1) * config.shift_length,
                what + ": shift pulses");
  const uint64_t reset = vote_done(test, edges, config.patterns, config.shift_length, what) +
                         restore_after_done(config.golden_enable) + kResetAfterRestore;
  return {reset, reset};
}

// K, the image words after the one that holds record N's check word
inline uint32_t trailing_words(const StoredHeader& header) {
  const uint32_t stride = (2 + 2 * header.mask_entries + header.init_cycles + header.shift_length + 3) / 4;
  return stride + 1 - (2 * header.mask_entries + 1) / 4;
}

inline ResetWindow stored_reset_window(TestContext& test, const CheckEdges& edges, const StoredCase& run,
                                       bool golden, const std::string& what) {
  const StoredHeader& header = run.image.header;
  test.check_eq(edges.shift_pulses.size(), size_t(header.patterns + 1) * header.shift_length,
                what + ": shift pulses");
  test.check_eq(edges.beats.size(), run.image.words.size(), what + ": beats");
  const uint64_t vote = vote_done(test, edges, header.patterns, header.shift_length, what);
  const uint32_t trailing = trailing_words(header);
  const uint64_t last_beat = edges.beats.back();
  const uint64_t before_last = edges.beats[edges.beats.size() - 2];
  uint64_t first = last_beat + kTrailerAfterBeat;
  uint64_t last = first + (trailing - 1) / 2;
  if (last_beat - before_last >= (trailing + 1) / 2) last = first;
  bool back_to_back = true;
  for (size_t word = edges.beats.size() - trailing; word + 1 < edges.beats.size(); ++word)
    back_to_back = back_to_back && edges.beats[word + 1] == edges.beats[word] + 1;
  if (back_to_back) first = last;
  const uint64_t after = restore_after_done(golden) + kResetAfterRestore;
  return {std::max(vote, first) + after, std::max(vote, last) + after};
}

inline void check_reset_edge(TestContext& test, const CheckEdges& edges, const ResetWindow& window,
                             const std::string& what) {
  test.check(edges.reset_edge != 0, what + ": the partition resets were never asserted");
  const uint64_t pulse = edges.shift_pulses.back();
  auto after = [pulse](uint64_t edge) { return "P + " + std::to_string(int64_t(edge) - int64_t(pulse)); };
  if (edges.reset_edge < window.first || edges.reset_edge > window.last) {
    test.fail(what + ": resets asserted on " + after(edges.reset_edge) + ", expected " +
              (window.exact() ? after(window.first) : "from " + after(window.first) + " to " + after(window.last)));
  }
  test.note(what + ": resets asserted on " + after(edges.reset_edge) + (window.exact() ? "" : " (within a window)"));
}

// Clusters 0 to count - 1 capture the inverse of one chain in every pattern
inline void invert_chain(env::ChainSetup& setup, int count, int chain) {
  env::ChainSetup plain = setup;
  setup.capture_override = [plain, count, chain](int partition, env::PartitionState& state) {
    if (partition >= count) return false;
    env::capture(plain, partition, true, state, nullptr);
    for (int cell = 0; cell < plain.cluster_length[chain]; ++cell) state.value[chain][cell] = !state.value[chain][cell];
    return true;
  };
}

struct LbistCheckCase {
  uint32_t patterns = 10;
  uint32_t length = 4;
  uint32_t settle = 1;
  bool single_pulse = false;
  bool golden = true;
  uint32_t compare_enable = 0xFFFF;
  uint32_t reseed = 0;
  int failing_clusters = 0;
  // Abort served on the edge on which RESTORE begins, or on the one after
  bool abort_at_restore = false;
  bool abort_after_restore = false;
  // WATCHDOG_LIMIT this far from the number of edges of CHECK (N up to 64 only)
  bool watchdog = false;
  int watchdog_offset = 0;
};

inline std::string describe(const LbistCheckCase& item) {
  return "N " + std::to_string(item.patterns) + ", L " + std::to_string(item.length) + ", S " +
         std::to_string(item.settle) + (item.single_pulse ? " single" : "") + (item.golden ? ", golden" : "") +
         (item.failing_clusters ? ", " + std::to_string(item.failing_clusters) + " failing" : "") +
         (item.abort_at_restore ? ", abort at RESTORE" : "") + (item.abort_after_restore ? ", abort after RESTORE" : "") +
         (item.watchdog ? ", watchdog at CHECK length " + std::to_string(item.watchdog_offset) : "");
}

// One LBIST session, its reset edge against the formula, and an abort placed from it
inline void lbist_check_case(TestContext& test, const LbistCheckCase& item, uint64_t seed) {
  const std::string what = describe(item);
  env::ChainSetup setup = env::uniform_setup(int(item.length));
  Config config = small_config(seed, item.patterns, item.length);
  config.settle = item.settle;
  config.single_pulse = item.single_pulse;
  config.golden_enable = item.golden;
  config.compare_enable = item.compare_enable;
  config.reseed_interval = item.reseed;
  if (item.watchdog) {
    test.check(item.patterns <= kIntervalPatterns, what + ": watchdog case with more than one interval");
    const int64_t check_edges = int64_t(kVoteAfterPulse + restore_after_done(item.golden)) -
                                int64_t(check_after_pulse(item.settle));
    config.watchdog_limit = uint32_t(check_edges + item.watchdog_offset);
  }
  predict_passing(test, config, setup);
  if (item.failing_clusters > 0) invert_chain(setup, item.failing_clusters, 9);

  Harness harness(test, setup);
  harness.reset();
  program(test, harness, config);
  CheckEdges edges;
  const bool abort = item.abort_at_restore || item.abort_after_restore;
  const size_t pulses = size_t(item.patterns + 1) * item.length;
  ApbHandle abort_write;
  uint64_t restore_edge = 0;
  const int callback = harness.add_callback([&](Harness& h) {
    record_check_edges(edges, h);
    if (abort && !abort_write && edges.shift_pulses.size() == pulses) {
      // The write is served one edge after its setup edge
      restore_edge = vote_done(test, edges, item.patterns, item.length, what) + restore_after_done(item.golden);
      const uint64_t serve = restore_edge + (item.abort_after_restore ? 1 : 0);
      abort_write = h.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, serve - 1);
    }
  });
  start_session(test, harness);
  wait_idle(test, harness, session_cycle_bound(config));
  harness.remove_callback(callback);
  check_reset_edge(test, edges, lbist_reset_window(test, edges, config, what), what);
  check_accelerator(test, harness);

  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  const uint32_t error = read_ok(test, harness, WKL_REG_ERROR);
  if (item.failing_clusters > 0) {
    const uint32_t fail_status = read_ok(test, harness, WKL_REG_FAIL_STATUS);
    test.check(WKL_FIELD_GET(fail_status, WKL_FAIL_STATUS_DROPPED_MASK, WKL_FAIL_STATUS_DROPPED_SHIFT) > 0,
               what + ": no fail entry dropped, so the push slots were never full");
  }
  if (item.watchdog) {
    const bool fired = item.watchdog_offset < 0;
    test.check_eq(status_result(status) == model::kResultAborted, fired, what + ": result aborted");
    test.check_eq((error & WKL_ERROR_WATCHDOG_MASK) != 0, fired, what + ": ERROR.WATCHDOG");
  } else if (abort) {
    harness.wait(abort_write);
    test.check(!abort_write->error, what + ": CTRL.ABORT refused");
    test.check_eq(abort_write->serve_edge, restore_edge + (item.abort_after_restore ? 1 : 0),
                  what + ": edge that served CTRL.ABORT");
    const bool in_check = item.abort_at_restore;
    test.check_eq(status_result(status) == model::kResultAborted, in_check, what + ": result aborted");
    test.check_eq((error & WKL_ERROR_ABORT_MASK) != 0, in_check, what + ": ERROR.ABORT");
  } else {
    test.check(status_result(status) != model::kResultAborted, what + ": session aborted");
  }
  if (item.failing_clusters == 0 && !item.abort_at_restore && !(item.watchdog && item.watchdog_offset < 0))
    test.check_eq(status_result(status), uint32_t(model::kResultPass), what + ": STATUS.RESULT");
}

// Holds the image's last words back until a chosen number of edges after the last
// shift pulse, then lets them go one at a time at the given spacing, or all at once.
struct TrailerHold {
  uint32_t words = 0;
  uint64_t first_release = 0;
  uint64_t spacing = 0;
  bool release_all = false;
};

struct StoredCheckCase {
  uint32_t patterns = 6;
  uint32_t length = 16;
  uint32_t init = 4;
  uint32_t entries = 2;
  uint32_t settle = 1;
  bool single_pulse = false;
  bool golden = true;
  int latency = 1;
  TrailerHold hold;
  bool bad_crc = false;
};

inline std::string describe(const StoredCheckCase& item) {
  return "stored N " + std::to_string(item.patterns) + ", L " + std::to_string(item.length) + ", I " +
         std::to_string(item.init) + ", E " + std::to_string(item.entries) + ", S " + std::to_string(item.settle) +
         (item.single_pulse ? " single" : "") + (item.golden ? ", golden" : "") + ", latency " +
         std::to_string(item.latency) + (item.hold.words ? ", " + std::to_string(item.hold.words) + " words held" : "") +
         (item.bad_crc ? ", CRC mismatch" : "");
}

inline void stored_check_case(TestContext& test, const StoredCheckCase& item, uint64_t seed) {
  const std::string what = describe(item);
  std::mt19937_64 random(seed);
  const env::ChainSetup setup = env::uniform_setup(int(item.length));
  Harness harness(test, setup);
  quick_acknowledge(harness);
  harness.reset();
  Config config = stored_registers(random(), item.patterns, item.length);
  config.settle = item.settle;
  config.single_pulse = item.single_pulse;
  config.golden_enable = item.golden;
  config.watchdog_limit = 0x10000;
  StoredCase run = passing_case(test, setup, config, item.init, item.entries, random());
  if (item.bad_crc) run.image.words.back() ^= 1;
  stored_memory(harness, random(), item.latency, &run);

  CheckEdges edges;
  const size_t pulses = size_t(item.patterns + 1) * item.length;
  const size_t hold_from = run.image.words.size() - item.hold.words;
  uint64_t release = 0;
  uint64_t fed_at = 0;
  bool opened = false;
  bool open_for_good = false;
  StoredRunOptions options;
  options.on_edge = [&](Harness& h) {
    record_check_edges(edges, h);
    if (item.hold.words == 0 || open_for_good) return;
    if (edges.shift_pulses.size() == pulses && release == 0) release = h.cycle() + item.hold.first_release;

    // A beat that the slave has already offered still goes through after set_silent,
    // so the slave is opened for one edge at a time and closed again at the next
    if (opened) {
      h.axi().set_silent(true);
      opened = false;
    }
    const size_t received = edges.beats.size();
    if (received + 1 < hold_from) return;
    h.axi().set_silent(true);
    if (fed_at == 0) fed_at = h.cycle();
    if (received + 1 == hold_from) {
      if (h.cycle() > fed_at + 3) {
        h.axi().set_silent(false);
        opened = true;
        fed_at = h.cycle();
      }
    } else if (release != 0 && h.cycle() + 1 >= release) {
      h.axi().set_silent(false);
      opened = !item.hold.release_all;
      open_for_good = item.hold.release_all;
      release += item.hold.spacing;
    }
  };
  run_stored(test, harness, run, what, options);
  test.check(item.hold.words == 0 || edges.beats.back() > edges.shift_pulses.back(),
             what + ": the last word arrived before the last shift pulse");
  const bool golden_check = item.golden && !item.bad_crc;
  check_reset_edge(test, edges, stored_reset_window(test, edges, run, golden_check, what), what);
}

}  // namespace wkl::tests
