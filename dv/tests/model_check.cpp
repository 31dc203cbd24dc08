// Reference model against a plain cycle-by-cycle session simulation

#include <random>
#include <sstream>

#include "env.h"
#include "response_reference.h"
#include "test_registry.h"
#include "wkl_model.h"
#include "wkl_tables.h"

namespace {

using namespace wkl;
using model::Config;
using model::Session;

// One session run cell by cell: every cluster on its own chains, the ring generator and
// phase shifter by row parity, and the compare and vote counted position by position.
// It shares only the capture function with the model.
struct CycleReference {
  Config config;
  env::ChainSetup setup;
  Session session;

  static uint64_t ring_step(uint64_t x) {
    uint64_t next = 0;
    for (int row = 0; row < 64; ++row) {
      next |= uint64_t(__builtin_parityll(x & tables::PRPG_NEXT_MASK[row])) << row;
    }
    return next;
  }

  bool masked(int shared, int chain, int cycle) const {
    if (!shared && ((config.static_mask_cluster >> chain) & 1)) return true;
    if (shared && ((config.static_mask_shared >> chain) & 1)) return true;
    for (uint32_t entry : config.windows) {
      if (!(entry & 1) || int((entry >> 1) & 1) != shared) continue;
      if (int((entry >> 2) & 0x3F) != chain) continue;
      int first = (entry >> 8) & 0xFF, last = (entry >> 16) & 0xFF;
      if (first <= cycle && cycle <= last) return true;
    }
    return false;
  }

  void run() {
    session = Session();
    session.vote_fail.fill(-1);
    session.signature_known.fill(true);
    const int patterns = int(config.patterns);
    const int length = int(config.shift_length);
    const uint32_t enabled = config.compare_enable & 0xFFFF;
    int enabled_count = 0;
    for (int c = 0; c < 16; ++c) enabled_count += (enabled >> c) & 1;

    std::array<env::PartitionState, 17> chains;
    for (auto& state : chains) state.reset();
    std::array<uint32_t, 17> misr{};
    std::array<bool, 17> misr_known;
    misr_known.fill(true);

    uint64_t x = config.seeds[0];
    int seed_index = 0;
    uint64_t hold_cluster = 0, hold_shared = 0;

    for (int pass = 0; pass <= patterns; ++pass) {
      uint32_t reseed = config.reseed_interval & 0xFF;
      if (pass > 0 && pass < patterns && reseed > 0 && pass % (64 * int(reseed)) == 0) {
        seed_index++;
        x = config.seeds[seed_index % 8];
      }
      for (int cycle = 0; cycle < length; ++cycle) {
        // Observe cell 0 of every chain before the pulse
        std::array<uint16_t, 17> word{};
        std::array<uint16_t, 17> unknown{};
        for (int p = 0; p < 17; ++p) {
          int shared = p == 16;
          int count = shared ? 64 : 60;
          for (int chain = 0; chain < count; ++chain) {
            if (masked(shared, chain, cycle)) continue;
            uint16_t column = shared ? tables::COMPACTOR_SHARED_COLUMN[chain]
                                     : tables::COMPACTOR_CLUSTER_COLUMN[chain];
            if (chains[p].value[chain][0]) word[p] ^= column;
            if (!chains[p].known[chain][0]) unknown[p] |= column;
          }
        }

        // Stimulus
        int toggle = config.low_toggle & 3;
        bool enable = toggle == 0 || (toggle == 1 && (x >> 63)) ||
                      (toggle == 2 && (x >> 63) && ((x >> 62) & 1)) ||
                      (toggle == 3 && (x >> 63) && ((x >> 62) & 1) && ((x >> 61) & 1));
        if (enable) {
          hold_cluster = 0;
          hold_shared = 0;
          for (int k = 0; k < 60; ++k) {
            hold_cluster |= uint64_t(__builtin_parityll(x & tables::PS_CLUSTER_MASK[k])) << k;
          }
          for (int k = 0; k < 64; ++k) {
            hold_shared |= uint64_t(__builtin_parityll(x & tables::PS_SHARED_MASK[k])) << k;
          }
        }
        x = ring_step(x);
        std::array<bool, 64> cluster_in{}, shared_in{};
        for (int k = 0; k < 64; ++k) {
          cluster_in[k] = k < 60 && ((hold_cluster >> k) & 1);
          shared_in[k] = (hold_shared >> k) & 1;
        }
        for (int p = 0; p < 17; ++p) env::shift(setup, p, chains[p], p == 16 ? shared_in : cluster_in);

        if (pass == 0) continue;
        const int pattern = pass - 1;
        for (int p = 0; p < 17; ++p) {
          misr[p] = model::misr_step(misr[p], word[p]);
          if (unknown[p]) misr_known[p] = false;
        }
        compare(word, unknown, enabled, enabled_count, cycle, pattern);
      }

      if (pass >= 1) {
        const int pattern = pass - 1;
        if (pattern % 64 == 63 || pattern == patterns - 1) vote(misr, misr_known, enabled, enabled_count);
      }

      // Capture, with the known bits above each chain's length cleared first
      if (pass < patterns) {
        for (int p = 0; p < 17; ++p) {
          if (!((config.capture_enable >> p) & 1)) continue;
          for (int pulse = 0; pulse < (config.single_pulse ? 1 : 2); ++pulse) {
            for (int chain = 0; chain < env::chain_count(p); ++chain) {
              int length = env::chain_length(setup, p, chain);
              for (int cell = length; cell < env::kMaxLength; ++cell) chains[p].known[chain][cell] = false;
            }
            env::capture(setup, p, true, chains[p], nullptr);
          }
        }
      }
    }
    session.signature = misr;
    session.signature_known = misr_known;
    model::Model::judge(session, config);
  }

  void compare(const std::array<uint16_t, 17>& word, const std::array<uint16_t, 17>& unknown,
               uint32_t enabled, int, int cycle, int pattern) {
    tests::reference_compare(session, word, unknown, enabled, cycle, pattern);
  }

  void vote(const std::array<uint32_t, 17>& misr, const std::array<bool, 17>& misr_known,
            uint32_t enabled, int) {
    tests::reference_vote(session, misr, misr_known, enabled);
  }
};

#define EXPECT_SAME(field)                                                         \
  do {                                                                             \
    if (!(fast.field == slow.field)) {                                             \
      std::ostringstream text;                                                     \
      text << "case " << index << ": model and cycle reference differ in " #field; \
      test.fail(text.str());                                                       \
    }                                                                              \
  } while (0)

}  // namespace

WKL_TEST(model_cycle_reference) {
  std::mt19937_64 random(test.seed() ^ 0x6D6F64656CULL);
  const int cases = 24;
  for (int index = 0; index < cases; ++index) {
    Config config;
    config.patterns = 1 + random() % 140;
    int max_length = 1 + int(random() % 40);
    env::ChainSetup setup = index % 3 == 0 ? env::uniform_setup(max_length, random())
                                           : env::random_setup(random(), max_length, int(random() % 4));
    config.shift_length = max_length + int(random() % 3);
    if (config.shift_length > 256) config.shift_length = 256;
    config.settle = 1 + random() % 20;
    config.single_pulse = random() % 4 == 0;
    config.low_toggle = index % 4;
    config.reseed_interval = random() % 3;
    for (auto& seed : config.seeds) seed = random();
    config.compare_enable = index % 5 == 0 ? uint32_t(random() & 0xFFFF) : 0xFFFF;
    config.capture_enable = index % 6 == 1 ? uint32_t(random() & 0x1FFFF) : 0x1FFFF;
    config.static_mask_cluster = random() & random() & random() & ((1ULL << 60) - 1);
    config.static_mask_shared = random() & random() & random();
    for (auto& entry : config.windows) {
      if (random() % 2) {
        entry = 1u | uint32_t(random() % 2) << 1 | uint32_t(random() % 64) << 2 |
                uint32_t(random() % 48) << 8 | uint32_t(random() % 48) << 16;
      }
    }
    int faults = int(random() % 3);
    for (int f = 0; f < faults; ++f) {
      env::Fault fault;
      fault.active = true;
      fault.cluster = int(random() % 17);
      int partition = fault.cluster;
      fault.chain = int(random() % env::chain_count(partition));
      fault.cell = int(random() % env::chain_length(setup, partition, fault.chain));
      fault.value = int(random() % 2);
      setup.faults.push_back(fault);
    }

    model::Model fast_model(config, setup);
    Session fast = fast_model.run();
    CycleReference reference{config, setup, {}};
    reference.run();
    const Session& slow = reference.session;

    EXPECT_SAME(signature);
    EXPECT_SAME(signature_known);
    EXPECT_SAME(intervals.size());
    for (size_t i = 0; i < fast.intervals.size(); ++i) {
      EXPECT_SAME(intervals[i].snapshot);
      EXPECT_SAME(intervals[i].known);
      EXPECT_SAME(intervals[i].no_majority);
      EXPECT_SAME(intervals[i].majority);
      EXPECT_SAME(intervals[i].failed);
    }
    EXPECT_SAME(pushes);
    EXPECT_SAME(push_count);
    EXPECT_SAME(slot_drops);
    EXPECT_SAME(failing_cycles);
    EXPECT_SAME(no_majority_cycles);
    EXPECT_SAME(unknown_compare_cycles);
    for (int c = 0; c < 16; ++c) {
      EXPECT_SAME(first_fail[c].reg());
    }
    EXPECT_SAME(vote_fail);
    EXPECT_SAME(failed_clusters);
    EXPECT_SAME(result);
    EXPECT_SAME(history_count);
    EXPECT_SAME(history_no_majority);
    EXPECT_SAME(unrecorded);
  }
  test.note("24 random sessions agree with the cycle reference");
}
