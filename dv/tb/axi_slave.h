// AXI4 read slave with a sparse memory and a protocol monitor on the master
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "test_registry.h"

namespace wkl {

// Master's signals, as seen just before a rising edge
struct AxiMasterPins {
  bool arvalid = false;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  uint8_t arid = 0;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

// Slave's signals, held from one rising edge to the next
struct AxiSlavePins {
  bool arready = false;
  bool rvalid = false;
  uint64_t rdata = 0;
  uint8_t rresp = 0;
  bool rlast = false;
  uint8_t rid = 0;
};

constexpr uint8_t kAxiOkay = 0;
constexpr uint8_t kAxiSlverr = 2;
constexpr uint8_t kAxiDecerr = 3;
constexpr uint8_t kAxiBurstIncr = 1;

struct AxiSlaveConfig {
  uint64_t seed = 1;
  // Edges from the address handshake to the earliest handshake of the first beat, plus a
  // random extra of 0..latency_spread per burst
  int latency = 1;
  int latency_spread = 0;
  // Before each beat, a gap of 1..gap_max cycles with RVALID low, with this chance
  int gap_percent = 0;
  int gap_max = 0;
  // Chance that ARREADY is low in a cycle
  int arready_low_percent = 0;
  // When 0 or more, ARREADY is low until ARVALID has been high for this many edges, so
  // the handshake of an address first offered before edge e is at edge e + arready_wait.
  // arready_low_percent is then ignored.
  int arready_wait = -1;
  // Bursts the slave takes before it holds ARREADY low. This is the interconnect's
  // depth, set above the master's limit so that the monitor sees a breach.
  int capacity = 64;
  // Takes addresses and returns no data while set. Clearing it lets the owed beats go.
  bool silent = false;

  // Master's limits, checked by the monitor
  int max_bursts = 8;
  int max_beats = 128;
  int max_burst_beats = 16;
  // Bursts must stay inside [window_base, window_base + window_size) when window_size is
  // not 0
  uint64_t window_base = 0;
  uint64_t window_size = 0;
  // Expected ARCACHE and ARPROT, -1 for any
  int arcache = -1;
  int arprot = -1;
  // Throw at the first breach instead of only counting it. Later breaches are counted,
  // so that a test can go on to its end and report them all.
  bool fail_fast = false;
};

struct AxiBurstRecord {
  uint64_t edge = 0;
  uint64_t addr = 0;
  int beats = 0;
  uint8_t cache = 0;
  uint8_t prot = 0;
};

struct AxiBeatRecord {
  uint64_t edge = 0;
  uint64_t addr = 0;
  uint64_t data = 0;
  uint8_t resp = kAxiOkay;
  bool last = false;
};

// Call order per core cycle: drive outputs() into the design, evaluate it with the clock
// low, read its pins into AxiMasterPins, then tick() and raise the clock. tick() takes
// the handshakes of that edge and sets outputs() for the next cycle. The bus reset is
// asserted asynchronously by set_reset(true), which drops every owed beat and clears the
// outputs at once, and released by set_reset(false) before an edge.
class AxiReadSlave {
 public:
  explicit AxiReadSlave(const AxiSlaveConfig& config = {});

  // Takes effect from the next edge. Memory, owed beats and the logs stay.
  void configure(const AxiSlaveConfig& config);
  const AxiSlaveConfig& config() const { return config_; }
  void set_silent(bool silent) { config_.silent = silent; }
  void set_latency(int latency) { config_.latency = latency; }

  // Sparse memory of 64-bit words, byte addresses 8-byte aligned. A word never written
  // reads as a fixed hash of its address, and the read is counted.
  void write_word(uint64_t addr, uint64_t value);
  uint64_t read_word(uint64_t addr) const;
  void load(uint64_t base, const std::vector<uint64_t>& words);
  void clear_memory();
  // The beat that reads this word answers with resp (SLVERR or DECERR)
  void set_error(uint64_t addr, uint8_t resp);
  void clear_error(uint64_t addr);
  void clear_all_errors();

  // Pins
  const AxiSlavePins& outputs() const { return out_; }
  void set_reset(bool asserted);
  bool in_reset() const { return reset_; }
  void tick(const AxiMasterPins& in);

  // Edges ticked since construction
  uint64_t edges() const { return edge_; }
  int bursts_owed() const { return int(queue_.size()); }
  int beats_owed() const { return beats_owed_; }
  int max_bursts_owed() const { return max_bursts_owed_; }
  int max_beats_owed() const { return max_beats_owed_; }
  uint64_t unwritten_reads() const { return unwritten_reads_; }
  uint64_t beats_dropped() const { return beats_dropped_; }
  // Edges at which RVALID was low with a beat owed and its latency passed
  uint64_t gap_edges() const { return gap_edges_; }

  // Handshakes since the last clear_log()
  const std::vector<AxiBurstRecord>& bursts() const { return bursts_; }
  const std::vector<AxiBeatRecord>& beats() const { return beats_; }
  void clear_log();

  // Protocol monitor
  int errors() const { return errors_; }
  const std::vector<std::string>& messages() const { return messages_; }
  void clear_monitor();
  // Fails the test on any breach seen so far
  void check(const TestContext& test) const;

 private:
  struct Burst {
    uint64_t addr = 0;
    int beats = 0;
    int sent = 0;
    uint64_t ready_edge = 0;
  };

  void monitor(const AxiMasterPins& in);
  void error(const std::string& text);
  void next_outputs(bool beat_taken);
  bool draw_arready();
  uint64_t beat_data(uint64_t addr, uint8_t resp);

  AxiSlaveConfig config_;
  std::mt19937_64 random_;
  std::map<uint64_t, uint64_t> memory_;
  std::map<uint64_t, uint8_t> error_words_;
  AxiSlavePins out_;
  bool reset_ = false;
  uint64_t edge_ = 0;

  std::deque<Burst> queue_;
  int beats_owed_ = 0;
  int max_bursts_owed_ = 0;
  int max_beats_owed_ = 0;
  uint64_t gap_until_ = 0;
  uint64_t unwritten_reads_ = 0;
  uint64_t beats_dropped_ = 0;
  uint64_t gap_edges_ = 0;

  // Address channel as last seen, for the stability rule
  bool ar_pending_ = false;
  AxiMasterPins ar_last_;
  int ar_waited_ = 0;

  std::vector<AxiBurstRecord> bursts_;
  std::vector<AxiBeatRecord> beats_;
  int errors_ = 0;
  std::vector<std::string> messages_;
};

}  // namespace wkl
