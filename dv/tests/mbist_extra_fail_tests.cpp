// Memory BIST sessions in which pass 1 runs out of spares and one more address fails,
// against the memory BIST model

#include <algorithm>
#include <random>
#include <set>
#include <tuple>
#include <vector>

#include "mbist_spare_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// March C- reads every address five times a pass. A stuck-at-1 cell fails the first of
// them, in element 1, so the stuck cells placed here take their spares in ascending
// address order before a one-read corruption with skip 1 or more fires.
macro::Fault corrupted_read(int address, int bit, int skip) {
  macro::Fault fault;
  fault.kind = macro::FaultKind::kTransient;
  fault.address = address;
  fault.mask = uint64_t{1} << bit;
  fault.skip = skip;
  return fault;
}

// Distinct addresses of a collar, drawn
std::vector<int> draw_addresses(std::mt19937_64& random, int depth, size_t count) {
  std::set<int> drawn;
  while (drawn.size() < count) drawn.insert(int(random() % uint64_t(depth)));
  std::vector<int> addresses(drawn.begin(), drawn.end());
  std::shuffle(addresses.begin(), addresses.end(), random);
  return addresses;
}

// Stuck-at-1 cells at every address but the last, which gets a corruption of one read
// after the stuck cells have taken the spares, or a stuck cell too
std::vector<int> place_extra_fail(std::mt19937_64& random, const mbist::Layout& layout, int partition, int position,
                                  size_t stuck, bool extra_stuck) {
  const mbist::CollarParams& params = layout.at(partition, position);
  const std::vector<int> addresses = draw_addresses(random, params.depth, stuck + 1);
  for (size_t index = 0; index < stuck; ++index)
    add_macro_fault(partition, position, stuck_at(addresses[index], int(random() % uint64_t(params.width)), 1));
  const int bit = int(random() % uint64_t(params.width));
  add_macro_fault(partition, position,
                  extra_stuck ? stuck_at(addresses.back(), bit, 1)
                              : corrupted_read(addresses.back(), bit, 1 + int(random() % 4)));
  return addresses;
}

std::string where(int partition, int position) {
  return "partition " + std::to_string(partition) + " position " + std::to_string(position);
}

// Every pass-2 fail that the FIFO took is at one address of one collar, and there is one
void check_pass2_entries(TestContext& test, const mbist::Session& session, int partition, int position,
                         int address) {
  int entries = 0;
  for (const mbist::FifoEntry& entry : session.fifo) {
    if (!entry.pass2) continue;
    ++entries;
    test.check(entry.partition == partition && entry.position == position && entry.address == address,
               "model pass-2 fail at " + describe(entry) + ", expected only " + where(partition, position) +
                   " address " + std::to_string(address));
  }
  test.check(entries > 0, "model logged no pass-2 fail at the extra address");
}

}  // namespace

// Settled points 1 and 2: both spares of a filter file go to stuck cells in pass 1, and a
// third address fails once, later in pass 1, with no spare left. It stays unrepaired, pass
// 2 reads it clean, and the collar commits its two spares. In a psum file of another
// cluster two stuck cells and two one-read corruptions take the four spares in pass 1 and a
// fifth address fails later. Pass 2 keeps the two spares whose macro words fail again and
// releases the other two as transient. The repairs serve their words, the extra addresses
// go to the macro, and the next session passes on the committed repairs.
WKL_TEST(mbist_extra_fail_transient) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 83 + 43);
  const mbist::Layout& layout = bench.model.layout();
  const int cluster_a = int(random() % mbist::kClusters);
  const int cluster_b = (cluster_a + 1 + int(random() % (mbist::kClusters - 1))) % mbist::kClusters;

  const std::vector<int> filter = place_extra_fail(random, layout, cluster_a, 0, 2, false);

  // Psum file: the corruptions of skip 0 fail in element 1 among the stuck cells
  const mbist::CollarParams& psum_params = layout.at(cluster_b, 2);
  const std::vector<int> psum = draw_addresses(random, psum_params.depth, 5);
  for (int index = 0; index < 2; ++index)
    add_macro_fault(cluster_b, 2, stuck_at(psum[index], int(random() % uint64_t(psum_params.width)), 1));
  for (int index = 2; index < 4; ++index)
    add_macro_fault(cluster_b, 2, corrupted_read(psum[index], int(random() % uint64_t(psum_params.width)), 0));
  add_macro_fault(cluster_b, 2, corrupted_read(psum[4], int(random() % uint64_t(psum_params.width)), 1));

  const mbist::Config config = small_mbist_config();
  mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result");
  test.check(expected.pass2, "model ran no second pass");
  test.check_eq(expected.repairs, 4u, "model repair count");
  test.check_eq(expected.transients, 2u, "model transient count");
  test.check_eq(expected.fence, 0u, "model fence");
  for (const auto& [partition, position, addresses, kept] :
       {std::make_tuple(cluster_a, 0, filter, 2), std::make_tuple(cluster_b, 2, psum, 2)}) {
    const std::string what = where(partition, position);
    test.check(!expected.answers[partition][position].unrepairable, what + ": model made the collar unrepairable");
    test.check(bench.model.collar(partition, position).fail, what + ": model shows no fail in the collar status");
    for (int index = 0; index < kept; ++index)
      test.check(spare_at(bench.model, partition, position, addresses[size_t(index)]) >= 0,
                 what + ": model committed no spare for stuck address " + std::to_string(addresses[size_t(index)]));
    for (size_t index = size_t(kept); index < addresses.size(); ++index)
      test.check_eq(spare_at(bench.model, partition, position, addresses[index]), -1,
                    what + ": model spare of corrupted address " + std::to_string(addresses[index]));
    for (int address : addresses) check_reads_written(test, bench, random, partition, position, address, what);
  }

  expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultPass), "model result of the next session");
  test.check(!expected.pass2, "model ran a second pass in the next session");
}

// Settled point 1 with the extra address stuck: a filter file with spare 0 committed
// gets two more stuck cells. Spare 1 takes the first, the second stays unrepaired, fails
// again in pass 2, and the collar is unrepairable with its committed repair unchanged.
// Another cluster's filter file in the same session fails at a third address only once
// after its two spares are taken, and commits both spares. Only the first cluster is
// fenced.
WKL_TEST(mbist_extra_fail_stuck) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 89 + 47);
  const mbist::Layout& layout = bench.model.layout();
  const int cluster_a = int(random() % mbist::kClusters);
  const int cluster_b = (cluster_a + 1 + int(random() % (mbist::kClusters - 1))) % mbist::kClusters;
  const mbist::Config config = small_mbist_config();

  const std::vector<int> first = draw_addresses(random, layout.at(cluster_a, 0).depth, 3);
  add_macro_fault(cluster_a, 0, stuck_at(first[0], int(random() % 16), 1));
  bench.run(test, config);
  test.check_eq(spare_at(bench.model, cluster_a, 0, first[0]), 0, "model spare of the first repair");
  const mbist::Repair committed = bench.model.collar(cluster_a, 0).committed;

  for (size_t index = 1; index < first.size(); ++index)
    add_macro_fault(cluster_a, 0, stuck_at(first[index], int(random() % 16), 1));
  const std::vector<int> second = place_extra_fail(random, layout, cluster_b, 0, 2, false);
  const mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result");
  test.check_eq(expected.fence, 1u << cluster_a, "model fence");
  test.check_eq(expected.repairs, 2u, "model repair count");
  test.check(expected.answers[cluster_a][0].unrepairable, "model left the collar repairable");
  test.check(bench.model.collar(cluster_a, 0).committed == committed,
             "model changed the committed repair of the unrepairable collar");
  test.check(!expected.answers[cluster_b][0].unrepairable, "model made the other cluster's collar unrepairable");
  const int extra = std::max(first[1], first[2]);
  check_pass2_entries(test, expected, cluster_a, 0, extra);

  for (int address : first)
    bench.write_read(test, cluster_a, 0, address, random() & 0xFFFF);
  check_reads_written(test, bench, random, cluster_a, 0, first[0], where(cluster_a, 0));
  for (size_t index = 0; index < second.size(); ++index) {
    test.check_eq(spare_at(bench.model, cluster_b, 0, second[index]) >= 0, index < 2,
                  where(cluster_b, 0) + ": model spare of address " + std::to_string(second[index]));
    check_reads_written(test, bench, random, cluster_b, 0, second[index], where(cluster_b, 0));
  }
}

// Settled point 1 in the shared partition: a bank with three spares runs out of them on
// stuck cells and fails once at a fourth address, which pass 2 reads clean, so it commits
// its three spares. The other bank runs out of its two spares and its extra address is
// stuck, so it is unrepairable, which raises the memory class and fences nothing. A
// cluster's repair in the same session is committed. The next session finds the same
// unrepairable bank and the other repairs in place.
WKL_TEST(mbist_extra_fail_shared) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 97 + 53);
  const mbist::Layout& layout = bench.model.layout();
  const int cluster = int(random() % mbist::kClusters);

  const std::vector<int> repaired = place_extra_fail(random, layout, mbist::kShared, 3, 3, false);
  const std::vector<int> failed = place_extra_fail(random, layout, mbist::kShared, 0, 2, true);
  const int cluster_address = int(random() % 32);
  add_macro_fault(cluster, 0, stuck_at(cluster_address, int(random() % 16), int(random() & 1)));

  const mbist::Config config = small_mbist_config();
  mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result");
  test.check_eq(expected.fence, 0u, "model fence");
  test.check(expected.memory_error, "model memory class");
  test.check_eq(expected.repairs, 4u, "model repair count");
  test.check(!expected.answers[mbist::kShared][3].unrepairable, "model made the three-spare bank unrepairable");
  test.check(expected.answers[mbist::kShared][0].unrepairable, "model left the two-spare bank repairable");
  for (const mbist::Spare& spare : bench.model.collar(mbist::kShared, 0).committed)
    test.check(!spare.valid, "model committed a spare in the unrepairable bank");
  for (size_t index = 0; index < repaired.size(); ++index)
    test.check_eq(spare_at(bench.model, mbist::kShared, 3, repaired[index]) >= 0, index < 3,
                  "model spare of bank 3 address " + std::to_string(repaired[index]));
  test.check(spare_at(bench.model, cluster, 0, cluster_address) >= 0, "model committed no spare in the cluster");

  for (int address : repaired)
    check_reads_written(test, bench, random, mbist::kShared, 3, address, where(mbist::kShared, 3));
  for (int address : failed) bench.write_read(test, mbist::kShared, 0, address, random());
  check_reads_written(test, bench, random, cluster, 0, cluster_address, where(cluster, 0));

  expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result of the next session");
  test.check_eq(expected.fence, 0u, "model fence of the next session");
  test.check_eq(expected.repairs, 0u, "model repair count of the next session");
  test.check_eq(expected.fail_map[cluster], 0u, "model fail map of the repaired cluster in the next session");
}

// Settled point 7 for a session that repairs: a filter file runs out of spares with an
// extra address that fails once, and a psum file keeps one spare and releases another.
// The acknowledge stays high after the request falls, so the release times out after the
// commit. The repairs stand and the repair and transient counters count them. The result
// is aborted with the watchdog and abort classes and no other, COUNT_ABORT grows and
// COUNT_FAIL does not, and nothing is fenced, as for the repaired outcome.
WKL_TEST(mbist_extra_fail_release_timeout) {
  SpareBench bench(test);
  std::mt19937_64 random(test.seed() * 101 + 59);
  const mbist::Layout& layout = bench.model.layout();
  const int cluster_a = int(random() % mbist::kClusters);
  const int cluster_b = (cluster_a + 1 + int(random() % (mbist::kClusters - 1))) % mbist::kClusters;
  write_ok(test, bench.harness, WKL_REG_QUIESCE_TIMEOUT, 40);

  const std::vector<int> filter = place_extra_fail(random, layout, cluster_a, 0, 2, false);
  const std::vector<int> psum = draw_addresses(random, layout.at(cluster_b, 2).depth, 2);
  add_macro_fault(cluster_b, 2, stuck_at(psum[0], int(random() % 32), 1));
  add_macro_fault(cluster_b, 2, corrupted_read(psum[1], int(random() % 32), 0));

  AccelConfig stuck = bench.harness.accel().config();
  stuck.ack_stuck = true;
  bench.harness.accel().configure(stuck);
  const mbist::Config config = small_mbist_config();
  const Counters before = read_counters(bench.access);
  const mbist::Session expected = run_mbist(test, bench.harness, bench.model, config, &bench.monitor);
  stuck.ack_stuck = false;
  bench.harness.accel().configure(stuck);
  bench.harness.step(40);

  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the completed session");
  test.check_eq(expected.repairs, 3u, "model repair count");
  test.check_eq(expected.transients, 1u, "model transient count");
  test.check(!expected.memory_error && expected.fence == 0, "model memory class or fence");
  MbistCheck options;
  options.result = mbist::kResultAborted;
  options.extra_errors = kErrorWatchdog | kErrorAbort;
  check_mbist(test, bench.access, expected, before, options);
  test.check_eq(bench.harness.ports().alarm, kErrorWatchdog | kErrorAbort, "lbist_soc_alarm");
  test.check_eq(bench.harness.ports().fence, 0u, "lbist_soc_fence");
  check_schedule(test, bench.monitor, config, expected, bench.stages);
  check_macros(test, bench.model);
  check_chains(test, bench.access, bench.model);
  for (int address : filter) check_reads_written(test, bench, random, cluster_a, 0, address, where(cluster_a, 0));
  for (int address : psum) check_reads_written(test, bench, random, cluster_b, 2, address, where(cluster_b, 2));
  test.check(spare_at(bench.model, cluster_b, 2, psum[0]) >= 0, "model committed no spare for the stuck psum cell");
}
