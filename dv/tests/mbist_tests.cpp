// Memory BIST sessions on the harness's collars, against the memory BIST model

#include <algorithm>
#include <random>
#include <set>

#include "mbist_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

using macro::Fault;
using macro::FaultKind;

// A harness on short chains, out of reset, with the model beside it
struct Bench {
  Harness harness;
  mbist::Model model;
  Access access;
  CommandMonitor monitor;
  int stages;

  explicit Bench(TestContext& test, const HarnessOptions& options = {})
      : harness(test, env::uniform_setup(16), options),
        model(harness_layout()),
        access(apb_access(test, harness)),
        stages(0) {
    harness.set_apb_max_gap(0);
    harness.reset();
    model.load_macros(macro::all());
    stages = harness_stages(harness);
    monitor.attach(harness);
  }

  // One session, checked in full against the model
  mbist::Session run(TestContext& test, const mbist::Config& config, const MbistCheck& options = {}) {
    const Counters before = read_counters(access);
    const mbist::Session expected = run_mbist(test, harness, model, config, &monitor);
    check_schedule(test, monitor, config, expected, stages);
    check_mbist(test, access, expected, before, options);
    test.check_eq(harness.ports().alarm, access.read(WKL_REG_ERROR) & kErrorAll, "lbist_soc_alarm against ERROR");
    check_macros(test, model);
    check_accelerator(test, harness);
    return expected;
  }
};

// A cluster, drawn from the seed, and its collar positions
int draw_cluster(std::mt19937_64& random) { return int(random() % mbist::kClusters); }

// Writes a word through the collar, and checks that a read returns it while the macro word
// behind the repaired address holds something else
void check_spare_serves(TestContext& test, Bench& bench, int partition, int position, int address,
                        uint64_t data, bool macro_differs = true) {
  func_write(bench.harness, partition, position, address, data);
  bench.model.functional_write(partition, position, address, data);
  const uint64_t seen = func_read(bench.harness, partition, position, address);
  const uint64_t expected = bench.model.functional_read(partition, position, address);
  test.check_eq(seen, expected, "functional read of the repaired address " + std::to_string(address));
  test.check_eq(seen, data, "functional read of the repaired address against the data written");
  if (macro_differs) {
    const uint64_t macro_word = macro::get(macro::macro_id(partition, position)).read(address);
    bench.model.macro(partition, position).read(address);
    test.check(macro_word != data, "the macro word behind repaired address " + std::to_string(address) +
                                       " holds the data, so the read does not show the spare");
  }
}

// Committed spare of a collar that holds an address
int spare_at(const mbist::Model& model, int partition, int position, int address) {
  const mbist::CollarState& state = model.collar(partition, position);
  for (int spare = 0; spare < mbist::kMaxSpares; ++spare)
    if (state.committed[spare].valid && state.committed[spare].addr == address) return spare;
  return -1;
}

}  // namespace

// Fault-free memories: pass, no fail anywhere, no second pass, every command on time
WKL_TEST(mbist_clean_pass) {
  Bench bench(test);
  const mbist::Config config = small_mbist_config();
  const mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultPass), "model result");
  test.check(!expected.pass2, "model ran a second pass");
  check_chains(test, bench.access, bench.model);
}

// Stuck-at cells in collars of every width, one failing address each, repaired and then
// served by the spare
WKL_TEST(mbist_stuck_at) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 77 + 5);
  const mbist::Layout layout = harness_layout();
  struct Placed {
    int partition, position, address;
  };
  std::vector<Placed> placed;
  const int cluster = draw_cluster(random);
  for (int position : {0, 2}) placed.push_back({cluster, position, 0});
  placed.push_back({(cluster + 5) % mbist::kClusters, 2, 0});
  placed.push_back({mbist::kShared, 0, 0});
  placed.push_back({mbist::kShared, 3, 0});
  for (Placed& place : placed) {
    const mbist::CollarParams& params = layout.at(place.partition, place.position);
    place.address = int(random() % uint64_t(params.depth));
    add_macro_fault(place.partition, place.position,
                    stuck_at(place.address, int(random() % uint64_t(params.width)), int(random() & 1)));
  }
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result");
  check_chains(test, bench.access, bench.model);
  for (const Placed& place : placed) {
    test.check(spare_at(bench.model, place.partition, place.position, place.address) >= 0,
               "model committed no spare for a stuck-at cell");
    const mbist::CollarParams& params = layout.at(place.partition, place.position);
    const uint64_t mask = params.width >= 64 ? ~0ull : (1ull << params.width) - 1;
    const uint64_t data = random() & mask;
    check_spare_serves(test, bench, place.partition, place.position, place.address, data, false);
    check_spare_serves(test, bench, place.partition, place.position, place.address, ~data & mask, false);
  }
  check_macros(test, bench.model);
}

// A cell that can't rise in one collar and one that can't fall in another
WKL_TEST(mbist_transition) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 31 + 7);
  const int cluster = draw_cluster(random);
  Fault rise;
  rise.kind = FaultKind::kTransition;
  rise.address = int(random() % 32);
  rise.bit = int(random() % 16);
  rise.value = 1;
  add_macro_fault(cluster, 0, rise);
  Fault fall = rise;
  fall.address = int(random() % 64);
  fall.bit = int(random() % 64);
  fall.value = 0;
  add_macro_fault(mbist::kShared, 0, fall);
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result");
  check_chains(test, bench.access, bench.model);

  // The word that can't rise reads back all ones from its spare
  test.check(spare_at(bench.model, cluster, 0, rise.address) >= 0, "model committed no spare for the rise fault");
  func_write(bench.harness, cluster, 0, rise.address, 0);
  bench.model.functional_write(cluster, 0, rise.address, 0);
  check_spare_serves(test, bench, cluster, 0, rise.address, 0xFFFF);
  test.check(spare_at(bench.model, mbist::kShared, 0, fall.address) >= 0, "model committed no spare for the fall fault");
  func_write(bench.harness, mbist::kShared, 0, fall.address, ~0ull);
  bench.model.functional_write(mbist::kShared, 0, fall.address, ~0ull);
  check_spare_serves(test, bench, mbist::kShared, 0, fall.address, 0);
}

// Coupling faults: an aggressor's rise flips a victim in one collar, and its fall forces a
// victim to 1 in another. March C- finds both at the victim.
WKL_TEST(mbist_coupling) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 13 + 3);
  const int cluster = draw_cluster(random);
  Fault flip;
  flip.kind = FaultKind::kCoupling;
  flip.aggressor_address = 3 + int(random() % 8);
  flip.aggressor_bit = int(random() % 32);
  flip.aggressor_edge = macro::Edge::kRise;
  flip.address = flip.aggressor_address + 1 + int(random() % 8);
  flip.bit = int(random() % 32);
  add_macro_fault(cluster, 2, flip);
  Fault force;
  force.kind = FaultKind::kCoupling;
  force.aggressor_address = 40 + int(random() % 8);
  force.aggressor_bit = int(random() % 64);
  force.aggressor_edge = macro::Edge::kFall;
  force.flip = false;
  force.value = 1;
  force.address = int(random() % 30);
  force.bit = int(random() % 64);
  add_macro_fault(mbist::kShared, 3, force);
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check(expected.fail_map[cluster] == 1u << 2 && expected.fail_map[mbist::kShared] == 1u << 3,
             "model did not find both couplings");
  check_chains(test, bench.access, bench.model);
  if (expected.result == mbist::kResultRepaired) {
    const int spare = spare_at(bench.model, cluster, 2, flip.address);
    test.check(spare >= 0, "model committed no spare at the victim");
    check_spare_serves(test, bench, cluster, 2, flip.address, 0x5A5A5A5A, false);
  }
}

// Address decoder faults: two addresses reaching one word, and an address reaching none
WKL_TEST(mbist_decoder) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 17 + 11);
  const int cluster = draw_cluster(random);
  Fault alias;
  alias.kind = FaultKind::kDecoderAlias;
  alias.address = 8 + int(random() % 16);
  alias.alias_address = int(random() % 8);
  add_macro_fault(cluster, 2, alias);
  Fault none;
  none.kind = FaultKind::kDecoderNone;
  none.address = int(random() % 48);
  add_macro_fault(mbist::kShared, 3, none);
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check((expected.fail_map[cluster] >> 2) & 1, "model did not find the alias");
  test.check((expected.fail_map[mbist::kShared] >> 3) & 1, "model did not find the address that reaches no word");
  check_chains(test, bench.access, bench.model);

  // The unreachable address is served by a spare from now on
  test.check(spare_at(bench.model, mbist::kShared, 3, none.address) >= 0, "model committed no spare");
  check_spare_serves(test, bench, mbist::kShared, 3, none.address, 0x0123456789ABCDEFull);
}

// More failing addresses than spares: the spares go to the first two, the third stays
// unrepaired, and only its fail in pass 2 makes the collar unrepairable. A collar without
// spares fails in the same session, and nothing of either is committed.
WKL_TEST(mbist_spares_exhausted) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 19 + 1);
  const int cluster = draw_cluster(random);
  std::set<int> addresses;
  while (addresses.size() < 3) addresses.insert(1 + int(random() % 31));
  for (int address : addresses) add_macro_fault(cluster, 0, stuck_at(address, int(random() % 16), int(random() & 1)));

  // A transient at address 0 takes the first spare before the stuck cells take the
  // second, and its release is counted although the collar fails
  Fault transient;
  transient.kind = FaultKind::kTransient;
  transient.address = 0;
  transient.mask = 0x8000;
  add_macro_fault(cluster, 0, transient);
  const int other = (cluster + 1 + int(random() % 15)) % mbist::kClusters;
  add_macro_fault(other, 1, stuck_at(int(random() % 12), 4, 1));
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultFail), "model result");
  test.check(expected.answers[cluster][0].unrepairable, "model left the collar repairable");
  test.check(expected.answers[cluster][0].released[0], "model kept the transient's spare");
  test.check_eq(expected.transients, 1u, "model transient count");
  test.check_eq(expected.fence, (1u << cluster) | (1u << other), "model fence");
  check_chains(test, bench.access, bench.model);
}

// M-01: cluster 3's collar has three failing addresses and two spares, cluster 5's fails at
// address 9. Cluster 5 commits its repair, cluster 3 is fenced.
WKL_TEST(mbist_m01_commit_per_collar) {
  Bench bench(test);
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, kIrqEnableMemory);
  for (int address : {2, 17, 30}) add_macro_fault(3, 0, stuck_at(address, 5, 1));
  add_macro_fault(5, 0, stuck_at(9, 11, 0));
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultFail), "model result");
  test.check_eq(expected.fence, 1u << 3, "model fence");
  test.check_eq(expected.repairs, 1u, "model repair count");
  check_chains(test, bench.access, bench.model);
  test.check(spare_at(bench.model, 5, 0, 9) >= 0, "model did not commit cluster 5's repair");
  check_spare_serves(test, bench, 5, 0, 9, 0xFFFF);

  // The memory class alone raises the interrupt through its own enable bit
  test.check(bench.harness.ports().irq, "lbist_soc_irq low with ERROR.MEMORY and IRQ_ENABLE.MEMORY set");
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, 0xF);
  bench.harness.step(2);
  test.check(!bench.harness.ports().irq, "lbist_soc_irq high with only the other classes enabled");
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, kIrqEnableMemory);
  write_ok(test, bench.harness, WKL_REG_ERROR, kErrorMemory);
  bench.harness.step(2);
  test.check(!bench.harness.ports().irq, "lbist_soc_irq high after ERROR.MEMORY was cleared");
}

// M-01 with the unrepairable collar in the shared partition: memory class, no fence, and
// cluster 5 still commits
WKL_TEST(mbist_m01_shared) {
  Bench bench(test);
  for (int address : {1, 20, 40}) add_macro_fault(mbist::kShared, 0, stuck_at(address, 60, 0));
  add_macro_fault(5, 0, stuck_at(9, 11, 0));
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultFail), "model result");
  test.check_eq(expected.fence, 0u, "model fence");
  test.check(expected.memory_error, "model memory class");
  check_chains(test, bench.access, bench.model);
  test.check(spare_at(bench.model, 5, 0, 9) >= 0, "model did not commit cluster 5's repair");
  check_spare_serves(test, bench, 5, 0, 9, 0xFFFF);
}

// M-03: every PE gate held closed. The PE clock force keeps the register files clocked,
// so fault-free memories pass.
WKL_TEST(mbist_pe_gates_closed) {
  Bench bench(test);
  bench.harness.dut().tb_pe_gate_closed = 0xFFFF;
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.result, int(mbist::kResultPass), "model result");

  // Outside the session the force is off, so the closed gates stop the register files
  const macro::Macro& memory = macro::get(macro::macro_id(9, 0));
  const uint64_t before = memory.peek(3);
  func_write(bench.harness, 9, 0, 3, ~before & 0xFFFF);
  test.check_eq(memory.peek(3), before, "register file word written through a closed PE gate");
  func_write(bench.harness, mbist::kShared, 0, 3, 0x77);
  test.check_eq(macro::get(macro::macro_id(mbist::kShared, 0)).peek(3), 0x77u, "shared bank word");
}

// M-05: one read corrupted in every collar in the same cycle. Every collar fails once, all
// in one cycle, so one entry is pushed and the rest dropped. Pass 2 is clean, every new
// spare is released as transient, and nothing is committed.
WKL_TEST(mbist_transient_everywhere) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 23 + 9);
  mbist::Config config = small_mbist_config();
  config.depth_shared = config.depth_cluster;
  const int address = int(random() % 12);
  int collars = 0;
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    for (int position : collar_positions(bench.model.layout(), partition)) {
      Fault transient;
      transient.kind = FaultKind::kTransient;
      transient.address = address;
      transient.mask = 1ull << (random() % 16);
      add_macro_fault(partition, position, transient);
      ++collars;
    }
  }
  const mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultPass), "model result");
  test.check_eq(expected.fifo.size(), size_t(1), "model FIFO entries");
  test.check_eq(expected.dropped, uint32_t(collars - 1), "model drops");
  test.check(expected.transients > 0, "model counted no transient");
  check_chains(test, bench.access, bench.model);
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    for (int position : collar_positions(bench.model.layout(), partition))
      for (const mbist::Spare& spare : bench.model.collar(partition, position).committed)
        test.check(!spare.valid, "model kept a spare for a transient");
}

// Settled point 5 and M-05: a spare of the starting repair fails in pass 1. Its word is
// made to differ from the data of the session's first read by a functional write and a
// chain update that moves the spare onto another address. With a free spare the failing
// one is retired and the free one takes the address, kept because the macro word behind
// it is stuck too. Without a free spare the failing one stays in service and the clean
// pass 2 decides.
WKL_TEST(mbist_failing_spare) {
  Bench bench(test);
  const int cluster = 6;
  const int position = 0;
  const int moved = 13;
  const int partner = 20;
  const int spare_address = 4;
  const mbist::Layout& layout = bench.model.layout();
  const mbist::CollarParams& params = layout.at(cluster, position);

  // Chain image with the given spares in the collar under test
  auto chain_with = [&](const std::vector<mbist::Spare>& spares) {
    for (size_t spare = 0; spare < spares.size(); ++spare)
      bench.model.collar(cluster, position).committed[spare] = spares[spare];
    return bench.model.chain(cluster);
  };
  auto restore = [&](const std::vector<mbist::Spare>& spares) {
    const std::vector<bool> bits = chain_with(spares);
    write_chain(test, bench.access, cluster, bits);
    bench.model.update(cluster, bits);
  };

  // The session starts by reading 0 everywhere, so a spare word that holds 0xFFFF fails
  mbist::Config config = small_mbist_config();
  config.march_length = 7;
  config.march = {0x00000001, 0x00000101, 0x00000C02, 0x00000602, 0x00000C0A, 0x0000060A, 0x00000001, 0x00000001};
  auto write_word = [&](int address, uint64_t data) {
    func_write(bench.harness, cluster, position, address, data);
    bench.model.functional_write(cluster, position, address, data);
  };
  auto prime = [&](bool partner_in_service) {
    // Spares 0 and 1 on two addresses, written through the collar: spare 0 gets all ones
    // and spare 1 gets 0
    std::vector<mbist::Spare> spares(2);
    spares[0] = {true, false, spare_address};
    spares[1] = {true, false, partner};
    restore(spares);
    write_word(spare_address, 0xFFFF);
    write_word(partner, 0);

    // Spare 0 moves onto the address under test, spare 1 is free or stays in service, and
    // every other word holds 0
    spares[0].addr = moved;
    spares[1].valid = partner_in_service;
    restore(spares);
    for (int address = 0; address < params.depth; ++address)
      if (address != moved) write_word(address, 0);
  };

  // With a free spare, and a macro word that is stuck as well. Every other word starts
  // at 0, as the session's first read expects.
  for (const auto& [id, memory] : macro::all())
    for (int address = 0; address < memory.depth(); ++address) macro::get(id).poke(address, 0);
  bench.model.load_macros(macro::all());
  prime(false);
  add_macro_fault(cluster, position, stuck_at(moved, 7, 1));
  mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result with a free spare");
  test.check(bench.model.collar(cluster, position).committed[0].retired, "model did not retire spare 0");
  test.check(spare_at(bench.model, cluster, position, moved) == 1, "model did not move the address to spare 1");
  check_chains(test, bench.access, bench.model);
  check_spare_serves(test, bench, cluster, position, moved, 0x0000);

  // Without a free spare: a fresh collar, since the retired spare is kept until its
  // power-on reset
  bench.harness.set_collar_por(1u << cluster);
  bench.harness.step(2);
  bench.harness.set_collar_por(0);
  bench.harness.step(2);
  for (int other : collar_positions(layout, cluster)) bench.model.power_on_reset(cluster, other);
  macro::get(macro::macro_id(cluster, position)).clear_faults();
  prime(true);
  expected = bench.run(test, config);
  test.check(!bench.model.collar(cluster, position).committed[0].retired, "model retired spare 0 with no spare free");
  test.check_eq(spare_at(bench.model, cluster, position, moved), 0, "model moved the address without a free spare");
  check_chains(test, bench.access, bench.model);
}

// Every background, both address orders and retention pauses, with a random march table on
// the test seed and random stuck-at cells. The first operation of the table writes, so every
// word is known before it is read.
WKL_TEST(mbist_backgrounds_random) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 29 + 15);
  mbist::Config config = small_mbist_config();
  config.depth_cluster = 24;
  config.depth_shared = 20;
  config.backgrounds = 0xF;
  config.pause_length = 1 + uint32_t(random() % 6);
  config.march_length = 2 + uint32_t(random() % 4);
  for (uint32_t element = 0; element < config.march_length; ++element) {
    mbist::Element entry;
    entry.ops = 1 + int(random() % 4);
    entry.down = element == 1 ? true : (random() & 1);
    entry.pause = (random() % 3) == 0;
    for (int op = 0; op < mbist::kOps; ++op) {
      entry.write[op] = random() & 1;
      entry.invert[op] = random() & 1;
    }
    if (element == 0) entry.write[0] = true;
    config.march[element] = entry.reg();
  }
  config.positions_cluster = 0x80000005;
  config.positions_shared = 0x9;
  for (int count = 0; count < 4; ++count) {
    const int partition = int(random() % mbist::kPartitions);
    const std::vector<int> positions = collar_positions(bench.model.layout(), partition);
    const int position = positions[random() % positions.size()];
    const mbist::CollarParams& params = bench.model.layout().at(partition, position);
    add_macro_fault(partition, position,
                    stuck_at(int(random() % uint64_t(params.depth)), int(random() % uint64_t(params.width)),
                             int(random() & 1)));
  }
  std::string table;
  for (uint32_t element = 0; element < config.march_length; ++element) table += " " + hex(config.march[element]);
  test.note("march table" + table + ", pause " + std::to_string(config.pause_length));
  bench.run(test, config);
  check_chains(test, bench.access, bench.model);

  // March C- down the solid background alone, with the checkerboard and stripes each
  // alone, and a second session on the repairs of the first
  for (uint32_t background = 0; background < 4; ++background) {
    mbist::Config single = small_mbist_config();
    single.backgrounds = 1u << background;
    bench.run(test, single);
  }
  check_chains(test, bench.access, bench.model);
}

// More fails than the FIFO holds: a whole column stuck in one collar fills the FIFO and
// the rest are dropped, while the fail map keeps every collar
WKL_TEST(mbist_fifo_full) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 37 + 21);
  const int cluster = draw_cluster(random);
  for (int address = 0; address < 32; ++address) add_macro_fault(cluster, 0, stuck_at(address, 3, 1));
  add_macro_fault(mbist::kShared, 3, stuck_at(7, 9, 0));
  add_macro_fault((cluster + 3) % mbist::kClusters, 1, stuck_at(5, 2, 1));
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check_eq(expected.fifo.size(), size_t(mbist::kFifoDepth), "model FIFO entries");
  test.check(expected.dropped > 0, "model dropped nothing");
  check_chains(test, bench.access, bench.model);
}

// Settled point 7: the acknowledge stays high after the request falls, so RELEASE times
// out after the commit. The repairs stand and are counted, the result is aborted with the
// watchdog and abort classes, and the fence and memory class are those of the completed
// outcome.
WKL_TEST(mbist_release_timeout) {
  Bench bench(test);
  write_ok(test, bench.harness, WKL_REG_QUIESCE_TIMEOUT, 40);
  add_macro_fault(2, 2, stuck_at(11, 30, 1));
  add_macro_fault(9, 0, stuck_at(3, 0, 0));
  for (int address : {0, 5}) add_macro_fault(12, 1, stuck_at(address, 1, 1));
  Fault transient;
  transient.kind = FaultKind::kTransient;
  transient.address = 20;
  transient.mask = 0x10;
  add_macro_fault(mbist::kShared, 0, transient);

  AccelConfig stuck;
  stuck.ack_delay_min = 4;
  stuck.ack_delay_max = 4;
  stuck.ack_stuck = true;
  stuck.ack_hold_max = 0;
  bench.harness.accel().configure(stuck);

  const mbist::Config config = small_mbist_config();
  const Counters before = read_counters(bench.access);
  const mbist::Session expected = run_mbist(test, bench.harness, bench.model, config, &bench.monitor);
  test.check_eq(expected.result, int(mbist::kResultFail), "model result of the completed session");
  test.check(expected.repairs >= 2 && expected.transients == 1, "model repair and transient counts");
  MbistCheck options;
  options.result = mbist::kResultAborted;
  options.extra_errors = kErrorWatchdog | kErrorAbort;
  check_mbist(test, bench.access, expected, before, options);
  check_macros(test, bench.model);
  check_chains(test, bench.access, bench.model);
  test.check(spare_at(bench.model, 2, 2, 11) >= 0, "model did not commit cluster 2's repair");
  check_spare_serves(test, bench, 2, 2, 11, 0);

  AccelConfig normal = stuck;
  normal.ack_stuck = false;
  bench.harness.accel().configure(normal);
  bench.harness.step(40);
}

// The scheduler's session type: with EVERY at 2 every second accepted start is an MBIST
// session, and with EVERY at 1 every one is. A write to MBIST_SCHED restarts the count.
WKL_TEST(mbist_scheduler) {
  Bench bench(test);
  const env::ChainSetup setup = env::uniform_setup(16);
  Config lbist = small_config(test.seed(), 10, 16);
  predict_passing(test, lbist, setup);
  program(test, bench.harness, lbist);
  program_mbist(bench.access, small_mbist_config());

  // Session types in start order, told apart by the MBIST-active levels
  std::vector<bool> types;
  bool in_session = false;
  bool active_seen = false;
  bench.harness.add_callback([&](Harness& h) {
    if (h.ports().busy && CommandMonitor::any_active(h)) active_seen = true;
    if (in_session && !h.ports().busy) types.push_back(active_seen);
    if (!in_session && h.ports().busy) active_seen = false;
    in_session = h.ports().busy;
  });
  auto run_scheduled = [&](uint32_t every, size_t sessions) {
    types.clear();
    const Counters before = read_counters(bench.access);
    write_ok(test, bench.harness, kRegMbistSched, every);
    write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 5000);
    if (!bench.harness.step_until([&](const Harness&) { return types.size() >= sessions; }, 5000 * (sessions + 2)))
      test.fail("the scheduler ran " + std::to_string(types.size()) + " sessions");
    write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
    wait_idle(test, bench.harness, 20000);
    const Counters after = read_counters(bench.access);
    uint32_t mbist_sessions = 0;
    for (size_t index = 0; index < types.size(); ++index) {
      const bool expected = (index + 1) % every == 0;
      test.check_eq(types[index], expected, "session " + std::to_string(index + 1) + " is an MBIST session");
      mbist_sessions += types[index];
    }
    test.check_eq(after.run - before.run, uint32_t(types.size()), "COUNT_RUN increment");
    test.check_eq(after.mbist - before.mbist, mbist_sessions, "COUNT_MBIST increment");
  };
  run_scheduled(2, 3);
  run_scheduled(2, 2);
  run_scheduled(1, 2);
  check_accelerator(test, bench.harness);
}

// Fresh analysis: a second session with FRESH set starts from an empty pending repair, so
// the first session's spare is given up once its macro word has recovered, and the new
// failing address takes spare 0
WKL_TEST(mbist_fresh_analysis) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 47 + 5);
  const int cluster = draw_cluster(random);
  const int first = int(random() % 16);
  const int second = 16 + int(random() % 16);
  add_macro_fault(cluster, 0, stuck_at(first, 2, 1));
  bench.run(test, small_mbist_config());
  test.check_eq(spare_at(bench.model, cluster, 0, first), 0, "model spare of the first session");

  macro::get(macro::macro_id(cluster, 0)).clear_faults();
  add_macro_fault(cluster, 0, stuck_at(second, 9, 0));
  mbist::Config config = small_mbist_config();
  config.fresh = true;
  const mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.result, int(mbist::kResultRepaired), "model result of the fresh analysis");
  test.check_eq(spare_at(bench.model, cluster, 0, second), 0, "model spare of the fresh analysis");
  test.check_eq(spare_at(bench.model, cluster, 0, first), -1, "model kept the first session's spare");
  check_chains(test, bench.access, bench.model);
  for (int address : {first, second}) {
    func_write(bench.harness, cluster, 0, address, 0xA5A5);
    bench.model.functional_write(cluster, 0, address, 0xA5A5);
    test.check_eq(func_read(bench.harness, cluster, 0, address), bench.model.functional_read(cluster, 0, address),
                  "functional read of address " + std::to_string(address));
  }
}
