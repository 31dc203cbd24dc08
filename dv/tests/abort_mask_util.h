// Abort sweeps around shift pulses, shared by the stored-pattern and compressed tests

#pragma once

#include <algorithm>
#include <cstdlib>
#include <cstdint>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "session_util.h"

namespace wkl::tests {

// Test pulses at the ports of partition 0 from construction on. Shift pulses fall with
// scan enable high. A pulse with scan enable low is a launch or capture pulse only while
// the session is in test, since the functional clocks pulse on every edge.
class PulseLog {
 public:
  explicit PulseLog(Harness& harness) : harness_(harness) {
    callback_ = harness.add_callback([this](Harness& h) {
      const PortSnapshot& ports = h.ports();
      if (!(ports.part_pulse & 1)) return;
      if (ports.part_se_before & 1) {
        shift_.push_back(ports.cycle);
      } else {
        other_.push_back(ports.cycle);
      }
    });
  }
  ~PulseLog() { harness_.remove_callback(callback_); }
  PulseLog(const PulseLog&) = delete;
  PulseLog& operator=(const PulseLog&) = delete;

  const std::vector<uint64_t>& shift() const { return shift_; }
  bool pulsed(uint64_t edge) const { return std::find(other_.begin(), other_.end(), edge) != other_.end(); }

  // The shift pulses of the schedule up to edge abort + 3 and no other, and the launch
  // and capture pulses of every launch among them. Returns the first breach, or "".
  std::string check(const std::vector<uint64_t>& schedule, const std::vector<uint64_t>& launches, bool single_pulse,
                    uint64_t abort) const {
    const uint64_t last = abort + 3;
    for (uint64_t edge : schedule) {
      if (edge > last) break;
      if (std::find(shift_.begin(), shift_.end(), edge) == shift_.end())
        return "no shift pulse on edge A + " + signed_offset(edge, abort) + " of the schedule";
    }
    for (uint64_t edge : shift_) {
      if (edge > last) return "a shift pulse on edge A + " + signed_offset(edge, abort);
      if (std::find(schedule.begin(), schedule.end(), edge) == schedule.end())
        return "a shift pulse off the schedule on edge A + " + signed_offset(edge, abort);
    }
    for (uint64_t launch : launches) {
      if (launch > last) break;
      if (!pulsed(launch)) return "no launch pulse on edge A + " + signed_offset(launch, abort);
      if (!single_pulse && !pulsed(launch + 1))
        return "no capture pulse after the launch on edge A + " + signed_offset(launch, abort);
    }
    return "";
  }

  static std::string signed_offset(uint64_t edge, uint64_t abort) {
    return edge >= abort ? std::to_string(edge - abort) : "(-" + std::to_string(abort - edge) + ")";
  }

 private:
  Harness& harness_;
  int callback_ = 0;
  std::vector<uint64_t> shift_;
  std::vector<uint64_t> other_;
};

// Name of an abort at an offset of delta edges from the shift pulse of one cycle of a pass
inline std::string run_name(int pass, int cycle, int delta) {
  return std::to_string(pass) + "/" + std::to_string(cycle) + (delta < 0 ? "-" : "+") + std::to_string(std::abs(delta));
}

// Runs the aborts of a sweep one after another and keeps going after a failed one. The
// test then fails once, with the count, the failing aborts and the first few reasons,
// because a full list of reasons would run to pages.
class AbortSweep {
 public:
  // legend says how the runs are named
  AbortSweep(TestContext& test, Harness& harness, std::string legend)
      : test_(test), harness_(harness), legend_(std::move(legend)) {}

  void run(const std::string& name, const std::function<void()>& body) {
    ++runs_;
    // A failed assertion stops the simulation, so no later abort can run
    if (stopped_) return;
    try {
      recover();
      body();
    } catch (const TestFailure& failure) {
      const std::string reason = failure.what();
      failed_.push_back(name);
      if (reasons_.size() < 3) reasons_.push_back(name + ": " + reason);
      stopped_ = reason.find("assertion failed") != std::string::npos;
    }
  }

  int runs() const { return runs_; }
  int failures() const { return int(failed_.size()); }

  void finish() {
    if (failed_.empty()) return;
    std::string text = std::to_string(failed_.size()) + " of " + std::to_string(runs_) + " runs failed";
    if (stopped_) text += " (an assertion stopped the simulation, later runs not done)";
    text += ". Failing (" + legend_ + "): ";
    for (size_t index = 0; index < failed_.size(); ++index) text += (index ? ", " : "") + failed_[index];
    for (const std::string& reason : reasons_) text += ". " + reason;
    test_.fail(text);
  }

 private:
  // A failed run may leave a session running
  void recover() {
    if (failed_.empty()) return;
    harness_.set_abort_pin(false);
    if (harness_.ports().busy) {
      harness_.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
      harness_.step_until([](const Harness& h) { return !h.ports().busy; }, 200000);
    }
    harness_.axi().clear_all_errors();
    harness_.step(400);
    harness_.accel().clear_errors();
  }

  TestContext& test_;
  Harness& harness_;
  std::string legend_;
  int runs_ = 0;
  bool stopped_ = false;
  std::vector<std::string> failed_;
  std::vector<std::string> reasons_;
};

}  // namespace wkl::tests
