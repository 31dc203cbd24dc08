// TAP timing: core resets as the TCK side sees them, the STATUS snapshot, tdo and tdo_en
// edges, and APB and TAP accesses that meet in one core cycle

#include <algorithm>
#include <map>

#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint64_t kCorePeriodFs = 2083333;
constexpr uint64_t kSnapshotAgePeriods = 8;
constexpr uint64_t kTckPeriodPs = 20000;
constexpr int kTapStatusStartAllowedBit = 11;
constexpr int kTapStatusParityBit = 8;
constexpr uint32_t kParityGolden = 16;

bool is_shift(TapState state) { return state == TapState::kShiftDr || state == TapState::kShiftIr; }

// Time of every rising tck edge, numbered as TapBfm::tck_cycles() numbers them, and the
// edge that left Capture-DR last, which is the edge that loads the data register
class TckLog {
 public:
  TckLog(Harness& harness, TapBfm& tap) : harness_(harness), tap_(tap), state_(tap.state()) {
    id_ = harness_.add_tck_callback([this](Harness& h, bool rising) {
      if (!rising) return;
      const uint64_t edge = tap_.tck_cycles();
      if (rise_ps_.size() <= edge) rise_ps_.resize(edge + 1, 0);
      rise_ps_[edge] = h.time_ps();
      if (state_ == TapState::kCaptureDr) capture_edge_ = edge;
      state_ = tap_.state();
    });
  }
  ~TckLog() { harness_.remove_tck_callback(id_); }

  uint64_t rise_ps(uint64_t edge) const { return edge < rise_ps_.size() ? rise_ps_[edge] : 0; }
  uint64_t capture_edge() const { return capture_edge_; }

 private:
  Harness& harness_;
  TapBfm& tap_;
  TapState state_;
  int id_ = 0;
  std::vector<uint64_t> rise_ps_;
  uint64_t capture_edge_ = 0;
};

// Runs idle cycles until the master has seen the given rising edge
void idle_until(TestContext& test, TapBfm& tap, uint64_t edge) {
  test.check(tap.state() == TapState::kRunTestIdle, "TAP master not in Run-Test/Idle");
  while (tap.tck_cycles() < edge) tap.clock(false);
  test.check_eq(tap.tck_cycles(), edge, "TAP master passed the planned edge");
}

std::string summary(const std::map<std::string, int>& counts) {
  std::string text;
  for (const auto& [key, count] : counts) text += (text.empty() ? "" : ", ") + key + " " + std::to_string(count);
  return text;
}

}  // namespace

// An access outstanding when rst_core_n falls completes with CORE_RESET within four
// rising tck edges, so a capture on the fifth edge reads it. The STATUS TDR shows
// CORE_RESET in that capture and reads 0 in bits 11 to 0 once the snapshot has aged.
// After the release the TCK side counts the core in reset until the fourth rising edge
// (the fifth when the release meets an edge): an access issued on edge 3 completes with
// CORE_RESET and one issued on edge 6 or later is executed, and CORE_RESET in a
// capture on edge 3 or 4 is set and on edge 6 or later clear. The reset falls at every
// core edge of a TCK period, and the drifting TCK moves the phase in between.
WKL_HYBRID_TEST(tap_core_reset_seen) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  TckLog log(harness, tap);
  std::mt19937_64 random(test.seed() * 19 + 7);
  std::map<std::string, int> seen;

  // An outstanding write meets the reset 0 to 7 core edges after its issuing edge
  for (int pass = 0; pass < 4; ++pass) {
    const bool held = pass % 2 == 1;
    for (int delay = 0; delay <= 7; ++delay) {
      const std::string what = std::string(held ? "held" : "short") + " core reset " + std::to_string(delay) +
                               " core edges after the issuing edge";
      const uint32_t value = uint32_t(random()) | 1;
      tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, value, TapState::kUpdateDr);
      tap.clock(false);
      const uint64_t issuing = tap.tck_cycles();
      harness.step(uint64_t(delay));
      test.check_eq(tap.tck_cycles(), issuing, what + ": a rising edge passed before the reset");
      harness.set_reset(true);
      const uint64_t base = tap.tck_cycles();
      if (!held) {
        harness.step(1 + random() % 3);
        harness.set_reset(false);
      }
      idle_until(test, tap, base + 2);
      const TapOutcome outcome = tap.issue(kTapOpNone, 0, 0);
      test.check_eq(log.capture_edge(), base + 5, what + ": capture edge");
      test.check_eq(outcome.status, uint32_t(kTapCoreReset), what + ": REG_ACCESS status captured on the fifth edge");
      if (held) {
        harness.step(10 + random() % 20);
        harness.set_reset(false);
      }
      harness.step(300);
      test.check_eq(tap.poll().status, uint32_t(kTapCoreReset), what + ": REG_ACCESS status after the reset");
      test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), 0u, what + ": GOLDEN_SHARED after the reset");
      seen["outstanding write"]++;
    }
  }

  // STATUS TDR on the fifth edge after the reset falls, and again once the snapshot aged
  tap.select(kTapIrStatus);
  for (int delay = 0; delay <= 7; ++delay) {
    const std::string what = "core reset " + std::to_string(delay) + " core edges into a TCK period";
    tap.idle(1);
    harness.step(uint64_t(delay));
    harness.set_reset(true);
    const uint64_t base = tap.tck_cycles();
    idle_until(test, tap, base + 2);
    uint32_t status = tap.status_tdr();
    test.check_eq(log.capture_edge(), base + 5, what + ": capture edge");
    test.check_eq(status & (kTapStatusCoreReset | kTapStatusAccessPending), kTapStatusCoreReset,
                  what + ": STATUS TDR CORE_RESET and ACCESS_PENDING on the fifth edge");
    status = tap.status_tdr();
    test.check(log.capture_edge() > base + kSnapshotAgePeriods, what + ": second capture too early");
    test.check_eq(status, kTapStatusCoreReset, what + ": STATUS TDR once the snapshot aged in reset");

    // Release, then a capture on edge 3 to 7 after it
    harness.step(random() % 10);
    harness.set_reset(false);
    const uint64_t release = tap.tck_cycles();
    const uint64_t capture = 3 + uint64_t(delay % 5);
    idle_until(test, tap, release + capture - 3);
    status = tap.status_tdr();
    test.check_eq(log.capture_edge(), release + capture, what + ": capture edge after the release");
    const bool core_reset = status & kTapStatusCoreReset;
    const std::string edge_text = " in a capture on edge " + std::to_string(capture) + " after the release";
    if (capture <= 4) test.check(core_reset, what + ": CORE_RESET clear" + edge_text);
    if (capture >= 6) test.check(!core_reset, what + ": CORE_RESET set" + edge_text);
    seen["capture on edge " + std::to_string(capture) + (core_reset ? " in reset" : " out of reset")]++;
    tap.idle(16);
  }

  // A write updated from Pause-DR so that it is issued on edge 3 to 7 after the release
  for (int round = 0; round < 20; ++round) {
    const uint64_t pause = uint64_t(round % 5);
    const uint64_t issuing_edge = 3 + pause;
    const std::string what = "write issued on edge " + std::to_string(issuing_edge) + " after the release";
    const uint32_t value = uint32_t(random()) | 1;
    harness.set_reset(true);
    harness.step(4);
    tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, value, TapState::kPauseDr);
    harness.step(40 + random() % 10);
    const uint64_t release = tap.tck_cycles();
    harness.set_reset(false);
    for (uint64_t count = 0; count < pause; ++count) tap.clock(false);
    tap.update_from_pause();
    test.check_eq(tap.update_tck() + 1, release + issuing_edge, what + ": issuing edge");
    const TapOutcome outcome = tap.wait();
    const uint32_t golden = read_ok(test, harness, WKL_REG_GOLDEN_SHARED);
    if (outcome.status == kTapOk)
      test.check_eq(golden, value, what + ": GOLDEN_SHARED after an OK write");
    else if (outcome.status == kTapCoreReset)
      test.check_eq(golden, 0u, what + ": GOLDEN_SHARED after a CORE_RESET write");
    else
      test.fail(what + ": status " + tap_status_name(outcome.status));
    if (issuing_edge <= 3) test.check_eq(outcome.status, uint32_t(kTapCoreReset), what + ": status");
    if (issuing_edge >= 6) test.check_eq(outcome.status, uint32_t(kTapOk), what + ": status");
    seen["issued on edge " + std::to_string(issuing_edge) + " " + tap_status_name(outcome.status)]++;
  }
  test.note(summary(seen));
  check_accelerator(test, harness);
}

// The STATUS TDR shows START_ALLOWED and ERROR.PARITY as the core held them at some time
// in the 8 TCK periods before the capture edge. APB writes of CHECK_CFG (COMPARE_ENABLE
// has two clusters, so START_ALLOWED follows GOLDEN_ENABLE), parity flips of
// GOLDEN_CLUSTER and clears of ERROR.PARITY change the two bits at known edges, 1 to 16
// TCK periods apart, while the TAP captures 14 bits of the STATUS TDR back to back.
WKL_HYBRID_TEST(tap_status_snapshot_age) {
  Harness harness(test, env::uniform_setup(8));
  harness.set_apb_max_gap(0);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  TckLog log(harness, tap);
  std::mt19937_64 random(test.seed() * 23 + 9);
  write_ok(test, harness, WKL_REG_COMPARE_ENABLE, 0x3);

  // Each bit's changes, at the serve edge of the write that causes them. A change may show
  // up to three core cycles after that edge (ERROR.PARITY follows one cycle later).
  struct Change {
    uint64_t time_ps;
    bool value;
  };
  const uint64_t settle_ps = 3 * kCorePeriodFs / 1000;
  std::array<std::vector<Change>, 2> changes;
  bool golden_enable = true;
  bool parity_bad = false;
  bool error_parity = false;
  changes[0].push_back({0, true});
  changes[1].push_back({0, false});

  ApbHandle pending;
  int pending_kind = 0;
  uint64_t next_write = harness.cycle() + 20;
  const int writer = harness.add_callback([&](Harness& h) {
    if (pending && pending->done) {
      test.check(!pending->error, "APB write failed");
      const uint64_t end_ps = h.time_ps() - (h.cycle() - pending->serve_edge) * kCorePeriodFs / 1000;
      if (pending_kind == 0) golden_enable = !golden_enable;
      if (pending_kind == 1) {
        parity_bad = !parity_bad;
        if (parity_bad) error_parity = true;
      }
      if (pending_kind == 2) error_parity = false;
      const bool start_allowed = golden_enable && !parity_bad;
      if (changes[0].back().value != start_allowed) changes[0].push_back({end_ps, start_allowed});
      if (changes[1].back().value != error_parity) changes[1].push_back({end_ps, error_parity});
      pending.reset();
      next_write = h.cycle() + 10 + random() % 150;
    }
    if (!pending && h.cycle() >= next_write) {
      pending_kind = error_parity && random() % 3 == 0 ? 2 : int(random() % 2);
      if (pending_kind == 0)
        pending = h.queue_write(WKL_REG_CHECK_CFG, golden_enable ? 0 : WKL_CHECK_CFG_GOLDEN_ENABLE_MASK);
      else if (pending_kind == 1)
        pending = h.queue_write(WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | kParityGolden);
      else
        pending = h.queue_write(WKL_REG_ERROR, WKL_ERROR_PARITY_MASK);
    }
  });

  // Values a bit may show for a capture whose window starts at window_ps
  auto allowed = [&](int bit, uint64_t window_ps, uint64_t capture_ps, bool* tight) {
    const std::vector<Change>& list = changes[bit];
    std::vector<bool> values;
    bool before = list.front().value;
    uint64_t last_before = 0;
    for (const Change& change : list) {
      if (change.time_ps + settle_ps < window_ps) {
        before = change.value;
        last_before = change.time_ps;
      } else if (change.time_ps <= capture_ps) {
        values.push_back(change.value);
      }
    }
    values.push_back(before);
    // A change just over 8 periods old must have reached the capture
    *tight = values.size() == 1 && last_before > 0 && last_before + settle_ps + 2 * kTckPeriodPs > window_ps;
    return values;
  };

  tap.select(kTapIrStatus);
  int captures = 0;
  int tight = 0;
  int fresh = 0;
  const int bits[2] = {kTapStatusStartAllowedBit, kTapStatusParityBit};
  while (captures < 500) {
    tap.idle(int(random() % 4));
    const uint32_t status = uint32_t(tap.dr_scan(0, 14));
    const uint64_t capture = log.capture_edge();
    test.check(capture > kSnapshotAgePeriods, "capture edge not logged");
    const uint64_t capture_ps = log.rise_ps(capture);
    const uint64_t window_ps = log.rise_ps(capture - kSnapshotAgePeriods);
    const std::string what = "capture " + std::to_string(captures) + " at " + std::to_string(capture_ps) + " ps";
    test.check_eq(status & ~((1u << kTapStatusStartAllowedBit) | (1u << kTapStatusParityBit)), 0u,
                  what + ": STATUS TDR bits other than START_ALLOWED and ERROR.PARITY");
    for (int index = 0; index < 2; ++index) {
      bool is_tight = false;
      const std::vector<bool> values = allowed(index, window_ps, capture_ps, &is_tight);
      const bool bit = (status >> bits[index]) & 1;
      if (std::find(values.begin(), values.end(), bit) == values.end())
        test.fail(what + ": STATUS TDR bit " + std::to_string(bits[index]) + " is " + std::to_string(bit) +
                  ", a value the core last held more than 8 TCK periods before");
      if (is_tight) ++tight;
      if (values.size() > 1) ++fresh;
    }
    ++captures;
  }
  harness.remove_callback(writer);
  test.note(std::to_string(captures) + " captures, " + std::to_string(tight) +
            " bits that changed 8 to 10 TCK periods before the capture, " + std::to_string(fresh) +
            " that changed within the last 8");
  test.check(tight >= 20, "too few changes just over 8 TCK periods before a capture");
}

// A TAP reset that begins while REG_ACCESS shows a write PENDING ends DISCARDED, also
// after the acknowledge has arrived. Let R be the rising edge after the issuing edge of
// a write of GOLDEN_SHARED. For m = 1 to 8, one write is followed by a capture on edge
// R + m, which shows whether the write is outstanding between edges R + m - 1 and R + m,
// and another by trst_n falling in that interval. The write takes effect exactly once.
WKL_HYBRID_TEST(tap_trst_on_acknowledge) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  TckLog log(harness, tap);
  std::mt19937_64 random(test.seed() * 41 + 13);
  constexpr uint64_t kLast = 8;
  std::array<std::map<uint32_t, int>, kLast + 1> captured;
  std::array<std::map<uint32_t, int>, kLast + 1> after_reset;

  for (int pass = 0; pass < 6; ++pass) {
    for (uint64_t m = 1; m <= kLast; ++m) {
      const std::string what = "edge R + " + std::to_string(m);

      // Capture on edge R + m
      uint32_t value = uint32_t(random()) | 1;
      tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, value, TapState::kUpdateDr);
      uint64_t edge_r = tap.update_tck() + 2;
      if (m > 1) {
        tap.clock(false);
        idle_until(test, tap, edge_r + m - 3);
      }
      const TapOutcome outcome = tap.issue(kTapOpNone, 0, 0);
      test.check_eq(log.capture_edge(), edge_r + m, what + ": capture edge");
      test.check(outcome.status == kTapPending || outcome.status == kTapOk,
                 what + ": capture without a reset shows " + tap_status_name(outcome.status));
      captured[m][outcome.status]++;
      test.check_eq(tap.wait().status, uint32_t(kTapOk), what + ": write without a reset");
      test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), value, what + ": GOLDEN_SHARED");

      // trst_n between edges R + m - 1 and R + m
      value = uint32_t(random()) | 1;
      tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, value, TapState::kUpdateDr);
      edge_r = tap.update_tck() + 2;
      tap.clock(false);
      idle_until(test, tap, edge_r + m - 1);
      tap.low_phase(true, false);
      harness.step(random() % 2);
      tap.set_trst_n(false);
      harness.step(pass % 2 ? 1 + random() % 2 : 60 + random() % 60);
      test.check_eq(tap.tck_cycles() >= edge_r + m, pass % 2 == 0, what + ": trst_n held across the edge");
      tap.release_trst();
      const uint32_t first = tap.poll().status;
      tap.idle(16);
      const uint32_t final_status = tap.poll().status;
      const std::string reset_what = what + ", trst_n held " + (pass % 2 ? "briefly" : "for several edges");
      test.check(first == kTapNone || first == kTapDiscarded,
                 reset_what + ": status " + tap_status_name(first) + " right after the TAP reset");
      test.check(final_status == kTapNone || final_status == kTapDiscarded,
                 reset_what + ": status " + tap_status_name(final_status) + " after the TAP reset");
      test.check(!(first == kTapDiscarded && final_status == kTapNone), reset_what + ": DISCARDED turned into NONE");
      test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), value, reset_what + ": GOLDEN_SHARED");
      after_reset[m][final_status]++;
    }
  }

  std::string table;
  std::string failures;
  for (uint64_t m = 1; m <= kLast; ++m) {
    table += "; R + " + std::to_string(m) + ": captured";
    for (const auto& [status, count] : captured[m])
      table += std::string(" ") + tap_status_name(status) + " " + std::to_string(count);
    table += ", after trst_n";
    for (const auto& [status, count] : after_reset[m])
      table += std::string(" ") + tap_status_name(status) + " " + std::to_string(count);
    const bool pending = captured[m].size() == 1 && captured[m].count(kTapPending);
    const bool done = captured[m].size() == 1 && captured[m].count(kTapOk);
    if (pending && after_reset[m].count(kTapNone))
      failures += " R + " + std::to_string(m) + " (PENDING in every capture, NONE after " +
                  std::to_string(after_reset[m][kTapNone]) + " resets)";
    if (done && after_reset[m].count(kTapDiscarded))
      failures += " R + " + std::to_string(m) + " (OK in every capture, DISCARDED after " +
                  std::to_string(after_reset[m][kTapDiscarded]) + " resets)";
  }
  test.note(table.substr(2));
  test.check(captured[1].count(kTapPending) && captured[kLast].count(kTapOk),
             "the captures did not cross the end of the handshake");
  test.check(failures.empty(), "status after a TAP reset disagrees with the capture:" + failures);
  check_accelerator(test, harness);
}

// tdo and tdo_en change on falling tck only: after every falling edge tdo_en is high
// exactly in Shift-IR and Shift-DR, a rising edge changes neither tdo nor tdo_en, and no
// core edge changes them, core resets included. A random walk over the TAP states with
// core resets and trst_n pulses.
WKL_HYBRID_TEST(tap_tdo_edges) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 29 + 3);

  bool tdo_en = harness.tdo_en();
  bool tdo = harness.tdo();
  // After trst_n falls the pins are taken again at the next falling edge
  bool synced = true;
  std::map<std::string, int> seen;
  const int tck_check = harness.add_tck_callback([&](Harness& h, bool rising) {
    const bool en_now = h.tdo_en();
    const bool tdo_now = h.tdo();
    if (rising) {
      if (synced && en_now != tdo_en)
        test.fail(std::string("tdo_en changed at the rising edge entering ") + tap_state_name(tap.state()));
      if (synced && tdo_now != tdo)
        test.fail(std::string("tdo changed at the rising edge entering ") + tap_state_name(tap.state()));
      if (synced && is_shift(tap.state()) != en_now) seen["rising edges that change the state's tdo_en"]++;
    } else {
      if (en_now != is_shift(tap.state()))
        test.fail("tdo_en " + std::to_string(en_now) + " after the falling edge in " + tap_state_name(tap.state()));
      if (synced && en_now != tdo_en)
        seen[en_now ? "tdo_en rising at a falling edge" : "tdo_en falling at a falling edge"]++;
      synced = true;
    }
    tdo_en = en_now;
    tdo = tdo_now;
  });
  const int core_check = harness.add_callback([&](Harness& h) {
    if (!synced) return;
    if (h.tdo_en() != tdo_en) test.fail("tdo_en changed at core edge " + std::to_string(h.cycle()));
    if (h.tdo() != tdo) test.fail("tdo changed at core edge " + std::to_string(h.cycle()));
  });

  // Codes whose rotations never give REG_ACCESS, so the walk writes no register
  const uint32_t codes[3] = {kTapIrBypass, kTapIrStatus, 0x0};
  uint32_t code = kTapIrBypass;
  int shifted = 0;
  uint64_t core_reset_until = 0;
  for (int cycle = 0; cycle < 8000; ++cycle) {
    const TapState state = tap.state();
    if (state == TapState::kCaptureIr) {
      code = codes[random() % 3];
      shifted = 0;
    }
    // Shift-IR takes at least four bits, so IR always holds a rotation of the code
    bool tdi = random() & 1;
    bool tms = random() % 100 < (is_shift(state) ? 12 : 35);
    if (state == TapState::kShiftIr) {
      tdi = (code >> (shifted % kTapIrLength)) & 1;
      tms = tms && shifted >= kTapIrLength - 1;
      ++shifted;
    }
    tap.low_phase(tms, tdi);

    // Core resets land in the high phase and trst_n pulses in the low phase, a few core
    // cycles into it
    if (core_reset_until != 0 && harness.cycle() >= core_reset_until) {
      harness.set_reset(false);
      core_reset_until = 0;
    }
    if (random() % 400 == 0) {
      harness.step(random() % 2);
      tap.set_trst_n(false);
      synced = false;
      harness.step(1);
      tap.set_trst_n(true);
      tap.redrive(true, false);
      seen["trst_n pulses"]++;
    }
    tap.rise();
    if (core_reset_until == 0 && random() % 60 == 0) {
      harness.step(random() % 4);
      harness.set_reset(true);
      core_reset_until = harness.cycle() + 1 + random() % 40;
      seen["core resets"]++;
    }
  }
  if (core_reset_until != 0) harness.set_reset(false);
  harness.remove_callback(core_check);
  harness.remove_tck_callback(tck_check);
  test.note(summary(seen));
  test.check(seen["tdo_en rising at a falling edge"] >= 50 && seen["tdo_en falling at a falling edge"] >= 50,
             "the walk entered and left the shift states too rarely");
  test.check(seen["rising edges that change the state's tdo_en"] >= 100,
             "too few rising edges into or out of a shift state");
  test.check(seen["core resets"] >= 20, "too few core resets");
}

// When an APB access and a TAP access reach the register file in the same core cycle,
// the APB access is served first and the TAP access in the next cycle. IRQ_ENABLE is
// the register: with ERROR.PARITY set, lbist_soc_irq shows IRQ_ENABLE[1], so the edge on
// which a write to it takes effect is seen at the port. Calibration measures the port's
// delay from APB writes, and the cycle in which a lone TAP write is served, counted from
// the first core edge after a tck edge near the issuing edge. A sweep then places an APB
// write or read in each cycle around that one, against a TAP write or read of the same
// register.
WKL_HYBRID_TEST(tap_apb_same_cycle) {
  Harness harness(test, env::uniform_setup(8));
  harness.set_apb_max_gap(0);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 31 + 5);

  // ERROR.PARITY set, parity clean again
  write_ok(test, harness, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | kParityGolden);
  write_ok(test, harness, WKL_REG_ERR_INJECT, WKL_ERR_INJECT_FLIP_MASK | kParityGolden);
  test.check_eq(read_ok(test, harness, WKL_REG_ERROR), uint32_t(WKL_ERROR_PARITY_MASK), "ERROR after two flips");
  test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, "PARITY_STATUS after two flips");
  write_ok(test, harness, WKL_REG_IRQ_ENABLE, 0);
  harness.step(4);

  std::vector<uint64_t> irq_changes;
  bool irq = harness.ports().irq;
  const int irq_watch = harness.add_callback([&](Harness& h) {
    if (h.ports().irq != irq) {
      irq = h.ports().irq;
      irq_changes.push_back(h.cycle());
    }
  });
  auto irq_change_from = [&](uint64_t edge) -> int64_t {
    for (uint64_t change : irq_changes)
      if (change >= edge) return int64_t(change);
    return -1;
  };

  // First core edge after each of the three tck edges from the issuing edge of the
  // update being watched: the issuing edge, the falling edge after it and the next
  // rising edge. Calibration finds the one that the crossing starts from.
  uint64_t watch_tck = 0;
  std::array<uint64_t, 3> after_edge{};
  const int issuing_watch = harness.add_tck_callback([&](Harness& h, bool rising) {
    if (watch_tck == 0) return;
    if (rising && tap.tck_cycles() == watch_tck) after_edge[0] = h.cycle() + 1;
    if (!rising && tap.tck_cycles() == watch_tck) after_edge[1] = h.cycle() + 1;
    if (rising && tap.tck_cycles() == watch_tck + 1) after_edge[2] = h.cycle() + 1;
  });
  // From Pause-DR to the low phase before the issuing edge
  auto to_issuing_low_phase = [&]() {
    tap.clock(true);
    tap.clock(true);
    test.check(tap.state() == TapState::kUpdateDr, "TAP master not in Update-DR");
    watch_tck = tap.update_tck() + 1;
    after_edge.fill(0);
    tap.low_phase(false, false);
  };

  // Port delay of an IRQ_ENABLE write from APB
  int64_t port_delay = -1;
  for (int round = 0; round < 4; ++round) {
    ApbHandle write = harness.queue_write(WKL_REG_IRQ_ENABLE, round % 2 ? 0 : 0x2);
    harness.wait(write);
    harness.step(8);
    const int64_t change = irq_change_from(write->serve_edge);
    test.check(change >= 0, "lbist_soc_irq did not follow an APB write of IRQ_ENABLE");
    const int64_t delay = change - int64_t(write->serve_edge);
    if (port_delay < 0) port_delay = delay;
    test.check_eq(delay, port_delay, "lbist_soc_irq delay after an APB write");
  }

  // Cycle in which a lone TAP write is served, counted from each reference edge
  std::array<std::vector<int64_t>, 3> delays;
  for (int round = 0; round < 24; ++round) {
    tap.issue(kTapOpWrite, WKL_REG_IRQ_ENABLE, round % 2 ? 0 : 0x2, TapState::kPauseDr);
    to_issuing_low_phase();
    tap.rise();
    test.check(after_edge[0] != 0, "issuing edge not seen");
    test.check_eq(tap.wait().status, uint32_t(kTapOk), "lone TAP write");
    harness.step(8);
    const int64_t change = irq_change_from(after_edge[0]);
    test.check(change >= 0, "lbist_soc_irq did not follow a TAP write of IRQ_ENABLE");
    for (int reference = 0; reference < 3; ++reference)
      delays[reference].push_back(change - port_delay - int64_t(after_edge[reference]));
  }
  int reference = -1;
  int64_t serve_delay = 0;
  const char* const reference_names[3] = {"the issuing edge", "the falling edge after it", "the next rising edge"};
  for (int index = 0; index < 3 && reference < 0; ++index) {
    if (std::all_of(delays[index].begin(), delays[index].end(),
                    [&](int64_t delay) { return delay == delays[index].front(); })) {
      reference = index;
      serve_delay = delays[index].front();
    }
  }
  test.check(reference >= 0, "no tck edge from which a lone TAP write is served a fixed number of core cycles later");
  test.note("lbist_soc_irq follows IRQ_ENABLE after " + std::to_string(port_delay) +
            " edges, and a lone TAP access is served " + std::to_string(serve_delay) +
            " core edges after the first core edge after " + reference_names[reference]);

  enum Kind { kWriteWrite, kApbWriteTapRead, kApbReadTapWrite };
  const char* const kind_names[3] = {"APB write and TAP write", "APB write and TAP read", "APB read and TAP write"};
  constexpr uint32_t kInitial = 0x00;
  std::map<std::string, int> seen;
  for (int pass = 0; pass < 4; ++pass) {
    for (int kind = 0; kind < 3; ++kind) {
      for (uint64_t start = 8; start < 24; ++start) {
        const uint32_t apb_value = kind == kWriteWrite ? 0x01 : 0x02;
        const uint32_t tap_value = 0x06;
        write_ok(test, harness, WKL_REG_IRQ_ENABLE, kInitial);
        harness.step(8);

        if (kind == kApbWriteTapRead)
          tap.issue(kTapOpRead, WKL_REG_IRQ_ENABLE, 0, TapState::kPauseDr);
        else
          tap.issue(kTapOpWrite, WKL_REG_IRQ_ENABLE, tap_value, TapState::kPauseDr);
        to_issuing_low_phase();
        const uint64_t now = harness.cycle();
        ApbHandle apb = kind == kApbReadTapWrite
                            ? harness.queue_read(WKL_REG_IRQ_ENABLE, now + 1 + start + uint64_t(pass))
                            : harness.queue_write(WKL_REG_IRQ_ENABLE, apb_value, 0xF, now + 1 + start + uint64_t(pass));
        tap.rise();
        const TapOutcome outcome = tap.wait();
        const uint64_t first_edge = after_edge[0];
        test.check(after_edge[reference] != 0, "reference edge not seen");
        harness.wait(apb);
        harness.step(8);

        // The APB access is served in its first access-phase cycle, which ends at serve_edge
        const int64_t apb_served = int64_t(apb->serve_edge);
        const int64_t tap_alone = int64_t(after_edge[reference]) + serve_delay;
        const int64_t offset = tap_alone - apb_served;
        const int64_t tap_served = offset == 0 ? apb_served + 1 : tap_alone;
        const std::string what = std::string(kind_names[kind]) + ", the TAP access alone served " +
                                 std::to_string(offset) + " edges after the APB access";
        test.check(!apb->error && apb->serve_edge == apb->setup_edge + 1, what + ": APB transfer");
        test.check_eq(outcome.status, uint32_t(kTapOk), what + ": TAP status");

        if (kind == kApbWriteTapRead) {
          test.check_eq(irq_change_from(first_edge > 8 ? first_edge - 8 : 0), apb_served + port_delay,
                        what + ": edge of the APB write at the port");
          test.check_eq(outcome.rdata, tap_served > apb_served ? apb_value : kInitial, what + ": TAP read");
          test.check_eq(read_ok(test, harness, WKL_REG_IRQ_ENABLE), apb_value, what + ": IRQ_ENABLE");
        } else {
          const int64_t change = irq_change_from(first_edge > 8 ? first_edge - 8 : 0);
          test.check(change >= 0, what + ": the TAP write never showed at the port");
          const int64_t seen_served = change - port_delay;
          test.check(seen_served != apb_served, what + ": TAP write served in the cycle of the APB access");
          test.check_eq(seen_served, tap_served, what + ": edge on which the TAP write took effect");
          if (kind == kWriteWrite) {
            test.check_eq(read_ok(test, harness, WKL_REG_IRQ_ENABLE), seen_served > apb_served ? tap_value : apb_value,
                          what + ": IRQ_ENABLE after both writes");
          } else {
            test.check_eq(apb->rdata, seen_served < apb_served ? tap_value : kInitial, what + ": APB read");
            test.check_eq(read_ok(test, harness, WKL_REG_IRQ_ENABLE), tap_value, what + ": IRQ_ENABLE");
          }
        }
        const std::string bucket = offset < -1 ? "before" : offset > 1 ? "after" : std::to_string(offset);
        seen[std::string(kind_names[kind]) + " " + bucket]++;
      }
    }
  }
  harness.remove_tck_callback(issuing_watch);
  harness.remove_callback(irq_watch);
  test.note(summary(seen));
  for (const char* name : kind_names)
    test.check(seen[std::string(name) + " 0"] > 0 && seen[std::string(name) + " -1"] > 0 &&
                   seen[std::string(name) + " 1"] > 0,
               std::string(name) + ": the sweep missed the cycles around the meeting");
  check_accelerator(test, harness);
}

// A core reset alone in mid-traffic: a session runs, APB reads are queued and the TAP is
// in the middle of an IDCODE shift when rst_core_n falls and when it rises. The shift
// carries on across the reset, the last REG_ACCESS outcome stays as it was, the session
// ends without a result, and the first APB access after the reset completes on time.
WKL_HYBRID_TEST(tap_core_reset_mid_traffic) {
  env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 37 + 1);
  Config config = small_config(test.seed(), 120, 16);
  Session expected = predict_passing(test, config, setup);
  int held_reads = 0;

  for (int round = 0; round < 6; ++round) {
    const std::string what = "round " + std::to_string(round);
    program(test, harness, config);
    const uint32_t golden = tap.read_ok(WKL_REG_GOLDEN_CLUSTER);
    test.check_eq(golden, config.golden_cluster, what + ": GOLDEN_CLUSTER through the TAP");
    start_session(test, harness);
    harness.step(100 + random() % 4000);
    test.check(harness.ports().busy, what + ": session over before the reset");

    // IDCODE shift with the core reset falling and rising between its bits, and APB
    // reads queued two TCK cycles before the reset
    std::vector<ApbHandle> reads;
    tap.select(kTapIrIdcode);
    tap.clock(true);
    tap.clock(false);
    tap.clock(false);
    const int fall_bit = 2 + int(random() % 10);
    const int rise_bit = fall_bit + 1 + int(random() % 12);
    uint64_t reset_edge = 0;
    uint64_t release = 0;
    ApbHandle first;
    uint32_t idcode = 0;
    for (int bit = 0; bit < 32; ++bit) {
      tap.low_phase(bit == 31, false);
      if (bit == fall_bit - 2) {
        for (int count = 0; count < 8; ++count)
          reads.push_back(harness.queue_read(count % 2 ? WKL_REG_PROGRESS : WKL_REG_STATUS));
      }
      if (bit == fall_bit) {
        harness.set_reset(true);
        reset_edge = harness.cycle() + 1;
      }
      if (bit == rise_bit) {
        // A read held by the reset is the first access after it, otherwise one is placed there
        harness.set_reset(false);
        release = harness.cycle();
        if (harness.apb_idle())
          first = harness.queue_read(WKL_REG_STATUS, release + 3);
      }
      idcode |= uint32_t(tap.rise()) << bit;
    }
    tap.clock(true);
    tap.clock(false);
    test.check_eq(idcode, kTapIdcodeDefault, what + ": IDCODE shifted across the core reset");

    for (const ApbHandle& read : reads) {
      harness.wait(read);
      test.check(!read->error, what + ": APB read failed");
      test.check(read->end_edge < reset_edge || read->end_edge >= release + 5,
                 what + ": APB read completed during the core reset, at edge " + std::to_string(read->end_edge));
      if (!first && read->serve_edge > release) first = read;
      if (read->serve_edge > release && read->setup_edge < reset_edge) ++held_reads;
      // The pll_lock synchronizer restarts unlocked, so PLL_UNLOCKED is free in reads just
      // after the release
      const uint32_t free_bits = WKL_STATUS_START_ALLOWED_MASK |
          (read->serve_edge <= release + 4 ? WKL_STATUS_PLL_UNLOCKED_MASK : 0u);
      if (read->serve_edge > release) test.check_eq(read->rdata & ~free_bits, 0u, what + ": read after the reset");
    }
    test.check(bool(first), what + ": no APB access after the reset");
    harness.wait(first);
    test.check(!first->error && first->serve_edge == release + 4,
               what + ": first APB access after the reset served " + std::to_string(first->serve_edge - release) +
                   " edges after the release");
    test.check_eq(first->rdata & (WKL_STATUS_BUSY_MASK | WKL_STATUS_RESULT_MASK), 0u,
                  what + ": STATUS after the reset");

    // The TAP kept its last outcome, and the core its reset values
    tap.select(kTapIrRegAccess);
    const TapOutcome outcome = tap.poll();
    test.check(outcome.status == kTapOk && outcome.rdata == golden,
               what + ": REG_ACCESS outcome after the core reset, " + tap_status_name(outcome.status) + " " +
                   hex(outcome.rdata));
    test.check_eq(tap.read_ok(WKL_REG_GOLDEN_CLUSTER), 0u, what + ": GOLDEN_CLUSTER after the reset");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, what + ": COUNT_RUN after the reset");
    test.check(!harness.ports().busy, what + ": a session runs after the reset");
    check_accelerator(test, harness);
  }

  test.note(std::to_string(held_reads) + " APB reads were held by a core reset and completed after it");

  // A whole session afterwards, started through the TAP
  program_tap(tap, config);
  tap.write_ok(WKL_REG_CTRL, WKL_CTRL_START_MASK);
  wait_idle(test, harness, session_cycle_bound(config));
  check_session(test, harness, expected);
  check_accelerator(test, harness);
}
