// Start permission next to a write that changes one term of the start rule, shared by
// both builds

#pragma once

#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "session_util.h"

namespace wkl::tests {

// Protected word flipped by the parity cases (SEED3 HI)
inline constexpr uint32_t kFlipSeed = 3;
inline constexpr uint32_t kFlipWord = WKL_PROTECTED_SEED_HI(kFlipSeed);
inline constexpr uint32_t kCompCfgReset = 0x400;
// Abort to functional-safe state, section "Abort"
inline constexpr uint64_t kAbortBound = 192;

// Everything the start rule looks at that the tests move
struct RuleState {
  Config config;
  bool parity_error = false;
  bool compressed = false;
};

// The rule of section "Starting a session" for an idle block with the pin low, the PLL
// locked and the acknowledge low
inline bool start_allowed(const RuleState& state) {
  if (state.parity_error) return false;
  if (state.compressed || state.config.golden_enable) return true;
  return __builtin_popcount(state.config.compare_enable & 0xFFFF) >= 3;
}

// One APB write that moves the block from state before to state after
struct RuleEdit {
  std::string name;
  RuleState before;
  RuleState after;
  uint32_t addr = 0;
  uint32_t data = 0;
  // Register marked L, so a write in the start cycle or during the session fails
  bool locked = true;
  // Register that reads back what was written
  bool readable = true;
  uint32_t old_data = 0;
};

// The edits of both builds, from a base configuration whose goldens are the model's
inline std::vector<RuleEdit> rule_edits(const Config& base, bool with_compressed) {
  std::vector<RuleEdit> edits;
  auto add = [&](const std::string& name, const RuleState& before, const RuleState& after, uint32_t addr,
                 uint32_t data, uint32_t old_data, bool locked, bool readable) {
    RuleEdit edit;
    edit.name = name;
    edit.before = before;
    edit.after = after;
    edit.addr = addr;
    edit.data = data;
    edit.old_data = old_data;
    edit.locked = locked;
    edit.readable = readable;
    edits.push_back(edit);
  };

  RuleState all_off;
  all_off.config = base;
  all_off.config.golden_enable = false;
  all_off.config.compare_enable = 0xFFFF;
  RuleState two_off = all_off;
  two_off.config.compare_enable = 0x0003;
  RuleState three_off = all_off;
  three_off.config.compare_enable = 0x0007;
  RuleState two_on = two_off;
  two_on.config.golden_enable = true;
  RuleState clean;
  clean.config = base;
  RuleState flipped = clean;
  flipped.parity_error = true;

  if (!with_compressed) {
    add("COMPARE_ENABLE 0xFFFF to 0x0003", all_off, two_off, WKL_REG_COMPARE_ENABLE, 0x0003, 0xFFFF, true, true);
    add("COMPARE_ENABLE 0x0003 to 0x0007", two_off, three_off, WKL_REG_COMPARE_ENABLE, 0x0007, 0x0003, true, true);
    add("GOLDEN_ENABLE cleared", two_on, two_off, WKL_REG_CHECK_CFG, 0, 1, true, true);
    add("GOLDEN_ENABLE set", two_off, two_on, WKL_REG_CHECK_CFG, 1, 0, true, true);
    add("ERR_INJECT flip", clean, flipped, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | kFlipWord, 0, false,
        false);
    add("ERR_INJECT second flip", flipped, clean, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | kFlipWord, 0, false,
        false);
    const uint32_t word = uint32_t(base.seeds[kFlipSeed] >> 32);
    add("SEED3 HI rewritten", flipped, clean, WKL_REG_SEED_HI(kFlipSeed), word, word, true, true);
  } else {
    RuleState two_compressed = two_off;
    two_compressed.compressed = true;
    add("COMPRESSED set", two_off, two_compressed, WKL_REG_COMP_CFG, kCompCfgReset | WKL_COMP_CFG_COMPRESSED_MASK,
        kCompCfgReset, true, true);
    add("COMPRESSED cleared", two_compressed, two_off, WKL_REG_COMP_CFG, kCompCfgReset,
        kCompCfgReset | WKL_COMP_CFG_COMPRESSED_MASK, true, true);
  }
  return edits;
}

inline const RuleEdit& find_edit(const std::vector<RuleEdit>& edits, const std::string& name) {
  for (const RuleEdit& edit : edits)
    if (edit.name == name) return edit;
  throw TestFailure("no edit named " + name);
}

// Mismatches of a whole sweep, so that one run reports every offset that breaks
class Findings {
 public:
  explicit Findings(TestContext& test) : test_(test) {}

  void check(bool condition, const std::string& text) {
    if (!condition) failures_.push_back(text);
  }
  void run(const std::string& what, const std::function<void()>& body) {
    try {
      body();
    } catch (const TestFailure& failure) {
      const std::string text = failure.what();
      failures_.push_back(text.rfind(what, 0) == 0 ? text : what + ": " + text);
    }
  }
  void count(const std::string& bucket) { seen_[bucket]++; }
  int seen(const std::string& bucket) const {
    auto found = seen_.find(bucket);
    return found == seen_.end() ? 0 : found->second;
  }

  void finish() {
    for (size_t index = 0; index < failures_.size() && index < 40; ++index) test_.note("mismatch: " + failures_[index]);
    if (!failures_.empty())
      test_.fail(std::to_string(failures_.size()) + " mismatches, the first: " + failures_.front());
  }

 private:
  TestContext& test_;
  std::vector<std::string> failures_;
  std::map<std::string, int> seen_;
};

// Watches lbist_soc_busy and the parity alarm from the moment it is armed
class BusyWatch {
 public:
  explicit BusyWatch(Harness& harness) : harness_(harness) {
    id_ = harness_.add_callback([this](Harness& h) {
      if (!armed_) return;
      if (rise_ == 0 && h.ports().busy) rise_ = h.cycle();
      const bool alarm = (h.ports().alarm & WKL_ERROR_PARITY_MASK) != 0;
      if (alarm && !alarm_ && alarm_rise_ == 0) alarm_rise_ = h.cycle();
      alarm_ = alarm;
    });
  }
  ~BusyWatch() { harness_.remove_callback(id_); }
  void arm() {
    armed_ = true;
    rise_ = 0;
    alarm_rise_ = 0;
    alarm_ = (harness_.ports().alarm & WKL_ERROR_PARITY_MASK) != 0;
  }
  uint64_t rise() const { return rise_; }
  uint64_t alarm_rise() const { return alarm_rise_; }

 private:
  Harness& harness_;
  int id_ = 0;
  bool armed_ = false;
  uint64_t rise_ = 0;
  bool alarm_ = false;
  uint64_t alarm_rise_ = 0;
};

inline void program_state(TestContext& test, Harness& harness, const RuleState& state) {
  program(test, harness, state.config);
  if (Harness::kHybrid)
    write_ok(test, harness, WKL_REG_COMP_CFG, kCompCfgReset | (state.compressed ? WKL_COMP_CFG_COMPRESSED_MASK : 0));
  if (state.parity_error) write_ok(test, harness, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | kFlipWord);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_FENCE, 0xFFFF);
  write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  write_ok(test, harness, WKL_REG_COUNTER_CLEAR, 0xF);
  harness.step(2);
  const bool allowed = (read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK) != 0;
  test.check_eq(allowed, start_allowed(state), "STATUS.START_ALLOWED once programmed");
}

// Where the write lands against the cycle in which the start is served
enum class WriteLands { kBefore, kSameCycle, kAfter };

// What the specification gives for one start next to one write
struct Expectation {
  bool started = false;
  RuleState session;
  bool write_fails = false;
  bool parity_abort = false;
};

inline Expectation expect(const RuleEdit& edit, WriteLands lands) {
  Expectation result;
  const RuleState& seen = lands == WriteLands::kBefore ? edit.after : edit.before;
  result.started = start_allowed(seen);
  result.session = seen;
  // A write in the cycle of a start, or during the session, is locked. A refused
  // scheduler attempt locks nothing (section "Locking").
  result.write_fails = lands != WriteLands::kBefore && edit.locked && result.started;
  result.parity_abort = result.started && lands != WriteLands::kBefore && !edit.locked && edit.after.parity_error;
  return result;
}

// Checks one case once the start and the write are over. started_seen is the
// source's own verdict (pslverr, TAP status or the skip count), start_edge the edge the
// start was served on.
inline void check_case(TestContext& test, Harness& harness, Findings& findings, const RuleEdit& edit,
                       const Expectation& expected, const env::ChainSetup& setup, const std::string& what,
                       bool started_seen, bool write_error, uint64_t start_edge, uint64_t write_end,
                       const BusyWatch& busy) {
  findings.check(started_seen == expected.started,
                 what + ": start " + (started_seen ? "accepted" : "refused") + ", expected " +
                     (expected.started ? "accepted" : "refused"));
  if (expected.started)
    findings.check(busy.rise() == start_edge, what + ": BUSY rose on edge " + std::to_string(busy.rise()) +
                                                  ", the start was served on " + std::to_string(start_edge));
  else
    findings.check(busy.rise() == 0, what + ": BUSY rose after a refused start");

  findings.check(write_error == expected.write_fails, what + ": the write " +
                                                          (write_error ? "failed" : "was accepted") + ", expected " +
                                                          (expected.write_fails ? "to fail" : "to be accepted"));
  const bool write_took = !expected.write_fails;

  findings.run(what, [&]() {
    if (busy.rise() != 0) {
      if (expected.session.compressed) {
        // A compressed session waits in SYNC for a start word that never comes
        uint32_t phase = 0;
        for (int poll = 0; poll < 200 && harness.ports().busy; ++poll) {
          phase = status_phase(read_ok(test, harness, WKL_REG_STATUS));
          if (phase == WKL_PHASE_SYNC || phase == WKL_PHASE_SHIFT) break;
        }
        findings.check(phase == WKL_PHASE_SYNC,
                       what + ": compressed session in phase " + std::to_string(phase) + " instead of SYNC");
        write_ok(test, harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
      }
      wait_idle(test, harness, session_cycle_bound(expected.session.config));
    }
    harness.step(4);

    // A flip served on edge E shows in PARITY_STATUS from E on and raises the alarm
    // at E + 1, in a session too
    if (write_took && edit.after.parity_error && !edit.before.parity_error)
      findings.check(busy.alarm_rise() == write_end + 1, what + ": parity alarm rose on edge " +
                                                             std::to_string(busy.alarm_rise()) +
                                                             ", the flip was served on " + std::to_string(write_end));

    const uint32_t runs = read_ok(test, harness, WKL_REG_COUNT_RUN);
    findings.check(runs == (busy.rise() != 0 ? 1u : 0u), what + ": COUNT_RUN " + std::to_string(runs));
    if (busy.rise() != 0 && expected.started) {
      const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
      if (expected.parity_abort || expected.session.compressed) {
        const uint32_t errors = WKL_ERROR_ABORT_MASK | (expected.parity_abort ? WKL_ERROR_PARITY_MASK : 0);
        test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
        test.check_eq(read_ok(test, harness, WKL_REG_ERROR), errors, what + ": ERROR");
        test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, what + ": COUNT_ABORT");
        test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), 0u, what + ": COUNT_FAIL");
        test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE");
        if (expected.parity_abort) {
          test.check(harness.accel().functional_safe(), what + ": not in the functional-safe state");
          test.check(harness.accel().safe_since() <= write_end + kAbortBound,
                     what + ": functional-safe from edge " + std::to_string(harness.accel().safe_since()) +
                         ", the flip was served on " + std::to_string(write_end));
        }
      } else {
        const Session session = predict(expected.session.config, setup);
        check_session(test, harness, session);
        test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 0u, what + ": COUNT_ABORT");
        test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), session.result == model::kResultFail ? 1u : 0u,
                      what + ": COUNT_FAIL");
      }
    }

    // The written register, and the parity state it leaves
    const RuleState& final_state = write_took ? edit.after : edit.before;
    if (edit.readable) {
      test.check_eq(read_ok(test, harness, edit.addr), write_took ? edit.data : edit.old_data,
                    what + ": register read back");
    }
    test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), final_state.parity_error ? 1u << kFlipWord : 0u,
                  what + ": PARITY_STATUS");
  });
}

// The scheduler's attempt on edge A against an APB write served on edge A - offset, for
// offset -2 to 3. The attempt comes SCHED_PERIOD edges after the SCHED_PERIOD write.
inline void scheduler_sweep(TestContext& test, Harness& harness, Findings& findings,
                            const std::vector<RuleEdit>& edits, const env::ChainSetup& setup) {
  constexpr uint32_t kPeriod = 40;
  BusyWatch busy(harness);

  // A plain attempt first, to see where it lands
  const RuleEdit& first = edits.front();
  program_state(test, harness, start_allowed(first.before) ? first.before : first.after);
  ApbHandle arm = harness.queue_write(WKL_REG_SCHED_PERIOD, kPeriod);
  harness.wait(arm);
  busy.arm();
  harness.step(kPeriod + 4);
  write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
  test.check(busy.rise() != 0, "the scheduler started no session");
  findings.check(busy.rise() == arm->serve_edge + kPeriod,
                 "a scheduler attempt started its session " + std::to_string(busy.rise() - arm->serve_edge) +
                     " edges after the SCHED_PERIOD write, not " + std::to_string(kPeriod));
  wait_idle(test, harness, 10000);

  for (const RuleEdit& edit : edits) {
    for (int offset = -2; offset <= 3; ++offset) {
      const std::string what = "scheduler, " + edit.name + ", write served " + std::to_string(offset) +
                               " edges before the attempt";
      program_state(test, harness, edit.before);
      arm = harness.queue_write(WKL_REG_SCHED_PERIOD, kPeriod);
      harness.wait(arm);
      const uint64_t attempt = arm->serve_edge + kPeriod;
      const uint64_t write_end = uint64_t(int64_t(attempt) - offset);
      ApbHandle write = harness.queue_write(edit.addr, edit.data, 0xF, write_end - 1);
      busy.arm();
      harness.wait(write);
      harness.step(attempt + 4 - std::min<uint64_t>(harness.cycle(), attempt + 4));
      write_ok(test, harness, WKL_REG_SCHED_PERIOD, 0);
      test.check_eq(write->serve_edge, write_end, what + ": write serve edge");

      const WriteLands lands = offset > 0 ? WriteLands::kBefore : offset == 0 ? WriteLands::kSameCycle
                                                                              : WriteLands::kAfter;
      const Expectation expected = expect(edit, lands);
      const uint32_t skips = read_ok(test, harness, WKL_REG_COUNT_SKIP);
      findings.check(skips <= 1, what + ": COUNT_SKIP " + std::to_string(skips));
      check_case(test, harness, findings, edit, expected, setup, what, skips == 0, write->error, attempt,
                 write->serve_edge, busy);
      findings.count(std::string(expected.started ? "started" : "skipped"));
    }
  }
}

// An APB CTRL.START served gap edges after the write (the first access after it for
// gap 3), or -gap edges before it
inline void apb_start_sweep(TestContext& test, Harness& harness, Findings& findings,
                            const std::vector<RuleEdit>& edits, const env::ChainSetup& setup) {
  BusyWatch busy(harness);
  for (const RuleEdit& edit : edits) {
    // START_ALLOWED in a STATUS read on the first access after the write
    program_state(test, harness, edit.before);
    ApbHandle write = harness.queue_write(edit.addr, edit.data);
    harness.wait(write);
    ApbHandle status = harness.queue_read(WKL_REG_STATUS, write->end_edge + 1);
    harness.wait(status);
    findings.check(!write->error, "APB, " + edit.name + ": write failed while idle");
    findings.check(((status->rdata & WKL_STATUS_START_ALLOWED_MASK) != 0) == start_allowed(edit.after),
                   "APB, " + edit.name + ": STATUS.START_ALLOWED on the first access after the write");

    for (int gap : {-5, -4, -3, 3, 4, 5}) {
      const std::string what = "APB, " + edit.name + ", CTRL.START served " + std::to_string(gap) +
                               " edges after the write";
      program_state(test, harness, edit.before);
      busy.arm();
      ApbHandle start;
      if (gap > 0) {
        write = harness.queue_write(edit.addr, edit.data);
        harness.wait(write);
        start = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK, 0xF, write->serve_edge + uint64_t(gap) - 1);
        harness.wait(start);
      } else {
        start = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
        harness.wait(start);
        write = harness.queue_write(edit.addr, edit.data, 0xF, start->serve_edge + uint64_t(-gap) - 1);
        harness.wait(write);
      }
      test.check_eq(int64_t(start->serve_edge) - int64_t(write->serve_edge), int64_t(gap), what + ": placement");
      const Expectation expected = expect(edit, gap > 0 ? WriteLands::kBefore : WriteLands::kAfter);
      check_case(test, harness, findings, edit, expected, setup, what, !start->error, write->error, start->serve_edge,
                 write->serve_edge, busy);
      findings.count(std::string(expected.started ? "started" : "refused"));
    }
  }
}

}  // namespace wkl::tests
