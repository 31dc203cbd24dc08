// Memory BIST sessions with stuck cells in the collars' spare words, against the memory
// BIST model

#include <random>
#include <set>

#include "mbist_spare_util.h"

using namespace wkl;
using namespace wkl::tests;

// M-05: a committed spare develops a stuck bit. Pass 1 fails on it, the next free spare
// takes its address and the failing one is retired. Pass 2 finds the macro word behind the
// address still stuck, so the new spare is kept, and afterwards the new spare serves the
// address whatever is written, which neither the macro word nor the old spare can do.
// A cluster register file and a shared bank at once.
WKL_TEST(mbist_spare_stuck_replaced) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 53 + 11);
  const mbist::Layout& layout = bench.model.layout();
  const mbist::Config config = small_mbist_config();
  const int cluster = int(random() % mbist::kClusters);
  const std::vector<std::pair<int, int>> collars = {{cluster, 0}, {mbist::kShared, 0}};

  std::vector<int> addresses;
  for (const auto& [partition, position] : collars)
    addresses.push_back(place_stuck_cell(random, layout, partition, position));
  mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the first repair");

  for (size_t index = 0; index < collars.size(); ++index) {
    const auto& [partition, position] = collars[index];
    test.check_eq(spare_at(bench.model, partition, position, addresses[index]), 0, "model spare of the first repair");
    bench.stick_spare(test, partition, position, 0, int(random() & 1));
  }

  expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result with the stuck spare");
  test.check(expected.pass2, "model ran no second pass");
  test.check_eq(expected.repairs, uint32_t(collars.size()), "model repair count");
  test.check_eq(expected.transients, 0u, "model transient count");
  for (size_t index = 0; index < collars.size(); ++index) {
    const auto& [partition, position] = collars[index];
    const mbist::Repair& committed = bench.model.collar(partition, position).committed;
    test.check(committed[0].retired && !committed[0].valid, "model did not retire the stuck spare");
    test.check_eq(spare_at(bench.model, partition, position, addresses[index]), 1, "model replacement spare");

    // Each stuck bit reads wrong in one of the two words, in the macro and the old spare
    const uint64_t mask = word_mask(layout.at(partition, position).width);
    const uint64_t data = random() & mask;
    for (uint64_t word : {data, ~data & mask})
      test.check_eq(bench.write_read(test, partition, position, addresses[index], word), word,
                    "functional read of the replaced address against the data written");
  }
}

// Settled points 1 and 5: both spares of a collar are committed and one of them develops
// a stuck bit. With no free spare it stays in service, pass 2 fails on it again, and the
// collar is unrepairable with its committed repair unchanged. The stuck spare still serves
// its address afterwards. The cluster is fenced and the shared bank fences nothing.
WKL_TEST(mbist_spare_stuck_no_free) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 59 + 13);
  const mbist::Layout& layout = bench.model.layout();
  const mbist::Config config = small_mbist_config();
  const int cluster = int(random() % mbist::kClusters);
  const std::vector<std::pair<int, int>> collars = {{cluster, 0}, {mbist::kShared, 0}};

  std::vector<int> addresses;
  for (const auto& [partition, position] : collars) {
    const int first = place_stuck_cell(random, layout, partition, position);
    place_stuck_cell(random, layout, partition, position, {first});
    addresses.push_back(first);
  }
  mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the first repair");
  test.check_eq(expected.repairs, 4u, "model repair count of the first repair");

  std::vector<int> spares;
  std::vector<mbist::Repair> before;
  for (size_t index = 0; index < collars.size(); ++index) {
    const auto& [partition, position] = collars[index];
    spares.push_back(spare_at(bench.model, partition, position, addresses[index]));
    test.check(spares.back() >= 0, "model committed no spare for the first address");
    before.push_back(bench.model.collar(partition, position).committed);
    bench.stick_spare(test, partition, position, spares.back(), int(random() & 1));
  }

  expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result with the stuck spare");
  test.check_eq(expected.fence, 1u << cluster, "model fence");
  test.check_eq(expected.repairs, 0u, "model repair count");
  for (size_t index = 0; index < collars.size(); ++index) {
    const auto& [partition, position] = collars[index];
    test.check(expected.answers[partition][position].unrepairable, "model left the collar repairable");
    test.check(bench.model.collar(partition, position).committed == before[index],
               "model changed the committed repair of an unrepairable collar");

    // One of the two words reads back with the stuck bit
    const uint64_t mask = word_mask(layout.at(partition, position).width);
    const uint64_t data = random() & mask;
    const uint64_t first = bench.write_read(test, partition, position, addresses[index], data);
    const uint64_t second = bench.write_read(test, partition, position, addresses[index], ~data & mask);
    test.check(first != data || second != (~data & mask), "the stuck spare no longer serves its address");
  }
}

// Settled point 3: a spare retired for a stuck bit stays out of use through fresh
// analyses. The first fresh analysis gives the failing address to the next spare, and a
// second one with two failing addresses finds no spare for the other, so the collar is
// unrepairable. After the collar's power-on reset the stuck spare is free again, takes
// an address and fails in pass 2.
WKL_TEST(mbist_spare_retired_after_fresh) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 61 + 17);
  const mbist::Layout& layout = bench.model.layout();
  const int cluster = int(random() % mbist::kClusters);
  const int position = 0;
  const mbist::Config config = small_mbist_config();
  mbist::Config fresh = config;
  fresh.fresh = true;

  const int address = place_stuck_cell(random, layout, cluster, position);
  bench.run(test, config);
  test.check_eq(spare_at(bench.model, cluster, position, address), 0, "model spare of the first repair");
  bench.stick_spare(test, cluster, position, 0, int(random() & 1));
  bench.run(test, config);
  test.check(bench.model.collar(cluster, position).committed[0].retired, "model did not retire the stuck spare");

  mbist::Session expected = bench.run(test, fresh);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the first fresh analysis");
  test.check_eq(spare_at(bench.model, cluster, position, address), 1, "model spare of the first fresh analysis");
  test.check(bench.model.collar(cluster, position).committed[0].retired, "model gave up the retired bit");

  const mbist::Repair kept = bench.model.collar(cluster, position).committed;
  place_stuck_cell(random, layout, cluster, position, {address});
  expected = bench.run(test, fresh);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result with one spare for two addresses");
  test.check(bench.model.collar(cluster, position).committed == kept, "model changed the committed repair");
  const uint64_t data = random() & 0xFFFF;
  for (uint64_t word : {data, ~data & 0xFFFF})
    test.check_eq(bench.write_read(test, cluster, position, address, word), word,
                  "functional read of the address served by the second spare");

  bench.harness.set_collar_por(1u << cluster);
  bench.harness.step(2);
  bench.harness.set_collar_por(0);
  bench.harness.step(2);
  for (int other : collar_positions(layout, cluster)) bench.model.power_on_reset(cluster, other);
  expected = bench.run(test, fresh);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result after the power-on reset");
  test.check(expected.answers[cluster][position].unrepairable, "model left the collar repairable");
}

// A stuck bit at the lowest and at the highest bit of a spare word, at both values, in
// the 16-, 32- and 64-bit collars, with a free spare to take the address
WKL_TEST(mbist_spare_bit_ends_replaced) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 67 + 29);
  spare_bit_ends_replaced(test, bench, random);
}

// The same stuck bits with every spare of the collar committed
WKL_TEST(mbist_spare_bit_ends_no_free) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 71 + 31);
  spare_bit_ends_no_free(test, bench, random);
}
