// AXI4 read slave with a sparse memory and a protocol monitor on the master
#include "axi_slave.h"

#include <sstream>

namespace wkl {

namespace {

constexpr size_t kMaxMessages = 32;
constexpr uint64_t kPageBytes = 4096;
constexpr uint64_t kBeatBytes = 8;
constexpr uint8_t kBeatSize = 3;

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// Names the AR fields that differ, empty when none does
std::string request_change(const AxiMasterPins& before, const AxiMasterPins& now) {
  std::string text;
  auto compare = [&](const char* name, uint64_t a, uint64_t b) {
    if (a != b) text += std::string(text.empty() ? "" : ", ") + name + " " + hex(a) + " to " + hex(b);
  };
  compare("ARADDR", before.araddr, now.araddr);
  compare("ARLEN", before.arlen, now.arlen);
  compare("ARSIZE", before.arsize, now.arsize);
  compare("ARBURST", before.arburst, now.arburst);
  compare("ARID", before.arid, now.arid);
  compare("ARCACHE", before.arcache, now.arcache);
  compare("ARPROT", before.arprot, now.arprot);
  return text;
}

}  // namespace

AxiReadSlave::AxiReadSlave(const AxiSlaveConfig& config) : config_(config), random_(mix(config.seed ^ 0xA71ull)) {
  out_.arready = draw_arready();
}

bool AxiReadSlave::draw_arready() {
  if (int(queue_.size()) >= config_.capacity) return false;
  if (config_.arready_wait >= 0) return ar_waited_ >= config_.arready_wait;
  return int(random_() % 100) >= config_.arready_low_percent;
}

void AxiReadSlave::configure(const AxiSlaveConfig& config) {
  const bool reseed = config.seed != config_.seed;
  config_ = config;
  if (reseed) random_.seed(mix(config.seed ^ 0xA71ull));
}

// Memory
void AxiReadSlave::write_word(uint64_t addr, uint64_t value) { memory_[addr & ~(kBeatBytes - 1)] = value; }

uint64_t AxiReadSlave::read_word(uint64_t addr) const {
  const auto found = memory_.find(addr & ~(kBeatBytes - 1));
  return found != memory_.end() ? found->second : mix(addr ^ 0x5EEDull);
}

void AxiReadSlave::load(uint64_t base, const std::vector<uint64_t>& words) {
  for (size_t index = 0; index < words.size(); ++index) write_word(base + kBeatBytes * index, words[index]);
}

void AxiReadSlave::clear_memory() { memory_.clear(); }

void AxiReadSlave::set_error(uint64_t addr, uint8_t resp) { error_words_[addr & ~(kBeatBytes - 1)] = resp; }

void AxiReadSlave::clear_error(uint64_t addr) { error_words_.erase(addr & ~(kBeatBytes - 1)); }

void AxiReadSlave::clear_all_errors() { error_words_.clear(); }

void AxiReadSlave::clear_log() {
  bursts_.clear();
  beats_.clear();
}

void AxiReadSlave::clear_monitor() {
  errors_ = 0;
  messages_.clear();
}

void AxiReadSlave::error(const std::string& text) {
  ++errors_;
  const std::string line = "edge " + std::to_string(edge_) + ": " + text;
  if (messages_.size() < kMaxMessages) messages_.push_back(line);
  if (config_.fail_fast && errors_ == 1) throw TestFailure("AXI protocol: " + line);
}

void AxiReadSlave::check(const TestContext& test) const {
  if (errors_ != 0)
    test.fail("AXI monitor saw " + std::to_string(errors_) + " protocol breaches, first: " + messages_.front());
}

// Reset
void AxiReadSlave::set_reset(bool asserted) {
  if (asserted) {
    beats_dropped_ += uint64_t(beats_owed_);
    queue_.clear();
    beats_owed_ = 0;
    gap_until_ = 0;
    ar_pending_ = false;
    ar_waited_ = 0;
    out_ = AxiSlavePins();
  } else if (reset_) {
    out_ = AxiSlavePins();
    ar_waited_ = 0;
    out_.arready = draw_arready();
  }
  reset_ = asserted;
}

uint64_t AxiReadSlave::beat_data(uint64_t addr, uint8_t resp) {
  if (resp != kAxiOkay) return random_();
  const auto found = memory_.find(addr);
  if (found != memory_.end()) return found->second;
  ++unwritten_reads_;
  return mix(addr ^ 0x5EEDull);
}

// Rules on the master's side of the bus, at the edge about to be taken
void AxiReadSlave::monitor(const AxiMasterPins& in) {
  if (reset_) {
    if (in.arvalid) error("ARVALID high during the bus reset");
    return;
  }

  // An offered address stays until its handshake
  if (ar_pending_) {
    if (!in.arvalid)
      error("ARVALID fell before ARREADY, address " + hex(ar_last_.araddr));
    else if (const std::string change = request_change(ar_last_, in); !change.empty())
      error("AR payload changed before ARREADY: " + change);
  }

  // Every owed beat must find RREADY high
  if (beats_owed_ > 0 && !in.rready) error("RREADY low with " + std::to_string(beats_owed_) + " beats owed");

  if (!(in.arvalid && out_.arready)) return;

  // Burst rules at its handshake
  const uint64_t beats = uint64_t(in.arlen) + 1;
  const uint64_t bytes = beats * kBeatBytes;
  const std::string what = "burst at " + hex(in.araddr) + " of " + std::to_string(beats) + " beats";
  if (in.arsize != kBeatSize) error(what + ": ARSIZE " + std::to_string(in.arsize));
  if (in.arburst != kAxiBurstIncr) error(what + ": ARBURST " + std::to_string(in.arburst));
  if (in.arid != 0) error(what + ": ARID " + std::to_string(in.arid));
  if (int(beats) > config_.max_burst_beats) error(what + ": longer than " + std::to_string(config_.max_burst_beats));
  if (in.araddr % kBeatBytes != 0) error(what + ": not 8-byte aligned");
  if ((in.araddr % kPageBytes) + bytes > kPageBytes) error(what + ": crosses a 4 KB boundary");
  if (config_.window_size != 0 &&
      (in.araddr < config_.window_base || in.araddr + bytes > config_.window_base + config_.window_size))
    error(what + ": outside the window " + hex(config_.window_base) + " + " + hex(config_.window_size));
  if (config_.arcache >= 0 && in.arcache != config_.arcache) error(what + ": ARCACHE " + std::to_string(in.arcache));
  if (config_.arprot >= 0 && in.arprot != config_.arprot) error(what + ": ARPROT " + std::to_string(in.arprot));
}

void AxiReadSlave::tick(const AxiMasterPins& in) {
  ++edge_;
  monitor(in);
  if (reset_) return;
  const bool ar_handshake = in.arvalid && out_.arready;
  const bool r_handshake = out_.rvalid && in.rready;
  ar_pending_ = in.arvalid && !out_.arready;
  ar_last_ = in;
  ar_waited_ = ar_pending_ ? ar_waited_ + 1 : 0;

  if (r_handshake) {
    Burst& burst = queue_.front();
    beats_.push_back({edge_, burst.addr + kBeatBytes * uint64_t(burst.sent), out_.rdata, out_.rresp, out_.rlast});
    ++burst.sent;
    --beats_owed_;
    if (burst.sent == burst.beats) queue_.pop_front();
    gap_until_ = edge_ + 1;
    if (config_.gap_max > 0 && int(random_() % 100) < config_.gap_percent)
      gap_until_ += 1 + random_() % uint64_t(config_.gap_max);
  }

  if (ar_handshake) {
    Burst burst;
    burst.addr = in.araddr;
    burst.beats = int(in.arlen) + 1;
    uint64_t latency = uint64_t(config_.latency < 1 ? 1 : config_.latency);
    if (config_.latency_spread > 0) latency += random_() % uint64_t(config_.latency_spread + 1);
    burst.ready_edge = edge_ + latency;
    queue_.push_back(burst);
    beats_owed_ += burst.beats;
    bursts_.push_back({edge_, in.araddr, burst.beats, in.arcache, in.arprot});
    if (int(queue_.size()) > config_.max_bursts)
      error(std::to_string(queue_.size()) + " bursts owed, more than " + std::to_string(config_.max_bursts));
    if (beats_owed_ > config_.max_beats)
      error(std::to_string(beats_owed_) + " beats owed, more than " + std::to_string(config_.max_beats));
  }
  if (int(queue_.size()) > max_bursts_owed_) max_bursts_owed_ = int(queue_.size());
  if (beats_owed_ > max_beats_owed_) max_beats_owed_ = beats_owed_;

  next_outputs(r_handshake);
}

// Outputs for the cycle after this edge. A presented beat stays until its handshake.
void AxiReadSlave::next_outputs(bool beat_taken) {
  out_.arready = draw_arready();
  out_.rid = 0;
  if (out_.rvalid && !beat_taken) return;
  out_.rvalid = false;
  out_.rdata = 0;
  out_.rresp = kAxiOkay;
  out_.rlast = false;
  if (config_.silent || queue_.empty()) return;
  const Burst& burst = queue_.front();
  const uint64_t next = edge_ + 1;
  if (next < burst.ready_edge) return;
  if (next < gap_until_) {
    ++gap_edges_;
    return;
  }
  const uint64_t addr = burst.addr + kBeatBytes * uint64_t(burst.sent);
  const auto error_word = error_words_.find(addr);
  out_.rresp = error_word != error_words_.end() ? error_word->second : kAxiOkay;
  out_.rdata = beat_data(addr, out_.rresp);
  out_.rlast = burst.sent + 1 == burst.beats;
  out_.rvalid = true;
}

}  // namespace wkl
