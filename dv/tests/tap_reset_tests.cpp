// TAP and core resets alone, in mid-traffic and around a TAP register access

#include <algorithm>
#include <functional>
#include <map>

#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Actions at given core edges after the next Update-DR edge, edge 1 being the first
// core edge after it
class AfterUpdate {
 public:
  AfterUpdate(Harness& harness, TapBfm& tap) : harness_(harness), tap_(tap), base_(tap.updates()) {
    id_ = harness_.add_callback([this](Harness& h) {
      if (tap_.updates() <= base_) return;
      const uint64_t offset = h.cycle() - tap_.update_cycle();
      for (auto& [edge, action] : actions_) {
        if (edge == offset && action) {
          action();
          action = nullptr;
        }
      }
    });
  }
  ~AfterUpdate() { harness_.remove_callback(id_); }

  void at(uint64_t edge, std::function<void()> action) { actions_.emplace_back(edge, std::move(action)); }
  bool done() const {
    for (const auto& entry : actions_)
      if (entry.second) return false;
    return true;
  }

 private:
  Harness& harness_;
  TapBfm& tap_;
  uint64_t base_;
  int id_ = 0;
  std::vector<std::pair<uint64_t, std::function<void()>>> actions_;
};

constexpr uint32_t kParityGolden = 16;

uint32_t flip_golden_parity() { return WKL_ERR_INJECT_FLIP_MASK | kParityGolden; }

}  // namespace

// trst_n in mid-traffic: in a shift, right after an update and around an outstanding
// write, while APB reads run and a session is in progress. The session and the core
// registers are untouched, and the write took effect once or not at all.
WKL_HYBRID_TEST(tap_trst_mid_traffic) {
  env::ChainSetup setup = env::uniform_setup(32);
  Harness harness(test, setup);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 5 + 11);

  Config config = small_config(test.seed(), 200, 32);
  Session expected = predict_passing(test, config, setup);
  program(test, harness, config);
  start_session(test, harness);

  std::vector<ApbHandle> reads;
  uint32_t irq_enable = 0;
  int discarded = 0;
  for (int round = 0; round < 12; ++round) {
    const std::string what = "trst_n in round " + std::to_string(round);
    for (int count = 0; count < 8; ++count)
      reads.push_back(harness.queue_read(count % 2 ? WKL_REG_PROGRESS : WKL_REG_SIGNATURE(count)));

    if (round % 3 == 0) {
      // In the middle of a STATUS TDR shift, TMS low and the TAP shifting
      tap.select(kTapIrStatus);
      tap.clock(true);
      tap.clock(false);
      tap.clock(false);
      for (int bit = int(random() % 20); bit > 0; --bit) tap.clock(false, random() & 1);
      tap.set_trst_n(false);
    } else {
      // A write of IRQ_ENABLE, trst_n up to 40 core edges after its update
      const uint32_t value = uint32_t(random()) & 0x1F;
      uint64_t rises = 0;
      AfterUpdate after(harness, tap);
      after.at(1 + random() % 40, [&tap, &rises] {
        rises = tap.tck_cycles() - tap.update_tck();
        tap.set_trst_n(false);
      });
      tap.issue(kTapOpWrite, WKL_REG_IRQ_ENABLE, value);
      while (!after.done()) harness.step();
      harness.step(2);
      tap.release_trst();
      harness.step(600);
      const TapOutcome outcome = tap.poll();
      const uint32_t seen = read_ok(test, harness, WKL_REG_IRQ_ENABLE);
      test.check(outcome.status == kTapNone || outcome.status == kTapDiscarded,
                 what + ": REG_ACCESS status " + tap_status_name(outcome.status) + " after the TAP reset");
      if (outcome.status == kTapDiscarded) ++discarded;
      test.check(seen == value || seen == irq_enable, what + ": IRQ_ENABLE neither old nor written, " + hex(seen));
      if (rises == 0) test.check_eq(seen, irq_enable, what + ": IRQ_ENABLE after a cancelled write");
      if (rises >= 2 || outcome.status == kTapDiscarded) test.check_eq(seen, value, what + ": IRQ_ENABLE");
      irq_enable = seen;
      test.check(!(tap.status_tdr() & kTapStatusAccessPending), what + ": access still pending");
      continue;
    }
    harness.step(1 + random() % 30);
    tap.release_trst();
    test.check_eq(tap.idcode(), kTapIdcodeDefault, what + ": IDCODE after the reset");
    test.check(harness.ports().busy, what + ": the session ended early");
  }
  test.note(std::to_string(discarded) + " of 8 writes were discarded after their update");

  wait_idle(test, harness, session_cycle_bound(config));
  for (const ApbHandle& read : reads) {
    harness.wait(read);
    test.check(!read->error, "APB read of " + hex(read->addr) + " failed during TAP resets");
  }
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_PATTERNS), config.patterns - 1, "PATTERNS after TAP resets");
  check_accelerator(test, harness);
}

namespace {

// H-02: trst_n at every core edge from 1 to 24 after the edge that enters Update-DR of
// a write of 0x89ABCDEF to GOLDEN_CLUSTER, held low for hold_min to hold_max core
// cycles. GOLDEN_CLUSTER is then exactly the old or the new value with clean parity,
// and the status after the TAP reset says which. trst_n before the next rising tck
// edge cancels the write, and trst_n after the second one finds it issued. The
// specification's "Update-DR edge" can be read as the edge that enters Update-DR or
// the one that leaves it, so between those two edges either outcome is taken. Before
// the third rising edge the acknowledge cannot have crossed back through its
// synchronizer, so an issued write is still outstanding there and must end DISCARDED.
void trst_after_update(TestContext& test, int hold_min, int hold_max) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 3 + 1);
  constexpr uint32_t kNew = 0x89ABCDEF;

  std::map<std::string, int> outcomes;
  for (int pass = 0; pass < 2; ++pass) {
    for (uint64_t edge = 1; edge <= 24; ++edge) {
      // Old values with every bit different, then random ones
      const uint32_t old = pass == 0 ? ~kNew : uint32_t(random());
      write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, old);
      tap.idle(int(random() % 3));

      // Rising tck edges between the one that entered Update-DR and trst_n
      uint64_t rises = 0;
      AfterUpdate after(harness, tap);
      after.at(edge, [&tap, &rises] {
        rises = tap.tck_cycles() - tap.update_tck();
        tap.set_trst_n(false);
      });
      tap.issue(kTapOpWrite, WKL_REG_GOLDEN_CLUSTER, kNew);
      while (!after.done()) harness.step();
      harness.step(uint64_t(hold_min) + random() % uint64_t(hold_max - hold_min + 1));
      tap.release_trst();
      const uint32_t first = tap.poll().status;
      harness.step(800);
      const TapOutcome outcome = tap.poll();

      const std::string what = "trst_n " + std::to_string(edge) + " core edges and " + std::to_string(rises) +
                               " rising tck edges after entering Update-DR";
      const uint32_t golden = read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER);
      test.check(golden == old || golden == kNew,
                 what + ": GOLDEN_CLUSTER " + hex(golden) + ", neither the old " + hex(old) + " nor the written value");
      if (rises == 0) test.check_eq(golden, old, what + ": GOLDEN_CLUSTER");
      if (rises >= 2) test.check_eq(golden, kNew, what + ": GOLDEN_CLUSTER");
      if (rises == 2) test.check_eq(outcome.status, uint32_t(kTapDiscarded), what + ": status");
      if (golden == kNew) {
        test.check(first == kTapNone || first == kTapDiscarded,
                   what + ": status right after the TAP reset " + tap_status_name(first));
        test.check(outcome.status == kTapNone || outcome.status == kTapDiscarded,
                   what + ": status after the TAP reset " + tap_status_name(outcome.status));
        test.check(!(first == kTapDiscarded && outcome.status == kTapNone), what + ": DISCARDED turned into NONE");
      } else {
        test.check_eq(first, uint32_t(kTapNone), what + ": status right after the TAP reset");
        test.check_eq(outcome.status, uint32_t(kTapNone), what + ": status after the TAP reset");
      }
      test.check_eq(read_ok(test, harness, WKL_REG_PARITY_STATUS), 0u, what + ": PARITY_STATUS");
      test.check(read_ok(test, harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK,
                 what + ": START_ALLOWED after the TAP reset");
      test.check(!(tap.status_tdr() & kTapStatusAccessPending), what + ": access still pending");
      outcomes[std::to_string(std::min<uint64_t>(rises, 2)) + (golden == kNew ? " written " : " cancelled ") +
               tap_status_name(outcome.status)]++;

      // The next access works
      test.check_eq(tap.read_ok(WKL_REG_GOLDEN_CLUSTER), golden, what + ": TAP read after the reset");
    }
  }
  std::string summary;
  for (const auto& [key, count] : outcomes) summary += ", " + key + " " + std::to_string(count);
  test.note("outcomes by rising edges before trst_n (0, 1, 2 or more)" + summary);
  test.check(outcomes["2 written DISCARDED"] > 0, "no reset met an outstanding write, the sweep missed the window");
}

}  // namespace

// trst_n pulses of 1 to 4 core cycles
WKL_HYBRID_TEST(tap_trst_after_update) { trst_after_update(test, 1, 4); }

// trst_n held for 200 to 400 core cycles, while the acknowledge comes back
WKL_HYBRID_TEST(tap_trst_long_after_update) { trst_after_update(test, 200, 400); }

// R2-3: a short core reset at every core edge from 1 to 40 after the update of a TAP
// write. The access completes with CORE_RESET or OK, its effects are gone with the
// reset, and it is never executed after the reset. The TAP keeps its state. Then a TAP
// reset and a core reset on one access, and a long core reset.
WKL_HYBRID_TEST(tap_core_reset_mid_access) {
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 7 + 5);

  std::map<std::string, int> outcomes;
  for (int variant = 0; variant < 3; ++variant) {
    const int length = variant == 0 ? 1 : variant == 1 ? 2 : 5;
    for (uint64_t edge = 1; edge <= 40; ++edge) {
      const bool start = edge % 4 == 3;
      const std::string what = std::string(start ? "CTRL.START" : "GOLDEN_CLUSTER") + " write, core reset of " +
                               std::to_string(length) + " cycles at edge " + std::to_string(edge);
      AfterUpdate after(harness, tap);
      after.at(edge, [&harness] { harness.set_reset(true); });
      after.at(edge + length, [&harness] { harness.set_reset(false); });
      if (start)
        tap.issue(kTapOpWrite, WKL_REG_CTRL, WKL_CTRL_START_MASK);
      else
        tap.issue(kTapOpWrite, WKL_REG_GOLDEN_CLUSTER, uint32_t(random()) | 1);
      while (!after.done()) harness.step();
      harness.step(400 + random() % 200);

      // IR is still REG_ACCESS, so the master polls without an IR scan
      const TapOutcome outcome = tap.wait();
      test.check(outcome.status == kTapCoreReset || outcome.status == kTapOk,
                 what + ": status " + tap_status_name(outcome.status));
      outcomes[tap_status_name(outcome.status)]++;
      test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER), 0u, what + ": GOLDEN_CLUSTER after the reset");
      test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, what + ": COUNT_RUN after the reset");
      test.check(!harness.ports().busy, what + ": a session runs after the reset");
      check_accelerator(test, harness);
    }
  }

  // A TAP reset and a core reset meeting one write, in either order. The status ends
  // NONE or DISCARDED, and the write is never executed after the core reset.
  for (int round = 0; round < 40; ++round) {
    const uint64_t trst_edge = 1 + random() % 40;
    const uint64_t core_edge = 1 + random() % 90;
    const std::string what = "trst_n at edge " + std::to_string(trst_edge) + " and a core reset at edge " +
                             std::to_string(core_edge);
    AfterUpdate after(harness, tap);
    after.at(trst_edge, [&tap] { tap.set_trst_n(false); });
    after.at(trst_edge + 3, [&tap] { tap.set_trst_n(true); });
    after.at(core_edge, [&harness] { harness.set_reset(true); });
    after.at(core_edge + 2, [&harness] { harness.set_reset(false); });
    tap.issue(kTapOpWrite, WKL_REG_GOLDEN_CLUSTER, uint32_t(random()) | 1);
    while (!after.done()) harness.step();
    harness.step(600);
    const uint32_t status = tap.poll().status;
    test.check(status == kTapNone || status == kTapDiscarded, what + ": status " + tap_status_name(status));
    outcomes[std::string("both resets, ") + tap_status_name(status)]++;
    test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_CLUSTER), 0u, what + ": GOLDEN_CLUSTER");
    test.check(!(tap.status_tdr() & kTapStatusAccessPending), what + ": access still pending");
  }

  // A long core reset: the STATUS TDR shows it, an access completes at once with
  // CORE_RESET, and a DR shift paused across the reset continues where it stopped
  harness.set_reset(true);
  harness.step(200);
  const uint32_t status = tap.status_tdr();
  test.check_eq(status & 0x3FFFu, kTapStatusCoreReset, "STATUS TDR during a core reset");
  tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, 0x600D);
  tap.idle(8);
  test.check_eq(tap.poll().status, uint32_t(kTapCoreReset), "write issued during a core reset");
  tap.select(kTapIrIdcode);
  tap.clock(true);
  tap.clock(false);
  tap.clock(false);
  uint32_t idcode = 0;
  for (int bit = 0; bit <= 12; ++bit) idcode |= uint32_t(tap.clock(bit == 12)) << bit;
  tap.clock(false);
  harness.set_reset(false);
  harness.step(30);
  harness.set_reset(true);
  harness.step(3);
  harness.set_reset(false);
  tap.clock(true);
  tap.clock(false);
  for (int bit = 13; bit < 32; ++bit) idcode |= uint32_t(tap.clock(bit == 31)) << bit;
  tap.clock(true);
  tap.clock(false);
  test.check_eq(idcode, kTapIdcodeDefault, "IDCODE shifted across core resets");
  harness.step(50);
  test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), 0u, "GOLDEN_SHARED after a write during reset");

  std::string summary;
  for (const auto& [key, count] : outcomes) summary += " " + key + " " + std::to_string(count);
  test.note("outcomes:" + summary);
  test.check(outcomes["CORE_RESET"] > 0, "no core reset met an outstanding access");
}

// Accesses in the first cycle after each reset: APB right after rst_core_n, a TAP access
// on the first TCK edge after trst_n, and TAP accesses whose update falls around the end
// of a core reset, each taking effect exactly once or not at all
WKL_HYBRID_TEST(tap_access_after_reset) {
  Harness harness(test, env::uniform_setup(8));
  harness.set_apb_max_gap(0);
  harness.reset();
  TapBfm tap(test, harness);
  tap.reset_by_trst();
  std::mt19937_64 random(test.seed() * 13 + 2);

  // TAP: the first rising edge after trst_n already moves the TAP
  for (int round = 0; round < 4; ++round) {
    tap.low_phase(true, false);
    tap.set_trst_n(false);
    tap.rise();
    tap.low_phase(false, false);
    tap.set_trst_n(true);
    tap.rise();
    test.check(tap.state() == TapState::kRunTestIdle, "master not in Run-Test/Idle after trst_n");
    const uint32_t value = uint32_t(random());
    test.check_eq(tap.issue(kTapOpWrite, WKL_REG_GOLDEN_SHARED, value).status, uint32_t(kTapNone),
                  "REG_ACCESS status right after trst_n");
    test.check_eq(tap.wait().status, uint32_t(kTapOk), "write right after trst_n");
    test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), value, "GOLDEN_SHARED after the write");
  }

  // A core reset released at every core edge from about 125 before to 45 after the
  // update of an ERR_INJECT write, with an APB write in the first cycle after the reset.
  // A flip done exactly once leaves the golden parity error standing. The TCK side
  // counts the core in reset up to about the fourth tck edge after the release. Where
  // exactly depends on which edge issues the access, whether both polarities count and
  // whether the fourth edge is still inside, so only accesses on the first edge must
  // see CORE_RESET and those from the seventh on must complete.
  std::map<std::string, int> outcomes;
  std::map<int64_t, std::string> by_edge;
  for (uint64_t delay = 0; delay <= 170; ++delay) {
    const uint32_t shared = uint32_t(random());
    harness.set_reset(true);
    harness.step(4);
    tap.issue(kTapOpWrite, WKL_REG_ERR_INJECT, flip_golden_parity(), TapState::kPauseDr);
    uint64_t release = 0;
    uint64_t release_tck = 0;
    ApbHandle first;
    const uint64_t release_at = harness.cycle() + 1 + delay;
    const int callback = harness.add_callback([&](Harness& h) {
      if (h.cycle() != release_at) return;
      h.set_reset(false);
      release = h.cycle();
      release_tck = tap.tck_cycles();
      first = h.queue_write(WKL_REG_GOLDEN_SHARED, shared, 0xF, release + 3);
    });
    harness.step(100);
    tap.update_from_pause();
    while (release == 0) harness.step();
    harness.remove_callback(callback);
    // The access reaches the crossing on the rising tck edge after Update-DR, the
    // edge-th one after the release
    const int64_t edge = int64_t(tap.update_tck() + 1) - int64_t(release_tck);
    const std::string what = "access on the tck edge " + std::to_string(edge) + " after the core reset release";

    harness.wait(first);
    test.check(!first->error && first->serve_edge == release + 4,
               what + ": APB write in the first cycle after reset served at edge " +
                   std::to_string(first->serve_edge - release) + " with error " + std::to_string(first->error));
    harness.step(300);
    const TapOutcome outcome = tap.wait();
    const uint32_t parity = read_ok(test, harness, WKL_REG_PARITY_STATUS);
    if (outcome.status == kTapOk)
      test.check_eq(parity, 1u << kParityGolden, what + ": PARITY_STATUS after an OK flip");
    else if (outcome.status == kTapCoreReset)
      test.check_eq(parity, 0u, what + ": PARITY_STATUS after a CORE_RESET flip");
    else
      test.fail(what + ": status " + tap_status_name(outcome.status));
    if (edge <= 1) test.check_eq(outcome.status, uint32_t(kTapCoreReset), what + ": status");
    if (edge >= 7) test.check_eq(outcome.status, uint32_t(kTapOk), what + ": status");
    by_edge[std::clamp<int64_t>(edge, -1, 8)] += outcome.status == kTapOk ? "O" : "R";
    test.check_eq(read_ok(test, harness, WKL_REG_GOLDEN_SHARED), shared, what + ": GOLDEN_SHARED written by APB");
    outcomes[tap_status_name(outcome.status)]++;
    write_ok(test, harness, WKL_REG_GOLDEN_CLUSTER, 0);
  }
  std::string summary;
  for (const auto& [key, count] : outcomes) summary += " " + key + " " + std::to_string(count);
  for (const auto& [edge, seen] : by_edge)
    summary += ", edge " + std::to_string(edge) + " " + seen.substr(0, 24);
  test.note("outcomes (O for OK, R for CORE_RESET, edge -1 and 8 stand for all before and after):" + summary);
  test.check(outcomes["CORE_RESET"] > 0 && outcomes["OK"] > 0, "the sweep did not cross the end of the reset");
}
