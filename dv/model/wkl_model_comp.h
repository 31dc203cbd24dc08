// Transaction-level model of a compressed session of the hybrid build

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "bits256.h"
#include "env.h"
#include "wkl_model.h"

namespace wkl::model {

constexpr uint16_t kStartWord = 0xC3A5;
constexpr int kMaxMaskEntries = 4;

// Configuration of a compressed session. base holds N, L, settle, capture mode and
// enables, static masks and windows; its seeds, goldens and compare settings do not act.
struct CompConfig {
  Config base;
  bool iso_off = false;
  // Fields as written, stored saturated by the block
  uint32_t mask_entries = 0;
  uint32_t init_cycles = 4;
  uint32_t chan_cluster_enable = 0xFFFF;

  // COMP_CFG register image with COMPRESSED set
  uint32_t comp_cfg() const;
  int entries() const;
  int init() const;
  int settle() const;
  // C, capture periods per frame
  int capture_periods() const;
};

enum class PeriodKind : uint8_t { kCapture, kMask, kInit, kShift };

// One shift period of the channel grid, counted from period 1 after the start word
struct Period {
  PeriodKind kind = PeriodKind::kCapture;
  int pass = 0;
  // Position within its kind in the frame (mask word, init word or shift cycle)
  int index = 0;
  bool takes_word = false;
};

// The frames of passes 0 to N, element m - 1 for period m
std::vector<Period> comp_schedule(const CompConfig& config);

// Words the block takes over the whole session
uint64_t comp_words_taken(const CompConfig& config);

struct CompSession {
  std::vector<Period> periods;
  // Output channel word and its unpredictable bits, [pass - 1][shift cycle] for passes 1 to N
  std::vector<std::vector<uint16_t>> channel;
  std::vector<std::vector<uint16_t>> channel_unknown;
  // Stimulus of every pass, bit k = shift cycle k
  std::vector<std::array<Bits256, kClusterChains>> cluster_stimulus;
  std::vector<std::array<Bits256, kSharedChains>> shared_stimulus;
  // Chain contents after the load of passes 0 to N - 1, when asked for
  std::vector<std::array<env::PartitionState, kPartitions>> loaded;
};

class CompModel {
 public:
  CompModel(const CompConfig& config, const env::ChainSetup& setup);

  // words[m] is the tester's word in period m; words[0] is the start word. Periods past
  // the end of the vector give 0.
  CompSession run(const std::vector<uint16_t>& words, bool keep_loads = false) const;

  // Ring generator step with one channel word
  static uint64_t advance(uint64_t state, uint16_t word);
  // Phase shifter outputs of one state
  static uint64_t cluster_outputs(uint64_t state);
  static uint64_t shared_outputs(uint64_t state);

  // Stimulus of one pattern from its init and shift words
  void decompress(const std::vector<uint16_t>& init, const std::vector<uint16_t>& shift,
                  std::array<Bits256, kClusterChains>& cluster,
                  std::array<Bits256, kSharedChains>& shared) const;

 private:
  CompConfig config_;
  env::ChainSetup setup_;
};

}  // namespace wkl::model
