// Tester channel bus-functional model for compressed sessions
#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "harness.h"
#include "wkl_model_comp.h"

namespace wkl {

// Drives the tester's channel words on the grid of the specification and checks the
// strobe, the output channels and the pulses at the partition ports against it and the
// model. words[m] is the word of period m and words[0] the start word. Until sync() the
// BFM drives random words other than the start word.
class TesterBfm {
 public:
  TesterBfm(Harness& harness, const model::CompConfig& config, const model::CompSession& expected,
            std::vector<uint16_t> words);
  ~TesterBfm();
  TesterBfm(const TesterBfm&) = delete;
  TesterBfm& operator=(const TesterBfm&) = delete;

  // Polls STATUS over APB until PHASE shows SYNC, waits delay cycles and puts the start
  // word on the pins for the next edge, which becomes Z. Returns Z.
  uint64_t sync(uint64_t delay = 0, uint64_t max_cycles = 20000);
  bool synced() const { return z_ != 0; }
  uint64_t z() const { return z_; }

  // Grid, valid after sync(). period() gives m for a period of the schedule, or -1.
  int period(model::PeriodKind kind, int pass, int index) const;
  int periods() const { return int(expected_.periods.size()); }
  // Edge of the shift pulse of period m (it is Z + 4m + 3 whether or not m shifts)
  uint64_t pulse_edge(int m) const { return z_ + 4 * uint64_t(m) + 3; }
  // Launch edge of the capture window after pass p
  uint64_t launch_edge(int pass) const;
  // Last shift pulse of the session
  uint64_t last_pulse_edge() const;

  // Relaxes the checks from this edge on, for an abort or a core reset there. After a
  // core reset every output is 0. After an abort a channel word must still follow every
  // shift pulse that happens and no other, the strobe may stay on the grid or fall, and
  // pulses are no longer checked against the frames.
  void cut(uint64_t edge, bool reset = false);

  int errors() const { return errors_; }
  const std::vector<std::string>& messages() const { return messages_; }
  uint64_t words_compared() const { return words_compared_; }
  uint64_t unknown_bits_skipped() const { return unknown_bits_; }
  uint64_t strobes() const { return strobes_; }
  // Fails the test on any error, and when the session was not cut also unless every
  // channel word of the session was compared
  void check(TestContext& test) const;

 private:
  void on_edge(Harness& harness);
  void error(uint64_t edge, const std::string& text);
  uint16_t idle_word();

  Harness& harness_;
  model::CompConfig config_;
  const model::CompSession& expected_;
  std::vector<uint16_t> words_;
  std::mt19937_64 random_;
  int callback_ = 0;
  uint64_t z_ = 0;
  uint64_t cut_ = 0;
  bool cut_by_reset_ = false;
  std::vector<bool> pulse_seen_;
  int settle_ = 1;
  std::vector<uint64_t> pass_end_period_;
  int errors_ = 0;
  std::vector<std::string> messages_;
  uint64_t words_compared_ = 0;
  uint64_t unknown_bits_ = 0;
  uint64_t strobes_ = 0;
};

}  // namespace wkl
