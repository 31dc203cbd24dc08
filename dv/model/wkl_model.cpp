// Transaction-level reference model of one LBIST session
//
// We run the session pass by pass on whole shift streams. The stimulus of a pass is
// built cycle by cycle from byte tables of the ring generator and phase shifter, then
// transposed into one 256-bit stream per chain. Clusters that see the same capture
// behaviour share one set of chain contents, so a fault-free run computes one cluster
// and the shared partition. Unknown cells are tracked next to the values, and an
// unmasked unknown bit marks the MISR and compare it reaches as unpredictable.

#include "wkl_model.h"

#include <algorithm>
#include <map>
#include <tuple>

#include "wkl_tables.h"

namespace wkl::model {

namespace {

constexpr size_t kPushRecordLimit = size_t(1) << 20;

// Bit j of a[i] moves to bit i of a[j]
void transpose64(uint64_t a[64]) {
  uint64_t m = 0x00000000FFFFFFFFULL;
  for (int j = 32; j != 0; j >>= 1, m ^= (m << j)) {
    for (int k = 0; k < 64; k = ((k | j) + 1) & ~j) {
      uint64_t t = ((a[k] >> j) ^ a[k | j]) & m;
      a[k | j] ^= t;
      a[k] ^= (t << j);
    }
  }
}

Bits256 to_bits(const env::ChainBits& bits) { return Bits256::from_bitset(bits); }

int clamp_settle(uint32_t settle) { return std::clamp<int>(int(settle & 0x1F), 1, 20); }

}  // namespace

uint32_t misr_step(uint32_t state, uint16_t word) {
  uint32_t next = state << 1;
  if (state & 0x80000000u) next ^= tables::MISR_POLY;
  return next ^ word;
}

uint32_t Config::clock_cfg() const {
  return (settle & 0x1F) | (single_pulse ? 1u << 8 : 0) | (pe_force_capture ? 1u << 9 : 0) |
         ((low_toggle & 3) << 12);
}

uint32_t FailEntry::lo() const {
  return 0x80000000u | (no_majority ? 1u << 28 : 0) | (uint32_t(cluster & 0xF) << 24) |
         (uint32_t(shift & 0xFF) << 16) | mismatch;
}

uint32_t FailEntry::hi() const { return 0x80000000u | uint32_t(pattern & 0xFFFF); }

uint32_t FirstFail::reg() const {
  if (!valid) return 0;
  return 0x80000000u | (uint32_t(pattern & 0xFFFF) << 8) | uint32_t(shift & 0xFF);
}

std::vector<FailEntry> Session::fifo_without_pops() const {
  size_t count = std::min<size_t>(kFifoDepth, pushes.size());
  return std::vector<FailEntry>(pushes.begin(), pushes.begin() + count);
}

uint32_t Session::dropped_without_pops() const {
  uint64_t dropped = slot_drops + (push_count > kFifoDepth ? push_count - kFifoDepth : 0);
  return uint32_t(std::min<uint64_t>(dropped, 0xFFFF));
}

bool Session::all_known() const {
  for (bool known : signature_known) {
    if (!known) return false;
  }
  return unknown_compare_cycles == 0;
}

struct Model::Stimulus {
  uint64_t state = 0;
  int seed_index = 0;
  uint64_t hold_cluster = 0;
  uint64_t hold_shared = 0;
};

Model::Model(const Config& config, const env::ChainSetup& setup)
    : config_(config), setup_(setup), clean_setup_(setup), length_(int(config.shift_length)) {
  clean_setup_.faults.clear();
  build_tables();
  build_masks();
}

void Model::build_tables() {
  std::array<uint64_t, 64> next_column{};
  std::array<uint64_t, 64> cluster_column{};
  std::array<uint64_t, 64> shared_column{};
  for (int row = 0; row < 64; ++row) {
    for (int bit = 0; bit < 64; ++bit) {
      if ((tables::PRPG_NEXT_MASK[row] >> bit) & 1) next_column[bit] |= 1ULL << row;
      if (row < kClusterChains && ((tables::PS_CLUSTER_MASK[row] >> bit) & 1)) {
        cluster_column[bit] |= 1ULL << row;
      }
      if ((tables::PS_SHARED_MASK[row] >> bit) & 1) shared_column[bit] |= 1ULL << row;
    }
  }
  for (int byte = 0; byte < 8; ++byte) {
    for (int value = 0; value < 256; ++value) {
      uint64_t next = 0, cluster = 0, shared = 0;
      for (int bit = 0; bit < 8; ++bit) {
        if ((value >> bit) & 1) {
          next ^= next_column[8 * byte + bit];
          cluster ^= cluster_column[8 * byte + bit];
          shared ^= shared_column[8 * byte + bit];
        }
      }
      next_table_[byte][value] = next;
      cluster_table_[byte][value] = cluster;
      shared_table_[byte][value] = shared;
    }
  }
}

void Model::build_masks() {
  Bits256 all = Bits256::ones(length_);
  for (int chain = 0; chain < kSharedChains; ++chain) {
    mask_[0][chain] = Bits256();
    mask_[1][chain] = Bits256();
    if (chain < kClusterChains && ((config_.static_mask_cluster >> chain) & 1)) {
      mask_[0][chain] = all;
    }
    if ((config_.static_mask_shared >> chain) & 1) mask_[1][chain] = all;
  }
  for (uint32_t entry : config_.windows) {
    if (!(entry & 1)) continue;
    int shared = (entry >> 1) & 1;
    int chain = (entry >> 2) & 0x3F;
    int first = (entry >> 8) & 0xFF;
    int last = (entry >> 16) & 0xFF;
    if (!shared && chain >= kClusterChains) continue;
    mask_[shared][chain] |= Bits256::range(first, last) & all;
  }
}

void Model::reset_stimulus(Stimulus& stimulus) const {
  stimulus.state = config_.seeds[0];
  stimulus.seed_index = 0;
  stimulus.hold_cluster = 0;
  stimulus.hold_shared = 0;
}

void Model::next_pass_stimulus(Stimulus& stimulus, int pass,
                               std::array<Bits256, kClusterChains>& cluster,
                               std::array<Bits256, kSharedChains>& shared) const {
  // Reseed in the capture window before the pass
  uint32_t reseed = config_.reseed_interval & 0xFF;
  uint32_t patterns = config_.patterns;
  if (pass > 0 && uint32_t(pass) < patterns && reseed > 0 &&
      uint32_t(pass) % (kIntervalPatterns * reseed) == 0) {
    stimulus.seed_index++;
    stimulus.state = config_.seeds[stimulus.seed_index % kSeeds];
  }

  uint64_t cluster_rows[4][64] = {};
  uint64_t shared_rows[4][64] = {};
  uint32_t toggle = config_.low_toggle & 3;
  for (int cycle = 0; cycle < length_; ++cycle) {
    uint64_t x = stimulus.state;
    bool enable = true;
    if (toggle == 1) enable = (x >> 63) & 1;
    if (toggle == 2) enable = ((x >> 63) & (x >> 62)) & 1;
    if (toggle == 3) enable = ((x >> 63) & (x >> 62) & (x >> 61)) & 1;
    uint64_t next = 0;
    uint64_t cluster_out = 0;
    uint64_t shared_out = 0;
    for (int byte = 0; byte < 8; ++byte) {
      int value = (x >> (8 * byte)) & 0xFF;
      next ^= next_table_[byte][value];
      cluster_out ^= cluster_table_[byte][value];
      shared_out ^= shared_table_[byte][value];
    }
    if (enable) {
      stimulus.hold_cluster = cluster_out;
      stimulus.hold_shared = shared_out;
    }
    cluster_rows[cycle >> 6][cycle & 63] = stimulus.hold_cluster;
    shared_rows[cycle >> 6][cycle & 63] = stimulus.hold_shared;
    stimulus.state = next;
  }

  for (int block = 0; block < 4; ++block) {
    transpose64(cluster_rows[block]);
    transpose64(shared_rows[block]);
    for (int chain = 0; chain < kSharedChains; ++chain) {
      if (chain < kClusterChains) cluster[chain].word[block] = cluster_rows[block][chain];
      shared[chain].word[block] = shared_rows[block][chain];
    }
  }
}

void Model::stimulus_of_pass(int pass, std::array<Bits256, kClusterChains>& cluster,
                             std::array<Bits256, kSharedChains>& shared) {
  Stimulus stimulus;
  reset_stimulus(stimulus);
  for (int p = 0; p <= pass; ++p) next_pass_stimulus(stimulus, p, cluster, shared);
}

namespace {

// Chain contents of one group of identical partitions, as streams
struct Group {
  int partition = 0;  // representative, passed to the capture function
  bool shared = false;
  bool capture = true;
  std::array<Bits256, kSharedChains> value{};
  std::array<Bits256, kSharedChains> known{};
  uint32_t misr = 0;
  bool misr_known = true;
  std::vector<uint16_t> words;
  std::vector<uint16_t> unknown;
};

}  // namespace

Session Model::run(const Observer& observer) {
  Session session;
  session.vote_fail.fill(-1);
  session.signature_known.fill(true);

  const int length = length_;
  const int patterns = int(config_.patterns);
  const uint32_t enabled = config_.compare_enable & 0xFFFF;
  const int enabled_count = __builtin_popcount(enabled);
  const int settle = clamp_settle(config_.settle);

  // Group the clusters by capture behaviour
  // A capture override can treat each partition differently, so with one every cluster
  // has a group of its own.
  std::vector<Group> groups;
  std::array<int, kPartitions> group_of{};
  std::map<std::tuple<int, bool, std::vector<std::tuple<int, int, int>>>, int> keys;
  for (int cluster = 0; cluster < kClusters; ++cluster) {
    bool capture = (config_.capture_enable >> cluster) & 1;
    std::vector<std::tuple<int, int, int>> faults;
    if (capture) {
      for (const env::Fault& fault : setup_.faults) {
        if (fault.active && fault.cluster == cluster) {
          faults.emplace_back(fault.chain, fault.cell, fault.value);
        }
      }
    }
    const int own = setup_.capture_override ? cluster : -1;
    auto key = std::make_tuple(own, capture, faults);
    auto found = keys.find(key);
    if (found == keys.end()) {
      Group group;
      group.partition = cluster;
      group.capture = capture;
      keys[key] = int(groups.size());
      group_of[cluster] = int(groups.size());
      groups.push_back(group);
    } else {
      group_of[cluster] = found->second;
    }
  }
  {
    Group group;
    group.partition = kShared;
    group.shared = true;
    group.capture = (config_.capture_enable >> kShared) & 1;
    group_of[kShared] = int(groups.size());
    groups.push_back(group);
  }
  for (Group& group : groups) {
    group.words.assign(length, 0);
    group.unknown.assign(length, 0);
  }

  // Chain lengths and column tables per class
  std::array<std::array<int, kSharedChains>, 2> chain_length{};
  for (int chain = 0; chain < kSharedChains; ++chain) {
    chain_length[0][chain] = chain < kClusterChains ? setup_.cluster_length[chain] : 0;
    chain_length[1][chain] = setup_.shared_length[chain];
  }
  const Bits256 all = Bits256::ones(length);

  Stimulus stimulus;
  reset_stimulus(stimulus);
  std::array<Bits256, kClusterChains> cluster_stimulus{};
  std::array<Bits256, kSharedChains> shared_stimulus{};
  std::vector<std::array<uint16_t, kPartitions>> view_words;
  std::array<env::PartitionState, kPartitions> view_loaded;
  std::array<env::PartitionState, kPartitions> view_captured;
  env::PartitionState scratch;

  PassMasks pass_mask{};
  bool stopped = false;
  for (int pass = 0; pass <= patterns; ++pass) {
    if (pass == stop_pass_ && stop_cycles_ <= 0) {
      stopped = true;
      break;
    }
    if (source_.stimulus) {
      source_.stimulus(pass, cluster_stimulus, shared_stimulus);
    } else {
      next_pass_stimulus(stimulus, pass, cluster_stimulus, shared_stimulus);
    }
    const bool compare_pass = pass >= 1;
    pass_mask = mask_;
    if (compare_pass && source_.masks) {
      source_.masks(pass, pass_mask);
      for (auto& masks : pass_mask) {
        for (Bits256& chain : masks) chain = chain & all;
      }
    }

    // Observe and compact the unload
    if (compare_pass) {
      for (Group& group : groups) {
        const int cls = group.shared ? 1 : 0;
        const int chains = group.shared ? kSharedChains : kClusterChains;
        Bits256 stream[16];
        Bits256 unknown_stream[16];
        for (int chain = 0; chain < chains; ++chain) {
          int chain_len = chain_length[cls][chain];
          const Bits256& stim = group.shared ? shared_stimulus[chain] : cluster_stimulus[chain];
          Bits256 observed = (group.value[chain] | stim.shifted_up(chain_len)) & all;
          Bits256 known = group.known[chain] | (all & ~Bits256::ones(chain_len));
          Bits256 keep = all & ~pass_mask[cls][chain];
          Bits256 effective = observed & keep;
          Bits256 unknown = keep & ~known;
          uint16_t column = group.shared ? tables::COMPACTOR_SHARED_COLUMN[chain]
                                         : tables::COMPACTOR_CLUSTER_COLUMN[chain];
          for (int bit = 0; bit < 16; ++bit) {
            if ((column >> bit) & 1) {
              stream[bit] ^= effective;
              unknown_stream[bit] |= unknown;
            }
          }
        }
        for (int cycle = 0; cycle < length; ++cycle) {
          uint16_t word = 0;
          uint16_t unknown = 0;
          int q = cycle >> 6, b = cycle & 63;
          for (int bit = 0; bit < 16; ++bit) {
            word |= uint16_t(((stream[bit].word[q] >> b) & 1) << bit);
            unknown |= uint16_t(((unknown_stream[bit].word[q] >> b) & 1) << bit);
          }
          group.words[cycle] = word;
          group.unknown[cycle] = unknown;
        }
      }

      if (observer) {
        view_words.assign(length, {});
        for (int cycle = 0; cycle < length; ++cycle) {
          for (int partition = 0; partition < kPartitions; ++partition) {
            view_words[cycle][partition] = groups[group_of[partition]].words[cycle];
          }
        }
      }

      // Cycle by cycle: MISRs and the cross-cluster compare
      const int pattern = pass - 1;
      const int unloaded = pass == stop_pass_ ? std::min(stop_cycles_, length) : length;
      for (int cycle = 0; cycle < unloaded; ++cycle) {
        for (Group& group : groups) {
          group.misr = misr_step(group.misr, group.words[cycle]);
          if (group.unknown[cycle]) group.misr_known = false;
        }

        std::array<uint16_t, kClusters> word{};
        bool unknown = false;
        bool differ = false;
        for (int cluster = 0; cluster < kClusters; ++cluster) {
          const Group& group = groups[group_of[cluster]];
          word[cluster] = group.words[cycle];
          if ((enabled >> cluster) & 1) {
            if (group.unknown[cycle]) unknown = true;
          }
        }
        if (unknown) session.unknown_compare_cycles++;
        uint16_t reference = 0;
        bool have_reference = false;
        for (int cluster = 0; cluster < kClusters; ++cluster) {
          if (!((enabled >> cluster) & 1)) continue;
          if (!have_reference) {
            reference = word[cluster];
            have_reference = true;
          } else if (word[cluster] != reference) {
            differ = true;
          }
        }
        if (enabled_count >= 3 && !differ) continue;

        std::vector<FailEntry> entries;
        if (enabled_count < 3) {
          entries.push_back({true, 0, 0xFFFF, cycle, pattern});
        } else {
          uint16_t tied = 0;
          uint16_t majority = 0;
          for (int bit = 0; bit < 16; ++bit) {
            int ones = 0;
            for (int cluster = 0; cluster < kClusters; ++cluster) {
              if ((enabled >> cluster) & 1) ones += (word[cluster] >> bit) & 1;
            }
            if (2 * ones == enabled_count) tied |= uint16_t(1u << bit);
            if (2 * ones > enabled_count) majority |= uint16_t(1u << bit);
          }
          if (tied) {
            entries.push_back({true, 0, tied, cycle, pattern});
          } else {
            for (int cluster = 0; cluster < kClusters; ++cluster) {
              if (!((enabled >> cluster) & 1)) continue;
              uint16_t mismatch = word[cluster] ^ majority;
              if (!mismatch) continue;
              entries.push_back({false, cluster, mismatch, cycle, pattern});
              session.compare_failed |= uint16_t(1u << cluster);
              FirstFail& first = session.first_fail[cluster];
              if (!first.valid) first = {true, pattern, cycle};
            }
            session.failing_cycles++;
          }
        }
        if (entries.front().no_majority) {
          session.no_majority_cycles++;
          session.no_majority_seen = true;
        }
        for (size_t slot = 0; slot < entries.size(); ++slot) {
          if (slot >= size_t(kSlotsPerCycle)) {
            session.slot_drops++;
            continue;
          }
          session.push_count++;
          if (session.pushes.size() < kPushRecordLimit) session.pushes.push_back(entries[slot]);
        }
      }

      // Interval end: snapshot and vote
      const bool interval_end = pattern % kIntervalPatterns == kIntervalPatterns - 1 || pattern == patterns - 1;
      if (unloaded == length && interval_end) {
        Interval interval;
        for (int partition = 0; partition < kPartitions; ++partition) {
          const Group& group = groups[group_of[partition]];
          interval.snapshot[partition] = group.misr;
          bool counts = partition == kShared || ((enabled >> partition) & 1);
          if (!group.misr_known && counts) interval.known = false;
        }
        interval.no_majority = true;
        if (enabled_count >= 3) {
          for (int cluster = 0; cluster < kClusters && interval.no_majority; ++cluster) {
            if (!((enabled >> cluster) & 1)) continue;
            int same = 0;
            for (int other = 0; other < kClusters; ++other) {
              if (((enabled >> other) & 1) &&
                  interval.snapshot[other] == interval.snapshot[cluster]) {
                same++;
              }
            }
            if (2 * same > enabled_count) {
              interval.no_majority = false;
              interval.majority = interval.snapshot[cluster];
            }
          }
        }
        int index = int(session.intervals.size());
        if (!interval.no_majority) {
          for (int cluster = 0; cluster < kClusters; ++cluster) {
            if (((enabled >> cluster) & 1) && interval.snapshot[cluster] != interval.majority) {
              interval.failed |= uint16_t(1u << cluster);
              session.vote_failed |= uint16_t(1u << cluster);
              if (session.vote_fail[cluster] < 0) session.vote_fail[cluster] = index;
            }
          }
        } else {
          session.no_majority_seen = true;
        }
        if (index < kHistoryDepth) {
          session.history_count++;
          if (interval.no_majority) session.history_no_majority[index / 32] |= 1u << (index % 32);
        } else {
          session.unrecorded = true;
        }
        session.intervals.push_back(interval);
      }
    }

    if (pass == stop_pass_) {
      stopped = true;
      break;
    }

    // Load: the stimulus of cycle k ends in cell k - (L - Lc)
    for (Group& group : groups) {
      const int cls = group.shared ? 1 : 0;
      const int chains = group.shared ? kSharedChains : kClusterChains;
      for (int chain = 0; chain < chains; ++chain) {
        int chain_len = chain_length[cls][chain];
        const Bits256& stim = group.shared ? shared_stimulus[chain] : cluster_stimulus[chain];
        group.value[chain] = stim.shifted_down(length - chain_len) & Bits256::ones(chain_len);
        group.known[chain] = Bits256::ones(chain_len);
      }
    }

    auto to_state = [&](const Group& group, env::PartitionState& state) {
      const int chains = group.shared ? kSharedChains : kClusterChains;
      for (int chain = 0; chain < kSharedChains; ++chain) {
        if (chain < chains) {
          state.value[chain] = group.value[chain].to_bitset();
          state.known[chain] = group.known[chain].to_bitset();
        } else {
          state.value[chain].reset();
          state.known[chain].reset();
        }
      }
    };
    auto clear_above_length = [&](env::PartitionState& state, int cls) {
      for (int chain = 0; chain < kSharedChains; ++chain) {
        int chain_len = chain_length[cls][chain];
        if (chain_len == 0) {
          state.known[chain].reset();
        } else {
          state.known[chain] &= ~(env::ChainBits().set() << chain_len);
        }
      }
    };
    if (observer) {
      for (int partition = 0; partition < kPartitions; ++partition) {
        to_state(groups[group_of[partition]], view_loaded[partition]);
      }
    }

    // Capture, three-valued, isolation on
    if (pass < patterns) {
      for (Group& group : groups) {
        if (!group.capture) continue;
        const env::ChainSetup& capture_setup = pass >= fault_start_ ? setup_ : clean_setup_;
        to_state(group, scratch);
        env::capture(capture_setup, group.partition, true, scratch, nullptr);
        if (!config_.single_pulse) {
          clear_above_length(scratch, group.shared ? 1 : 0);
          env::capture(capture_setup, group.partition, true, scratch, nullptr);
        }
        // Known bits above a chain's length are kept at 0. The capture function rotates
        // the known vectors, and set bits there would mark wrapped unknown cells known.
        const int cls = group.shared ? 1 : 0;
        const int chains = group.shared ? kSharedChains : kClusterChains;
        for (int chain = 0; chain < chains; ++chain) {
          const Bits256 cells = Bits256::ones(chain_length[cls][chain]);
          group.value[chain] = to_bits(scratch.value[chain]) & cells;
          group.known[chain] = to_bits(scratch.known[chain]) & cells;
        }
      }
    }

    if (observer) {
      for (int partition = 0; partition < kPartitions; ++partition) {
        to_state(groups[group_of[partition]], view_captured[partition]);
      }
      PassView view;
      view.pass = pass;
      view.length = length;
      view.cluster_stimulus = &cluster_stimulus;
      view.shared_stimulus = &shared_stimulus;
      view.words = compare_pass ? &view_words : nullptr;
      view.loaded = &view_loaded;
      view.captured = pass < patterns ? &view_captured : nullptr;
      observer(view);
    }
  }

  for (int partition = 0; partition < kPartitions; ++partition) {
    const Group& group = groups[group_of[partition]];
    session.signature[partition] = group.misr;
    session.signature_known[partition] = group.misr_known;
  }

  int capture_extra = config_.single_pulse ? 2 * settle - 2 : 2 * settle - 1;
  session.loop_cycles = uint64_t(patterns + 1) * 4 * length + uint64_t(patterns) * capture_extra;

  if (stopped) {
    session.failed_clusters = session.compare_failed | session.vote_failed;
    session.result = kResultAborted;
    session.errors = 0;
    return session;
  }
  judge(session, config_);
  return session;
}

void Model::judge(Session& session, const Config& config) {
  const uint32_t enabled = config.compare_enable & 0xFFFF;
  session.golden_failed = 0;
  session.shared_mismatch = false;
  if (config.golden_enable) {
    for (int cluster = 0; cluster < kClusters; ++cluster) {
      if (((enabled >> cluster) & 1) && session.signature[cluster] != config.golden_cluster) {
        session.golden_failed |= uint16_t(1u << cluster);
      }
    }
    session.shared_mismatch = session.signature[kShared] != config.golden_shared;
  }
  session.failed_clusters = session.compare_failed | session.vote_failed | session.golden_failed;
  bool fail = session.failed_clusters != 0 || session.shared_mismatch;
  session.result = fail ? kResultFail : kResultPass;
  session.errors = fail ? 1u : 0u;
}

}  // namespace wkl::model
