// Aborts and core resets in every phase of a compressed session

#include "comp_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint64_t kSafeBound = 192;

enum class Source { kCtrl, kPin, kLock, kParity, kReset };

const char* source_name(Source source) {
  switch (source) {
    case Source::kCtrl: return "CTRL.ABORT";
    case Source::kPin: return "abort pin";
    case Source::kLock: return "pll_lock low";
    case Source::kParity: return "parity error";
    case Source::kReset: return "core reset";
  }
  return "";
}

// A point of the session, as an edge on the grid. A point without an edge lands in
// SYNC before the start word. in_restore marks a point where the session has reached
// RESTORE, so an abort changes nothing.
struct Point {
  std::string name;
  std::function<uint64_t(const TesterBfm&)> edge;
  bool in_restore = false;
};

CompConfig abort_config(uint64_t seed) {
  CompConfig config = comp_config(seed, 2, 6, 1, 4, 4);
  config.chan_cluster_enable = 0x0003;
  return config;
}

std::vector<Point> grid_points(const CompConfig& config) {
  using model::PeriodKind;
  const int last = int(config.base.patterns);
  std::vector<Point> points;
  points.push_back({"SYNC before the start word", nullptr});
  points.push_back({"start word", [](const TesterBfm& bfm) { return bfm.z() + 2; }});
  for (int offset = 1; offset <= 4; ++offset)
    points.push_back({"mask period, edge " + std::to_string(offset), [offset](const TesterBfm& bfm) {
                        return bfm.z() + 4 * uint64_t(bfm.period(PeriodKind::kMask, 1, 0)) + uint64_t(offset);
                      }});
  points.push_back({"init period", [](const TesterBfm& bfm) {
                      return bfm.z() + 4 * uint64_t(bfm.period(PeriodKind::kInit, 1, 2)) + 2;
                    }});
  points.push_back({"shift period of pass 0", [](const TesterBfm& bfm) {
                      return bfm.pulse_edge(bfm.period(PeriodKind::kShift, 0, 3)) - 1;
                    }});
  points.push_back({"shift pulse of pass 1", [](const TesterBfm& bfm) {
                      return bfm.pulse_edge(bfm.period(PeriodKind::kShift, 1, 2));
                    }});
  points.push_back({"launch pulse", [](const TesterBfm& bfm) { return bfm.launch_edge(1); }});
  points.push_back({"settle before the launch", [](const TesterBfm& bfm) { return bfm.launch_edge(0) - 2; }});
  points.push_back({"capture padding", [](const TesterBfm& bfm) { return bfm.launch_edge(0) + 3; }});
  points.push_back({"mask-only frame", [last](const TesterBfm& bfm) {
                      return bfm.z() + 4 * uint64_t(bfm.period(PeriodKind::kMask, last, 1)) + 3;
                    }});
  points.push_back({"last shift pulse", [](const TesterBfm& bfm) { return bfm.last_pulse_edge(); }});
  return points;
}

struct Outcome {
  uint32_t result = 0;
  uint32_t error = 0;
  uint64_t abort_edge = 0;
};

// Runs one session of config with one abort or reset at the point. Returns with the
// session over and every abort source gone.
Outcome abort_session(TestContext& test, Harness& harness, const CompConfig& config, const Point& point,
                      Source source, uint64_t seed) {
  const std::string what = std::string(source_name(source)) + " at " + point.name;
  const std::vector<uint16_t> words = random_words(config, seed);
  const CompSession expected = model::CompModel(config, harness.setup()).run(words);
  const Snapshot before = take_snapshot(test, harness);
  Outcome outcome;

  TesterBfm bfm(harness, config, expected, words);
  start_session(test, harness);
  uint64_t target = 0;
  if (point.in_restore) {
    bfm.sync();
    test.check(harness.step_until([](const Harness& h) { return h.ports().part_rst_n != 0x1FFFF; }, 20000),
               what + ": no partition reset after the patterns");
    target = harness.cycle() + 3;
  } else if (point.edge) {
    bfm.sync();
    target = point.edge(bfm);
  } else {
    test.check(harness.step_until([](const Harness& h) { return h.ports().part_se != 0; }, 5000),
               what + ": scan enable never rose");
    for (;;) {
      if (status_phase(read_ok(test, harness, WKL_REG_STATUS)) == kPhaseSync) break;
      test.check(harness.ports().busy, what + ": session ended before SYNC");
    }
    target = harness.cycle() + 6;
  }
  test.check(target > harness.cycle() + 2, what + ": point already passed");
  bfm.cut(target, source == Source::kReset);

  // Capture pulses around the launch edge
  uint32_t launch_pulse = 0, capture_pulse = 0;
  const uint64_t launch = point.edge && !point.in_restore ? bfm.launch_edge(1) : 0;
  const int monitor = harness.add_callback([&](Harness& h) {
    if (h.cycle() == launch) launch_pulse = h.ports().part_pulse;
    if (h.cycle() == launch + 1) capture_pulse = h.ports().part_pulse;
  });

  // The abort, seen at the target edge
  switch (source) {
    case Source::kCtrl:
    case Source::kParity: {
      const uint32_t addr = source == Source::kCtrl ? WKL_REG_CTRL : WKL_REG_ERR_INJECT;
      const uint32_t data = source == Source::kCtrl ? WKL_CTRL_ABORT_MASK : (WKL_ERR_INJECT_FLIP_MASK | 16u);
      ApbHandle write = harness.queue_write(addr, data, 0xF, target - 1);
      harness.wait(write);
      test.check(!write->error, what + ": write failed");
      outcome.abort_edge = write->serve_edge;
      break;
    }
    case Source::kPin:
    case Source::kLock:
    case Source::kReset:
      harness.step(target - 1 - harness.cycle());
      if (source == Source::kPin) harness.set_abort_pin(true);
      if (source == Source::kLock) harness.drop_lock();
      if (source == Source::kReset) harness.set_reset(true);
      harness.step(1);
      outcome.abort_edge = harness.cycle();
      break;
  }
  test.check_eq(outcome.abort_edge, target, what + ": abort edge");

  if (source == Source::kReset) {
    harness.step(3);
    const PortSnapshot& ports = harness.ports();
    test.check(ports.part_se == 0 && ports.part_iso == 0 && ports.part_rst_n == 0x1FFFF && ports.part_pulse == 0x1FFFF &&
                   !ports.quiesce_req && !ports.busy,
               what + ": partition-facing outputs not at reset values in reset");
    test.check(ports.tester_chan == 0 && !ports.tester_strobe, what + ": channels not 0 in reset");

    // An access in the first cycle after reset
    harness.set_reset(false);
    const uint64_t release = harness.cycle();
    ApbHandle first = harness.queue_read(kRegCompCfg, release + 3);
    harness.wait(first);
    test.check(!first->error && first->serve_edge == release + 4,
               what + ": first access after reset served " + std::to_string(first->serve_edge - release) +
                   " edges after the release, expected 4");
    test.check_eq(first->rdata, 0x400u, what + ": COMP_CFG after reset");
    test.check_eq(read_ok(test, harness, kRegChanClusterEnable), 0xFFFFu, what + ": CHAN_CLUSTER_ENABLE after reset");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, what + ": COUNT_RUN after reset");
    test.check_eq(read_ok(test, harness, WKL_REG_STATUS) & (WKL_STATUS_BUSY_MASK | WKL_STATUS_RESULT_MASK), 0u,
                  what + ": STATUS after reset");
    harness.step(16);
    harness.remove_callback(monitor);
    test.check(bfm.errors() == 0, what + ": " + (bfm.messages().empty() ? "" : bfm.messages().front()));
    program_comp(test, harness, config);
    return outcome;
  }

  wait_idle(test, harness, 20000);
  harness.step(16);
  harness.remove_callback(monitor);
  test.check(bfm.errors() == 0, what + ": " + (bfm.messages().empty() ? "" : bfm.messages().front()));

  // Outcome and the functional-safe bound
  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  outcome.result = status_result(status);
  outcome.error = read_ok(test, harness, WKL_REG_ERROR);
  test.check(harness.accel().functional_safe(), what + ": not functional-safe after the session");
  if (point.in_restore) {
    // A parity error sets its class in any phase, but an abort in RESTORE changes nothing
    test.check_eq(outcome.result, uint32_t(WKL_RESULT_PASS), what + ": STATUS.RESULT");
    test.check_eq(outcome.error, before.error | (source == Source::kParity ? WKL_ERROR_PARITY_MASK : 0u),
                  what + ": ERROR");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort, what + ": COUNT_ABORT");
  } else {
    const uint64_t safe = harness.accel().safe_since();
    test.check(safe > outcome.abort_edge && safe - outcome.abort_edge <= kSafeBound,
               what + ": functional-safe " + std::to_string(safe - outcome.abort_edge) + " cycles after the abort");
    test.check_eq(outcome.result, uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
    const uint32_t errors = WKL_ERROR_ABORT_MASK | (source == Source::kParity ? WKL_ERROR_PARITY_MASK : 0u);
    test.check_eq(outcome.error, before.error | errors, what + ": ERROR");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, what + ": COUNT_ABORT");
  }
  if (point.edge && launch < outcome.abort_edge + 1 && launch + 1 >= outcome.abort_edge) {
    const uint32_t enabled = config.base.capture_enable & 0x1FFFF;
    test.check_eq(launch_pulse, enabled, what + ": launch pulse");
    test.check_eq(capture_pulse, enabled, what + ": capture pulse after the committed launch");
  }
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), before.run + 1, what + ": COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), before.fail, what + ": COUNT_FAIL");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), before.fence, what + ": FENCE");

  // Sources gone and errors cleared
  harness.set_abort_pin(false);
  harness.relock();
  if (source == Source::kParity) write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, config.base.golden_cluster);
  harness.step(8);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  test.check((read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK) != 0,
             what + ": start not allowed after the abort source went");
  return outcome;
}

void abort_points(TestContext& test, const std::vector<Source>& sources) {
  env::ChainSetup setup = env::uniform_setup(6, 43);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  const CompConfig config = abort_config(test.seed());
  run_comp_session(test, harness, config, random_words(config, test.seed()), "reference run");

  std::vector<Point> points = grid_points(config);
  points.push_back({"RESTORE", nullptr, true});
  int runs = 0;
  for (Source source : sources) {
    for (const Point& point : points) {
      if (source == Source::kReset && point.in_restore) continue;
      abort_session(test, harness, config, point, source, test.seed() * 97 + uint64_t(runs));
      ++runs;
    }
  }

  // The next session runs to its end
  run_comp_session(test, harness, config, random_words(config, test.seed() + 1), "session after the aborts",
                   {0, true, false, nullptr});
  check_accelerator(test, harness);
  test.note(std::to_string(runs) + " sessions cut");
}

}  // namespace

// CTRL.ABORT and an ERR_INJECT parity error at every grid point, including mask and
// init periods and between launch and capture
WKL_HYBRID_TEST(comp_abort_register) { abort_points(test, {Source::kCtrl, Source::kParity}); }

// The abort pin and pll_lock low at every grid point
WKL_HYBRID_TEST(comp_abort_pins) { abort_points(test, {Source::kPin, Source::kLock}); }

// A core reset at every grid point, and the first access after it
WKL_HYBRID_TEST(comp_reset_phases) { abort_points(test, {Source::kReset}); }

// CTRL.ABORT and a core reset at every cycle from the start to SYNC (QUIESCE, HOLD,
// SWITCH and SEED) with no start word
WKL_HYBRID_TEST(comp_abort_before_sync) {
  env::ChainSetup setup = env::uniform_setup(6, 47);
  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  AccelConfig fixed;
  fixed.ack_delay_min = 6;
  fixed.ack_delay_max = 6;
  harness.accel().configure(fixed);
  harness.reset();
  const CompConfig config = abort_config(test.seed());
  program_comp(test, harness, config);

  // Cycles from the start write to SYNC
  const uint64_t begin = start_session(test, harness);
  uint64_t sync_offset = 0;
  while (sync_offset == 0) {
    if (status_phase(read_ok(test, harness, WKL_REG_STATUS)) == kPhaseSync) sync_offset = harness.cycle() - begin;
    test.check(harness.cycle() - begin < 5000, "session never reached SYNC");
  }
  write_ok(test, harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
  wait_idle(test, harness, 5000);
  harness.step(20);
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);

  uint32_t aborts = 1;
  // The start write completes one edge after it is served, so the sweep begins at the
  // first edge after that
  for (uint64_t offset = 2; offset <= sync_offset + 4; ++offset) {
    for (bool reset : {false, true}) {
      const std::string what = std::string(reset ? "reset " : "abort ") + std::to_string(offset) + " cycles after the start";
      const uint64_t start = start_session(test, harness);
      harness.set_tester_channels(0x5A5A);
      if (!reset) {
        ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, start + offset);
        harness.wait(abort);
        wait_idle(test, harness, 5000);
        harness.step(2);
        const uint64_t safe = harness.accel().safe_since();
        test.check(harness.accel().functional_safe() && safe - abort->serve_edge <= kSafeBound,
                   what + ": functional-safe " + std::to_string(safe - abort->serve_edge) + " cycles after the abort");
        test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                      what + ": STATUS.RESULT");
        test.check_eq(read_ok(test, harness, WKL_REG_ERROR), uint32_t(WKL_ERROR_ABORT_MASK), what + ": ERROR");
        test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), ++aborts, what + ": COUNT_ABORT");
        write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
      } else {
        harness.step(start + offset - 1 - harness.cycle());
        harness.set_reset(true);
        harness.step(2);
        const PortSnapshot& ports = harness.ports();
        test.check(ports.part_se == 0 && ports.part_iso == 0 && ports.part_rst_n == 0x1FFFF && !ports.quiesce_req &&
                       ports.tester_chan == 0 && !ports.tester_strobe,
                   what + ": outputs not at reset values in reset");
        harness.set_reset(false);
        harness.step(4);
        test.check_eq(read_ok(test, harness, kRegCompCfg), 0x400u, what + ": COMP_CFG after reset");
        program_comp(test, harness, config);
        aborts = 0;
      }
      harness.step(4);
    }
  }
  run_comp_session(test, harness, config, random_words(config, test.seed()), "session after the sweep");
  check_accelerator(test, harness);
}

// A start word that never comes ends the session through the watchdog
WKL_HYBRID_TEST(comp_sync_watchdog) {
  Harness harness(test, env::uniform_setup(6, 53));
  harness.reset();
  CompConfig config = abort_config(test.seed());
  const uint32_t limit = 300;
  config.base.watchdog_limit = limit;
  program_comp(test, harness, config);
  harness.set_tester_channels(0x3C5A);
  start_session(test, harness);
  uint64_t sync_seen = 0;
  while (sync_seen == 0) {
    if (status_phase(read_ok(test, harness, WKL_REG_STATUS)) == kPhaseSync) sync_seen = harness.cycle();
    test.check(harness.ports().busy, "session ended before SYNC");
  }

  // Not before the limit, and functional-safe within the bound after it
  harness.step(limit - 20);
  test.check_eq(status_phase(read_ok(test, harness, WKL_REG_STATUS)), kPhaseSync, "STATUS.PHASE before the limit");
  wait_idle(test, harness, 5000);
  harness.step(2);
  const uint64_t safe = harness.accel().safe_since();
  test.check(harness.accel().functional_safe() && safe <= sync_seen + limit + kSafeBound,
             "functional-safe " + std::to_string(safe - sync_seen) + " cycles after SYNC was seen");
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED), "STATUS.RESULT");
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), uint32_t(WKL_ERROR_WATCHDOG_MASK | WKL_ERROR_ABORT_MASK),
                "ERROR");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 1u, "COUNT_ABORT");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), 0u, "COUNT_FAIL");
  test.check_eq(harness.ports().tester_chan, uint16_t(0), "channels after the watchdog abort");
  check_accelerator(test, harness);
}
