// Transaction-level model of a compressed session
//
// We follow every partition's chains on their own, because with ISO_OFF the clusters
// capture different values. The stimulus of a pattern comes from its init and shift
// words through the ring generator and phase shifter, cleared per pattern. The unload
// of passes 1 to N is masked, compacted and XORed over the shared partition and the
// clusters of CHAN_CLUSTER_ENABLE. Unknown cells are carried next to the values and
// mark the channel bits they reach.

#include "wkl_model_comp.h"

#include <algorithm>

#include "wkl_tables.h"

namespace wkl::model {

namespace {

int parity(uint64_t value) { return __builtin_parityll(value); }

// Mask vectors of one pass, [0] cluster class and [1] shared, bit k = shift cycle k
using MaskSet = std::array<std::array<Bits256, kSharedChains>, 2>;

void add_window(MaskSet& mask, uint32_t entry, int length) {
  if (!(entry & 1)) return;
  const int shared = (entry >> 1) & 1;
  const int chain = (entry >> 2) & 0x3F;
  const int first = (entry >> 8) & 0xFF;
  const int last = (entry >> 16) & 0xFF;
  if (!shared && chain >= kClusterChains) return;
  mask[shared][chain] |= Bits256::range(first, last) & Bits256::ones(length);
}

}  // namespace

uint32_t CompConfig::comp_cfg() const {
  return 1u | (iso_off ? 2u : 0u) | ((mask_entries & 7u) << 2) | ((init_cycles & 0xFu) << 8);
}

int CompConfig::entries() const { return std::min<int>(int(mask_entries & 7u), kMaxMaskEntries); }

int CompConfig::init() const { return std::clamp<int>(int(init_cycles & 0xFu), 4, 15); }

int CompConfig::settle() const { return std::clamp<int>(int(base.settle & 0x1Fu), 1, 20); }

int CompConfig::capture_periods() const { return (2 * settle() - 1 + 3) / 4; }

std::vector<Period> comp_schedule(const CompConfig& config) {
  const int patterns = int(config.base.patterns);
  const int length = int(config.base.shift_length);
  std::vector<Period> periods;
  for (int pass = 0; pass <= patterns; ++pass) {
    if (pass > 0) {
      for (int index = 0; index < config.capture_periods(); ++index)
        periods.push_back({PeriodKind::kCapture, pass, index, false});
    }
    for (int index = 0; index < 2 * config.entries(); ++index)
      periods.push_back({PeriodKind::kMask, pass, index, true});
    if (pass < patterns) {
      for (int index = 0; index < config.init(); ++index)
        periods.push_back({PeriodKind::kInit, pass, index, true});
    }
    for (int index = 0; index < length; ++index)
      periods.push_back({PeriodKind::kShift, pass, index, pass < patterns});
  }
  return periods;
}

uint64_t comp_words_taken(const CompConfig& config) {
  const uint64_t patterns = config.base.patterns;
  return 2ull * config.entries() * (patterns + 1) +
         uint64_t(config.init() + int(config.base.shift_length)) * patterns;
}

CompModel::CompModel(const CompConfig& config, const env::ChainSetup& setup) : config_(config), setup_(setup) {}

uint64_t CompModel::advance(uint64_t state, uint16_t word) {
  uint64_t next = 0;
  for (int row = 0; row < 64; ++row)
    next |= uint64_t(parity(state & tables::PRPG_NEXT_MASK[row])) << row;
  for (int channel = 0; channel < 16; ++channel)
    if ((word >> channel) & 1) next ^= 1ull << tables::PRPG_INJECT_STAGE[channel];
  return next;
}

uint64_t CompModel::cluster_outputs(uint64_t state) {
  uint64_t outputs = 0;
  for (int chain = 0; chain < kClusterChains; ++chain)
    outputs |= uint64_t(parity(state & tables::PS_CLUSTER_MASK[chain])) << chain;
  return outputs;
}

uint64_t CompModel::shared_outputs(uint64_t state) {
  uint64_t outputs = 0;
  for (int chain = 0; chain < kSharedChains; ++chain)
    outputs |= uint64_t(parity(state & tables::PS_SHARED_MASK[chain])) << chain;
  return outputs;
}

void CompModel::decompress(const std::vector<uint16_t>& init, const std::vector<uint16_t>& shift,
                           std::array<Bits256, kClusterChains>& cluster,
                           std::array<Bits256, kSharedChains>& shared) const {
  for (auto& chain : cluster) chain = Bits256();
  for (auto& chain : shared) chain = Bits256();
  uint64_t state = 0;
  for (uint16_t word : init) state = advance(state, word);
  for (size_t cycle = 0; cycle < shift.size(); ++cycle) {
    const uint64_t cluster_bits = cluster_outputs(state);
    const uint64_t shared_bits = shared_outputs(state);
    for (int chain = 0; chain < kClusterChains; ++chain) cluster[chain].set(int(cycle), (cluster_bits >> chain) & 1);
    for (int chain = 0; chain < kSharedChains; ++chain) shared[chain].set(int(cycle), (shared_bits >> chain) & 1);
    state = advance(state, shift[cycle]);
  }
}

CompSession CompModel::run(const std::vector<uint16_t>& words, bool keep_loads) const {
  CompSession session;
  session.periods = comp_schedule(config_);
  const int patterns = int(config_.base.patterns);
  const int length = int(config_.base.shift_length);
  const int pulses = config_.base.single_pulse ? 1 : 2;
  const Bits256 all = Bits256::ones(length);
  auto word_of = [&](size_t period) -> uint16_t { return period < words.size() ? words[period] : 0; };

  // Words of every frame, by kind
  std::vector<std::vector<uint16_t>> mask_words(patterns + 1), init_words(patterns + 1), shift_words(patterns + 1);
  for (size_t index = 0; index < session.periods.size(); ++index) {
    const Period& period = session.periods[index];
    if (!period.takes_word) continue;
    const uint16_t word = word_of(index + 1);
    if (period.kind == PeriodKind::kMask) mask_words[period.pass].push_back(word);
    if (period.kind == PeriodKind::kInit) init_words[period.pass].push_back(word);
    if (period.kind == PeriodKind::kShift) shift_words[period.pass].push_back(word);
  }

  // Masks that hold in every pass
  MaskSet base_mask{};
  for (int chain = 0; chain < kSharedChains; ++chain) {
    if (chain < kClusterChains && ((config_.base.static_mask_cluster >> chain) & 1)) base_mask[0][chain] = all;
    if ((config_.base.static_mask_shared >> chain) & 1) base_mask[1][chain] = all;
  }
  for (uint32_t entry : config_.base.windows) add_window(base_mask, entry, length);

  std::array<env::PartitionState, kPartitions> state;
  for (auto& partition : state) partition.reset();
  session.cluster_stimulus.resize(patterns + 1);
  session.shared_stimulus.resize(patterns + 1);

  for (int pass = 0; pass <= patterns; ++pass) {
    auto& cluster_stimulus = session.cluster_stimulus[pass];
    auto& shared_stimulus = session.shared_stimulus[pass];
    if (pass < patterns) {
      decompress(init_words[pass], shift_words[pass], cluster_stimulus, shared_stimulus);
    } else {
      for (auto& chain : cluster_stimulus) chain = Bits256();
      for (auto& chain : shared_stimulus) chain = Bits256();
    }

    // Unload, masked by the static masks, the windows and this frame's stream entries
    if (pass >= 1) {
      MaskSet mask = base_mask;
      for (int entry = 0; entry < config_.entries(); ++entry) {
        const uint32_t value =
            uint32_t(mask_words[pass][2 * entry]) | (uint32_t(mask_words[pass][2 * entry + 1]) << 16);
        add_window(mask, value & 0x00FFFFFFu, length);
      }
      std::vector<uint16_t> channel(length, 0);
      std::vector<uint16_t> unknown(length, 0);
      for (int partition = 0; partition < kPartitions; ++partition) {
        const bool shared = partition == kShared;
        if (!shared && !((config_.chan_cluster_enable >> partition) & 1)) continue;
        const int chains = env::chain_count(partition);
        for (int chain = 0; chain < chains; ++chain) {
          const int chain_length = env::chain_length(setup_, partition, chain);
          const Bits256& stimulus = shared ? shared_stimulus[chain] : cluster_stimulus[chain];
          const Bits256 cells = Bits256::ones(chain_length);
          const Bits256 value = Bits256::from_bitset(state[partition].value[chain]) & cells;
          const Bits256 known = Bits256::from_bitset(state[partition].known[chain]) | ~cells;
          const Bits256 keep = all & ~mask[shared ? 1 : 0][chain];
          const Bits256 observed = (value | stimulus.shifted_up(chain_length)) & keep;
          const Bits256 unknown_bits = keep & ~known;
          const uint16_t column =
              shared ? tables::COMPACTOR_SHARED_COLUMN[chain] : tables::COMPACTOR_CLUSTER_COLUMN[chain];
          for (int cycle = 0; cycle < length; ++cycle) {
            if (observed.get(cycle)) channel[cycle] ^= column;
            if (unknown_bits.get(cycle)) unknown[cycle] |= column;
          }
        }
      }
      session.channel.push_back(channel);
      session.channel_unknown.push_back(unknown);
    }

    // Load: the bit of shift cycle k ends in cell k - (L - Lc)
    for (int partition = 0; partition < kPartitions; ++partition) {
      const bool shared = partition == kShared;
      for (int chain = 0; chain < kSharedChains; ++chain) {
        env::ChainBits& value = state[partition].value[chain];
        env::ChainBits& known = state[partition].known[chain];
        if (chain >= env::chain_count(partition)) {
          value.reset();
          known.reset();
          continue;
        }
        const int chain_length = env::chain_length(setup_, partition, chain);
        const Bits256& stimulus = shared ? shared_stimulus[chain] : cluster_stimulus[chain];
        value = (stimulus.shifted_down(length - chain_length) & Bits256::ones(chain_length)).to_bitset();
        known = Bits256::ones(chain_length).to_bitset();
      }
    }
    if (keep_loads && pass < patterns) session.loaded.push_back(state);

    // Capture, each pulse reading the other partitions as they were before it
    if (pass < patterns) {
      for (int pulse = 0; pulse < pulses; ++pulse) {
        const std::array<env::PartitionState, kPartitions> before = state;
        for (int partition = 0; partition < kPartitions; ++partition) {
          if (!((config_.base.capture_enable >> partition) & 1)) continue;
          env::capture(setup_, partition, !config_.iso_off, state[partition], nullptr, before.data());
          for (int chain = 0; chain < env::chain_count(partition); ++chain) {
            const env::ChainBits cells = Bits256::ones(env::chain_length(setup_, partition, chain)).to_bitset();
            state[partition].value[chain] &= cells;
            state[partition].known[chain] &= cells;
          }
        }
      }
    }
  }
  return session;
}

}  // namespace wkl::model
