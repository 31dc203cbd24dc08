// Bench around wkl_fetch: the AXI slave model on the bus, and a sequencer and
// decompressor stand-in that walk the frame of a stored-pattern session
#pragma once

#include <array>
#include <cstdio>
#include <cstdint>
#include <functional>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vwkl_fetch_tb.h"
#include "axi_slave.h"
#include "test_registry.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "wkl_model_image.h"

namespace wkl::fetch {

// Causes as IMAGE_STATUS.CAUSE reads them
enum Cause : uint32_t {
  kCauseNone = 0,
  kCauseWindow = 1,
  kCauseIdent = 2,
  kCauseVersion = 3,
  kCauseFormat = 4,
  kCauseSize = 5,
  kCauseSettings = 6,
  kCauseSlverr = 7,
  kCauseDecerr = 8,
  kCauseNumber = 9,
  kCauseCheck = 10,
  kCauseCrc = 11,
  kCauseBusReset = 12,
};

inline std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

// Locked registers seen by the unit
struct Registers {
  bool single_pulse = false;
  bool pe_force_capture = true;
  uint32_t capture_enable = 0x1FFFF;
  uint32_t macro_bound = 0x1FFFF;
  uint64_t static_mask_cluster = 0;
  uint64_t static_mask_shared = 0;
  std::array<uint32_t, 16> windows{};
  uint64_t noise = 0;
  uint64_t base = 0;
  uint32_t size = 0;
  uint32_t cache = 0;
  uint32_t prot = 0;

  // The response settings of a header, the window exactly the image
  static Registers matching(const model::ImageHeader& header, uint64_t base, uint64_t bytes) {
    Registers regs;
    regs.single_pulse = header.single_pulse;
    regs.pe_force_capture = header.pe_force_capture;
    regs.capture_enable = header.capture_enable;
    regs.macro_bound = header.macro_bound;
    regs.static_mask_cluster = header.static_mask_cluster;
    regs.static_mask_shared = header.static_mask_shared;
    for (int entry = 0; entry < 16; ++entry) regs.windows[entry] = header.windows[entry] & 0xFFFFFF;
    regs.base = base;
    regs.size = uint32_t(bytes);
    return regs;
  }
};

// Timing of the stand-in's frame
struct FrameTiming {
  // Core cycles per period, one request in the first cycle of a period that needs a word
  int period = 4;
  // Cycles without a request between the last shift period of a pass and the next pass
  int capture = 22;
  // Limits of each wait, the stand-in's watchdog
  uint64_t header_limit = 20000;
  uint64_t fill_limit = 20000;
  uint64_t hold_limit = 20000;
  uint64_t trailer_limit = 20000;
  // Cycles of the pattern loop without a word taken
  uint64_t loop_limit = 20000;
  // Abort in the cycle after a bad record shows, as a sequencer may, instead of at the
  // first shift period of its pass
  bool abort_on_bad_record = false;
  // Cycles from an abort to the end of the session (restore)
  int clear_delay = 8;
  // Cycles from the trailer verdict to the end of the session, as the sequencer's CHECK
  uint64_t check_cycles = 0;
};

enum class Stage { kIdle, kHeader, kFill, kLoop, kTrailer, kAborting, kEnding, kDone };

// An address as first offered: the edge whose cycle first showed it
struct Offer {
  uint64_t edge = 0;
  uint64_t addr = 0;
  int beats = 0;
  uint64_t handshake_edge = 0;
};

// What one session did at the unit's ports
struct SessionLog {
  uint64_t start_edge = 0;
  uint64_t header_edge = 0;
  uint64_t fill_edge = 0;
  uint64_t loop_end_edge = 0;
  uint64_t trailer_edge = 0;
  uint64_t end_edge = 0;
  uint64_t abort_edge = 0;
  bool header_done = false;
  bool header_ok = false;
  uint32_t frame_patterns = 0;
  uint32_t frame_length = 0;
  uint32_t frame_init = 0;
  uint32_t frame_entries = 0;
  bool filled = false;
  std::vector<uint16_t> words;
  std::vector<uint64_t> word_edges;
  uint64_t requests = 0;
  // Skipped periods: requests without a word, and first shift periods held for the
  // record check (holds)
  uint64_t skips = 0;
  uint64_t holds = 0;
  int passes_done = 0;
  bool record_bad = false;
  int record_bad_pass = -1;
  bool trailer_done = false;
  bool trailer_ok = false;
  uint32_t golden_cluster = 0;
  uint32_t golden_shared = 0;
  int unit_aborts = 0;
  uint64_t unit_abort_edge = 0;
  int errors = 0;
  uint64_t error_edge = 0;
  // Outputs raised after the session had stopped
  int after_stop = 0;
  std::string after_stop_text;
  uint32_t error_cause = 0;
  uint64_t error_addr = 0;
  bool timed_out = false;
  std::string timeout_stage;
  bool aborted = false;
  bool ended = false;
};

class Bench {
 public:
  Bench(TestContext& test, const AxiSlaveConfig& axi = {})
      : test_(test), context_(std::make_unique<VerilatedContext>()), slave_(with_fail_fast(axi)) {
    context_->randReset(2);
    context_->randSeed(static_cast<int>(1 + test.seed() % 0x7FFFFFFEull));
    std::vector<const char*> argv{"wkl_fetch_tests"};
    for (const std::string& arg : test.args()) argv.push_back(arg.c_str());
    context_->commandArgs(static_cast<int>(argv.size()), argv.data());
    context_->fatalOnError(false);
    trace_ = test.has_arg("+fetch_trace");
    top_ = std::make_unique<Vwkl_fetch_tb>(context_.get(), "top");
    // Both resets are low from time 0. A flop whose random initial value already holds
    // its reset net low sees no falling edge, so it takes its reset value only on the
    // first clock edge. The bound checkers are off until that edge has passed, because
    // before it they would judge random values that the hardware never shows.
    top_->clk = 0;
    top_->rst_n = 0;
    top_->rst_axi_n = 0;
    context_->assertOn(false);
    slave_.set_reset(true);
    top_->seq_fetch_start = 0;
    top_->seq_fetch_abort = 0;
    top_->seq_fetch_clear = 0;
    top_->decomp_request = 0;
    top_->occ_fetch_skip = 0;
    set_registers(Registers());
    top_->eval();
    if (trace_) print_ports();
    step();
    context_->assertOn(true);
    for (int cycle = 0; cycle < 2; ++cycle) step();
    top_->rst_n = 1;
    bus_reset(false);
    for (int cycle = 0; cycle < 4; ++cycle) step();
  }

  ~Bench() {
    if (!top_) return;
    top_->final();
#if VM_COVERAGE
    // Each test runs in a process of its own, so each writes a file named after it
    static int written = 0;
    std::string file = context_->coverageFilename();
    const std::string suffix = "_" + test_.name() + (written > 0 ? "_" + std::to_string(written) : "");
    const auto dot = file.rfind(".dat");
    file = dot == std::string::npos ? file + suffix : file.insert(dot, suffix);
    ++written;
    context_->coveragep()->write(file);
#endif
  }

  // The monitor stops the test at the first breach, at its edge
  static AxiSlaveConfig with_fail_fast(AxiSlaveConfig config) {
    config.fail_fast = true;
    return config;
  }

  Vwkl_fetch_tb& top() { return *top_; }
  AxiReadSlave& slave() { return slave_; }
  TestContext& test() { return test_; }
  uint64_t edge() const { return edge_; }
  const SessionLog& log() const { return log_; }
  Stage stage() const { return stage_; }
  FrameTiming& timing() { return timing_; }

  void set_registers(const Registers& regs) {
    regs_ = regs;
    top_->cfg_single_pulse = regs.single_pulse;
    top_->cfg_pe_force_capture = regs.pe_force_capture;
    top_->cfg_capture_enable = regs.capture_enable;
    top_->cfg_macro_bound = regs.macro_bound;
    top_->cfg_static_mask_cluster = regs.static_mask_cluster;
    top_->cfg_static_mask_shared = regs.static_mask_shared;
    for (int word = 0; word < 12; ++word) top_->cfg_windows[word] = 0;
    for (int entry = 0; entry < 16; ++entry) {
      for (int bit = 0; bit < 24; ++bit) {
        if (!((regs.windows[entry] >> bit) & 1)) continue;
        const int index = 24 * entry + bit;
        top_->cfg_windows[index / 32] |= 1u << (index % 32);
      }
    }
    top_->cfg_noise = regs.noise;
    top_->image_base = regs.base;
    top_->image_size = regs.size;
    top_->image_cache = regs.cache;
    top_->image_prot = regs.prot;
  }

  // Reset pins, asserted at once between edges and released before the next one
  void core_reset(bool asserted) {
    top_->rst_n = !asserted;
    if (asserted) {
      top_->seq_fetch_start = 0;
      top_->seq_fetch_abort = 0;
      top_->seq_fetch_clear = 0;
      top_->decomp_request = 0;
      top_->occ_fetch_skip = 0;
      if (stage_ != Stage::kIdle && stage_ != Stage::kDone) {
        log_.aborted = true;
        log_.ended = true;
        log_.end_edge = edge_;
        stage_ = Stage::kDone;
      }
    }
    top_->eval();
  }
  void bus_reset(bool asserted) {
    if (!asserted && !top_->rst_axi_n) bus_release_edge_ = edge_;
    if (asserted && top_->rst_axi_n) bus_fall_edge_ = edge_;
    if (asserted) {
      bus_release_edge_ = kNever;
      offer_open_ = false;
    }
    top_->rst_axi_n = !asserted;
    slave_.set_reset(asserted);
    top_->eval();
  }

  // Addresses offered since the bench began, and the breaches of the drain rules
  const std::vector<Offer>& offers() const { return offers_; }
  int drain_errors() const { return drain_errors_; }
  const std::string& first_drain_error() const { return first_drain_error_; }
  // The bus monitor and the drain rules, for the end of every test
  void check_bus() const {
    slave_.check(test_);
    if (drain_errors_ != 0)
      test_.fail(std::to_string(drain_errors_) + " breaches of the drain rules, first: " + first_drain_error_);
  }

  // Per-edge hook, after the stand-in, for tests that watch or poke the pins
  void set_hook(std::function<void(Bench&)> hook) { hook_ = std::move(hook); }

  // One core cycle. The inputs of the cycle are those left by the previous edge's
  // stand-in step; the outputs sampled before the edge are what that edge takes.
  void step(uint64_t cycles = 1) {
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
      const AxiSlavePins& bus = slave_.outputs();
      top_->arready = bus.arready;
      top_->rvalid = bus.rvalid;
      top_->rdata = bus.rdata;
      top_->rresp = bus.rresp;
      top_->rlast = bus.rlast;
      top_->rid = bus.rid;
      top_->clk = 0;
      top_->eval();

      AxiMasterPins pins;
      pins.arvalid = top_->arvalid;
      pins.araddr = top_->araddr;
      pins.arlen = top_->arlen;
      pins.arsize = top_->arsize;
      pins.arburst = top_->arburst;
      pins.arid = top_->arid;
      pins.arcache = top_->arcache;
      pins.arprot = top_->arprot;
      pins.rready = top_->rready;
      // The first edge takes the random initial state into reset, so its pins are not
      // judged (see the constructor)
      if (edge_ == 0) pins = AxiMasterPins();
      track_offers(pins, bus);
      before_edge();
      slave_.tick(pins);

      top_->clk = 1;
      top_->eval();
      ++edge_;
      if (context_->gotError()) test_.fail("assertion failed at edge " + std::to_string(edge_) + ", see the log");
      check_drain();
      if (edge_ > edge_limit_) test_.fail("bench watchdog: edge " + std::to_string(edge_));
      after_edge();
      if (trace_) print_ports();
      if (hook_) hook_(*this);
    }
  }

  bool step_until(const std::function<bool()>& condition, uint64_t max_cycles) {
    for (uint64_t cycle = 0; cycle < max_cycles; ++cycle) {
      if (condition()) return true;
      step();
    }
    return condition();
  }

  void set_edge_limit(uint64_t limit) { edge_limit_ = limit; }

  // Session stand-in. The start is high in the next cycle and taken at the edge that
  // ends it.
  void start() {
    // A clear or abort still due in the next cycle must be taken first
    if (top_->seq_fetch_clear || top_->seq_fetch_abort) step();
    if (top_->drain_busy || top_->bus_reset_status) test_.fail("bench: start while the start rules refuse it");
    log_ = SessionLog();
    late_error_allowed_ = false;
    stage_ = Stage::kHeader;
    wait_ = 0;
    top_->seq_fetch_start = 1;
    log_.start_edge = edge_ + 1;
    top_->eval();
  }

  // Aborts the running session from the next cycle, as the sequencer does on any abort
  void abort() {
    if (stage_ == Stage::kIdle || stage_ == Stage::kDone || stage_ == Stage::kAborting || stage_ == Stage::kEnding)
      return;
    begin_abort();
  }

  bool running() const { return stage_ != Stage::kIdle && stage_ != Stage::kDone; }

  // Ends a session that a failed check left running, so that the next case starts clean
  void settle() {
    if (!running()) return;
    abort();
    step_until([&] { return !running(); }, 1000);
    step(2);
    drain(100000);
  }

  // Runs the session to its end
  const SessionLog& run(uint64_t max_cycles = 2'000'000) {
    if (stage_ == Stage::kIdle || stage_ == Stage::kDone) start();
    if (!step_until([&] { return !running(); }, max_cycles)) test_.fail("session did not end");
    // Pulses raised on the edge that stopped the unit are seen in the cycles after it
    step(2);
    return log_;
  }

  // Steps until the bus reset status has risen and fallen again. The status is two edges
  // late in rising, so a test that only waits for it to read 0 can start too early.
  bool leave_bus_reset(uint64_t max_cycles = 20) {
    return step_until([&] { return bool(top_->bus_reset_status); }, max_cycles) &&
           step_until([&] { return !top_->bus_reset_status; }, max_cycles);
  }

  // Waits until nothing is offered or owed and the drain stage is out of bus reset,
  // which is when the start rules let a stored-pattern session start
  bool drain(uint64_t max_cycles = 100000) {
    return step_until(
        [&] { return !top_->drain_busy && !top_->bus_reset_status && slave_.beats_owed() == 0 && !top_->arvalid; },
        max_cycles);
  }

 private:
  // Inputs for the cycle after this edge are set in after_edge(); here the edge's own
  // handshakes on the stand-in's side are taken.
  void before_edge() {
    const bool available = top_->word_available;
    const uint16_t word = top_->word;

    // Pulses and levels of this cycle were set on the edge before it
    const uint64_t set_edge = edge_;
    if (top_->fetch_abort) {
      ++log_.unit_aborts;
      if (log_.unit_abort_edge == 0) log_.unit_abort_edge = set_edge;
    }
    if (top_->regs_error) {
      ++log_.errors;
      if (log_.error_edge == 0) {
        log_.error_edge = set_edge;
        log_.error_cause = top_->regs_cause;
        log_.error_addr = top_->regs_bad_addr;
      }
    }
    if (top_->record_checked && top_->record_bad && !log_.record_bad && set_edge > log_.start_edge) {
      log_.record_bad = true;
      log_.record_bad_pass = stage_ == Stage::kLoop ? pass_ : -1;
    }

    // Once stopped by an abort or the end, the unit offers no word from the stop edge on,
    // and raises no pulse and no HEADER_OK after it. An error found on the stop edge
    // itself is recorded. When the stop is an abort, that includes an error response
    // accepted on it and a bad record or trailer verdict registered on it, whose error
    // pulse comes one edge later. The verdicts to the sequencer may still settle, since
    // nothing takes them then.
    const uint64_t stop = log_.abort_edge != 0 ? log_.abort_edge : log_.end_edge;
    if (stop != 0 && set_edge == stop) late_error_allowed_ = log_.abort_edge == stop && error_found_on(stop);
    const bool word_late = stop != 0 && set_edge >= stop && available;
    const bool pulse_late = stop != 0 && ((set_edge > stop && top_->fetch_abort) ||
                                          (set_edge > stop + (late_error_allowed_ ? 1 : 0) && top_->regs_error));
    const bool verdict_late = stop != 0 && set_edge > stop && top_->regs_header_ok && !header_ok_before_;
    if (word_late || pulse_late || verdict_late) {
      if (log_.after_stop++ == 0)
        log_.after_stop_text = "edge " + std::to_string(set_edge) + ": " +
                               (word_late      ? "word available"
                                : pulse_late   ? (top_->fetch_abort ? "abort pulse" : "image error pulse")
                                               : "HEADER_OK raised") +
                               " after the session stopped on edge " + std::to_string(stop);
    }
    header_ok_before_ = top_->regs_header_ok;
    record_bad_before_ = top_->record_checked && top_->record_bad;
    trailer_done_before_ = top_->trailer_done;

    if (top_->decomp_request) {
      ++log_.requests;
      if (available) {
        log_.words.push_back(word);
        log_.word_edges.push_back(edge_ + 1);
        taken_ = true;
        idle_ = 0;
      } else {
        ++log_.skips;
        taken_ = false;
      }
    }
  }

  // An image error whose evidence the unit registered on this edge: an error response
  // accepted on it, or a bad record or trailer verdict that rose on it
  bool error_found_on(uint64_t edge) const {
    for (auto beat = slave_.beats().rbegin(); beat != slave_.beats().rend() && beat->edge >= edge; ++beat)
      if (beat->edge == edge && beat->resp >= kAxiSlverr) return true;
    const bool record = top_->record_checked && top_->record_bad && !record_bad_before_;
    const bool trailer = top_->trailer_done && !top_->trailer_ok && !trailer_done_before_;
    return record || trailer;
  }

  // The abort is high in the next cycle and taken at the edge that ends it
  void begin_abort() {
    log_.aborted = true;
    log_.abort_edge = edge_ + 1;
    stage_ = Stage::kAborting;
    wait_ = 1;
    top_->seq_fetch_abort = 1;
    top_->decomp_request = 0;
    top_->occ_fetch_skip = 0;
    top_->eval();
  }

  void finish_with_clear() {
    stage_ = Stage::kEnding;
    wait_ = 0;
  }

  void track_offers(const AxiMasterPins& pins, const AxiSlavePins& bus) {
    if (pins.arvalid && !offer_open_) {
      offers_.push_back({edge_ + 1, pins.araddr, int(pins.arlen) + 1, 0});
      offer_open_ = true;
    }
    if (pins.arvalid && bus.arready) {
      offer_open_ = false;
      if (!offers_.empty()) offers_.back().handshake_edge = edge_ + 1;
    }
  }

  // One line per edge with +fetch_trace: the ports after the edge and the stand-in's
  // inputs for the next cycle
  void print_ports() const {
    const Vwkl_fetch_tb& t = *top_;
    std::printf(
        "edge %llu stage %d in %d%d%d%d%d | hdr %d%d fill %d rec %d%d word %d %04x trl %d%d abort %d err %d cause %d "
        "addr %llx | ar %d %llx %d rv %d busy %d owed %d\n",
        static_cast<unsigned long long>(edge_), int(stage_), t.seq_fetch_start, t.seq_fetch_abort, t.seq_fetch_clear,
        t.decomp_request, t.occ_fetch_skip, t.header_done, t.header_ok, t.filled, t.record_checked, t.record_bad,
        t.word_available,
        unsigned(t.word), t.trailer_done, t.trailer_ok, t.fetch_abort, t.regs_error, int(t.regs_cause),
        static_cast<unsigned long long>(t.regs_bad_addr), t.arvalid, static_cast<unsigned long long>(t.araddr),
        int(t.arlen), int(slave_.outputs().rvalid), t.drain_busy, slave_.beats_owed());
  }

  void drain_error(const std::string& text) {
    if (drain_errors_++ == 0) first_drain_error_ = "edge " + std::to_string(edge_) + ": " + text;
  }

  // After each edge. Let rst_axi_n fall after edge F - 1 and rise after edge R. The drain
  // stage is in reset through edge R + 2, and from edge R + 3 on RREADY is high. The bus
  // reset status and the drain flag pass two-flop synchronizers, so on edges F and F + 1
  // they are free. After that the status is high through edge R + 3 and low from R + 4,
  // and the drain flag is low while the drain stage is in reset. Out of reset the drain
  // flag is high on every edge after which an address is offered or a beat is owed, and
  // on the two edges after that one.
  void check_drain() {
    const bool pin_low = !top_->rst_axi_n;
    const bool released = !pin_low && bus_release_edge_ != kNever;
    const bool out_of_reset = released && edge_ >= bus_release_edge_ + 3;
    const bool settling = edge_ <= bus_fall_edge_ + 2;
    const bool busy = out_of_reset && (top_->arvalid || slave_.beats_owed() > 0);
    const bool flag = busy || busy_before_[0] || busy_before_[1];
    busy_before_[1] = busy_before_[0];
    busy_before_[0] = busy;
    const bool status = !released || edge_ <= bus_release_edge_ + 3;
    if (!settling && bool(top_->bus_reset_status) != status)
      drain_error(std::string("bus reset status ") + (top_->bus_reset_status ? "high" : "low") + " " +
                  (pin_low ? "with rst_axi_n low" : "on edge R + " + std::to_string(edge_ - bus_release_edge_)));
    if (!settling && bool(top_->drain_busy) != flag)
      drain_error(std::string("drain busy ") + (top_->drain_busy ? "high" : "low") + " with ARVALID " +
                  std::to_string(int(top_->arvalid)) + " and " + std::to_string(slave_.beats_owed()) +
                  " beats owed" + (out_of_reset ? "" : " in the bus reset"));
    if (!out_of_reset) {
      if (top_->arvalid || top_->rready) drain_error("ARVALID or RREADY high before the drain stage leaves reset");
      return;
    }
    if (!top_->rready) drain_error("RREADY low outside the bus reset");
  }

  bool timeout(uint64_t limit, const char* what) {
    if (++wait_ <= limit) return false;
    log_.timed_out = true;
    log_.timeout_stage = what;
    begin_abort();
    return true;
  }

  // Frame position inside the loop
  enum class Slot { kMask, kInit, kHold, kShift, kUnload, kCapture };

  void enter_pass(int pass) {
    pass_ = pass;
    index_ = 0;
    slot_ = Slot::kMask;
    if (2 * frame_entries_ == 0) next_slot();
    phase_ = 0;
  }

  void next_slot() {
    index_ = 0;
    const bool last = pass_ == frame_patterns_;
    switch (slot_) {
      case Slot::kMask:
        slot_ = last ? Slot::kHold : Slot::kInit;
        break;
      case Slot::kInit:
        slot_ = Slot::kHold;
        break;
      case Slot::kHold:
        slot_ = last ? Slot::kUnload : Slot::kShift;
        break;
      case Slot::kShift:
        slot_ = Slot::kCapture;
        break;
      case Slot::kUnload:
      case Slot::kCapture:
        break;
    }
    if (slot_ == Slot::kMask && 2 * frame_entries_ == 0) next_slot();
    if (slot_ == Slot::kInit && frame_init_ == 0) next_slot();
  }

  // One cycle of the pattern loop
  void loop_cycle() {
    top_->decomp_request = 0;
    top_->occ_fetch_skip = 0;
    // A period needing a word raised its request in its first cycle; its outcome is known
    // now, at the edge that ended that cycle
    if (requested_) {
      requested_ = false;
      if (taken_) {
        if (++index_ == period_count()) next_slot();
      }
    }
    if (phase_ > 0) {
      --phase_;
      return;
    }

    switch (slot_) {
      case Slot::kMask:
      case Slot::kInit:
      case Slot::kShift:
        top_->decomp_request = 1;
        requested_ = true;
        phase_ = timing_.period - 1;
        return;
      case Slot::kHold:
        // The first shift period waits for the record check, skipped whole as many times
        // as needed, each skip told to the unit for its count
        if (!top_->record_checked) {
          ++log_.holds;
          ++log_.skips;
          if (timeout(timing_.hold_limit / uint64_t(timing_.period), "record check")) return;
          top_->occ_fetch_skip = 1;
          phase_ = timing_.period - 1;
          return;
        }
        wait_ = 0;
        if (top_->record_bad) {
          log_.record_bad = true;
          log_.record_bad_pass = pass_;
          begin_abort();
          return;
        }
        next_slot();
        loop_cycle();
        return;
      case Slot::kUnload:
        // The final unload needs no words
        phase_ = timing_.period * frame_length_ - 1;
        slot_ = Slot::kCapture;
        pass_end_ = true;
        return;
      case Slot::kCapture:
        if (pass_end_) {
          log_.loop_end_edge = edge_;
          log_.passes_done = pass_ + 1;
          stage_ = Stage::kTrailer;
          wait_ = 0;
          return;
        }
        log_.passes_done = pass_ + 1;
        enter_pass(pass_ + 1);
        phase_ = timing_.capture - 1;
        return;
    }
  }

  int period_count() const {
    switch (slot_) {
      case Slot::kMask:
        return 2 * frame_entries_;
      case Slot::kInit:
        return frame_init_;
      case Slot::kShift:
        return frame_length_;
      default:
        return 1;
    }
  }

  void after_edge() {
    top_->seq_fetch_start = 0;
    top_->seq_fetch_abort = 0;
    top_->seq_fetch_clear = 0;
    top_->occ_fetch_skip = 0;
    if (stage_ != Stage::kLoop) top_->decomp_request = 0;
    if (!top_->rst_n) return;

    // An image error that the unit raises aborts the session
    if (top_->fetch_abort && stage_ != Stage::kIdle && stage_ != Stage::kDone && stage_ != Stage::kAborting &&
        stage_ != Stage::kEnding)
      begin_abort();

    switch (stage_) {
      case Stage::kIdle:
      case Stage::kDone:
        break;
      case Stage::kHeader:
        if (top_->header_done) {
          log_.header_done = true;
          log_.header_ok = top_->header_ok;
          log_.header_edge = edge_;
          log_.frame_patterns = uint32_t(top_->frame_patterns_m1) + 1;
          log_.frame_length = uint32_t(top_->frame_shift_length_m1) + 1;
          log_.frame_init = top_->frame_init_cycles;
          log_.frame_entries = top_->frame_mask_entries;
          if (!log_.header_ok) {
            finish_with_clear();
            break;
          }
          frame_patterns_ = int(log_.frame_patterns);
          frame_length_ = int(log_.frame_length);
          frame_init_ = int(log_.frame_init);
          frame_entries_ = int(log_.frame_entries);
          stage_ = Stage::kFill;
          wait_ = 0;
        } else {
          timeout(timing_.header_limit, "header");
        }
        break;
      case Stage::kFill:
        if (top_->filled) {
          log_.filled = true;
          log_.fill_edge = edge_;
          stage_ = Stage::kLoop;
          idle_ = 0;
          requested_ = false;
          pass_end_ = false;
          enter_pass(0);
          loop_cycle();
        } else {
          timeout(timing_.fill_limit, "fill");
        }
        break;
      case Stage::kLoop:
        if (timing_.abort_on_bad_record && top_->record_checked && top_->record_bad) {
          log_.record_bad_pass = pass_;
          begin_abort();
          break;
        }
        if (++idle_ > timing_.loop_limit) {
          log_.timed_out = true;
          log_.timeout_stage = "next word";
          begin_abort();
          break;
        }
        loop_cycle();
        break;
      case Stage::kTrailer:
        if (top_->trailer_done) {
          if (!log_.trailer_done) {
            log_.trailer_done = true;
            log_.trailer_ok = top_->trailer_ok;
            log_.golden_cluster = top_->golden_cluster;
            log_.golden_shared = top_->golden_shared;
            log_.trailer_edge = edge_;
            wait_ = 0;
          }
          if (wait_++ >= timing_.check_cycles) finish_with_clear();
        } else {
          timeout(timing_.trailer_limit, "trailer");
        }
        break;
      case Stage::kAborting:
        top_->decomp_request = 0;
        if (++wait_ > uint64_t(timing_.clear_delay)) finish_with_clear();
        break;
      case Stage::kEnding:
        top_->decomp_request = 0;
        top_->seq_fetch_clear = 1;
        // The sequencer takes an abort that meets the end of CHECK, and the abort wins
        if (top_->fetch_abort && !log_.aborted) {
          log_.aborted = true;
          log_.abort_edge = edge_ + 1;
          top_->seq_fetch_abort = 1;
        }
        log_.end_edge = edge_ + 1;
        log_.ended = true;
        stage_ = Stage::kDone;
        break;
    }
    top_->eval();
  }

  static constexpr uint64_t kNever = ~0ull;

  TestContext& test_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vwkl_fetch_tb> top_;
  AxiReadSlave slave_;
  Registers regs_;
  FrameTiming timing_;
  std::function<void(Bench&)> hook_;
  bool trace_ = false;
  uint64_t edge_ = 0;
  uint64_t edge_limit_ = 20'000'000;

  Stage stage_ = Stage::kIdle;
  SessionLog log_;
  uint64_t wait_ = 0;
  int frame_patterns_ = 0;
  int frame_length_ = 0;
  int frame_init_ = 0;
  int frame_entries_ = 0;
  int pass_ = 0;
  int index_ = 0;
  Slot slot_ = Slot::kMask;
  int phase_ = 0;
  bool requested_ = false;
  bool taken_ = false;
  bool pass_end_ = false;
  uint64_t idle_ = 0;
  bool header_ok_before_ = false;
  bool record_bad_before_ = false;
  bool trailer_done_before_ = false;
  bool late_error_allowed_ = false;

  std::vector<Offer> offers_;
  bool offer_open_ = false;
  uint64_t bus_release_edge_ = kNever;
  uint64_t bus_fall_edge_ = 0;
  bool busy_before_[2] = {false, false};
  int drain_errors_ = 0;
  std::string first_drain_error_;
};

}  // namespace wkl::fetch
