// IEEE 1149.1 TAP master for the hybrid build
#include "tap_bfm.h"

#include <sstream>

namespace wkl {

namespace {

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

bool is_shift(TapState state) { return state == TapState::kShiftDr || state == TapState::kShiftIr; }

}  // namespace

TapState tap_next(TapState state, bool tms) {
  switch (state) {
    case TapState::kTestLogicReset: return tms ? TapState::kTestLogicReset : TapState::kRunTestIdle;
    case TapState::kRunTestIdle: return tms ? TapState::kSelectDr : TapState::kRunTestIdle;
    case TapState::kSelectDr: return tms ? TapState::kSelectIr : TapState::kCaptureDr;
    case TapState::kCaptureDr: return tms ? TapState::kExit1Dr : TapState::kShiftDr;
    case TapState::kShiftDr: return tms ? TapState::kExit1Dr : TapState::kShiftDr;
    case TapState::kExit1Dr: return tms ? TapState::kUpdateDr : TapState::kPauseDr;
    case TapState::kPauseDr: return tms ? TapState::kExit2Dr : TapState::kPauseDr;
    case TapState::kExit2Dr: return tms ? TapState::kUpdateDr : TapState::kShiftDr;
    case TapState::kUpdateDr: return tms ? TapState::kSelectDr : TapState::kRunTestIdle;
    case TapState::kSelectIr: return tms ? TapState::kTestLogicReset : TapState::kCaptureIr;
    case TapState::kCaptureIr: return tms ? TapState::kExit1Ir : TapState::kShiftIr;
    case TapState::kShiftIr: return tms ? TapState::kExit1Ir : TapState::kShiftIr;
    case TapState::kExit1Ir: return tms ? TapState::kUpdateIr : TapState::kPauseIr;
    case TapState::kPauseIr: return tms ? TapState::kExit2Ir : TapState::kPauseIr;
    case TapState::kExit2Ir: return tms ? TapState::kUpdateIr : TapState::kShiftIr;
    case TapState::kUpdateIr: return tms ? TapState::kSelectDr : TapState::kRunTestIdle;
  }
  return TapState::kTestLogicReset;
}

const char* tap_state_name(TapState state) {
  static const char* const names[] = {"Test-Logic-Reset", "Run-Test/Idle", "Select-DR-Scan", "Capture-DR",
                                      "Shift-DR",         "Exit1-DR",      "Pause-DR",       "Exit2-DR",
                                      "Update-DR",        "Select-IR-Scan", "Capture-IR",    "Shift-IR",
                                      "Exit1-IR",         "Pause-IR",      "Exit2-IR",       "Update-IR"};
  return names[static_cast<int>(state)];
}

const char* tap_status_name(uint32_t status) {
  static const char* const names[] = {"NONE", "OK", "ERROR", "PENDING", "CORE_RESET", "DISCARDED"};
  return status < 6 ? names[status] : "reserved";
}

uint64_t tap_access_word(uint32_t op, uint32_t addr, uint32_t data) {
  return uint64_t(data) | (uint64_t(addr & 0xFFF) << 32) | (uint64_t(op & 3) << 44);
}

TapBfm::TapBfm(const TestContext& test, Harness& harness) : test_(test), harness_(harness) {
  callback_ = harness_.add_tck_callback([this](Harness&, bool rising) { on_edge(rising); });
  harness_.set_tms(true);
  harness_.set_tdi(false);
}

TapBfm::~TapBfm() { harness_.remove_tck_callback(callback_); }

void TapBfm::on_edge(bool rising) {
  if (!rising) {
    tdo_fall_ = harness_.tdo();
    fall_seen_ = true;
    const bool tdo_en = harness_.tdo_en();
    if (known_ && tdo_en != is_shift(state_))
      test_.fail("TAP: tdo_en " + std::to_string(tdo_en) + " in the low phase of " + tap_state_name(state_));
    return;
  }

  // tdo may change on the falling edge only
  if (fall_seen_ && !trst_low_ && harness_.tdo() != tdo_fall_)
    test_.fail(std::string("TAP: tdo changed at the rising edge leaving ") + tap_state_name(state_));
  last_tdo_ = tdo_fall_;
  ++tck_cycles_;
  low_driven_ = false;
  state_ = trst_low_ ? TapState::kTestLogicReset : tap_next(state_, tms_);
  if (state_ == TapState::kTestLogicReset) {
    instruction_ = kTapIrIdcode;
    known_ = true;
  }
  if (state_ == TapState::kUpdateDr) {
    ++updates_;
    update_cycle_ = harness_.cycle();
    update_tck_ = tck_cycles_;
  }
}

// Single cycles

void TapBfm::low_phase(bool tms, bool tdi) {
  if (harness_.tck()) harness_.step_tck(false);
  harness_.set_tms(tms);
  harness_.set_tdi(tdi);
  tms_ = tms;
  low_driven_ = true;
}

bool TapBfm::rise() {
  if (!low_driven_) test_.fail("TAP master: rising edge without a low phase");
  harness_.step_tck(true);
  return last_tdo_;
}

bool TapBfm::clock(bool tms, bool tdi) {
  low_phase(tms, tdi);
  return rise();
}

void TapBfm::redrive(bool tms, bool tdi) {
  if (!low_driven_) test_.fail("TAP master: pins driven again outside a low phase");
  harness_.set_tms(tms);
  harness_.set_tdi(tdi);
  tms_ = tms;
}

// Resets

void TapBfm::set_trst_n(bool level) {
  harness_.set_trst(!level);
  trst_low_ = !level;
  if (trst_low_) {
    // tdo may fall at once, so the next rising edge is not compared with the last fall
    fall_seen_ = false;
    state_ = TapState::kTestLogicReset;
    instruction_ = kTapIrIdcode;
    known_ = true;
  }
}

void TapBfm::reset_by_tms() {
  for (int count = 0; count < 5; ++count) clock(true);
  if (state_ != TapState::kTestLogicReset) test_.fail("TAP master: five TMS-high cycles missed Test-Logic-Reset");
  clock(false);
}

void TapBfm::reset_by_trst(int cycles) {
  low_phase(true, false);
  set_trst_n(false);
  for (int count = 0; count < cycles; ++count) {
    rise();
    low_phase(true, false);
  }
  // trst_n is released in the low phase, away from any rising edge
  set_trst_n(true);
  rise();
  clock(false);
}

void TapBfm::release_trst() {
  if (!trst_low_) test_.fail("TAP master: trst_n released while high");
  low_phase(true, false);
  set_trst_n(true);
  rise();
  clock(false);
}

void TapBfm::idle(int cycles) {
  if (state_ != TapState::kRunTestIdle) to_idle();
  for (int count = 0; count < cycles; ++count) clock(false);
}

void TapBfm::to_idle() {
  for (int count = 0; state_ != TapState::kRunTestIdle; ++count) {
    switch (state_) {
      case TapState::kTestLogicReset:
      case TapState::kUpdateDr:
      case TapState::kUpdateIr: clock(false); break;
      case TapState::kCaptureDr:
      case TapState::kShiftDr:
      case TapState::kExit1Dr:
      case TapState::kPauseDr:
      case TapState::kExit2Dr:
      case TapState::kCaptureIr:
      case TapState::kShiftIr:
      case TapState::kExit1Ir:
      case TapState::kPauseIr:
      case TapState::kExit2Ir: clock(true); break;
      default: test_.fail(std::string("TAP master: no path to Run-Test/Idle from ") + tap_state_name(state_));
    }
    if (count > 4) test_.fail("TAP master: Run-Test/Idle not reached");
  }
}

// Scans

void TapBfm::shift_to(TapState target) {
  // Update-DR and Update-IR go straight on to the next scan, without Run-Test/Idle
  if (state_ != TapState::kUpdateDr && state_ != TapState::kUpdateIr) to_idle();
  clock(true);
  if (target == TapState::kShiftIr) clock(true);
  clock(false);
  clock(false);
  if (state_ != target) test_.fail(std::string("TAP master: expected ") + tap_state_name(target) + ", in " +
                                   tap_state_name(state_));
}

uint64_t TapBfm::shift(uint64_t value, int length, TapState end) {
  uint64_t captured = 0;
  for (int bit = 0; bit < length; ++bit) {
    const bool last = bit == length - 1;
    const bool tdo = clock(last, (value >> bit) & 1);
    if (tdo) captured |= uint64_t(1) << bit;
  }
  if (end == TapState::kPauseDr) {
    clock(false);
    return captured;
  }
  // Exit1 to Update
  clock(true);
  if (end == TapState::kRunTestIdle) clock(false);
  return captured;
}

void TapBfm::update_from_pause() {
  if (state_ != TapState::kPauseDr) test_.fail(std::string("TAP master: update from ") + tap_state_name(state_));
  clock(true);
  clock(true);
  clock(false);
}

uint32_t TapBfm::ir_scan(uint32_t instruction, TapState end) {
  shift_to(TapState::kShiftIr);
  const uint32_t captured = uint32_t(shift(instruction, kTapIrLength, end));
  instruction_ = instruction & ((1u << kTapIrLength) - 1);
  if (captured != kTapIrCapture)
    test_.fail("TAP: Capture-IR loaded " + hex(captured) + ", expected " + hex(kTapIrCapture));
  return captured;
}

uint64_t TapBfm::dr_scan(uint64_t value, int length, TapState end) {
  shift_to(TapState::kShiftDr);
  return shift(value, length, end);
}

void TapBfm::select(uint32_t instruction) {
  if (!known_ || instruction_ != instruction) ir_scan(instruction);
}

uint32_t TapBfm::idcode() {
  select(kTapIrIdcode);
  return uint32_t(dr_scan(0, kTapIdcodeLength));
}

uint32_t TapBfm::status_tdr() {
  select(kTapIrStatus);
  return uint32_t(dr_scan(0, kTapStatusLength));
}

// Register access

TapOutcome TapBfm::issue(uint32_t op, uint32_t addr, uint32_t data, TapState end) {
  select(kTapIrRegAccess);
  TapOutcome outcome;
  outcome.raw = dr_scan(tap_access_word(op, addr, data), kTapRegAccessLength, end);
  outcome.rdata = uint32_t(outcome.raw);
  outcome.status = uint32_t(outcome.raw >> 32) & 7;
  if (outcome.raw >> 35)
    test_.fail("TAP: REG_ACCESS captured nonzero bits above STATUS, " + hex(outcome.raw));
  if (outcome.status > kTapDiscarded) test_.fail("TAP: REG_ACCESS status " + std::to_string(outcome.status));
  if (outcome.rdata != 0 && outcome.status != kTapOk)
    test_.fail("TAP: REG_ACCESS RDATA " + hex(outcome.rdata) + " with status " + tap_status_name(outcome.status));
  return outcome;
}

TapOutcome TapBfm::poll() { return issue(kTapOpNone, 0, 0); }

TapOutcome TapBfm::wait(int max_polls) {
  for (int count = 0; count < max_polls; ++count) {
    idle(poll_idle_);
    TapOutcome outcome = poll();
    if (outcome.status != kTapPending) return outcome;
  }
  test_.fail("TAP: REG_ACCESS still PENDING after " + std::to_string(max_polls) + " polls");
}

TapOutcome TapBfm::read(uint32_t addr) {
  issue(kTapOpRead, addr, 0);
  return wait();
}

TapOutcome TapBfm::write(uint32_t addr, uint32_t data) {
  issue(kTapOpWrite, addr, data);
  TapOutcome outcome = wait();
  if (outcome.rdata != 0) test_.fail("TAP: REG_ACCESS RDATA " + hex(outcome.rdata) + " after a write");
  return outcome;
}

uint32_t TapBfm::read_ok(uint32_t addr) {
  TapOutcome outcome = read(addr);
  if (outcome.status != kTapOk)
    test_.fail("TAP read of " + hex(addr) + " completed with " + tap_status_name(outcome.status));
  return outcome.rdata;
}

void TapBfm::write_ok(uint32_t addr, uint32_t data) {
  TapOutcome outcome = write(addr, data);
  if (outcome.status != kTapOk)
    test_.fail("TAP write of " + hex(data) + " to " + hex(addr) + " completed with " +
               tap_status_name(outcome.status));
}

}  // namespace wkl
