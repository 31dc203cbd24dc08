// Start permission next to a write that changes the start rule, with the start written
// through the TAP and the write from APB served in the cycle before it

#include <array>
#include <map>

#include "start_edge_util.h"
#include "tap_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr uint32_t kPatterns = 4;
constexpr int kLength = 8;
constexpr int kCalibrationRounds = 12;
constexpr int kTriesPerOffset = 10;

// A TAP write of CTRL.START, and the core edge on which the register file serves it
// when no APB access meets it. Calibration finds the tck edge near the issuing edge
// (the issuing edge, the falling edge after it or the next rising edge) from whose
// first core edge a lone start is served a fixed number of edges later.
class TapStart {
 public:
  TapStart(TestContext& test, Harness& harness, TapBfm& tap) : test_(test), harness_(harness), tap_(tap) {
    id_ = harness_.add_tck_callback([this](Harness& h, bool rising) {
      if (watch_ == 0) return;
      int edge = -1;
      if (rising && tap_.tck_cycles() == watch_) edge = 0;
      if (!rising && tap_.tck_cycles() == watch_) edge = 1;
      if (rising && tap_.tck_cycles() == watch_ + 1) edge = 2;
      if (edge < 0) return;
      after_[edge] = h.cycle() + 1;
      if (on_issue_) on_issue_(edge, after_[edge]);
    });
  }
  ~TapStart() { harness_.remove_tck_callback(id_); }

  // A TAP write, CTRL.START unless given. on_issue runs at each of the three tck edges
  // with the first core edge after it.
  TapOutcome issue(const std::function<void(int, uint64_t)>& on_issue, uint32_t addr = WKL_REG_CTRL,
                   uint32_t data = WKL_CTRL_START_MASK) {
    tap_.issue(kTapOpWrite, addr, data, TapState::kPauseDr);
    tap_.clock(true);
    tap_.clock(true);
    test_.check(tap_.state() == TapState::kUpdateDr, "TAP master not in Update-DR");
    watch_ = tap_.update_tck() + 1;
    after_.fill(0);
    on_issue_ = on_issue;
    tap_.low_phase(false, false);
    tap_.rise();
    const TapOutcome outcome = tap_.wait();
    test_.check(after_[0] != 0 && after_[1] != 0 && after_[2] != 0, "tck edges after the update not seen");
    watch_ = 0;
    on_issue_ = nullptr;
    return outcome;
  }

  void calibrate(const RuleState& allowed) {
    BusyWatch busy(harness_);
    std::array<std::vector<int64_t>, 3> delays;
    for (int round = 0; round < kCalibrationRounds; ++round) {
      program_state(test_, harness_, allowed);
      busy.arm();
      const TapOutcome outcome = issue(nullptr);
      test_.check_eq(outcome.status, uint32_t(kTapOk), "lone TAP start");
      test_.check(busy.rise() != 0, "lone TAP start without BUSY");
      for (int reference = 0; reference < 3; ++reference)
        delays[reference].push_back(int64_t(busy.rise()) - int64_t(after_[reference]));
      spans_.push_back(after_);
      write_ok(test_, harness_, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
      wait_idle(test_, harness_, 2000);
    }
    for (int index = 0; index < 3 && reference_ < 0; ++index) {
      const std::vector<int64_t>& list = delays[index];
      if (std::all_of(list.begin(), list.end(), [&](int64_t delay) { return delay == list.front(); })) {
        reference_ = index;
        delay_ = list.front();
      }
    }
    test_.check(reference_ >= 0, "no tck edge from which a lone TAP start is served a fixed number of edges later");
    const char* const names[3] = {"the issuing edge", "the falling edge after it", "the next rising edge"};
    test_.note("a lone TAP start is served " + std::to_string(delay_) + " core edges after the first core edge after " +
               names[reference_]);
  }

  // Edge on which the last start would have been served with no APB access beside it
  uint64_t served_alone() const { return uint64_t(int64_t(after_[reference_]) + delay_); }
  int reference() const { return reference_; }
  int64_t delay() const { return delay_; }
  // Core edges from the first core edge after tck edge 'edge' to the one after the
  // reference edge, as most calibration rounds saw it
  int64_t span(int edge) const {
    std::map<int64_t, int> counts;
    for (const auto& after : spans_) counts[int64_t(after[reference_]) - int64_t(after[edge])]++;
    return std::max_element(counts.begin(), counts.end(),
                            [](const auto& a, const auto& b) { return a.second < b.second; })
        ->first;
  }

 private:
  TestContext& test_;
  Harness& harness_;
  TapBfm& tap_;
  int id_ = 0;
  uint64_t watch_ = 0;
  std::array<uint64_t, 3> after_{};
  std::function<void(int, uint64_t)> on_issue_;
  std::vector<std::array<uint64_t, 3>> spans_;
  int reference_ = -1;
  int64_t delay_ = 0;
};

// The APB access is served on edge k counted from the edge on which the TAP access alone
// would be served, for k from -2 to 2. At k = 0 the two meet, APB goes first and the TAP
// access is served one edge later. The TAP writes CTRL.START and APB the edit, or with
// apb_starts the other way round. A TAP write of any register is taken to be served on
// the edge that calibration found for CTRL.START.
void tap_sweep(TestContext& test, Harness& harness, TapStart& timing, Findings& findings,
               const std::vector<RuleEdit>& edits, const env::ChainSetup& setup, bool apb_starts = false) {
  BusyWatch busy(harness);
  const std::string master = apb_starts ? "APB start beside a TAP write, " : "TAP start beside an APB write, ";
  for (const RuleEdit& edit : edits) {
    const uint32_t apb_addr = apb_starts ? WKL_REG_CTRL : edit.addr;
    const uint32_t apb_data = apb_starts ? WKL_CTRL_START_MASK : edit.data;
    const uint32_t tap_addr = apb_starts ? edit.addr : WKL_REG_CTRL;
    const uint32_t tap_data = apb_starts ? edit.data : WKL_CTRL_START_MASK;
    for (int target = -2; target <= 2; ++target) {
      // The APB serve edge counted from the first core edge after the reference edge. The
      // setup phase must come at least one edge after the tck edge that queues it, since
      // the next core edge's APB inputs may already be driven, so an early access is
      // queued at the tck edge before the reference edge, and its placement is corrected
      // from the offset seen.
      const int64_t end = timing.delay() + target;
      const bool from_reference = end - 1 >= 1;
      int64_t correction = 0;
      bool hit = false;
      for (int attempt = 0; attempt < kTriesPerOffset && !hit; ++attempt) {
        program_state(test, harness, edit.before);
        ApbHandle apb;
        busy.arm();
        const TapOutcome outcome = timing.issue(
            [&](int edge, uint64_t first) {
              if (apb) return;
              int64_t setup = -1;
              if (edge == timing.reference() && from_reference) setup = end - 1;
              if (edge == timing.reference() - 1 && !from_reference)
                setup = end - 1 + timing.span(edge) + correction;
              if (setup >= 1) apb = harness.queue_write(apb_addr, apb_data, 0xF, first + uint64_t(setup));
            },
            tap_addr, tap_data);
        test.check(apb != nullptr, "the APB access could not be placed early enough beside the TAP access");
        harness.wait(apb);

        const uint64_t alone = timing.served_alone();
        const int64_t offset = int64_t(apb->serve_edge) - int64_t(alone);
        const uint64_t tap_served = offset == 0 ? alone + 1 : alone;
        const std::string what = master + edit.name + ", APB access served " + std::to_string(offset) +
                                 " edges after the lone TAP access";
        findings.check(outcome.status == kTapOk || outcome.status == kTapError,
                       what + ": TAP status " + tap_status_name(outcome.status));
        const bool tap_ok = outcome.status == kTapOk;
        if (apb_starts) {
          const WriteLands lands = tap_served < apb->serve_edge ? WriteLands::kBefore : WriteLands::kAfter;
          check_case(test, harness, findings, edit, expect(edit, lands), setup, what, !apb->error, !tap_ok,
                     apb->serve_edge, tap_served, busy);
        } else {
          const WriteLands lands = apb->serve_edge < tap_served ? WriteLands::kBefore : WriteLands::kAfter;
          check_case(test, harness, findings, edit, expect(edit, lands), setup, what, tap_ok, apb->error, tap_served,
                     apb->serve_edge, busy);
        }
        findings.count("offset " + std::to_string(offset));
        hit = offset == target;
        if (!from_reference) correction += target - offset;
      }
      findings.check(hit, master + edit.name + ": no APB access served " + std::to_string(target) +
                              " edges after the lone TAP access");
    }
  }
}

struct Bench {
  env::ChainSetup setup = env::uniform_setup(kLength);
  Harness harness;
  TapBfm tap;
  Config config;

  explicit Bench(TestContext& test) : harness(test, setup), tap(test, harness) {
    harness.set_apb_max_gap(0);
    harness.reset();
    tap.reset_by_trst();
    config = small_config(test.seed(), kPatterns, kLength);
    predict_passing(test, config, setup);
  }
};

void run_tap_edits(TestContext& test, const std::vector<std::string>& names, bool apb_starts = false) {
  Bench bench(test);
  const std::vector<RuleEdit> all = rule_edits(bench.config, false);
  std::vector<RuleEdit> edits;
  for (const std::string& name : names) edits.push_back(find_edit(all, name));
  TapStart timing(test, bench.harness, bench.tap);
  RuleState allowed;
  allowed.config = bench.config;
  timing.calibrate(allowed);

  Findings findings(test);
  tap_sweep(test, bench.harness, timing, findings, edits, bench.setup, apb_starts);
  test.note("offsets seen: -2 " + std::to_string(findings.seen("offset -2")) + ", -1 " +
            std::to_string(findings.seen("offset -1")) + ", 0 " + std::to_string(findings.seen("offset 0")) +
            ", 1 " + std::to_string(findings.seen("offset 1")) + ", 2 " + std::to_string(findings.seen("offset 2")));
  findings.finish();
  check_accelerator(test, bench.harness);
}

}  // namespace

// An APB write of COMPARE_ENABLE that breaks the compare rule (golden check off), then
// one that meets it, each beside a TAP CTRL.START served in the next cycle and at the
// offsets around it
WKL_HYBRID_TEST(start_after_compare_write) {
  run_tap_edits(test, {"COMPARE_ENABLE 0xFFFF to 0x0003", "COMPARE_ENABLE 0x0003 to 0x0007"});
}

// An ERR_INJECT flip beside a TAP CTRL.START, then a rewrite of the flipped word and a
// second flip, which both clear the error
WKL_HYBRID_TEST(start_after_parity_inject) {
  run_tap_edits(test, {"ERR_INJECT flip", "SEED3 HI rewritten", "ERR_INJECT second flip"});
}

// The other terms of the compare rule: GOLDEN_ENABLE beside a TAP start, and
// COMP_CFG.COMPRESSED beside a TAP start, a scheduler attempt and an APB start. A
// compressed session that starts is seen in SYNC and aborted there.
WKL_HYBRID_TEST(start_after_rule_terms) {
  Bench bench(test);
  const std::vector<RuleEdit> lbist = rule_edits(bench.config, false);
  std::vector<RuleEdit> edits = rule_edits(bench.config, true);
  edits.push_back(find_edit(lbist, "GOLDEN_ENABLE cleared"));
  edits.push_back(find_edit(lbist, "GOLDEN_ENABLE set"));
  TapStart timing(test, bench.harness, bench.tap);
  RuleState allowed;
  allowed.config = bench.config;
  timing.calibrate(allowed);

  Findings findings(test);
  tap_sweep(test, bench.harness, timing, findings, edits, bench.setup);
  edits.resize(2);
  scheduler_sweep(test, bench.harness, findings, edits, bench.setup);
  apb_start_sweep(test, bench.harness, findings, edits, bench.setup);
  findings.finish();
  check_accelerator(test, bench.harness);
}

// The masters the other way round: a TAP write of COMPARE_ENABLE, ERR_INJECT or the
// flipped seed word beside an APB CTRL.START. A TAP write served in the cycle before the
// start decides it, and one that meets the start is served after it.
WKL_HYBRID_TEST(start_apb_after_tap_write) {
  run_tap_edits(test,
                {"COMPARE_ENABLE 0xFFFF to 0x0003", "COMPARE_ENABLE 0x0003 to 0x0007", "ERR_INJECT flip",
                 "SEED3 HI rewritten"},
                true);
}
