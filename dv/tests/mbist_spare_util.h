// Memory BIST sessions with stuck cells in the collars' spare words: the bench and the
// scenarios that the in-system and hybrid spare tests share

#pragma once

#include <iterator>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "mbist_abort_util.h"

namespace wkl::tests {

struct SpareBench {
  Harness harness;
  mbist::Model model;
  Access access;
  CommandMonitor monitor;
  int stages = 0;

  explicit SpareBench(TestContext& test)
      : harness(test, env::uniform_setup(16)), model(harness_layout()), access(apb_access(test, harness)) {
    harness.set_apb_max_gap(0);
    harness.reset();
    model.load_macros(macro::all());
    stages = harness_stages(harness);
    monitor.attach(harness);
  }

  SpareBench(const SpareBench&) = delete;
  SpareBench& operator=(const SpareBench&) = delete;

  // One session checked in full: schedule, registers, counters, FIFO, macros and chains
  mbist::Session run(TestContext& test, const mbist::Config& config) {
    const Counters before = read_counters(access);
    const mbist::Session expected = run_mbist(test, harness, model, config, &monitor);
    check_schedule(test, monitor, config, expected, stages);
    check_mbist(test, access, expected, before);
    check_macros(test, model);
    check_chains(test, access, model);
    check_accelerator(test, harness);
    return expected;
  }

  // A hooked bit of a spare word stuck, the default one unless bit is given, in the
  // harness from the next core edge on. The model reads it from the store with the macros.
  void stick_spare(TestContext& test, int partition, int position, int spare, int value, int bit = -1) {
    const int id = macro::macro_id(partition, position);
    const int stuck_bit = bit < 0 ? macro::spare_hook_bit(id, spare) : bit;
    macro::set_spare_stuck(id, spare, value, stuck_bit);
    harness.step(2);
    model.load_macros(macro::all());
    test.note("spare " + std::to_string(spare) + " of partition " + std::to_string(partition) + " position " +
              std::to_string(position) + ": bit " + std::to_string(stuck_bit) + " stuck at " + std::to_string(value));
  }

  // Functional write and read back of one address, against the model
  uint64_t write_read(TestContext& test, int partition, int position, int address, uint64_t data) {
    func_write(harness, partition, position, address, data);
    model.functional_write(partition, position, address, data);
    const uint64_t seen = func_read(harness, partition, position, address);
    test.check_eq(seen, model.functional_read(partition, position, address),
                  "functional read of partition " + std::to_string(partition) + " position " +
                      std::to_string(position) + " address " + std::to_string(address));
    return seen;
  }

  // Power-on reset of every collar of the partitions set in the mask
  void collar_power_on_reset(uint32_t partitions) {
    harness.set_collar_por(partitions);
    harness.step(2);
    harness.set_collar_por(0);
    harness.step(2);
    for (int partition = 0; partition < mbist::kPartitions; ++partition)
      if ((partitions >> partition) & 1)
        for (int position : collar_positions(model.layout(), partition)) model.power_on_reset(partition, position);
  }

  // Core reset alone between sessions: the collars keep their repairs and lose their status
  void core_reset() {
    harness.reset();
    harness.step(4);
    clear_collar_status(model);
  }
};

inline int spare_at(const mbist::Model& model, int partition, int position, int address) {
  const mbist::Repair& committed = model.collar(partition, position).committed;
  for (int spare = 0; spare < mbist::kMaxSpares; ++spare)
    if (committed[spare].valid && committed[spare].addr == address) return spare;
  return -1;
}

inline uint64_t word_mask(int width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

// A stuck macro cell at a drawn address of a collar, returned
inline int place_stuck_cell(std::mt19937_64& random, const mbist::Layout& layout, int partition, int position,
                            const std::set<int>& taken = {}) {
  const mbist::CollarParams& params = layout.at(partition, position);
  int address = 0;
  do address = int(random() % uint64_t(params.depth));
  while (taken.count(address));
  add_macro_fault(partition, position,
                  stuck_at(address, int(random() % uint64_t(params.width)), int(random() & 1)));
  return address;
}

// A collar of the spare-bit scenarios and the spare bit it gets stuck
struct StuckSpareCase {
  int partition = 0;
  int position = 0;
  int bit = 0;
  int value = 0;
  std::string name() const {
    return "partition " + std::to_string(partition) + " position " + std::to_string(position) + " spare bit " +
           std::to_string(bit) + " stuck at " + std::to_string(value);
  }
};

// The four collars of the harness with spares, in cluster a and the shared partition. In
// round 0 each gets the lowest bit of its spare word stuck, and in round 1 the highest,
// at values chosen so that every word width sees both ends and both values.
inline std::vector<StuckSpareCase> spare_bit_cases(const mbist::Layout& layout, int cluster, int round) {
  const std::vector<std::pair<int, int>> collars = {
      {cluster, 0}, {cluster, 2}, {mbist::kShared, 0}, {mbist::kShared, 3}};
  const int low_values[] = {0, 1, 1, 0};
  std::vector<StuckSpareCase> cases;
  for (size_t index = 0; index < collars.size(); ++index) {
    StuckSpareCase entry;
    entry.partition = collars[index].first;
    entry.position = collars[index].second;
    entry.bit = round == 0 ? 0 : layout.at(entry.partition, entry.position).width - 1;
    entry.value = round == 0 ? low_values[index] : 1 - low_values[index];
    cases.push_back(entry);
  }
  return cases;
}

// Both words of a value and its inverse written and read back through a collar, which
// shows that the stuck spare serves no read of the address
inline void check_reads_written(TestContext& test, SpareBench& bench, std::mt19937_64& random, int partition,
                                int position, int address, const std::string& what) {
  const uint64_t mask = word_mask(bench.model.layout().at(partition, position).width);
  const uint64_t data = random() & mask;
  for (uint64_t word : {data, ~data & mask})
    test.check_eq(bench.write_read(test, partition, position, address, word), word,
                  what + ": functional read against the data written");
}

// Settled points 2, 3 and 5 with a free spare, for a stuck bit at either end of the word
// and either value. A first session commits spare 0 for a stuck macro cell in each collar,
// then spare 0 gets its bit stuck. Pass 1 fails on it, spare 1 takes the address and spare
// 0 is retired. Pass 2 keeps spare 1 where the macro cell is still stuck, and in cluster b,
// whose macro cell has recovered, releases it as transient and leaves the address to the
// macro. A core reset and a fresh analysis then keep spare 0 retired, and the collars'
// power-on reset at the end of the round frees it again for the next round.
inline void spare_bit_ends_replaced(TestContext& test, SpareBench& bench, std::mt19937_64& random) {
  const mbist::Layout& layout = bench.model.layout();
  const mbist::Config config = small_mbist_config();
  mbist::Config fresh = config;
  fresh.fresh = true;
  const int cluster_a = int(random() % mbist::kClusters);
  const int cluster_b = (cluster_a + 1 + int(random() % (mbist::kClusters - 1))) % mbist::kClusters;

  for (int round = 0; round < 2; ++round) {
    std::vector<StuckSpareCase> cases = spare_bit_cases(layout, cluster_a, round);
    StuckSpareCase recovered;
    recovered.partition = cluster_b;
    recovered.position = round == 0 ? 2 : 0;
    recovered.bit = round == 0 ? layout.at(cluster_b, 2).width - 1 : 0;
    recovered.value = 1;
    cases.push_back(recovered);
    const std::string where = "round " + std::to_string(round);

    std::vector<int> addresses;
    for (const StuckSpareCase& entry : cases)
      addresses.push_back(place_stuck_cell(random, layout, entry.partition, entry.position));
    mbist::Session expected = bench.run(test, config);
    test.check_eq(expected.result, int(mbist::kResultRepaired), where + ": model result of the first repair");
    for (size_t index = 0; index < cases.size(); ++index)
      test.check_eq(spare_at(bench.model, cases[index].partition, cases[index].position, addresses[index]), 0,
                    where + ": model spare of the first repair, " + cases[index].name());

    for (const StuckSpareCase& entry : cases)
      bench.stick_spare(test, entry.partition, entry.position, 0, entry.value, entry.bit);
    macro::get(macro::macro_id(recovered.partition, recovered.position)).clear_faults();

    expected = bench.run(test, config);
    test.check_eq(expected.result, int(mbist::kResultRepaired), where + ": model result with the stuck spares");
    test.check(expected.pass2, where + ": model ran no second pass");
    test.check_eq(expected.repairs, uint32_t(cases.size() - 1), where + ": model repair count");
    test.check_eq(expected.transients, 1u, where + ": model transient count");
    for (size_t index = 0; index < cases.size(); ++index) {
      const StuckSpareCase& entry = cases[index];
      const mbist::Repair& committed = bench.model.collar(entry.partition, entry.position).committed;
      const std::string what = where + ", " + entry.name();
      test.check(committed[0].retired && !committed[0].valid, what + ": model did not retire spare 0");
      test.check_eq(spare_at(bench.model, entry.partition, entry.position, addresses[index]),
                    index + 1 == cases.size() ? -1 : 1, what + ": model spare of the address");
      check_reads_written(test, bench, random, entry.partition, entry.position, addresses[index], what);
    }

    bench.core_reset();
    check_chains(test, bench.access, bench.model);
    expected = bench.run(test, fresh);
    test.check_eq(expected.repairs, uint32_t(cases.size() - 1), where + ": model repair count of the fresh analysis");
    for (size_t index = 0; index < cases.size(); ++index) {
      const StuckSpareCase& entry = cases[index];
      const std::string what = where + ", " + entry.name();
      test.check(bench.model.collar(entry.partition, entry.position).committed[0].retired,
                 what + ": model gave up the retired bit in the fresh analysis");
      check_reads_written(test, bench, random, entry.partition, entry.position, addresses[index], what);
    }

    bench.collar_power_on_reset(1u << cluster_a | 1u << cluster_b | 1u << mbist::kShared);
    for (const StuckSpareCase& entry : cases) {
      macro::clear_spare_faults(macro::macro_id(entry.partition, entry.position));
      macro::get(macro::macro_id(entry.partition, entry.position)).clear_faults();
    }
    bench.harness.step(2);
    bench.model.load_macros(macro::all());
    check_chains(test, bench.access, bench.model);
  }
}

// Settled points 1 and 5 with no free spare, for a stuck bit at either end of the word and
// either value. A first session commits every spare of each collar, then the spare that
// holds a drawn one of the addresses gets its bit stuck. It stays in service, fails again
// in pass 2 and makes its collar unrepairable, with the committed repair unchanged, and
// it still serves its address with the stuck bit. Clusters are fenced, the shared banks
// only raise the memory class. The collars' power-on reset ends each round.
inline void spare_bit_ends_no_free(TestContext& test, SpareBench& bench, std::mt19937_64& random) {
  const mbist::Layout& layout = bench.model.layout();
  const mbist::Config config = small_mbist_config();
  const int cluster = int(random() % mbist::kClusters);

  for (int round = 0; round < 2; ++round) {
    const std::vector<StuckSpareCase> cases = spare_bit_cases(layout, cluster, round);
    const std::string where = "round " + std::to_string(round);

    std::vector<int> addresses;
    for (const StuckSpareCase& entry : cases) {
      std::set<int> taken;
      for (int spare = 0; spare < layout.at(entry.partition, entry.position).spares; ++spare)
        taken.insert(place_stuck_cell(random, layout, entry.partition, entry.position, taken));
      addresses.push_back(*std::next(taken.begin(), int(random() % taken.size())));
    }
    mbist::Session expected = bench.run(test, config);
    test.check_eq(expected.result, int(mbist::kResultRepaired), where + ": model result of the first repair");

    std::vector<mbist::Repair> before;
    for (size_t index = 0; index < cases.size(); ++index) {
      const StuckSpareCase& entry = cases[index];
      const int spare = spare_at(bench.model, entry.partition, entry.position, addresses[index]);
      test.check(spare >= 0, where + ", " + entry.name() + ": model committed no spare for the address");
      for (int held = 0; held < layout.at(entry.partition, entry.position).spares; ++held)
        test.check(bench.model.collar(entry.partition, entry.position).committed[held].valid,
                   where + ", " + entry.name() + ": model left a spare free");
      before.push_back(bench.model.collar(entry.partition, entry.position).committed);
      bench.stick_spare(test, entry.partition, entry.position, spare, entry.value, entry.bit);
    }

    expected = bench.run(test, config);
    test.check_eq(expected.result, int(mbist::kResultFail), where + ": model result with the stuck spares");
    test.check_eq(expected.fence, 1u << cluster, where + ": model fence");
    test.check_eq(expected.repairs, 0u, where + ": model repair count");
    for (size_t index = 0; index < cases.size(); ++index) {
      const StuckSpareCase& entry = cases[index];
      const std::string what = where + ", " + entry.name();
      test.check(expected.answers[entry.partition][entry.position].unrepairable,
                 what + ": model left the collar repairable");
      test.check(bench.model.collar(entry.partition, entry.position).committed == before[index],
                 what + ": model changed the committed repair of an unrepairable collar");

      // The stuck bit shows in exactly one of the two words
      const uint64_t mask = word_mask(layout.at(entry.partition, entry.position).width);
      const uint64_t stuck = 1ull << entry.bit;
      const uint64_t data = random() & mask;
      for (uint64_t word : {data, ~data & mask}) {
        const uint64_t want = entry.value ? word | stuck : word & ~stuck;
        test.check_eq(bench.write_read(test, entry.partition, entry.position, addresses[index], word), want,
                      what + ": functional read through the stuck spare");
      }
    }

    bench.collar_power_on_reset(1u << cluster | 1u << mbist::kShared);
    for (const StuckSpareCase& entry : cases) {
      macro::clear_spare_faults(macro::macro_id(entry.partition, entry.position));
      macro::get(macro::macro_id(entry.partition, entry.position)).clear_faults();
    }
    bench.harness.step(2);
    bench.model.load_macros(macro::all());
  }
}

}  // namespace wkl::tests
