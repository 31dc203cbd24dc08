// Tester channel bus-functional model
#include "tester_bfm.h"

#include <algorithm>
#include <sstream>

#include "wkl_lbist_regs.h"

namespace wkl {

namespace {

constexpr uint32_t kAllPartitions = (1u << env::kPartitions) - 1;
constexpr uint32_t kPhaseSync = WKL_PHASE_SYNC;
constexpr size_t kMaxMessages = 16;

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

}  // namespace

TesterBfm::TesterBfm(Harness& harness, const model::CompConfig& config, const model::CompSession& expected,
                     std::vector<uint16_t> words)
    : harness_(harness),
      config_(config),
      expected_(expected),
      words_(std::move(words)),
      random_(harness.seed() ^ 0x7E57E2ull),
      settle_(config.settle()) {
  for (size_t index = 0; index < expected_.periods.size(); ++index) {
    const model::Period& period = expected_.periods[index];
    if (period.kind != model::PeriodKind::kShift) continue;
    if (pass_end_period_.size() <= size_t(period.pass)) pass_end_period_.resize(period.pass + 1, 0);
    pass_end_period_[period.pass] = index + 1;
  }
  pulse_seen_.assign(expected_.periods.size() + 1, false);
  harness_.set_tester_channels(idle_word());
  callback_ = harness_.add_callback([this](Harness& h) { on_edge(h); });
}

TesterBfm::~TesterBfm() {
  harness_.remove_callback(callback_);
  harness_.set_tester_channels(0);
}

uint16_t TesterBfm::idle_word() {
  uint16_t word = model::kStartWord;
  while (word == model::kStartWord) word = uint16_t(random_());
  return word;
}

uint64_t TesterBfm::sync(uint64_t delay, uint64_t max_cycles) {
  const uint64_t limit = harness_.cycle() + max_cycles;
  for (;;) {
    bool error = false;
    const uint32_t status = harness_.read(WKL_REG_STATUS, &error);
    if (!error && WKL_FIELD_GET(status, WKL_STATUS_PHASE_MASK, WKL_STATUS_PHASE_SHIFT) == kPhaseSync) break;
    if (harness_.cycle() > limit) {
      this->error(harness_.cycle(), "STATUS.PHASE never showed SYNC, last STATUS " + hex(status));
      return 0;
    }
  }
  harness_.step(delay);
  z_ = harness_.cycle() + 1;
  harness_.set_tester_channels(model::kStartWord);
  return z_;
}

int TesterBfm::period(model::PeriodKind kind, int pass, int index) const {
  for (size_t position = 0; position < expected_.periods.size(); ++position) {
    const model::Period& period = expected_.periods[position];
    if (period.kind == kind && period.pass == pass && period.index == index) return int(position) + 1;
  }
  return -1;
}

uint64_t TesterBfm::launch_edge(int pass) const {
  return pulse_edge(int(pass_end_period_.at(pass))) + 1 + uint64_t(settle_);
}

uint64_t TesterBfm::last_pulse_edge() const { return pulse_edge(int(pass_end_period_.back())); }

void TesterBfm::cut(uint64_t edge, bool reset) {
  if (cut_ == 0 || edge < cut_) {
    cut_ = edge;
    cut_by_reset_ = reset;
  }
}

void TesterBfm::error(uint64_t edge, const std::string& text) {
  ++errors_;
  if (messages_.size() < kMaxMessages) messages_.push_back("edge " + std::to_string(edge) + ": " + text);
}

void TesterBfm::check(TestContext& test) const {
  if (errors_ != 0)
    test.fail("tester BFM saw " + std::to_string(errors_) + " errors, first: " + messages_.front());
  if (!synced()) test.fail("tester BFM never drove the start word");
  if (cut_ == 0) {
    uint64_t expected = 0;
    for (const auto& pass : expected_.channel) expected += pass.size();
    if (words_compared_ != expected)
      test.fail("tester BFM compared " + std::to_string(words_compared_) + " channel words, expected " +
                std::to_string(expected));
    const uint64_t taken = model::comp_words_taken(config_);
    if (strobes_ != taken)
      test.fail("strobe marked " + std::to_string(strobes_) + " words, the session takes " + std::to_string(taken));
  }
}

void TesterBfm::on_edge(Harness& harness) {
  const PortSnapshot& ports = harness.ports();
  const uint64_t edge = ports.cycle;

  // Pins for the next edge
  const uint64_t next = edge + 1;
  if (z_ == 0 || next < z_) {
    harness.set_tester_channels(idle_word());
  } else {
    const uint64_t m = (next - z_) / 4;
    harness.set_tester_channels(m < words_.size() ? words_[m] : uint16_t(random_()));
  }

  // A core reset clears the channel registers at once
  if (!ports.rst_core_n) {
    if (ports.tester_chan != 0 || ports.tester_strobe)
      error(edge, "channel output " + hex(ports.tester_chan) + " or strobe high during core reset");
    return;
  }

  // Shift pulses seen on the grid
  const int total = periods();
  const bool shift_pulse = (ports.part_pulse & 1) && (ports.part_se_before & 1);
  if (z_ != 0 && shift_pulse) {
    const bool on_grid = edge >= z_ + 3 && (edge - z_ - 3) % 4 == 0;
    const uint64_t m = on_grid ? (edge - z_ - 3) / 4 : 0;
    if (m >= 1 && m <= uint64_t(total) && expected_.periods[m - 1].kind == model::PeriodKind::kShift)
      pulse_seen_[m] = true;
    else if (cut_ != 0 && edge >= cut_)
      error(edge, "shift pulse off the grid after the session was cut");
  }

  // Scheduled values at this edge
  uint16_t expected_chan = 0;
  uint16_t unknown = 0;
  bool word_edge = false;
  bool scheduled = false;
  bool word_pulsed = false;
  bool expected_strobe = false;
  if (z_ != 0 && edge >= z_ + 8) {
    const uint64_t offset = edge - z_ - 8;
    const uint64_t m = offset / 4;
    if (m >= 1 && m <= uint64_t(total)) {
      const model::Period& period = expected_.periods[m - 1];
      if (period.kind == model::PeriodKind::kShift && period.pass >= 1) {
        expected_chan = expected_.channel[period.pass - 1][period.index];
        unknown = expected_.channel_unknown[period.pass - 1][period.index];
        word_edge = offset % 4 == 0;
        scheduled = true;
        word_pulsed = pulse_seen_[m];
      }
    }
  }
  if (z_ != 0 && edge >= z_ + 4 && (edge - z_) % 4 == 0) {
    const uint64_t m = (edge - z_) / 4;
    expected_strobe = m <= uint64_t(total) && expected_.periods[m - 1].takes_word;
  }

  // After a cut
  if (cut_ != 0 && edge >= cut_) {
    const bool matches = ((ports.tester_chan ^ expected_chan) & ~unknown & 0xFFFF) == 0;
    if (cut_by_reset_) {
      if (ports.tester_chan != 0 || ports.tester_strobe)
        error(edge, "channel output " + hex(ports.tester_chan) + " or strobe after the core reset");
    } else if (word_pulsed && !matches) {
      error(edge, "channel " + hex(ports.tester_chan) + " after the abort, expected " + hex(expected_chan) +
                      " for the shift pulse on edge " + std::to_string(edge - 5 - (edge - z_ - 8) % 4));
    } else if (!word_pulsed && ports.tester_chan != 0) {
      error(edge, "channel " + hex(ports.tester_chan) + " after the abort with no shift pulse behind it" +
                      (scheduled && matches ? ", the scheduled word" : ""));
    }
    if (!cut_by_reset_ && ports.tester_strobe && !expected_strobe)
      error(edge, "strobe high off the grid after the abort");
    return;
  }

  // Strobe and channels
  if (ports.tester_strobe != expected_strobe)
    error(edge, std::string("strobe ") + (ports.tester_strobe ? "high" : "low") + ", expected " +
                    (expected_strobe ? "high" : "low"));
  if (ports.tester_strobe && expected_strobe) ++strobes_;
  const uint16_t differ = uint16_t((ports.tester_chan ^ expected_chan) & ~unknown);
  if (differ != 0) {
    std::string where = "outside a shift cycle";
    if (unknown != 0 || expected_chan != 0 || edge >= z_ + 8) {
      const uint64_t m = z_ != 0 && edge >= z_ + 8 ? (edge - z_ - 8) / 4 : 0;
      if (m >= 1 && m <= uint64_t(total)) {
        const model::Period& period = expected_.periods[m - 1];
        where = "period " + std::to_string(m) + " (pass " + std::to_string(period.pass) + ", " +
                (period.kind == model::PeriodKind::kShift ? "shift cycle "
                 : period.kind == model::PeriodKind::kCapture ? "capture period "
                 : period.kind == model::PeriodKind::kMask    ? "mask period "
                                                              : "init period ") +
                std::to_string(period.index) + ")";
      }
    }
    error(edge, "channel " + hex(ports.tester_chan) + ", expected " + hex(expected_chan) + " with unknown bits " +
                    hex(unknown) + ", " + where);
  }
  if (word_edge) {
    ++words_compared_;
    unknown_bits_ += uint64_t(__builtin_popcount(unknown));
  }

  // Pulses and scan enable from the start word to the last shift pulse
  if (z_ == 0 || edge < z_ || pass_end_period_.empty() || edge > last_pulse_edge()) return;
  uint32_t expected_pulse = 0;
  bool se_low = false;
  const uint64_t m = edge >= z_ + 3 ? (edge - z_ - 3) / 4 : 0;
  if (edge >= z_ + 3 && (edge - z_ - 3) % 4 == 0 && m >= 1 && m <= uint64_t(total) &&
      expected_.periods[m - 1].kind == model::PeriodKind::kShift)
    expected_pulse = kAllPartitions;
  for (size_t pass = 0; pass + 1 < pass_end_period_.size(); ++pass) {
    const uint64_t last = pulse_edge(int(pass_end_period_[pass]));
    const uint64_t launch = last + 1 + settle_;
    const uint64_t rise = config_.base.single_pulse ? launch + 1 : launch + 2;
    if (edge == launch || (!config_.base.single_pulse && edge == launch + 1))
      expected_pulse = config_.base.capture_enable & kAllPartitions;
    if (edge > last && edge < rise) se_low = true;
  }
  if (ports.part_pulse != expected_pulse)
    error(edge, "partition pulses " + hex(ports.part_pulse) + ", expected " + hex(expected_pulse));
  const uint32_t expected_se = se_low ? 0 : kAllPartitions;
  if (ports.part_se != expected_se)
    error(edge, "scan enable " + hex(ports.part_se) + ", expected " + hex(expected_se));
}

}  // namespace wkl
