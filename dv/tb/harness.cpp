// Verilator harness around either build's top
#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <sstream>

#ifdef WKL_HYBRID
#include "Vwkl_lbist_hybrid.h"
#else
#include "Vwkl_lbist_insys.h"
#endif
#include "macro_store.h"
#include "verilated.h"
#ifdef WKL_TRACE
#include "verilated_fst_c.h"
#endif

namespace wkl {

namespace {

constexpr uint32_t kAllPartitions = (1u << env::kPartitions) - 1;
constexpr int kResetHoldCycles = 8;
constexpr int kResetStaggerCycles = 4;
constexpr int kMaxMessages = 64;

// 480 MHz, in femtoseconds
constexpr uint64_t kCorePeriodFs = 2083333;
constexpr uint64_t kCoreHalfPeriodFs = kCorePeriodFs / 2;

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

}  // namespace

// Accelerator model

AcceleratorModel::AcceleratorModel(const AccelConfig& config, uint64_t seed)
    : config_(config), random_(seed ^ 0xACCE1ull) {}

void AcceleratorModel::clear_errors() {
  errors_ = 0;
  messages_.clear();
  shift_pulses_.fill(0);
  capture_pulses_.fill(0);
}

void AcceleratorModel::error(uint64_t cycle, const std::string& text) {
  ++errors_;
  if (static_cast<int>(messages_.size()) < kMaxMessages)
    messages_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void AcceleratorModel::reset() {
  ack_ = false;
  request_seen_ = false;
  ack_countdown_ = -1;
  release_countdown_ = -1;
  in_test_.fill(false);
  reset_pulses_.fill(0);
  hold_valid_ = false;
  session_outputs_.clear();
  part_rst_n_last_ = kAllPartitions;
  released_mask_ = 0;
}

void AcceleratorModel::observe(const PortSnapshot& ports) {
  const uint64_t cycle = ports.cycle;
  const bool transparent = ports.wrap_soc_out == ports.acc_wrap_out && ports.wrap_acc_in == ports.soc_wrap_in;

  // Functional-safe state
  functional_safe_ = ports.rst_core_n && ports.part_pulse == kAllPartitions && ports.part_se == 0 &&
                     ports.part_iso == 0 && ports.part_macro_hold == 0 && ports.part_macro_wblock == 0 &&
                     ports.pe_clk_force == 0 && ports.part_rst_n == kAllPartitions && transparent &&
                     !ports.quiesce_req && !ports.quiesce_ack;
  if (!functional_safe_)
    safe_since_ = 0;
  else if (safe_since_ == 0)
    safe_since_ = cycle;

  // Reset values, and the accelerator is reset with the block
  if (!ports.rst_core_n) {
    if (ports.part_se != 0 || ports.part_iso != 0 || ports.part_macro_hold != 0 || ports.part_macro_wblock != 0 ||
        ports.pe_clk_force != 0 || ports.part_rst_n != kAllPartitions || ports.quiesce_req || !transparent ||
        ports.part_pulse != kAllPartitions)
      error(cycle, "partition-facing output not at its reset value during core reset");
    reset();
    return;
  }

  // Functional operation outside a session
  if (!ports.busy) {
    if (ports.part_se != 0) error(cycle, "scan enable high outside a session, se " + hex(ports.part_se));
    if (ports.part_iso != 0 || ports.part_macro_hold != 0 || ports.part_macro_wblock != 0 || ports.pe_clk_force != 0)
      error(cycle, "test control high outside a session");
    if (ports.part_rst_n != kAllPartitions) error(cycle, "partition reset asserted outside a session");
    if (ports.part_pulse != kAllPartitions)
      error(cycle, "partition clock stopped outside a session, pulses " + hex(ports.part_pulse));
    if (ports.quiesce_req) error(cycle, "quiesce request high outside a session");
    if (!transparent) error(cycle, "wrappers not transparent outside a session");
    session_outputs_.clear();
    hold_valid_ = false;
    released_mask_ = 0;
      in_test_.fill(false);
  } else if (!hold_valid_ && session_outputs_.size() < (1u << 20)) {
    session_outputs_.push_back(ports.acc_wrap_out);
  }

  // Scan and capture pulses
  for (int partition = 0; partition < env::kPartitions; ++partition) {
    const uint32_t bit = 1u << partition;
    if ((ports.part_se_before & bit) && (ports.part_rst_n_before & bit)) in_test_[partition] = true;
    const bool pulse = ports.part_pulse & bit;
    const bool shift = pulse && (ports.part_se_before & bit);
    const bool capture = pulse && !shift && in_test_[partition] && (ports.part_rst_n_before & bit);
    if (shift) ++shift_pulses_[partition];
    if (capture) ++capture_pulses_[partition];
    if (shift || capture) {
      if (!(ports.part_iso_before & bit) && !config_.isolation_off_allowed)
        error(cycle, "isolation off at a test pulse of partition " + std::to_string(partition));
      if (!(ports.part_wblock_before & bit))
        error(cycle, "macro write block off at a test pulse of partition " + std::to_string(partition));
    }
    if (shift && env::is_cluster(partition) && !(ports.pe_clk_force_before & bit))
      error(cycle, "PE clock force off at a shift pulse of cluster " + std::to_string(partition));
  }

  for (int partition = 0; partition < env::kPartitions; ++partition)
    if (ports.part_se & ports.part_rst_n & (1u << partition)) in_test_[partition] = true;

  // Wrappers hold while any partition is in test
  bool any_in_test = false;
  for (bool in_test : in_test_) any_in_test = any_in_test || in_test;
  if (any_in_test) {
    if (!hold_valid_) {
      hold_valid_ = true;
      held_out_ = ports.wrap_soc_out;
      bool seen = false;
      for (uint32_t value : session_outputs_) seen = seen || value == held_out_;
      if (!seen) error(cycle, "held wrapper output " + hex(held_out_) + " was never driven by the accelerator");
    }
    if (ports.wrap_soc_out != held_out_)
      error(cycle, "wrapper output changed while held, " + hex(ports.wrap_soc_out) + " after " + hex(held_out_));
    if (ports.wrap_acc_in != 0) error(cycle, "wrapper input not idle while held, " + hex(ports.wrap_acc_in));
  }

  // Ordered functional reset
  for (int partition = 0; partition < env::kPartitions; ++partition) {
    const uint32_t bit = 1u << partition;
    const bool was_released = part_rst_n_last_ & bit;
    const bool released = ports.part_rst_n & bit;
    if (was_released && !released) {
      if ((ports.part_se | ports.part_se_before) & bit)
        error(cycle, "partition " + std::to_string(partition) + " reset asserted while its scan enable was high");
      reset_pulses_[partition] = 0;
      released_mask_ &= ~bit;
      in_test_[partition] = false;
    }
    if (!released && (ports.part_pulse & bit)) ++reset_pulses_[partition];
    if (!was_released && released) {
      release_cycle_[partition] = cycle;
      released_mask_ |= bit;
      if (reset_pulses_[partition] < kResetHoldCycles)
        error(cycle, "partition " + std::to_string(partition) + " reset released after " +
                         std::to_string(reset_pulses_[partition]) + " functional clocks");
      if (partition == env::kSharedPartition) {
        if (part_rst_n_last_ != 0) error(cycle, "shared reset released before every partition reset was asserted");
      } else {
        const uint64_t shared_release = release_cycle_[env::kSharedPartition];
        if (!(released_mask_ & (1u << env::kSharedPartition)))
          error(cycle, "cluster " + std::to_string(partition) + " reset released before the shared partition");
        else if (cycle - shared_release != static_cast<uint64_t>(kResetStaggerCycles * (partition + 1)))
          error(cycle, "cluster " + std::to_string(partition) + " reset released " +
                           std::to_string(cycle - shared_release) + " cycles after the shared partition");
        if (partition > 0 && !(released_mask_ & (1u << (partition - 1))))
          error(cycle, "cluster " + std::to_string(partition) + " reset released before cluster " +
                           std::to_string(partition - 1));
      }
    }
  }
  part_rst_n_last_ = ports.part_rst_n;

  // Quiesce handshake
  const bool request = ports.quiesce_req;
  if (request && !request_seen_) {
    ++requests_;
    if (ack_) error(cycle, "quiesce request rose while the acknowledge was high");
    release_countdown_ = -1;
    if (!config_.ack_never && !ack_) {
      std::uniform_int_distribution<int> delay(std::max(1, config_.ack_delay_min),
                                               std::max(1, std::max(config_.ack_delay_min, config_.ack_delay_max)));
      ack_countdown_ = delay(random_);
    }
  }
  if (request) {
    if (ack_countdown_ > 0 && --ack_countdown_ == 0) {
      ack_ = true;
      ack_countdown_ = -1;
    }
  } else {
    ack_countdown_ = -1;
    if (ack_ && !config_.ack_stuck) {
      if (release_countdown_ < 0) {
        std::uniform_int_distribution<int> hold(std::max(0, config_.ack_hold_min),
                                                std::max(std::max(0, config_.ack_hold_min), config_.ack_hold_max));
        release_countdown_ = hold(random_);
      }
      if (release_countdown_ == 0) {
        ack_ = false;
        release_countdown_ = -1;
      } else {
        --release_countdown_;
      }
    }
  }
  request_seen_ = request;
}

// Harness

Harness::Harness(const TestContext& test, const env::ChainSetup& setup, const HarnessOptions& options)
    : test_(test),
      seed_(options.seed != 0 ? options.seed : test.seed()),
      random_(seed_),
      cycle_limit_(options.cycle_limit),
      tck_random_(seed_ ^ 0x7C4ull),
      setup_(setup),
      x_source_(seed_ ^ 0x58ull),
      accel_(options.accel, seed_),
      apb_max_gap_(options.apb_max_gap),
      axi_(options.axi) {
  // Random initial state unless the command line says otherwise
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(1 + seed_ % 0x7FFFFFFEull));
  std::vector<const char*> argv{"wkl_tb"};
  for (const std::string& arg : test.args()) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  context_->fatalOnError(false);
  macro::reset_store(seed_);
  dut_ = std::make_unique<WklTop>(context_.get(), "top");

  for (auto& state : chains_) state.reset();
  in_test_.fill(false);
  fill_lengths();

  if (options.trace || test.has_arg("+trace")) start_trace(test.name());

  // Pins before the first edge
  WklTop& top = *dut_;
  top.clk_core = 1;
  top.rst_core_n = 1;
  top.pll_lock = 1;
  top.soc_lbist_abort = 0;
  top.apb_psel = 0;
  top.apb_penable = 0;
  top.apb_pwrite = 0;
  top.apb_paddr = 0;
  top.apb_pwdata = 0;
  top.apb_pstrb = 0;
  top.apb_pprot = 0;
  top.acc_lbist_quiesce_ack = 0;
  top.acc_wrap_out = static_cast<uint32_t>(random_());
  top.soc_wrap_in = static_cast<uint32_t>(random_());
  top.rst_axi_n = 1;
  top.axi_lbist_arready = 0;
  top.axi_lbist_rvalid = 0;
  top.axi_lbist_rdata = 0;
  top.axi_lbist_rresp = 0;
  top.axi_lbist_rlast = 0;
  top.axi_lbist_rid = 0;
  for (int partition = 0; partition < env::kPartitions; ++partition) drive_scan_out(partition);
#ifdef WKL_MBIST_TB
  top.tb_collar_por_n = 0;
  top.tb_pe_gate_closed = 0;
  top.tb_func_valid = 0;
  top.tb_func_write = 0;
  top.tb_func_partition = 0;
  top.tb_func_position = 0;
  top.tb_func_addr = 0;
  top.tb_func_write_data = 0;
#else
  // Memory collars idle: no fail bit, repair chains low
  for (int partition = 0; partition < env::kPartitions; ++partition) top.mem_lbist_fail[partition] = 0;
  top.mem_lbist_chain = 0;
#endif
#ifdef WKL_HYBRID
  top.tck = 0;
  top.trst_n = 1;
  top.tms = 1;
  top.tdi = 0;
  top.tester_lbist_chan = 0;
#endif
  top.eval();

  // Power-on reset, not counted in cycle(). Before the first clock the gate latches hold
  // random values even under reset, as they would in silicon. TRST, the bus reset and the
  // collars' power-on resets are pulsed with it.
  top.rst_core_n = 0;
  top.rst_axi_n = 0;
#ifdef WKL_HYBRID
  top.trst_n = 0;
#endif
  top.eval();
  for (int count = 0; count < 2; ++count) {
    top.clk_core = 0;
    top.eval();
    top.clk_core = 1;
    top.eval();
  }
  top.rst_core_n = 1;
  top.rst_axi_n = 1;
#ifdef WKL_HYBRID
  top.trst_n = 1;
#endif
#ifdef WKL_MBIST_TB
  top.tb_collar_por_n = (1u << env::kPartitions) - 1;
#endif
  top.eval();

  // The first rising core edge comes one period from now, and TCK starts at a phase
  // drawn from the seed unless the test fixes it
  core_edge_fs_ = 0;
  set_tck(options.tck);
}

Harness::~Harness() {
#ifdef WKL_TRACE
  if (trace_) trace_->close();
#endif
  if (dut_) dut_->final();
}

void Harness::start_trace(const std::string& name) {
#ifdef WKL_TRACE
  context_->timeunit(-12);
  context_->timeprecision(-12);
  context_->traceEverOn(true);
  trace_ = std::make_shared<VerilatedFstC>();
  dut_->trace(trace_.get(), 99);
  const std::string file = "wkl_" + name + ".fst";
  trace_->open(file.c_str());
  test_.note("trace in " + file);
#else
  (void)name;
  test_.note("+trace ignored, the harness was built without TB_TRACE=1");
#endif
}

void Harness::set_reset(bool asserted) {
  reset_asserted_ = asserted;
  dut_->rst_core_n = asserted ? 0 : 1;
  if (asserted) {
    dut_->eval();
    if (context_->gotError()) test_.fail("assertion failed at reset, see the log");
  }
}

void Harness::set_bus_reset(bool asserted) {
  axi_reset_asserted_ = asserted;
  axi_.set_reset(asserted);
  dut_->rst_axi_n = asserted ? 0 : 1;
  if (asserted) {
    dut_->eval();
    if (context_->gotError()) test_.fail("assertion failed at a bus reset, see the log");
  }
}

void Harness::reset(int cycles) {
  set_reset(true);
  step(static_cast<uint64_t>(cycles));
  set_reset(false);
}

void Harness::set_collar_por(uint32_t asserted) {
#ifdef WKL_MBIST_TB
  dut_->tb_collar_por_n = ~asserted & ((1u << env::kPartitions) - 1);
  dut_->eval();
  if (context_->gotError()) test_.fail("assertion failed at a collar power-on reset, see the log");
#else
  (void)asserted;
  test_.fail("set_collar_por needs the harness with collars");
#endif
}

void Harness::drop_lock() { pll_lock_ = false; }
void Harness::relock() { pll_lock_ = true; }
void Harness::set_abort_pin(bool level) { abort_pin_ = level; }

void Harness::fill_lengths() {
  for (int partition = 0; partition < env::kPartitions; ++partition)
    for (int chain = 0; chain < env::chain_count(partition); ++chain)
      lengths_[partition][chain] = env::chain_length(setup_, partition, chain);
}

void Harness::set_setup(const env::ChainSetup& setup) {
  setup_ = setup;
  fill_lengths();
  for (auto& state : chains_) state.reset();
  heads_.fill(0);
  ring_.fill(false);
  for (int partition = 0; partition < env::kPartitions; ++partition) drive_scan_out(partition);
}

int Harness::add_callback(std::function<void(Harness&)> callback) {
  callbacks_.emplace_back(next_callback_id_, std::move(callback));
  return next_callback_id_++;
}

void Harness::remove_callback(int id) {
  for (auto it = callbacks_.begin(); it != callbacks_.end(); ++it) {
    if (it->first == id) {
      // Removal from inside a callback leaves an empty slot until the cycle ends
      if (in_callback_)
        it->second = nullptr;
      else
        callbacks_.erase(it);
      return;
    }
  }
}

void Harness::step(uint64_t cycles) {
  if (in_callback_) test_.fail("harness stepped from inside a cycle callback");
  for (uint64_t count = 0; count < cycles; ++count) edge();
}

bool Harness::step_until(const std::function<bool(const Harness&)>& condition, uint64_t max_cycles) {
  for (uint64_t count = 0; count < max_cycles; ++count) {
    step();
    if (condition(*this)) return true;
  }
  return false;
}

// The harness keeps each partition's chains as rings that share one head. Cell i of a
// chain sits at bit (head + i) mod 256, so a shift moves the head, writes one bit per
// chain and drives the new scan-out. normalize() puts a partition back in plain cell
// order before anyone else reads it. The harness never has unknown cells, so the known
// masks stay all ones.
void Harness::shift_partition(int partition, const uint32_t* scan_in) {
  env::PartitionState& state = chains_[partition];
  const int head = (heads_[partition] + 1) % env::kMaxLength;
  heads_[partition] = head;
  ring_[partition] = true;
  const int chains = env::chain_count(partition);
  for (int chain = 0; chain < chains; ++chain) {
    const int port = env::port_chain(partition, chain);
    const uint32_t mask = 1u << (port % 32);
    const bool bit = scan_in[port / 32] & mask;
    env::ChainBits& value = state.value[chain];
    value.set((head + lengths_[partition][chain] - 1) % env::kMaxLength, bit);

    // New scan-out, cell 0
    uint32_t& word = dut_->chain_lbist_scan_out[port / 32];
    word = value.test(head) ? (word | mask) : (word & ~mask);
  }
}

void Harness::normalize(int partition) const {
  if (!ring_[partition]) return;
  const int head = heads_[partition];
  env::PartitionState& state = chains_[partition];
  for (int chain = 0; chain < env::chain_count(partition); ++chain) {
    env::ChainBits& value = state.value[chain];
    if (head != 0) value = (value >> head) | (value << (env::kMaxLength - head));
    const int length = lengths_[partition][chain];
    if (length < env::kMaxLength) value &= ~(~env::ChainBits() << length);
  }
  heads_[partition] = 0;
  ring_[partition] = false;
}

void Harness::drive_scan_out(int partition) {
  const env::PartitionState& state = chains_[partition];
  const int head = heads_[partition];
  const int chains = env::chain_count(partition);
  for (int chain = 0; chain < chains; ++chain) {
    const int port = env::port_chain(partition, chain);
    uint32_t& word = dut_->chain_lbist_scan_out[port / 32];
    const uint32_t bit = 1u << (port % 32);
    word = state.value[chain].test(head) ? (word | bit) : (word & ~bit);
  }
}

void Harness::dump_trace() {
#ifdef WKL_TRACE
  if (trace_) trace_->dump(time_fs_ / 1000);
#endif
}

void Harness::edge() {
  WklTop& top = *dut_;
  if (cycle_ >= cycle_limit_)
    test_.fail("cycle watchdog: " + std::to_string(cycle_limit_) + " core cycles without the test ending");
  const uint64_t fall_fs = core_edge_fs_ + kCoreHalfPeriodFs;
  const uint64_t rise_fs = core_edge_fs_ + kCorePeriodFs;

  // Inputs for this edge, clock low
  run_tck_until(fall_fs);
  time_fs_ = fall_fs;
  top.pll_lock = pll_lock_;
  top.soc_lbist_abort = abort_pin_;
  top.rst_core_n = reset_asserted_ ? 0 : 1;
  top.acc_lbist_quiesce_ack = accel_.ack();
#ifdef WKL_HYBRID
  top.tester_lbist_chan = tester_in_;
#endif
  const AxiSlavePins& axi_in = axi_.outputs();
  top.rst_axi_n = axi_reset_asserted_ ? 0 : 1;
  top.axi_lbist_arready = axi_in.arready;
  top.axi_lbist_rvalid = axi_in.rvalid;
  top.axi_lbist_rdata = axi_in.rdata;
  top.axi_lbist_rresp = axi_in.rresp;
  top.axi_lbist_rlast = axi_in.rlast;
  top.axi_lbist_rid = axi_in.rid;
  apb_before_edge();
  top.clk_core = 0;
  top.eval();
  dump_trace();

  // Values before the edge
  PortSnapshot now;
  now.part_se_before = top.lbist_part_se;
  now.part_iso_before = top.lbist_part_iso;
  now.part_wblock_before = top.lbist_part_macro_wblock;
  now.part_rst_n_before = top.lbist_part_rst_n;
  now.pe_clk_force_before = top.lbist_clu_pe_clk_force;
  const bool apb_ready = top.apb_pready;
  const uint32_t apb_rdata = top.apb_prdata;
  const bool apb_error = top.apb_pslverr;
  std::array<uint32_t, env::kChains / 32> scan_in;
  for (int word = 0; word < env::kChains / 32; ++word) scan_in[word] = top.lbist_chain_scan_in[word];
#ifdef WKL_HYBRID
  now.tester_in = top.tester_lbist_chan;
#endif
  now.axi_slave = axi_in;
  now.rst_axi_n = !axi_reset_asserted_;
  now.axi_master.arvalid = top.lbist_axi_arvalid;
  now.axi_master.araddr = top.lbist_axi_araddr;
  now.axi_master.arlen = top.lbist_axi_arlen;
  now.axi_master.arsize = top.lbist_axi_arsize;
  now.axi_master.arburst = top.lbist_axi_arburst;
  now.axi_master.arid = top.lbist_axi_arid;
  now.axi_master.arcache = top.lbist_axi_arcache;
  now.axi_master.arprot = top.lbist_axi_arprot;
  now.axi_master.rready = top.lbist_axi_rready;
  // The slave takes this edge's handshakes from the pins before it, and its new outputs
  // reach the block after the edge
  axi_.tick(now.axi_master);
  if (axi_.errors() > axi_errors_seen_) {
    axi_errors_seen_ = axi_.errors();
    test_.fail("AXI protocol breach: " + axi_.messages().back());
  }

  // TCK edges while clk_core is low do not touch the core domain
  run_tck_until(rise_fs);

  // Rising edge
  time_fs_ = rise_fs;
  core_edge_fs_ = rise_fs;
  top.clk_core = 1;
  top.eval();
  ++cycle_;
  if (context_->gotError()) test_.fail("assertion failed at cycle " + std::to_string(cycle_) + ", see the log");

  now.cycle = cycle_;
  now.rst_core_n = top.rst_core_n;
  now.part_pulse = top.lbist_part_clk;
  now.part_se = top.lbist_part_se;
  now.part_rst_n = top.lbist_part_rst_n;
  now.part_iso = top.lbist_part_iso;
  now.part_macro_hold = top.lbist_part_macro_hold;
  now.part_macro_wblock = top.lbist_part_macro_wblock;
  now.pe_clk_force = top.lbist_clu_pe_clk_force;
  now.quiesce_req = top.lbist_acc_quiesce_req;
  now.quiesce_ack = top.acc_lbist_quiesce_ack;
  now.busy = top.lbist_soc_busy;
  now.irq = top.lbist_soc_irq;
  now.fence = top.lbist_soc_fence;
  now.alarm = top.lbist_soc_alarm;
  now.pready = top.apb_pready;
  now.prdata = top.apb_prdata;
  now.pslverr = top.apb_pslverr;
  now.acc_wrap_out = top.acc_wrap_out;
  now.wrap_soc_out = top.wrap_soc_out;
  now.soc_wrap_in = top.soc_wrap_in;
  now.wrap_acc_in = top.wrap_acc_in;
#ifdef WKL_HYBRID
  now.tester_chan = top.lbist_tester_chan;
  now.tester_strobe = top.lbist_tester_strobe;
#endif

  // Chains: reset, shift or capture
  std::unique_ptr<std::array<env::PartitionState, env::kPartitions>> before;
  for (int partition = 0; partition < env::kPartitions; ++partition) {
    const uint32_t bit = 1u << partition;
    if (now.part_se_before & now.part_rst_n_before & bit) in_test_[partition] = true;
    if (!now.rst_core_n || !(now.part_rst_n_before & bit) || !(now.part_rst_n & bit)) {
      in_test_[partition] = false;
      chains_[partition].reset();
      heads_[partition] = 0;
      ring_[partition] = false;
      continue;
    }
    if (!(now.part_pulse & bit) || !in_test_[partition] || (now.part_se_before & bit) ||
        (now.part_iso_before & bit))
      continue;
    // A capture with isolation off reads other partitions' values from before the pulse
    if (!before) {
      for (int other = 0; other < env::kPartitions; ++other) normalize(other);
      before = std::make_unique<std::array<env::PartitionState, env::kPartitions>>(chains_);
    }
  }
  for (int partition = 0; partition < env::kPartitions; ++partition) {
    const uint32_t bit = 1u << partition;
    if (!now.rst_core_n || !(now.part_rst_n_before & bit) || !(now.part_rst_n & bit)) {
      drive_scan_out(partition);
      continue;
    }
    if (!(now.part_pulse & bit)) continue;
    if (now.part_se_before & bit) {
      shift_partition(partition, scan_in.data());
      continue;
    } else if (in_test_[partition]) {
      const bool isolation = now.part_iso_before & bit;
      normalize(partition);
      env::capture(setup_, partition, isolation, chains_[partition], &x_source_,
                   isolation ? nullptr : before->data());
    } else {
      // Functional clocking holds the chains
      continue;
    }
    drive_scan_out(partition);
  }
  for (int partition = 0; partition < env::kPartitions; ++partition)
    if (now.part_se & now.part_rst_n & (1u << partition)) in_test_[partition] = true;

  apb_after_edge(apb_ready, apb_rdata, apb_error);

  // Accelerator reacts and drives new wrapper values for the next edge
  const uint32_t acc_out_next = static_cast<uint32_t>(random_());
  const uint32_t soc_in_next = static_cast<uint32_t>(random_());
  accel_.observe(now);
  top.acc_wrap_out = acc_out_next;
  top.soc_wrap_in = soc_in_next;
  last_ = now;
  dump_trace();

  // Test hooks
  in_callback_ = true;
  try {
    for (size_t index = 0; index < callbacks_.size(); ++index)
      if (callbacks_[index].second) callbacks_[index].second(*this);
  } catch (...) {
    in_callback_ = false;
    throw;
  }
  in_callback_ = false;
  callbacks_.erase(std::remove_if(callbacks_.begin(), callbacks_.end(),
                                  [](const auto& entry) { return !entry.second; }),
                   callbacks_.end());
}

// PLL model: TCK and the TAP pins

void Harness::require_hybrid(const char* what) const {
  if (!kHybrid) test_.fail(std::string(what) + " needs the hybrid build");
}

void Harness::set_tck(const TckConfig& config) {
  tck_config_ = config;
  if (!kHybrid) return;
  if (tck_config_.period_ps < 2) test_.fail("TCK period too short");
  tck_drift_ppm_ = 0;
  const uint64_t half_fs = tck_config_.period_ps * 500;
  uint64_t offset_fs = tck_config_.first_edge_ps * 1000;
  if (offset_fs == 0) offset_fs = 1 + tck_random_() % (2 * half_fs);
  next_tck_fs_ = time_fs_ + offset_fs;
}

void Harness::run_tck_until(uint64_t time_fs) {
  if (!kHybrid || !tck_config_.running) return;
  while (next_tck_fs_ < time_fs) tck_edge();
}

void Harness::tck_edge() {
#ifdef WKL_HYBRID
  WklTop& top = *dut_;
  time_fs_ = next_tck_fs_;
  tck_level_ = !tck_level_;
  top.trst_n = trst_asserted_ ? 0 : 1;
  top.tck = tck_level_;
  top.eval();
  dump_trace();
  if (context_->gotError()) test_.fail("assertion failed at a TCK edge near cycle " + std::to_string(cycle_));
  if (tck_level_) ++tck_rises_;

  // Next half period, with a drift that walks by a few hundred ppm per edge
  const int64_t limit = tck_config_.drift_ppm;
  if (limit > 0) {
    const int64_t step = static_cast<int64_t>(tck_random_() % 801) - 400;
    tck_drift_ppm_ = std::clamp<int64_t>(tck_drift_ppm_ + step, -limit, limit);
  }
  const int64_t half_fs = static_cast<int64_t>(tck_config_.period_ps) * 500;
  next_tck_fs_ += static_cast<uint64_t>(half_fs + half_fs * tck_drift_ppm_ / 1000000);

  in_callback_ = true;
  try {
    for (size_t index = 0; index < tck_callbacks_.size(); ++index)
      if (tck_callbacks_[index].second) tck_callbacks_[index].second(*this, tck_level_);
  } catch (...) {
    in_callback_ = false;
    throw;
  }
  in_callback_ = false;
  tck_callbacks_.erase(std::remove_if(tck_callbacks_.begin(), tck_callbacks_.end(),
                                      [](const auto& entry) { return !entry.second; }),
                       tck_callbacks_.end());
#endif
}

int Harness::add_tck_callback(std::function<void(Harness&, bool)> callback) {
  require_hybrid("a TCK callback");
  tck_callbacks_.emplace_back(next_callback_id_, std::move(callback));
  return next_callback_id_++;
}

void Harness::remove_tck_callback(int id) {
  for (auto it = tck_callbacks_.begin(); it != tck_callbacks_.end(); ++it) {
    if (it->first == id) {
      if (in_callback_)
        it->second = nullptr;
      else
        tck_callbacks_.erase(it);
      return;
    }
  }
}

void Harness::step_tck(bool rising, int edges) {
  require_hybrid("step_tck");
  if (!tck_config_.running) test_.fail("step_tck with TCK stopped");
  for (int count = 0; count < edges; ++count) {
    bool seen = false;
    const int id = add_tck_callback([&seen, rising](Harness&, bool level) {
      if (level == rising) seen = true;
    });
    while (!seen) step();
    remove_tck_callback(id);
  }
}

void Harness::set_tms(bool level) {
  require_hybrid("set_tms");
#ifdef WKL_HYBRID
  dut_->tms = level;
#else
  (void)level;
#endif
}

void Harness::set_tdi(bool level) {
  require_hybrid("set_tdi");
#ifdef WKL_HYBRID
  dut_->tdi = level;
#else
  (void)level;
#endif
}

void Harness::set_trst(bool asserted) {
  require_hybrid("set_trst");
  trst_asserted_ = asserted;
#ifdef WKL_HYBRID
  dut_->trst_n = asserted ? 0 : 1;
  dut_->eval();
  if (context_->gotError()) test_.fail("assertion failed at TRST, see the log");
#endif
}

bool Harness::tdo() const {
  require_hybrid("tdo");
#ifdef WKL_HYBRID
  return dut_->tdo;
#else
  return false;
#endif
}

bool Harness::tdo_en() const {
  require_hybrid("tdo_en");
#ifdef WKL_HYBRID
  return dut_->tdo_en;
#else
  return false;
#endif
}

void Harness::set_tester_channels(uint16_t word) {
  require_hybrid("set_tester_channels");
  tester_in_ = word;
}

// APB4 master

ApbHandle Harness::queue_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t start_cycle) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->write = true;
  transfer->addr = addr;
  transfer->data = data;
  transfer->strb = strb;
  transfer->start_cycle = start_cycle;
  apb_queue_.push_back(transfer);
  return transfer;
}

ApbHandle Harness::queue_read(uint32_t addr, uint64_t start_cycle) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->addr = addr;
  transfer->strb = 0;
  transfer->start_cycle = start_cycle;
  apb_queue_.push_back(transfer);
  return transfer;
}

void Harness::wait(const ApbHandle& transfer) {
  while (!transfer->done) step();
}

bool Harness::write(uint32_t addr, uint32_t data, uint32_t strb) {
  ApbHandle transfer = queue_write(addr, data, strb);
  wait(transfer);
  return transfer->error;
}

uint32_t Harness::read(uint32_t addr, bool* error) {
  ApbHandle transfer = queue_read(addr);
  wait(transfer);
  if (error != nullptr) *error = transfer->error;
  return transfer->rdata;
}

void Harness::apb_before_edge() {
  WklTop& top = *dut_;
  const uint64_t next_edge = cycle_ + 1;

  // Setup phase sampled at the last edge, now the access phase
  if (apb_active_) {
    if (!apb_access_phase_) {
      apb_access_phase_ = true;
      top.apb_penable = 1;
    }
    return;
  }

  top.apb_psel = 0;
  top.apb_penable = 0;
  if (apb_queue_.empty()) return;
  ApbHandle transfer = apb_queue_.front();
  if (transfer->start_cycle != 0) {
    if (transfer->start_cycle < next_edge)
      test_.fail("APB transfer to " + hex(transfer->addr) + " asked to start at cycle " +
                 std::to_string(transfer->start_cycle) + ", already past");
    if (transfer->start_cycle != next_edge) return;
  } else if (apb_gap_ > 0) {
    --apb_gap_;
    return;
  }

  apb_queue_.pop_front();
  apb_current_ = transfer;
  apb_active_ = true;
  apb_access_phase_ = false;
  transfer->setup_edge = next_edge;
  top.apb_psel = 1;
  top.apb_penable = 0;
  top.apb_pwrite = transfer->write;
  top.apb_paddr = transfer->addr & 0xFFF;
  top.apb_pwdata = transfer->write ? transfer->data : static_cast<uint32_t>(random_());
  top.apb_pstrb = transfer->write ? transfer->strb : 0;
  top.apb_pprot = static_cast<uint32_t>(random_()) & 7;
}

void Harness::apb_after_edge(bool ready, uint32_t rdata, bool error) {
  if (!apb_active_ || !apb_access_phase_ || !ready) return;
  apb_current_->done = true;
  apb_current_->error = error;
  apb_current_->rdata = rdata;
  apb_current_->serve_edge = cycle_ - 1;
  apb_current_->end_edge = cycle_;
  apb_current_.reset();
  apb_active_ = false;
  apb_access_phase_ = false;
  std::uniform_int_distribution<int> gap(0, std::max(0, apb_max_gap_));
  apb_gap_ = gap(random_);
  dut_->apb_psel = 0;
  dut_->apb_penable = 0;
}

}  // namespace wkl
