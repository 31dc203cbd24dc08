// IEEE 1149.1 TAP master for the hybrid build
#pragma once

#include <cstdint>
#include <string>

#include "harness.h"
#include "test_registry.h"

namespace wkl {

enum class TapState {
  kTestLogicReset,
  kRunTestIdle,
  kSelectDr,
  kCaptureDr,
  kShiftDr,
  kExit1Dr,
  kPauseDr,
  kExit2Dr,
  kUpdateDr,
  kSelectIr,
  kCaptureIr,
  kShiftIr,
  kExit1Ir,
  kPauseIr,
  kExit2Ir,
  kUpdateIr,
};

TapState tap_next(TapState state, bool tms);
const char* tap_state_name(TapState state);

// Instructions and data registers of the specification
constexpr int kTapIrLength = 4;
constexpr uint32_t kTapIrCapture = 0x1;
constexpr uint32_t kTapIrIdcode = 0x1;
constexpr uint32_t kTapIrRegAccess = 0x8;
constexpr uint32_t kTapIrStatus = 0x9;
constexpr uint32_t kTapIrBypass = 0xF;
constexpr uint32_t kTapIdcodeDefault = 0x1574B001u;
constexpr int kTapIdcodeLength = 32;
constexpr int kTapRegAccessLength = 46;
constexpr int kTapStatusLength = 32;

// REG_ACCESS operations and outcomes
enum TapOp : uint32_t { kTapOpNone = 0, kTapOpRead = 1, kTapOpWrite = 2, kTapOpNoneAlso = 3 };
enum TapAccessStatus : uint32_t {
  kTapNone = 0,
  kTapOk = 1,
  kTapError = 2,
  kTapPending = 3,
  kTapCoreReset = 4,
  kTapDiscarded = 5,
};
const char* tap_status_name(uint32_t status);

// STATUS TDR fields
constexpr uint32_t kTapStatusBusy = 1u << 0;
constexpr int kTapStatusPhaseShift = 1;
constexpr uint32_t kTapStatusPhaseMask = 0xFu << 1;
constexpr int kTapStatusResultShift = 5;
constexpr uint32_t kTapStatusResultMask = 0x3u << 5;
constexpr int kTapStatusErrorShift = 7;
constexpr uint32_t kTapStatusErrorMask = 0xFu << 7;
constexpr uint32_t kTapStatusStartAllowed = 1u << 11;
constexpr uint32_t kTapStatusCoreReset = 1u << 12;
constexpr uint32_t kTapStatusAccessPending = 1u << 13;
constexpr uint32_t kTapStatusImage = 1u << 16;
constexpr uint32_t kTapStatusStoredAllowed = 1u << 17;

// REG_ACCESS images
uint64_t tap_access_word(uint32_t op, uint32_t addr, uint32_t data);

struct TapOutcome {
  uint32_t rdata = 0;
  uint32_t status = kTapNone;
  uint64_t raw = 0;
};

// The master drives tms and tdi in the low phase of tck, right after the falling edge,
// and takes tdo as it stands at the rising edge. It follows the TAP state on every
// rising edge, also those that pass while a test runs core cycles, and checks tdo_en
// against that state in every low phase.
class TapBfm {
 public:
  TapBfm(const TestContext& test, Harness& harness);
  ~TapBfm();
  TapBfm(const TapBfm&) = delete;
  TapBfm& operator=(const TapBfm&) = delete;

  TapState state() const { return state_; }
  // The instruction last shifted in, as the TAP must hold it (IDCODE after a reset)
  uint32_t instruction() const { return instruction_; }
  uint64_t tck_cycles() const { return tck_cycles_; }
  // Edges that entered Update-DR, and the core cycle count (Harness::cycle()) at the
  // last of them, so that the next core edge is offset 1 from it
  uint64_t updates() const { return updates_; }
  uint64_t update_cycle() const { return update_cycle_; }
  // Rising edges counted by tck_cycles() up to the one that entered Update-DR
  uint64_t update_tck() const { return update_tck_; }

  // One TCK cycle in two halves: drive in the low phase, then the rising edge, which
  // returns tdo as it stood there
  void low_phase(bool tms, bool tdi);
  bool rise();
  bool clock(bool tms, bool tdi = false);
  // tms and tdi changed again within the current low phase
  void redrive(bool tms, bool tdi);
  bool low_phase_driven() const { return low_driven_; }
  // tdo now, and as taken at the last rising edge
  bool tdo_now() const { return harness_.tdo(); }
  bool last_tdo() const { return last_tdo_; }

  // Test-Logic-Reset by five TMS-high cycles, or by trst_n low for the given TCK
  // cycles with TMS high. Both end in Run-Test/Idle.
  void reset_by_tms();
  void reset_by_trst(int cycles = 2);
  // trst_n at once, asynchronously to tck
  void set_trst_n(bool level);
  // trst_n, pulled low by set_trst_n(), released in the next low phase with TMS high,
  // ending in Run-Test/Idle
  void release_trst();
  void idle(int cycles);
  // To Run-Test/Idle through Update-DR or Update-IR, from any state but the two select
  // states
  void to_idle();

  // Scans from Run-Test/Idle, or straight on from Update-DR or Update-IR. A scan ends
  // in Run-Test/Idle unless end is Update-DR (or Update-IR), where it stops on the edge
  // that enters that state, or Pause-DR, where the TAP waits for update_from_pause().
  uint32_t ir_scan(uint32_t instruction, TapState end = TapState::kRunTestIdle);
  uint64_t dr_scan(uint64_t value, int length, TapState end = TapState::kRunTestIdle);
  // Exit2-DR, Update-DR and Run-Test/Idle
  void update_from_pause();
  // IR scan only when the instruction differs from the current one
  void select(uint32_t instruction);

  uint32_t idcode();
  uint32_t status_tdr();

  // REG_ACCESS. issue() shifts an operation in and returns what Capture-DR loaded,
  // the outcome of the access before it. poll() shifts OP 0.
  TapOutcome issue(uint32_t op, uint32_t addr, uint32_t data, TapState end = TapState::kRunTestIdle);
  TapOutcome poll();
  // Polls until the status is not PENDING, with some Run-Test/Idle cycles before each poll
  TapOutcome wait(int max_polls = 64);
  TapOutcome read(uint32_t addr);
  TapOutcome write(uint32_t addr, uint32_t data);
  // Register accesses that must complete with OK
  uint32_t read_ok(uint32_t addr);
  void write_ok(uint32_t addr, uint32_t data);

  void set_poll_idle(int cycles) { poll_idle_ = cycles; }

 private:
  void on_edge(bool rising);
  void shift_to(TapState target);
  uint64_t shift(uint64_t value, int length, TapState end);

  const TestContext& test_;
  Harness& harness_;
  int callback_ = 0;
  TapState state_ = TapState::kTestLogicReset;
  uint32_t instruction_ = kTapIrIdcode;
  bool known_ = false;
  bool low_driven_ = false;
  bool tms_ = true;
  bool trst_low_ = false;
  bool fall_seen_ = false;
  bool tdo_fall_ = false;
  bool last_tdo_ = false;
  uint64_t tck_cycles_ = 0;
  uint64_t updates_ = 0;
  uint64_t update_cycle_ = 0;
  uint64_t update_tck_ = 0;
  int poll_idle_ = 4;
};

}  // namespace wkl
