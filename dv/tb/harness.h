// Verilator harness around wkl_lbist_insys, or wkl_lbist_hybrid when built with WKL_HYBRID
//
// Time runs on a PLL model: clk_core at 480 MHz and, in the hybrid build, TCK near
// 50 MHz with a slowly drifting period, asynchronous to the core. step() runs core
// cycles and every TCK edge that falls between them. TAP pins: set_tms(), set_tdi(),
// set_trst(), tdo(), tdo_en(). A TCK callback (add_tck_callback) runs right after each
// TCK edge and may change the TAP pins for the next one, and step_tck() runs until a
// TCK edge has passed. Tester channels: set_tester_channels() drives the input pins for
// the next core edge, and ports() shows the output channels and strobe. The AXI4 read
// master talks to an AXI read slave model (axi()), which is idle until a test loads an
// image, and whose protocol monitor fails the test at the first breach. The bus reset
// pin is set_bus_reset().
//
// Built with WKL_MBIST_TB, the design is the harness top (dv/tb/wkl_tb_insys.sv or
// wkl_tb_hybrid.sv) under the block's class name, with behavioural macros behind real
// collars on the memory BIST ports. Its tb_ ports are driven directly through dut().
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "axi_slave.h"
#include "env.h"
#include "test_registry.h"

class VerilatedContext;
class VerilatedFstC;
#ifdef WKL_HYBRID
class Vwkl_lbist_hybrid;
using WklTop = Vwkl_lbist_hybrid;
#else
class Vwkl_lbist_insys;
using WklTop = Vwkl_lbist_insys;
#endif

namespace wkl {

// Accelerator behaviour around the quiesce handshake
struct AccelConfig {
  // Cycles from the request rising to the acknowledge rising, drawn per request
  int ack_delay_min = 1;
  int ack_delay_max = 24;
  // Never acknowledge (quiesce timeout tests)
  bool ack_never = false;
  // Cycles the acknowledge stays high after the request falls, drawn from
  // ack_hold_min..ack_hold_max. The integration rule allows at most 16.
  int ack_hold_min = 0;
  int ack_hold_max = 15;
  // The acknowledge stays high after the request falls until this is cleared, which
  // breaks the integration rule
  bool ack_stuck = false;
  // Test pulses with isolation off are legal (compressed sessions with ISO_OFF)
  bool isolation_off_allowed = false;
};

// TCK of the PLL model, hybrid build only
struct TckConfig {
  bool running = true;
  // Nominal period, and the largest drift of each half period from it in parts per
  // million. The drift walks slowly, so the phase against clk_core keeps moving.
  uint64_t period_ps = 20000;
  int drift_ppm = 20000;
  // First rising edge, 0 draws it from the seed
  uint64_t first_edge_ps = 0;
};

struct HarnessOptions {
  // 0 takes the test's seed
  uint64_t seed = 0;
  uint64_t cycle_limit = 6'000'000;
  // Idle cycles between APB transfers, drawn from 0..apb_max_gap
  int apb_max_gap = 2;
  AccelConfig accel;
  TckConfig tck;
  // AXI read slave behind the block's read master
  AxiSlaveConfig axi;
  // Waveform, needs a build with TB_TRACE=1; +trace on the command line also sets it
  bool trace = false;
};

// Output and input values seen at one rising edge of clk_core. Partition and cluster
// vectors are bit masks, bit p for partition p.
struct PortSnapshot {
  uint64_t cycle = 0;
  bool rst_core_n = false;
  // Partitions whose clock pulsed at this edge
  uint32_t part_pulse = 0;
  // Values before the edge, as the partitions' flops see them
  uint32_t part_se_before = 0;
  uint32_t part_iso_before = 0;
  uint32_t part_wblock_before = 0;
  uint32_t part_rst_n_before = 0;
  uint32_t pe_clk_force_before = 0;
  // Values after the edge
  uint32_t part_se = 0;
  uint32_t part_rst_n = 0;
  uint32_t part_iso = 0;
  uint32_t part_macro_hold = 0;
  uint32_t part_macro_wblock = 0;
  uint32_t pe_clk_force = 0;
  bool quiesce_req = false;
  bool quiesce_ack = false;
  bool busy = false;
  bool irq = false;
  uint32_t fence = 0;
  uint32_t alarm = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  uint32_t acc_wrap_out = 0;
  uint32_t wrap_soc_out = 0;
  uint32_t soc_wrap_in = 0;
  uint32_t wrap_acc_in = 0;
  // Hybrid build: channel input pins before the edge, outputs after it
  uint16_t tester_in = 0;
  uint16_t tester_chan = 0;
  bool tester_strobe = false;
  // AXI4 read master before the edge, and the slave's pins that the edge took
  AxiMasterPins axi_master;
  AxiSlavePins axi_slave;
  bool rst_axi_n = true;
};

// One APB4 transfer. start_cycle 0 starts after a random idle gap, otherwise the setup
// phase is sampled at exactly that edge (cycle() counts edges).
struct ApbTransfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  uint64_t start_cycle = 0;
  // Results
  bool done = false;
  bool error = false;
  uint32_t rdata = 0;
  uint64_t setup_edge = 0;
  // The register file serves the access in the cycle before the one that completes it,
  // so a write takes effect at serve_edge, one edge before end_edge.
  uint64_t serve_edge = 0;
  uint64_t end_edge = 0;
};
using ApbHandle = std::shared_ptr<ApbTransfer>;

class Harness;

// Accelerator next to the block: answers the quiesce handshake, drives changing values
// into the wrappers and counts every breach of the integration and session rules.
class AcceleratorModel {
 public:
  AcceleratorModel(const AccelConfig& config, uint64_t seed);

  void configure(const AccelConfig& config) { config_ = config; }
  const AccelConfig& config() const { return config_; }

  // Rule breaches since the harness started or the last clear, the first 64 with their text.
  // A core reset keeps them.
  int errors() const { return errors_; }
  const std::vector<std::string>& messages() const { return messages_; }
  void clear_errors();

  bool ack() const { return ack_; }
  uint64_t requests() const { return requests_; }
  // Pulses seen per partition since the harness started or the last clear
  uint64_t shift_pulses(int partition) const { return shift_pulses_[partition]; }
  uint64_t capture_pulses(int partition) const { return capture_pulses_[partition]; }
  // Core edge of the last release of each partition's reset (0 if none)
  uint64_t reset_release_cycle(int partition) const { return release_cycle_[partition]; }

  // The functional-safe state at the last edge: every partition clock pulsed, scan
  // enable, isolation, macro and PE force controls low, resets released, wrappers
  // transparent, quiesce request and acknowledge low
  bool functional_safe() const { return functional_safe_; }
  // First edge of the current unbroken run of functional-safe edges (0 if not safe)
  uint64_t safe_since() const { return safe_since_; }

 private:
  friend class Harness;
  void reset();
  // Called after every rising edge with the ports seen there
  void observe(const PortSnapshot& ports);
  void error(uint64_t cycle, const std::string& text);

  AccelConfig config_;
  std::mt19937_64 random_;
  int errors_ = 0;
  std::vector<std::string> messages_;
  bool ack_ = false;
  bool request_seen_ = false;
  int ack_countdown_ = -1;
  int release_countdown_ = -1;
  uint64_t requests_ = 0;
  bool functional_safe_ = false;
  uint64_t safe_since_ = 0;
  // Session tracking
  std::array<bool, env::kPartitions> in_test_{};
  std::array<uint64_t, env::kPartitions> shift_pulses_{};
  std::array<uint64_t, env::kPartitions> capture_pulses_{};
  std::array<uint64_t, env::kPartitions> release_cycle_{};
  std::array<int, env::kPartitions> reset_pulses_{};
  bool hold_valid_ = false;
  uint32_t held_out_ = 0;
  std::vector<uint32_t> session_outputs_;
  uint32_t part_rst_n_last_ = 0x1FFFF;
  uint32_t released_mask_ = 0;
};

class Harness {
 public:
  Harness(const TestContext& test, const env::ChainSetup& setup = env::uniform_setup(256),
          const HarnessOptions& options = {});
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  // Design and time
  static constexpr bool kHybrid =
#ifdef WKL_HYBRID
      true;
#else
      false;
#endif
  WklTop& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  // Simulated time in picoseconds
  uint64_t time_ps() const { return time_fs_ / 1000; }
  uint64_t seed() const { return seed_; }
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // rst_core_n low for the given cycles, then high. The accelerator model and the chains
  // are reset too. Returns just after rst_core_n rises, before the next edge.
  void reset(int cycles = 4);
  // Reset pin level without cycles, for resets inside callbacks or transfers
  void set_reset(bool asserted);
  // Collar power-on resets, bit p asserts that of every collar in partition p at once
  void set_collar_por(uint32_t asserted);
  // Core cycles, each one rising edge
  void step(uint64_t cycles = 1);
  // Steps until condition holds after an edge; false after max_cycles without it
  bool step_until(const std::function<bool(const Harness&)>& condition, uint64_t max_cycles);

  // PLL and abort pin
  void drop_lock();
  void relock();
  bool pll_locked() const { return pll_lock_; }
  void set_abort_pin(bool level);

  // APB4. Blocking calls run cycles until the transfer ends.
  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, bool* error = nullptr);
  // Queued transfers run in order while step() runs
  ApbHandle queue_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, uint64_t start_cycle = 0);
  ApbHandle queue_read(uint32_t addr, uint64_t start_cycle = 0);
  void wait(const ApbHandle& transfer);
  bool apb_idle() const { return !apb_active_ && apb_queue_.empty(); }
  void set_apb_max_gap(int cycles) { apb_max_gap_ = cycles; }

  // Per-cycle hook, called after every edge once the chains and ports are updated.
  // It may change pins and queue transfers for the next edge, but must not step.
  int add_callback(std::function<void(Harness&)> callback);
  void remove_callback(int id);

  // Ports at the last edge
  const PortSnapshot& ports() const { return last_; }

  // TAP pins and TCK, hybrid build only (the calls fail the test in the in-system build).
  // set_trst(true) drives trst_n low at once, asynchronously to both clocks.
  void set_tms(bool level);
  void set_tdi(bool level);
  void set_trst(bool asserted);
  bool tdo() const;
  bool tdo_en() const;
  bool tck() const { return tck_level_; }
  // Rising TCK edges since the harness started
  uint64_t tck_rises() const { return tck_rises_; }
  void set_tck(const TckConfig& config);
  // Called right after every TCK edge with the new level. It may change the TAP pins
  // but must not step.
  int add_tck_callback(std::function<void(Harness&, bool rising)> callback);
  void remove_tck_callback(int id);
  // Runs core cycles until a TCK edge of the given polarity has passed. It returns at
  // the first core edge after it, well inside the TCK half period.
  void step_tck(bool rising = true, int edges = 1);

  // Tester channel input pins from the next core edge on, hybrid build only
  void set_tester_channels(uint16_t word);

  // AXI read slave model and the bus reset pin. set_bus_reset(true) drives rst_axi_n low
  // at once, asynchronously to clk_core, and resets the slave with it, as the interconnect
  // is reset. rst_core_n never touches either.
  AxiReadSlave& axi() { return axi_; }
  void set_bus_reset(bool asserted);
  bool bus_reset() const { return axi_reset_asserted_; }

  // Accelerator and chains
  AcceleratorModel& accel() { return accel_; }
  const env::ChainSetup& setup() const { return setup_; }
  // Changes faults or the whole setup between sessions (chains take their reset values)
  void set_setup(const env::ChainSetup& setup);
  void add_fault(const env::Fault& fault) { setup_.faults.push_back(fault); }
  void clear_faults() { setup_.faults.clear(); }
  const env::PartitionState& chains(int partition) const {
    normalize(partition);
    return chains_[partition];
  }
  env::PartitionState& chains(int partition) {
    normalize(partition);
    return chains_[partition];
  }

 private:
  void edge();
  void drive_scan_out(int partition);
  void shift_partition(int partition, const uint32_t* scan_in);
  void fill_lengths();
  void normalize(int partition) const;
  void apb_before_edge();
  void apb_after_edge(bool ready, uint32_t rdata, bool error);
  void start_trace(const std::string& name);
  void require_hybrid(const char* what) const;
  void run_tck_until(uint64_t time_fs);
  void tck_edge();
  void dump_trace();

  const TestContext& test_;
  uint64_t seed_;
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<WklTop> dut_;
  std::shared_ptr<VerilatedFstC> trace_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_;

  // PLL model, times in femtoseconds
  uint64_t time_fs_ = 0;
  uint64_t core_edge_fs_ = 0;
  TckConfig tck_config_;
  std::mt19937_64 tck_random_;
  bool tck_level_ = false;
  uint64_t next_tck_fs_ = 0;
  int64_t tck_drift_ppm_ = 0;
  uint64_t tck_rises_ = 0;
  std::vector<std::pair<int, std::function<void(Harness&, bool)>>> tck_callbacks_;
  bool trst_asserted_ = false;
  uint16_t tester_in_ = 0;

  bool pll_lock_ = true;
  bool abort_pin_ = false;
  bool reset_asserted_ = false;

  env::ChainSetup setup_;
  mutable std::array<env::PartitionState, env::kPartitions> chains_{};
  mutable std::array<int, env::kPartitions> heads_{};
  mutable std::array<bool, env::kPartitions> ring_{};
  std::array<std::array<int, env::kSharedChains>, env::kPartitions> lengths_{};
  env::XSource x_source_;
  std::array<bool, env::kPartitions> in_test_{};

  AcceleratorModel accel_;
  PortSnapshot last_;

  AxiReadSlave axi_;
  bool axi_reset_asserted_ = false;
  int axi_errors_seen_ = 0;

  std::deque<ApbHandle> apb_queue_;
  ApbHandle apb_current_;
  bool apb_active_ = false;
  bool apb_access_phase_ = false;
  int apb_gap_ = 0;
  int apb_max_gap_;

  std::vector<std::pair<int, std::function<void(Harness&)>>> callbacks_;
  int next_callback_id_ = 1;
  bool in_callback_ = false;
};

}  // namespace wkl
