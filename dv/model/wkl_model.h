// Transaction-level reference model of one LBIST session

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "bits256.h"
#include "env.h"

namespace wkl::model {

constexpr int kClusters = env::kClusters;
constexpr int kPartitions = env::kPartitions;
constexpr int kShared = env::kSharedPartition;
constexpr int kClusterChains = env::kClusterChains;
constexpr int kSharedChains = env::kSharedChains;
constexpr int kSeeds = 8;
constexpr int kWindows = 16;
constexpr int kIntervalPatterns = 64;
constexpr int kFifoDepth = 64;
constexpr int kHistoryDepth = 128;
constexpr int kSlotsPerCycle = 4;

enum Result { kResultNone = 0, kResultPass = 1, kResultFail = 2, kResultAborted = 3 };

// Register configuration of a session, in field units (N and L, not minus one)
struct Config {
  uint32_t patterns = 4096;
  uint32_t shift_length = 256;
  uint32_t settle = 8;
  bool single_pulse = false;
  bool pe_force_capture = false;
  uint32_t low_toggle = 0;
  uint32_t reseed_interval = 0;
  uint32_t compare_enable = 0xFFFF;
  uint32_t capture_enable = 0x1FFFF;
  uint32_t macro_bound = 0x1FFFF;
  bool golden_enable = true;
  uint32_t quiesce_timeout = 0x1000;
  uint32_t watchdog_limit = 0x1000;
  std::array<uint64_t, kSeeds> seeds{};
  uint32_t golden_cluster = 0;
  uint32_t golden_shared = 0;
  uint64_t static_mask_cluster = 0;  // 60 bits
  uint64_t static_mask_shared = 0;
  std::array<uint32_t, kWindows> windows{};

  // Register value of CLOCK_CFG, with SETTLE as written
  uint32_t clock_cfg() const;
};

// One fail FIFO entry
struct FailEntry {
  bool no_majority = false;
  int cluster = 0;
  uint16_t mismatch = 0;
  int shift = 0;
  int pattern = 0;

  bool operator==(const FailEntry& other) const {
    return no_majority == other.no_majority && cluster == other.cluster &&
           mismatch == other.mismatch && shift == other.shift && pattern == other.pattern;
  }
  // Register images as read through FAIL_ENTRY_LO and FAIL_ENTRY_HI
  uint32_t lo() const;
  uint32_t hi() const;
};

struct FirstFail {
  bool valid = false;
  int pattern = 0;
  int shift = 0;
  uint32_t reg() const;
};

struct Interval {
  std::array<uint32_t, kPartitions> snapshot{};
  bool known = true;  // no unmasked unknown bit reached any MISR before the snapshot
  bool no_majority = false;
  uint32_t majority = 0;
  uint16_t failed = 0;  // clusters that differ from the majority
};

// What one shift pass looked like, handed to an optional observer
struct PassView {
  int pass = 0;
  int length = 0;
  // Stimulus driven in each shift cycle, bit k = cycle k
  const std::array<Bits256, kClusterChains>* cluster_stimulus = nullptr;
  const std::array<Bits256, kSharedChains>* shared_stimulus = nullptr;
  // Compactor word of every partition in every shift cycle (pass 1 on)
  const std::vector<std::array<uint16_t, kPartitions>>* words = nullptr;
  // Chain contents after the load and after the capture that follows it
  const std::array<env::PartitionState, kPartitions>* loaded = nullptr;
  const std::array<env::PartitionState, kPartitions>* captured = nullptr;
};

// Mask vectors of one pass, [0] cluster class and [1] shared, bit k = shift cycle k
using PassMasks = std::array<std::array<Bits256, kSharedChains>, 2>;

// Stimulus and masks of every pass from outside the PRPG, as in a stored-pattern session
struct PassSource {
  // Stimulus loaded in pass p, bit k = shift cycle k
  std::function<void(int pass, std::array<Bits256, kClusterChains>& cluster,
                     std::array<Bits256, kSharedChains>& shared)>
      stimulus;
  // Adds the masks that hold for the unload of pass p alone
  std::function<void(int pass, PassMasks& masks)> masks;
};

// Everything a session leaves behind, for a run to its end without an abort
struct Session {
  std::array<uint32_t, kPartitions> signature{};
  std::array<bool, kPartitions> signature_known{};
  std::vector<Interval> intervals;

  // Entries offered to the FIFO after the four-slot rule, in push order
  std::vector<FailEntry> pushes;
  uint64_t push_count = 0;
  uint64_t slot_drops = 0;
  uint64_t failing_cycles = 0;
  uint64_t no_majority_cycles = 0;
  // Cycles whose compare saw an unmasked unknown bit in an enabled cluster
  uint64_t unknown_compare_cycles = 0;

  std::array<FirstFail, kClusters> first_fail{};
  std::array<int, kClusters> vote_fail{};  // -1 when none

  uint16_t compare_failed = 0;
  uint16_t vote_failed = 0;
  uint16_t golden_failed = 0;
  bool shared_mismatch = false;
  uint16_t failed_clusters = 0;
  int result = kResultNone;
  uint32_t errors = 0;

  bool no_majority_seen = false;
  bool unrecorded = false;
  int history_count = 0;
  std::array<uint32_t, 4> history_no_majority{};

  // Core cycles of the pattern loop, first shift pulse of pass 0 to last of pass N
  uint64_t loop_cycles = 0;

  // The FIFO and drop count when nothing is popped during the session
  std::vector<FailEntry> fifo_without_pops() const;
  uint32_t dropped_without_pops() const;
  bool all_known() const;
};

class Model {
 public:
  using Observer = std::function<void(const PassView&)>;

  Model(const Config& config, const env::ChainSetup& setup);

  // Runs the whole session
  Session run(const Observer& observer = nullptr);

  // Faults of the setup act only on the captures of this pattern and later, as when the
  // harness adds them in mid-session
  void set_fault_start(int pattern) { fault_start_ = pattern; }

  // Takes every pass's stimulus and extra masks from the source instead of the PRPG
  void set_source(const PassSource& source) { source_ = source; }

  // Ends the run before anything of this pass happens, as an abort held at its first
  // shift period does. The result is aborted, and the golden check does not run.
  void set_stop_pass(int pass) { set_stop(pass, 0); }

  // Ends the run after the first `cycles` shift cycles of this pass, as an abort after
  // which those shift pulses still fall. Their unloads are masked, compacted and compared
  // like any other, and nothing of the pass follows them. The result is aborted.
  void set_stop(int pass, int cycles) {
    stop_pass_ = pass;
    stop_cycles_ = cycles;
  }

  // Recomputes the golden check and the result of a finished run for other goldens
  static void judge(Session& session, const Config& config);

  // Stimulus of one pass alone (cluster class and shared), bit k = cycle k
  void stimulus_of_pass(int pass, std::array<Bits256, kClusterChains>& cluster,
                        std::array<Bits256, kSharedChains>& shared);

  // Masked cells per chain over shift cycles, bit k = cycle k
  const std::array<Bits256, kSharedChains>& mask(int partition_class) const {
    return mask_[partition_class];
  }

 private:
  struct Stimulus;
  void build_tables();
  void build_masks();
  void reset_stimulus(Stimulus& stimulus) const;
  void next_pass_stimulus(Stimulus& stimulus, int pass, std::array<Bits256, kClusterChains>& cluster,
                          std::array<Bits256, kSharedChains>& shared) const;

  Config config_;
  env::ChainSetup setup_;
  env::ChainSetup clean_setup_;
  int fault_start_ = 0;
  PassSource source_;
  int stop_pass_ = -1;
  int stop_cycles_ = 0;
  int length_;
  // Byte tables for the ring generator and the phase shifter
  std::array<std::array<uint64_t, 256>, 8> next_table_{};
  std::array<std::array<uint64_t, 256>, 8> cluster_table_{};
  std::array<std::array<uint64_t, 256>, 8> shared_table_{};
  // [0] cluster class, [1] shared
  std::array<std::array<Bits256, kSharedChains>, 2> mask_{};
};

// Parity helpers shared with the tests
inline int parity64(uint64_t value) { return __builtin_parityll(value); }

// One MISR step
uint32_t misr_step(uint32_t state, uint16_t word);

}  // namespace wkl::model
