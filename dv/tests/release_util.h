// Release-wait checks and the random release stress, shared by both builds

#pragma once

#include <algorithm>
#include <string>
#include <vector>

#include "session_util.h"

namespace wkl::tests {

inline constexpr uint64_t kSafeBound = 192;
inline constexpr uint32_t kReleaseFloor = 16;
inline constexpr uint32_t kAllPartitions = (1u << env::kPartitions) - 1;

// An acknowledge first sampled high delay edges after the request rose gets through
// QUIESCE when delay is at most QUIESCE_TIMEOUT - 2. The accelerator model answers one
// edge after the request at the earliest, so 3 is the smallest QUIESCE_TIMEOUT that lets
// a session through.
inline constexpr int kAckMargin = 2;
inline constexpr uint32_t kSmallestTimeout = 3;

inline uint32_t release_timeout(uint32_t quiesce_timeout) { return std::max(quiesce_timeout, kReleaseFloor); }

inline bool quiesce_times_out(int delay, uint32_t quiesce_timeout) {
  return uint32_t(delay + kAckMargin) > quiesce_timeout;
}

// Partition-facing outputs of the functional-safe state, the acknowledge left out
inline bool safe_but_ack(const PortSnapshot& ports) {
  return ports.rst_core_n && ports.part_pulse == kAllPartitions && ports.part_se == 0 && ports.part_iso == 0 &&
         ports.part_macro_hold == 0 && ports.part_macro_wblock == 0 && ports.pe_clk_force == 0 &&
         ports.part_rst_n == kAllPartitions && ports.wrap_soc_out == ports.acc_wrap_out &&
         ports.wrap_acc_in == ports.soc_wrap_in && !ports.quiesce_req;
}

// Handshake and phase edges of one session, as seen at the ports
struct ReleaseMonitor {
  uint64_t request_rise = 0;
  uint64_t request_fall = 0;
  // Consecutive edges from request_fall + 1 on that sampled the acknowledge high
  uint64_t ack_run = 0;
  bool ack_run_open = false;
  uint64_t hold_entered = 0;
  uint64_t first_shift = 0;
  uint64_t first_reset = 0;
  uint64_t busy_fall = 0;
  bool busy_seen = false;
  bool requesting = false;
  uint32_t test_controls = 0;
  uint64_t safe_since = 0;

  void clear() { *this = ReleaseMonitor{}; }

  void observe(const PortSnapshot& ports) {
    if (!ports.rst_core_n) return;
    const uint64_t cycle = ports.cycle;
    if (ports.busy) busy_seen = true;
    if (busy_seen && !ports.busy && busy_fall == 0) busy_fall = cycle;

    // Handshake
    if (ports.quiesce_req && !requesting && request_rise == 0) request_rise = cycle;
    if (!ports.quiesce_req && requesting && request_fall == 0) {
      request_fall = cycle;
      ack_run_open = true;
    } else if (ack_run_open) {
      if (ports.quiesce_ack)
        ++ack_run;
      else
        ack_run_open = false;
    }
    requesting = ports.quiesce_req;

    // Session phases
    if (ports.part_iso != 0 && hold_entered == 0) hold_entered = cycle;
    if ((ports.part_pulse & ports.part_se_before & (1u << env::kSharedPartition)) && first_shift == 0)
      first_shift = cycle;
    if (ports.part_rst_n != kAllPartitions && first_reset == 0) first_reset = cycle;
    test_controls |= ports.part_se | ports.part_iso | ports.part_macro_wblock | ports.part_macro_hold |
                     ports.pe_clk_force | (~ports.part_rst_n & kAllPartitions);

    if (!safe_but_ack(ports))
      safe_since = 0;
    else if (safe_since == 0)
      safe_since = cycle;
  }
};

inline AccelConfig fixed_accel(int delay, int hold) {
  AccelConfig accel;
  accel.ack_delay_min = delay;
  accel.ack_delay_max = delay;
  accel.ack_hold_min = hold;
  accel.ack_hold_max = hold;
  return accel;
}

struct Counters {
  uint32_t run = 0;
  uint32_t fail = 0;
  uint32_t abort = 0;
};

inline Counters read_counters(TestContext& test, Harness& harness) {
  Counters counters;
  counters.run = read_ok(test, harness, WKL_REG_COUNT_RUN);
  counters.fail = read_ok(test, harness, WKL_REG_COUNT_FAIL);
  counters.abort = read_ok(test, harness, WKL_REG_COUNT_ABORT);
  return counters;
}

inline void check_counters(TestContext& test, Harness& harness, const Counters& expected, const std::string& what) {
  const Counters seen = read_counters(test, harness);
  test.check_eq(seen.run, expected.run, what + ": COUNT_RUN");
  test.check_eq(seen.fail, expected.fail, what + ": COUNT_FAIL");
  test.check_eq(seen.abort, expected.abort, what + ": COUNT_ABORT");
}

inline void clear_sticky(TestContext& test, Harness& harness) {
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  write_ok(test, harness, WKL_REG_FENCE, WKL_FENCE_MASK);
}

// One session of the release-wait tests with the acknowledge held for exactly hold
// cycles after the request falls
struct ReleaseRun {
  ReleaseMonitor monitor;
  uint32_t status = 0;
  uint32_t errors = 0;
};

inline ReleaseRun run_release_case(TestContext& test, Harness& harness, ReleaseMonitor& monitor,
                                   const Config& config, int delay, int hold) {
  harness.accel().configure(fixed_accel(delay, hold));
  program(test, harness, config);
  clear_sticky(test, harness);
  monitor.clear();
  start_session(test, harness);
  wait_idle(test, harness, session_cycle_bound(config));
  harness.step_until([&](const Harness& h) { return !harness.accel().ack() && !h.ports().quiesce_ack; }, 200);
  harness.step(2);
  ReleaseRun run;
  run.monitor = monitor;
  run.status = read_ok(test, harness, WKL_REG_STATUS);
  run.errors = read_ok(test, harness, WKL_REG_ERROR);
  return run;
}

// Rule breaches seen by the accelerator model, named after the session
inline void check_accelerator_in(TestContext& test, Harness& harness, const std::string& what) {
  const AcceleratorModel& accel = harness.accel();
  if (accel.errors() == 0) return;
  std::string text = what + ": accelerator model saw " + std::to_string(accel.errors()) + " rule breaches";
  for (size_t index = 0; index < accel.messages().size() && index < 4; ++index) text += "; " + accel.messages()[index];
  test.fail(text);
}

inline void drop_accelerator_errors(TestContext& test, Harness& harness) {
  check_accelerator(test, harness);
  harness.accel().clear_errors();
}

// Random stress: what one session is given

enum class Event { kNone, kCtrlAbort, kAbortPin, kPllLock, kParity, kWatchdog, kCoreReset };

inline const char* event_name(Event event) {
  switch (event) {
    case Event::kNone: return "none";
    case Event::kCtrlAbort: return "CTRL.ABORT";
    case Event::kAbortPin: return "abort pin";
    case Event::kPllLock: return "pll_lock drop";
    case Event::kParity: return "parity error";
    case Event::kWatchdog: return "watchdog";
    case Event::kCoreReset: return "core reset";
  }
  return "?";
}

struct StressPlan {
  Config config;
  bool fault = false;
  env::Fault fault_cell;
  int delay = 1;
  int hold = 0;
  Event event = Event::kNone;
  uint64_t offset = 0;
  int level_cycles = 0;
  int parity_word = 0;
  bool quick_restart = false;
};

inline std::string describe_plan(const StressPlan& plan) {
  std::ostringstream text;
  const Config& config = plan.config;
  text << "N " << config.patterns << " L " << config.shift_length << " settle " << config.settle
       << (config.single_pulse ? " single" : " pair") << " QUIESCE_TIMEOUT " << config.quiesce_timeout
       << " WATCHDOG_LIMIT " << config.watchdog_limit << " compare " << hex(config.compare_enable) << " golden "
       << config.golden_enable << " capture " << hex(config.capture_enable) << ", acknowledge delay " << plan.delay
       << " hold " << plan.hold << ", fault " << (plan.fault ? std::to_string(plan.fault_cell.cluster) : "none")
       << ", event " << event_name(plan.event) << " at +" << plan.offset;
  return text.str();
}

inline int popcount(uint32_t value) { return __builtin_popcount(value); }

// A random configuration that every start rule accepts
inline Config draw_config(std::mt19937_64& random, const env::ChainSetup& setup) {
  auto pick = [&](uint64_t range) { return random() % range; };
  Config config;
  const int longest = env::longest_chain(setup);
  config.shift_length = uint32_t(std::min(256, longest + int(pick(3))));
  config.patterns = pick(8) == 0 ? uint32_t(64 + pick(8)) : uint32_t(1 + pick(10));
  config.settle = uint32_t(pick(32));
  config.single_pulse = pick(3) == 0;
  config.pe_force_capture = pick(2) == 0;
  config.low_toggle = uint32_t(pick(4));
  config.reseed_interval = uint32_t(pick(3));
  config.golden_enable = pick(4) != 0;
  do {
    config.compare_enable = pick(3) == 0 ? uint32_t(random() & 0xFFFF) : 0xFFFFu;
  } while (!config.golden_enable && popcount(config.compare_enable) < 3);
  config.capture_enable = pick(4) == 0 ? uint32_t(random() & kAllPartitions) : kAllPartitions;
  config.macro_bound = pick(4) == 0 ? uint32_t(random() & kAllPartitions) : kAllPartitions;
  for (auto& seed : config.seeds) seed = random();
  if (pick(3) == 0) config.static_mask_cluster = random() & random() & random() & 0x0FFFFFFFFFFFFFFFull;
  if (pick(3) == 0) config.static_mask_shared = random() & random() & random();
  for (auto& window : config.windows) {
    if (pick(6) != 0) continue;
    const uint32_t first = uint32_t(pick(config.shift_length));
    const uint32_t last = uint32_t(pick(config.shift_length));
    window = 1u | uint32_t(pick(2)) << 1 | uint32_t(pick(64)) << 2 | first << 8 | last << 16;
  }
  const uint64_t timeout_kind = pick(10);
  if (timeout_kind < 4)
    config.quiesce_timeout = pick(8) == 0 ? uint32_t(pick(3)) : uint32_t(3 + pick(18));
  else if (timeout_kind < 6)
    config.quiesce_timeout = uint32_t(17 + pick(30));
  else
    config.quiesce_timeout = 0x1000;
  config.watchdog_limit = pick(2) == 0 ? 0u : 0x1000u;
  return config;
}

inline StressPlan draw_plan(std::mt19937_64& random, const env::ChainSetup& setup) {
  auto pick = [&](uint64_t range) { return random() % range; };
  StressPlan plan;
  plan.config = draw_config(random, setup);
  const Config& config = plan.config;

  // Acknowledge delay inside the wait, or late for it, and a hold inside the 16-cycle
  // rule, on its edge, or beyond it
  const uint32_t timeout = config.quiesce_timeout;
  if (pick(8) == 0 || timeout <= uint32_t(kAckMargin))
    plan.delay = int(std::max<int64_t>(1, int64_t(timeout) - kAckMargin + 1 + int64_t(pick(10))));
  else
    plan.delay = int(1 + pick(std::min<uint32_t>(timeout - kAckMargin, 30)));
  const uint64_t hold_kind = pick(8);
  if (hold_kind < 5)
    plan.hold = int(pick(16));
  else if (hold_kind == 5)
    plan.hold = int(kReleaseFloor) + int(pick(2));
  else
    plan.hold = int(kReleaseFloor) + 1 + int(pick(40));

  if (pick(4) == 0) {
    plan.fault = true;
    plan.fault_cell.active = true;
    plan.fault_cell.cluster = int(pick(env::kPartitions));
    plan.fault_cell.chain = int(pick(env::chain_count(plan.fault_cell.cluster)));
    plan.fault_cell.cell =
        int(pick(uint64_t(env::chain_length(setup, plan.fault_cell.cluster, plan.fault_cell.chain))));
    plan.fault_cell.value = int(pick(2));
  }

  const uint64_t kind = pick(24);
  if (kind < 10)
    plan.event = Event::kNone;
  else if (kind < 13)
    plan.event = Event::kCtrlAbort;
  else if (kind < 15)
    plan.event = Event::kAbortPin;
  else if (kind < 17)
    plan.event = Event::kPllLock;
  else if (kind < 20)
    plan.event = Event::kParity;
  else if (kind < 21)
    plan.event = Event::kWatchdog;
  else
    plan.event = Event::kCoreReset;

  // Events fall in the first cycles of the session or anywhere in it
  const uint64_t length = session_cycle_bound(config) - 4000 - config.quiesce_timeout + 60;
  plan.offset = pick(3) == 0 ? 1 + pick(48) : 1 + pick(length);
  plan.level_cycles = int(1 + pick(60));
  plan.parity_word = int(pick(18));
  if (plan.event == Event::kWatchdog) {
    plan.config.watchdog_limit = uint32_t(1 + pick(3));
    plan.config.shift_length = std::max<uint32_t>(plan.config.shift_length, 2);
  }
  plan.quick_restart = pick(3) == 0;
  return plan;
}

inline uint32_t protected_addr(int word) {
  if (word == 16) return WKL_REG_GOLDEN_CLUSTER;
  if (word == 17) return WKL_REG_GOLDEN_SHARED;
  return word % 2 ? WKL_REG_SEED_HI(word / 2) : WKL_REG_SEED_LO(word / 2);
}

// Register traffic while a session runs: status reads, FIFO pops, refused writes
enum class Access { kRead, kPopLow, kPopHigh, kLockedWrite, kBusyStart };

struct Traffic {
  ApbHandle current;
  Access kind = Access::kRead;
  bool pop_pending = false;
  uint32_t pop_lo = 0;
  std::vector<model::FailEntry> popped;
  // PATTERNS writes that landed after BUSY fell and took effect
  std::vector<uint32_t> unlocked_patterns;
};

// With every QUIESCE_TIMEOUT from 0 to 17 and the fastest acknowledge, an acknowledge
// held for T_R = max(QUIESCE_TIMEOUT, 16) cycles after the request falls ends the
// session without a release timeout, and one held a cycle longer times it out exactly
// T_R + 2 edges after the request fell, aborted with the watchdog class. Below the
// smallest QUIESCE_TIMEOUT the session times out in QUIESCE instead, and its release
// wait follows the same rule because the acknowledge rose before the request fell.
inline void release_wait_sweep(TestContext& test) {
  env::ChainSetup setup = env::uniform_setup(8);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  Config config = small_config(test.seed(), 4, 8);
  const Session expected = predict_passing(test, config, setup);
  ReleaseMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  Counters counters;
  std::string first_failure;
  for (uint32_t timeout = 0; timeout <= 17; ++timeout) {
    const uint32_t release = release_timeout(timeout);
    const bool quiesce_late = quiesce_times_out(1, timeout);
    for (int hold : {int(release), int(release) + 1}) {
      const std::string what =
          "QUIESCE_TIMEOUT " + std::to_string(timeout) + ", acknowledge held " + std::to_string(hold) + " cycles";
      config.quiesce_timeout = timeout;
      const ReleaseRun run = run_release_case(test, harness, monitor, config, 1, hold);
      ++counters.run;
      const ReleaseMonitor& seen = run.monitor;
      test.check(seen.request_fall != 0 && seen.busy_fall != 0, what + ": no request fall or BUSY fall seen");
      test.check_eq(seen.ack_run, uint64_t(hold), what + ": cycles with the acknowledge high after the request fell");

      // One line per failing case, so that the sweep runs to the end
      std::string failure;
      const uint64_t busy_after = seen.busy_fall - seen.request_fall;
      const bool release_late = uint32_t(hold) > release;
      const bool pass = !quiesce_late && !release_late;
      const uint32_t result = status_result(run.status);
      const std::string seen_text = ", seen RESULT " + std::to_string(result) + ", ERROR " + hex(run.errors) +
                                    ", HOLD " + (seen.hold_entered ? "entered" : "not entered") +
                                    ", BUSY low on edge R + " + std::to_string(busy_after);
      if (quiesce_late != (seen.hold_entered == 0))
        failure = what + (quiesce_late ? ": expected the QUIESCE timeout" : ": expected to get through QUIESCE");
      else if (release_late && busy_after != release + 2)
        failure = what + ": expected the release timeout on edge R + " + std::to_string(release + 2);
      else if (!release_late && (busy_after > release + 2 || busy_after <= uint64_t(hold)))
        failure = what + ": expected BUSY low after the acknowledge fell and by edge R + " +
                  std::to_string(release + 2);
      else if (pass && (result != WKL_RESULT_PASS || run.errors != 0))
        failure = what + ": expected a pass";
      else if (!pass &&
               (result != WKL_RESULT_ABORTED || run.errors != (WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK)))
        failure = what + ": expected result aborted with ERROR.WATCHDOG and ERROR.ABORT";
      else if (quiesce_late && seen.test_controls != 0)
        failure = what + ": test controls moved without an acknowledge in time";
      if (!failure.empty()) {
        failure += seen_text;
        test.note(failure);
        if (first_failure.empty()) first_failure = failure;
        counters = read_counters(test, harness);
        drop_accelerator_errors(test, harness);
        continue;
      }

      // Signatures, history and compare results as in a normal session
      if (!pass) ++counters.abort;
      if (!quiesce_late) check_session(test, harness, expected, {true, true, true, false});
      check_counters(test, harness, counters, what);
      test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE");
      test.check(read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK, what + ": IRQ_STATUS.DONE");
      drop_accelerator_errors(test, harness);
    }
  }
  test.check(first_failure.empty(), first_failure);
}

// Back-to-back short sessions with random configuration, aborts from every source,
// acknowledge delays and holds inside and beyond the 16-cycle rule, core resets and
// register traffic. Each session is checked against the model and the specification's
// bounds, and START_ALLOWED and the next start must follow the start rules.
inline void release_stress_run(TestContext& test, int sessions, uint64_t salt) {
  std::mt19937_64 random(test.seed() * 0x2545F4914F6CDD1DULL + 0x5EED + salt);
  auto pick = [&](uint64_t range) { return random() % range; };
  env::ChainSetup setup = env::random_setup(test.seed() + 1 + salt * 1000, 12, 0);
  HarnessOptions options;
  options.cycle_limit = 2'500'000;
  Harness harness(test, setup, options);
  harness.reset();
  ReleaseMonitor monitor;
  harness.add_callback([&](Harness& h) { monitor.observe(h.ports()); });

  Counters counters;
  uint32_t fence = 0;
  uint32_t error_enable = 0;
  bool registers_reset = true;
  StressPlan previous;
  bool previous_clean = false;
  int outcome_counts[4] = {0, 0, 0, 0};
  int release_timeouts = 0;
  int quiesce_timeouts = 0;
  int event_counts[7] = {0, 0, 0, 0, 0, 0, 0};
  int failed_sessions = 0;
  uint64_t locked_writes = 0;
  uint64_t busy_starts = 0;
  uint64_t pops = 0;
  std::vector<std::string> failures;

  for (int index = 0; index < sessions; ++index) {
    try {
      if (index % 25 == 24) {
        setup = env::random_setup(test.seed() + 2 + uint64_t(index), int(2 + pick(23)), 0);
        harness.set_setup(setup);
      }
      StressPlan plan = draw_plan(random, setup);
      const bool quick = plan.quick_restart && previous_clean && !registers_reset;
      if (quick) {
        // Same configuration and chains, started without programming
        plan.config = previous.config;
        plan.fault = previous.fault;
        plan.fault_cell = previous.fault_cell;
        if (plan.event == Event::kWatchdog) plan.event = Event::kNone;
      }
      Config& config = plan.config;
      const std::string what = "session " + std::to_string(index) + " (" + describe_plan(plan) + ")";

      // Expected results
      harness.clear_faults();
      if (!quick) predict_passing(test, config, setup);
      if (plan.fault) harness.add_fault(plan.fault_cell);
      Session expected = predict(config, harness.setup());
      model::Model::judge(expected, config);
      if (!expected.all_known()) test.fail(what + ": the model run has an unknown bit");

      AccelConfig accel = fixed_accel(plan.delay, plan.hold);
      accel.ack_delay_max = plan.delay;
      harness.accel().configure(accel);
      if (!quick) {
        program(test, harness, config);
        if (registers_reset || pick(4) == 0) {
          error_enable = uint32_t(random() & 0x1F);
          write_ok(test, harness, WKL_REG_IRQ_ENABLE, error_enable);
        }
        registers_reset = false;
      }

      // A start with an abort in the same write is refused
      if (!quick && pick(10) == 0) {
        test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK | WKL_CTRL_ABORT_MASK),
                   what + ": START with ABORT accepted");
        harness.step(2);
        test.check(!harness.ports().busy, what + ": BUSY after START with ABORT");
      }

      monitor.clear();
      ApbHandle start = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
      harness.wait(start);
      test.check(!start->error, what + ": CTRL.START refused");
      ++counters.run;
      const uint64_t begin = start->serve_edge;

      // Run the session with its event and register traffic
      Traffic traffic;
      bool event_fired = false;
      uint64_t event_edge = 0;
      uint64_t level_end = 0;
      uint64_t level_released = 0;
      ApbHandle event_write;
      bool core_reset = false;
      const uint64_t bound = session_cycle_bound(config) + release_timeout(config.quiesce_timeout) + 400;
      while (true) {
        harness.step();
        const uint64_t cycle = harness.cycle();
        test.check(cycle - begin < bound, what + ": session still busy after " + std::to_string(bound) + " cycles");

        // Event
        if (!event_fired && plan.event != Event::kNone && plan.event != Event::kWatchdog &&
            cycle >= begin + plan.offset && harness.ports().busy && monitor.busy_fall == 0) {
          switch (plan.event) {
            case Event::kCtrlAbort:
            case Event::kParity:
              if (harness.apb_idle()) {
                event_write = plan.event == Event::kCtrlAbort
                                  ? harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK)
                                  : harness.queue_write(WKL_REG_ERR_INJECT,
                                                        WKL_ERR_INJECT_FLIP_MASK | uint32_t(plan.parity_word));
                event_fired = true;
              }
              break;
            case Event::kAbortPin:
              harness.set_abort_pin(true);
              event_fired = true;
              event_edge = cycle + 1;
              level_end = event_edge + uint64_t(plan.level_cycles);
              break;
            case Event::kPllLock:
              harness.drop_lock();
              event_fired = true;
              event_edge = cycle + 1;
              level_end = event_edge + uint64_t(plan.level_cycles);
              break;
            case Event::kCoreReset:
              event_fired = true;
              core_reset = true;
              break;
            default:
              break;
          }
        }
        if (core_reset) break;
        if (event_write && event_write->done && event_edge == 0) {
          test.check(!event_write->error, what + ": event write failed with pslverr");
          event_edge = event_write->serve_edge;
        }
        if (level_end != 0 && cycle >= level_end) {
          harness.set_abort_pin(false);
          harness.relock();
          level_end = 0;
          level_released = cycle;
        }

        // Traffic
        if (traffic.current && traffic.current->done) {
          const ApbTransfer& done = *traffic.current;
          const bool locked = monitor.busy_fall == 0 || done.serve_edge <= monitor.busy_fall;
          if (traffic.kind == Access::kPopLow) {
            if (done.rdata & WKL_FAIL_LO_VALID_MASK) {
              traffic.pop_pending = true;
              traffic.pop_lo = done.rdata;
            }
          } else if (traffic.kind == Access::kPopHigh) {
            if (done.rdata & WKL_FAIL_HI_VALID_MASK) {
              model::FailEntry entry;
              const uint32_t lo = traffic.pop_lo;
              entry.no_majority = (lo & WKL_FAIL_LO_NO_MAJORITY_MASK) != 0;
              entry.cluster = int(WKL_FIELD_GET(lo, WKL_FAIL_LO_CLUSTER_MASK, WKL_FAIL_LO_CLUSTER_SHIFT));
              entry.mismatch = uint16_t(WKL_FIELD_GET(lo, WKL_FAIL_LO_MISMATCH_MASK, WKL_FAIL_LO_MISMATCH_SHIFT));
              entry.shift = int(WKL_FIELD_GET(lo, WKL_FAIL_LO_SHIFT_MASK, WKL_FAIL_LO_SHIFT_SHIFT));
              entry.pattern = int(WKL_FIELD_GET(done.rdata, WKL_FAIL_HI_PATTERN_MASK, WKL_FAIL_HI_PATTERN_SHIFT));
              traffic.popped.push_back(entry);
              ++pops;
            }
          } else if (traffic.kind == Access::kLockedWrite) {
            if (locked)
              test.check(done.error, what + ": write to PATTERNS during the session accepted at edge " +
                                         std::to_string(done.serve_edge));
            else if (!done.error)
              traffic.unlocked_patterns.push_back(done.data);
          } else if (traffic.kind == Access::kBusyStart) {
            test.check(done.error, what + ": CTRL.START accepted during the session at edge " +
                                       std::to_string(done.serve_edge));
          }
          traffic.current.reset();
        }
        const bool event_soon = !event_fired && (plan.event == Event::kCtrlAbort || plan.event == Event::kParity) &&
                                cycle + 8 >= begin + plan.offset;
        if (!traffic.current && harness.apb_idle() && !event_soon && monitor.busy_fall == 0 && pick(4) == 0) {
          if (traffic.pop_pending) {
            traffic.kind = Access::kPopHigh;
            traffic.pop_pending = false;
            traffic.current = harness.queue_read(WKL_REG_FAIL_ENTRY_HI);
          } else {
            const uint64_t choice = pick(20);
            if (choice < 6) {
              traffic.kind = Access::kRead;
              static const uint32_t kReads[] = {WKL_REG_STATUS, WKL_REG_PROGRESS, WKL_REG_FAIL_STATUS, WKL_REG_ERROR,
                                                WKL_REG_SIGNATURE(0), WKL_REG_SIGNATURE(16), WKL_REG_HIST_STATUS};
              traffic.current = harness.queue_read(kReads[pick(7)]);
            } else if (choice < 14) {
              traffic.kind = Access::kPopLow;
              traffic.current = harness.queue_read(WKL_REG_FAIL_ENTRY_LO);
            } else if (choice < 16) {
              traffic.kind = Access::kLockedWrite;
              ++locked_writes;
              traffic.current = harness.queue_write(WKL_REG_PATTERNS, uint32_t(random() & 0xFFFF));
            } else if (choice < 17 && plan.event == Event::kNone && monitor.hold_entered != 0 &&
                       monitor.first_shift == 0) {
              traffic.kind = Access::kBusyStart;
              ++busy_starts;
              traffic.current = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_START_MASK);
            }
          }
        }

        if (monitor.busy_fall != 0 && !traffic.current && harness.apb_idle() &&
            (!event_write || event_write->done))
          break;
      }

      // Core reset: outputs at their reset values at once, registers at reset, and an
      // access in the first cycle after it
      if (core_reset) {
        ++event_counts[int(Event::kCoreReset)];
        while (!harness.apb_idle()) harness.step();
        if (traffic.current) traffic.current.reset();
        harness.set_reset(true);
        const int reset_cycles = int(1 + pick(4));
        for (int count = 0; count < reset_cycles; ++count) {
          harness.step(1);
          const PortSnapshot& ports = harness.ports();
          test.check(ports.part_se == 0 && ports.part_iso == 0 && ports.part_macro_hold == 0 &&
                         ports.part_macro_wblock == 0 && ports.pe_clk_force == 0 &&
                         ports.part_rst_n == kAllPartitions && ports.part_pulse == kAllPartitions &&
                         !ports.quiesce_req && !ports.busy && ports.fence == 0 && ports.alarm == 0 && !ports.irq &&
                         !ports.pready,
                     what + ": an output not at its reset value in core reset");
        }
        harness.set_reset(false);
        const uint64_t release = harness.cycle();
        ApbHandle first = harness.queue_read(WKL_REG_STATUS, release + 3);
        harness.wait(first);
        test.check(!first->error && first->serve_edge == release + 4,
                   what + ": first access after reset served " + std::to_string(first->serve_edge - release) +
                       " edges after the release, expected 4");
        test.check_eq(first->rdata & ~(WKL_STATUS_START_ALLOWED_MASK | WKL_STATUS_PLL_UNLOCKED_MASK |
                                       WKL_STATUS_ABORT_PIN_MASK),
                      0u, what + ": STATUS in the first cycle after reset");
        counters = Counters{};
        fence = 0;
        registers_reset = true;
        check_counters(test, harness, counters, what + ", after the core reset");
        test.check_eq(read_ok(test, harness, WKL_REG_ERROR), 0u, what + ": ERROR after the core reset");
        test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE after the core reset");
        test.check_eq(read_ok(test, harness, WKL_REG_PATTERNS), 0x0FFFu, what + ": PATTERNS after the core reset");
        check_accelerator_in(test, harness, what);
        previous_clean = false;
        continue;
      }

      // What the session did
      const ReleaseMonitor seen = monitor;
      const uint32_t release = release_timeout(config.quiesce_timeout);
      const bool parity = plan.event == Event::kParity && event_fired;
      const bool watchdog = plan.event == Event::kWatchdog;
      const bool quiesce_late = quiesce_times_out(plan.delay, config.quiesce_timeout);
      const bool release_late = seen.request_fall != 0 && seen.ack_run >= uint64_t(release) + 1;
      const uint32_t settle = std::clamp<uint32_t>(config.settle & 0x1F, 1, 20);
      const uint64_t restore_edge = seen.first_reset != 0 ? seen.first_reset : UINT64_MAX;
      bool event_must = false;
      bool event_never = false;
      if (event_fired) {
        event_must = event_edge >= begin && event_edge + settle + 12 < restore_edge &&
                     (!quiesce_late || event_edge + 2 < seen.request_fall);
        event_never = event_edge >= restore_edge || (quiesce_late && event_edge > seen.request_fall + 2);
      }
      const bool quiesce_certain = quiesce_late && !(event_fired && event_edge <= seen.request_fall + 2);
      if (quiesce_late) ++quiesce_timeouts;
      if (release_late) ++release_timeouts;
      if (event_fired || watchdog) ++event_counts[int(plan.event)];

      // Bounds: the release wait, the QUIESCE wait and the functional-safe state
      test.check(seen.request_rise != 0, what + ": no quiesce request");
      test.check(seen.request_fall != 0 && seen.busy_fall > seen.request_fall,
                 what + ": BUSY fell before the request");
      const uint64_t busy_after = seen.busy_fall - seen.request_fall;
      if (release_late)
        test.check_eq(busy_after, uint64_t(release) + 2, what + ": edges from the request fall to BUSY low, timed out");
      else
        test.check(busy_after <= uint64_t(release) + 2 && busy_after > seen.ack_run,
                   what + ": BUSY fell " + std::to_string(busy_after) +
                       " edges after the request, acknowledge high for " + std::to_string(seen.ack_run));
      if (quiesce_certain) {
        test.check(seen.hold_entered == 0 && seen.test_controls == 0,
                   what + ": test controls moved without an acknowledge");
        test.check(seen.request_fall - seen.request_rise <= uint64_t(config.quiesce_timeout) + 2,
                   what + ": request high for " + std::to_string(seen.request_fall - seen.request_rise) + " edges");
      }
      if (!quiesce_late && !(event_fired && event_edge <= seen.request_rise + uint64_t(plan.delay + kAckMargin) + 2))
        test.check(seen.hold_entered != 0, what + ": acknowledge in time but HOLD never entered");
      if (event_fired && event_edge <= seen.busy_fall) {
        test.check(seen.safe_since != 0 && seen.safe_since <= event_edge + kSafeBound,
                   what + ": outputs other than the acknowledge functional " +
                       std::to_string(seen.safe_since - event_edge) + " cycles after the abort");
      }

      // A level or a parity error still standing refuses a start. Then the levels go, and
      // START_ALLOWED is read while the acknowledge is still as the session left it.
      const bool level_held = level_end != 0;
      if (level_held || parity) {
        test.check(!(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK),
                   what + ": START_ALLOWED with an abort level or parity error standing");
        test.check(harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK),
                   what + ": start accepted with an abort level or parity error standing");
      }
      harness.set_abort_pin(false);
      harness.relock();
      const bool ack_before = harness.accel().ack() || harness.ports().quiesce_ack;
      const uint64_t status_now_edge = harness.cycle();
      const uint32_t status_now = read_ok(test, harness, WKL_REG_STATUS);
      const bool ack_after = harness.accel().ack() || harness.ports().quiesce_ack;
      if (ack_before && ack_after)
        test.check(!(status_now & WKL_STATUS_START_ALLOWED_MASK), what + ": START_ALLOWED with the acknowledge high");
      if (!ack_before && !ack_after && !level_held && !parity && status_now_edge >= level_released + 3)
        test.check(status_now & WKL_STATUS_START_ALLOWED_MASK,
                   what + ": START_ALLOWED clear right after the session, STATUS " + hex(status_now));
      if (plan.hold <= int(kReleaseFloor) && event_fired && event_edge <= seen.busy_fall) {
        harness.step(2);
        test.check(harness.accel().functional_safe() && harness.accel().safe_since() <= event_edge + kSafeBound,
                   what + ": functional-safe state not reached within 192 cycles of the abort");
      }
      harness.step_until([&](const Harness& h) { return !harness.accel().ack() && !h.ports().quiesce_ack; }, 200);
      harness.step(3);
      const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
      const uint32_t errors = read_ok(test, harness, WKL_REG_ERROR);
      const uint32_t result = status_result(status);
      ++outcome_counts[result & 3];

      const bool abort_allowed = (event_fired && !event_never) || quiesce_late || release_late || watchdog;
      const bool abort_required = event_must || quiesce_late || release_late || watchdog;
      const uint32_t parity_bit = parity ? WKL_ERROR_PARITY_MASK : 0;
      if (result == WKL_RESULT_ABORTED) {
        test.check(abort_allowed, what + ": session aborted without a cause");
        uint32_t allowed = WKL_ERROR_ABORT_MASK | parity_bit;
        if (quiesce_late || release_late || watchdog) allowed |= WKL_ERROR_WATCHDOG_MASK;
        uint32_t required = WKL_ERROR_ABORT_MASK | parity_bit;
        if (release_late || quiesce_certain || watchdog) required |= WKL_ERROR_WATCHDOG_MASK;
        test.check((errors & ~allowed) == 0 && (errors & required) == required,
                   what + ": ERROR " + hex(errors) + " after an abort, expected at least " + hex(required) +
                       " and at most " + hex(allowed));
        ++counters.abort;
        const uint32_t fence_seen = read_ok(test, harness, WKL_REG_FENCE);
        test.check((fence_seen & ~(fence | expected.failed_clusters)) == 0 && (fence_seen & fence) == fence,
                   what + ": FENCE " + hex(fence_seen) + " after an abort, clusters failed by the model " +
                       hex(expected.failed_clusters));
        const bool ran_fully = release_late && (!event_fired || event_never) && !quiesce_late && !watchdog;
        if (ran_fully) {
          test.check_eq(fence_seen, fence | expected.failed_clusters, what + ": FENCE after the release timeout");
          check_session(test, harness, expected, {true, false, true, false});
        }
        fence = fence_seen;
      } else {
        test.check(!abort_required, what + ": session not aborted, STATUS.RESULT " + std::to_string(result));
        test.check_eq(result, uint32_t(expected.result), what + ": STATUS.RESULT");
        test.check_eq(errors, expected.errors | parity_bit, what + ": ERROR");
        if (expected.result == model::kResultFail) ++counters.fail;
        fence |= expected.failed_clusters;
        test.check_eq(read_ok(test, harness, WKL_REG_FENCE), fence, what + ": FENCE");
        check_session(test, harness, expected, {true, false, true, false});
        test.check_eq((status & WKL_STATUS_NO_MAJORITY_MASK) != 0, expected.no_majority_seen,
                      what + ": STATUS.NO_MAJORITY");

        // Entries popped during the session and those left make up every push when
        // nothing was dropped
        if (expected.push_count <= model::kFifoDepth && expected.slot_drops == 0) {
          std::vector<model::FailEntry> seen_entries = traffic.popped;
          for (const auto& entry : drain_fifo(test, harness)) seen_entries.push_back(entry);
          test.check_eq(seen_entries.size(), expected.pushes.size(), what + ": fail entries popped and left");
          for (size_t entry = 0; entry < seen_entries.size(); ++entry)
            test.check(seen_entries[entry] == expected.pushes[entry],
                       what + ": fail entry " + std::to_string(entry) + " expected " +
                           describe(expected.pushes[entry]) + ", seen " + describe(seen_entries[entry]));
          test.check(!(status & WKL_STATUS_FIFO_OVERFLOW_MASK), what + ": STATUS.FIFO_OVERFLOW");
        }
      }
      test.check_eq(harness.ports().fence, fence, what + ": lbist_soc_fence");
      test.check_eq(harness.ports().alarm, errors, what + ": lbist_soc_alarm");
      const uint32_t irq_status = read_ok(test, harness, WKL_REG_IRQ_STATUS);
      test.check(irq_status & WKL_IRQ_STATUS_DONE_MASK, what + ": IRQ_STATUS.DONE");
      const bool irq = (errors & error_enable & WKL_ERROR_ALL_MASK) || ((error_enable >> 4) & 1);
      test.check_eq(harness.ports().irq, irq, what + ": lbist_soc_irq");
      check_counters(test, harness, counters, what);
      if (traffic.unlocked_patterns.empty())
        test.check_eq(read_ok(test, harness, WKL_REG_PATTERNS), config.patterns - 1,
                      what + ": PATTERNS after the session");
      check_accelerator_in(test, harness, what);

      // Clean up for the next session: FIFO, sticky bits, a standing parity error
      drain_fifo(test, harness);
      write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
      write_ok(test, harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
      if (pick(3) == 0) {
        write_ok(test, harness, WKL_REG_FENCE, WKL_FENCE_MASK);
        fence = 0;
      }
      if (parity) {
        const uint32_t stored = read_ok(test, harness, protected_addr(plan.parity_word));
        write_ok(test, harness, protected_addr(plan.parity_word), stored);
        test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, what + ": PARITY_STATUS after the rewrite");
      }
      harness.step(3);
      const uint32_t allowed_status = read_ok(test, harness, WKL_REG_STATUS);
      test.check(allowed_status & WKL_STATUS_START_ALLOWED_MASK,
                 what + ": START_ALLOWED clear with every start rule met, STATUS " + hex(allowed_status));
      previous = plan;
      previous_clean = traffic.unlocked_patterns.empty() && !parity && plan.event != Event::kWatchdog &&
                       index % 25 != 23;
    } catch (const TestFailure& failure) {
      // A hang ends the run, any other failure is noted and the block is reset so that
      // the remaining sessions still run
      const std::string text = failure.what();
      if (text.rfind("cycle watchdog", 0) == 0) throw;
      ++failed_sessions;
      if (failures.size() < 4) failures.push_back(text);
      test.note("failed: " + text);
      harness.set_abort_pin(false);
      harness.relock();
      harness.step_until([](const Harness& h) { return !h.ports().busy; }, 20000);
      while (!harness.apb_idle()) harness.step();
      harness.reset();
      harness.accel().clear_errors();
      harness.clear_faults();
      counters = Counters{};
      fence = 0;
      registers_reset = true;
      previous_clean = false;
    }
  }

  std::ostringstream summary;
  summary << sessions << " sessions: " << outcome_counts[1] << " passed, " << outcome_counts[2] << " failed, "
          << outcome_counts[3] << " aborted, " << quiesce_timeouts << " QUIESCE timeouts, " << release_timeouts
          << " release timeouts; events";
  for (int event = 1; event < 7; ++event) summary << " " << event_name(Event(event)) << " " << event_counts[event];
  summary << "; " << pops << " FIFO pops, " << locked_writes << " locked writes and " << busy_starts
          << " starts during sessions, " << harness.cycle() << " cycles";
  test.note(summary.str());
  std::string first_failures;
  for (const auto& text : failures) first_failures += "; " + text;
  test.check(failed_sessions == 0, std::to_string(failed_sessions) + " sessions failed" + first_failures);
}

}  // namespace wkl::tests
