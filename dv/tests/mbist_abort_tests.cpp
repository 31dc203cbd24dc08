// Memory BIST sessions cut short or interrupted: aborts in every phase, each reset alone,
// repairs saved and restored through the chain, fresh analysis, an LBIST session after a
// repair, and starts during a chain shift

#include <random>

#include "mbist_abort_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

struct Bench : AbortBench {
  using AbortBench::AbortBench;

  // A completed session checked against the model in full
  mbist::Session run(TestContext& test, const mbist::Config& config) {
    clear_status();
    const Counters before = read_counters(access);
    drain.clear();
    const mbist::Session expected = run_mbist(test, harness, model, config);
    check_mbist(test, access, expected, before);
    check_macros(test, model);
    check_accelerator(test, harness);
    return expected;
  }
};

// One repairable stuck bit in a cluster's collar and one in a shared bank, both inside
// the tiny depth, so that pass 2 runs and a repair is committed
void place_faults(std::mt19937_64& random, int cluster) {
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(int(random() % 4), int(random() % 64), 0));
}

}  // namespace

// CTRL.ABORT at every offset from the start of a session with two passes. In QUIESCE and
// HOLD nothing reaches the collars. In MARCH and COLLECT the stream stops and drains on
// the edges of the specification, nothing is committed and the aborted outcome follows
// the fail map. Once COMMIT has left, the abort changes nothing and the session completes.
// Every abort reaches the functional-safe state within the bound.
WKL_TEST(mbist_abort_every_phase) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 41 + 3);
  const int cluster = int(random() % mbist::kClusters);
  place_faults(random, cluster);
  const mbist::Config config = four_word_config();

  // Reference session without an abort
  const mbist::Session expected = bench.predict_repaired(test, config);
  bench.drain.clear();
  const uint64_t begin = start_mbist(test, bench.harness);
  const uint64_t length = wait_idle(test, bench.harness, 20000) - begin;
  test.check(bench.drain.first_query != 0 && bench.drain.end_op == 6, "reference session sent no queries or no COMMIT");
  const uint64_t commit_offset = bench.drain.end_command - begin;
  const uint64_t k = uint64_t(bench.stages);
  std::string first_late;
  const DrainMonitor& ended = bench.drain;
  if (ended.active_fall != ended.end_command + 2 * k + 5 || ended.release != ended.end_command + 3 * k + 14 ||
      ended.request_fall != ended.end_command + 3 * k + 14)
    first_late = "without an abort, the active levels fall " + std::to_string(ended.active_fall - ended.end_command) +
                 ", the PE clock force " + std::to_string(ended.release - ended.end_command) +
                 " and the quiesce request " + std::to_string(ended.request_fall - ended.end_command) +
                 " edges after COMMIT, expected 2K + 5, 3K + 14 and 3K + 14; ";
  bench.collar_power_on_reset();

  int aborted = 0, completed = 0, before_march = 0, late_release = 0;
  for (uint64_t offset = 1; offset < length + 4; ++offset) {
    const std::string what = "abort " + std::to_string(offset) + " edges after the start";
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    mbist::Model predicted = bench.model;
    predicted.load_macros(macro::all());
    const mbist::Session session = predicted.run(config);
    bench.drain.clear();
    const uint64_t start = start_mbist(test, bench.harness);
    ApbHandle abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, start + offset);
    bench.harness.wait(abort);
    test.check(!abort->error, what + ": CTRL.ABORT failed with pslverr");
    const uint64_t edge = abort->serve_edge;
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(2);

    // COMMIT left by A + 1, or the session had ended: nothing changes
    Bench::Outcome outcome = Bench::Outcome::kCompleted;
    if (edge + 1 < start + commit_offset)
      outcome = bench.drain.start == 0 ? Bench::Outcome::kBeforeMarch : Bench::Outcome::kDrained;
    completed += outcome == Bench::Outcome::kCompleted;
    aborted += outcome != Bench::Outcome::kCompleted;
    before_march += outcome == Bench::Outcome::kBeforeMarch;
    const std::string late =
        bench.check_abort(test, outcome, edge, edge, predicted, session, before, 0, {cluster, mbist::kShared}, what);
    if (!late.empty() && late_release++ == 0) first_late += late;
  }
  test.note(std::to_string(aborted) + " aborted (" + std::to_string(before_march) + " before MARCH), " +
            std::to_string(completed) + " completed, MBIST_STAGES " + std::to_string(bench.stages));
  test.check(before_march > 0 && aborted > before_march && completed > 0, "the sweep missed a phase");
  test.check(first_late.empty(), std::to_string(late_release) + " aborts with RELEASE off its edge: " + first_late);
}

// The abort pin, a lost PLL lock and a parity error in MARCH, each with its classes
WKL_TEST(mbist_abort_sources) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 43 + 9);
  const int cluster = int(random() % mbist::kClusters);
  place_faults(random, cluster);
  const mbist::Config config = four_word_config();
  program_mbist(bench.access, config);
  std::string first_late;
  for (int source = 0; source < 3; ++source) {
    const std::string what = std::string("abort by ") + (source == 0 ? "the pin" : source == 1 ? "lock loss" : "parity");
    bench.clear_status();
    const Counters before = read_counters(bench.access);
    bench.drain.clear();
    start_mbist(test, bench.harness);
    test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 2000),
               what + ": no START");
    bench.harness.step(20 + random() % 20);
    uint64_t edge = 0;
    uint32_t extra = 0;
    if (source == 0) {
      bench.harness.set_abort_pin(true);
      bench.harness.step(1);
      edge = bench.harness.cycle();
    } else if (source == 1) {
      bench.harness.drop_lock();
      bench.harness.step(1);
      edge = bench.harness.cycle();
    } else {
      ApbHandle inject = bench.harness.queue_write(WKL_REG_ERR_INJECT, 0x80000000u);
      bench.harness.wait(inject);
      edge = inject->serve_edge;
      extra = WKL_ERROR_PARITY_MASK;
    }
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(2);
    // The drain is counted from the synchronized pin and lock, two edges after the edge
    // that first sees them, and from the parity error, which appears one edge after the
    // write. The specification counts the bound from the earlier edges and does not say
    // which one the drain starts from.
    const uint64_t taken = source == 2 ? edge + 1 : edge + 2;
    const std::string late = check_drain(test, bench.drain, taken, bench.stages, what);
    if (!late.empty() && first_late.empty()) first_late = late;
    const uint64_t safe = bench.harness.accel().safe_since();
    test.check(safe <= edge + kMbistSafeBound, what + ": functional-safe too late");
    bench.harness.set_abort_pin(false);
    bench.harness.relock();
    if (source == 2) write_ok(test, bench.harness, WKL_REG_SEED_LO(0), 0);
    bench.harness.step(8);
    check_aborted_mbist(test, bench.access, before, extra, what);
    check_committed(test, bench.access, bench.model, cluster, what);
  }
  test.check(first_late.empty(), first_late);
}

// A core reset alone in MARCH, in pass 2 and in COLLECT: the partitions are functional at
// once, the registers reset, and every committed repair and chain segment is kept. An APB
// access and a functional access through a repaired collar both work in the first cycle
// after reset, and the next session completes with the repairs in place.
WKL_TEST(mbist_core_reset_keeps_repairs) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 47 + 1);
  const int cluster = int(random() % mbist::kClusters);
  place_faults(random, cluster);
  const mbist::Config config = four_word_config();
  bench.run(test, config);
  check_committed(test, bench.access, bench.model, cluster, "after the repair");

  // A new fault makes the next session run pass 2 again
  add_macro_fault(cluster, 2, stuck_at(int(random() % 4), int(random() % 32), 1));
  const int repaired = [&] {
    for (const mbist::Spare& spare : bench.model.collar(cluster, 0).committed)
      if (spare.valid) return spare.addr;
    return -1;
  }();
  test.check(repaired >= 0, "model committed no spare in cluster " + std::to_string(cluster));

  for (int point = 0; point < 3; ++point) {
    const std::string what = std::string("core reset in ") + (point == 0 ? "pass 1" : point == 1 ? "pass 2" : "COLLECT");
    program_mbist(bench.access, config);
    bench.drain.clear();
    start_mbist(test, bench.harness);
    auto reached = [&](const Harness&) {
      return point == 0 ? bench.drain.start != 0 : point == 1 ? bench.drain.pass2 != 0 : bench.drain.first_query != 0;
    };
    test.check(bench.harness.step_until(reached, 4000), what + ": the phase never came");
    bench.harness.step(1 + random() % 4);
    bench.harness.set_reset(true);
    bench.harness.step(1);
    const PortSnapshot& ports = bench.harness.ports();
    test.check(!CommandMonitor::any_active(bench.harness), what + ": an active level high in reset");
    test.check(ports.part_wblock_before == 0 || ports.part_macro_wblock == 0, what + ": macro write block in reset");
    test.check(ports.pe_clk_force == 0 && !ports.quiesce_req && !ports.busy, what + ": test control in reset");
    bench.harness.step(2);

    // First cycle after the release: a functional write and then a read of the repaired
    // word, and an APB read whose access phase falls in the first cycle after reset
    bench.harness.set_reset(false);
    const uint64_t release = bench.harness.cycle();
    const uint64_t data = random() & 0xFFFF;
    func_write(bench.harness, cluster, 0, repaired, data);
    bench.model.functional_write(cluster, 0, repaired, data);
    test.check_eq(func_read(bench.harness, cluster, 0, repaired), bench.model.functional_read(cluster, 0, repaired),
                  what + ": functional read of the repaired word after reset");
    ApbHandle first = bench.harness.queue_read(WKL_REG_COUNT_RUN, release + 3);
    bench.harness.wait(first);
    test.check(!first->error && first->rdata == 0, what + ": COUNT_RUN in the first access after reset");
    test.check_eq(read_ok(test, bench.harness, WKL_REG_ERROR), 0u, what + ": ERROR after reset");
    test.check_eq(read_ok(test, bench.harness, WKL_REG_FENCE), 0u, what + ": FENCE after reset");

    clear_collar_status(bench.model);
    for (int partition : {cluster, mbist::kShared}) {
      const std::vector<bool> seen = read_chain(test, bench.access, partition, bench.model.layout().chain_bits(partition));
      test.check(seen == bench.model.chain(partition),
                 what + ": chain of partition " + std::to_string(partition) + ":" +
                     describe_segment(bench.model.layout(), partition, seen));
    }
    check_accelerator(test, bench.harness);
  }

  // The registers were reset, so the configuration is written again
  bench.run(test, config);
  check_committed(test, bench.access, bench.model, cluster, "after the last session");
}

// Power-on reset of the collars alone, between sessions: the committed repairs and the
// chain segments clear, the block's registers keep their values, a functional access in
// the first cycle after it reaches the macro, and the next session repairs again. A reset
// of one partition's collars leaves the others' repairs.
WKL_TEST(mbist_collar_power_on_reset) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 53 + 7);
  const int cluster = int(random() % mbist::kClusters);
  place_faults(random, cluster);
  const mbist::Config config = four_word_config();
  bench.run(test, config);
  const uint32_t mbist_status = read_ok(test, bench.harness, kRegMbistStatus);
  const Counters counters = read_counters(bench.access);

  // One partition's collars alone
  bench.harness.set_collar_por(1u << cluster);
  bench.harness.step(2);
  bench.harness.set_collar_por(0);
  for (int position : collar_positions(bench.model.layout(), cluster)) bench.model.power_on_reset(cluster, position);
  for (int address = 0; address < 4; ++address) {
    const uint64_t data = random() & 0xFFFF;
    func_write(bench.harness, cluster, 0, address, data);
    bench.model.functional_write(cluster, 0, address, data);
    test.check_eq(func_read(bench.harness, cluster, 0, address), bench.model.functional_read(cluster, 0, address),
                  "functional read of word " + std::to_string(address) + " after the power-on reset");
  }
  for (int partition : {cluster, mbist::kShared}) {
    const std::vector<bool> seen = read_chain(test, bench.access, partition, bench.model.layout().chain_bits(partition));
    test.check(seen == bench.model.chain(partition), "chain of partition " + std::to_string(partition) +
                                                         " after cluster " + std::to_string(cluster) +
                                                         "'s power-on reset:" +
                                                         describe_segment(bench.model.layout(), partition, seen));
  }
  test.check_eq(read_ok(test, bench.harness, kRegMbistStatus), mbist_status, "MBIST_STATUS after the power-on reset");
  const Counters after = read_counters(bench.access);
  test.check(after.run == counters.run && after.mbist == counters.mbist && after.repair == counters.repair,
             "a counter changed at the power-on reset");
  test.check(!bench.harness.ports().busy && bench.harness.ports().alarm == (read_ok(test, bench.harness, WKL_REG_ERROR) & kErrorAll),
             "block status changed at the power-on reset");

  // Every collar, then a session that repairs again
  bench.collar_power_on_reset();
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    const std::vector<bool> seen = read_chain(test, bench.access, partition, bench.model.layout().chain_bits(partition));
    test.check(seen == bench.model.chain(partition), "chain of partition " + std::to_string(partition) +
                                                         " after every collar's power-on reset");
  }
  const mbist::Session again = bench.run(test, config);
  test.check_eq(again.result, int(mbist::kResultRepaired), "model result after the power-on reset");
  check_chains(test, bench.access, bench.model);
}

// Repairs saved through the chain, lost by a power-on reset of every collar and restored
// by shifting the saved chains back and updating. The restored spares serve the repaired
// words again, and the next session commits nothing new.
WKL_TEST(mbist_chain_save_restore) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 59 + 13);
  const mbist::Layout& layout = bench.model.layout();
  for (int fault = 0; fault < 6; ++fault) {
    const int partition = fault < 4 ? int(random() % mbist::kClusters) : mbist::kShared;
    const std::vector<int> positions = collar_positions(layout, partition);
    const int position = positions[random() % positions.size()];
    if (layout.at(partition, position).spares == 0) continue;
    add_macro_fault(partition, position, stuck_at(int(random() % 4), int(random() % layout.at(partition, position).width), int(random() & 1)));
  }
  const mbist::Config config = four_word_config();
  bench.run(test, config);

  std::array<std::vector<bool>, mbist::kPartitions> saved;
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    saved[partition] = read_chain(test, bench.access, partition, layout.chain_bits(partition));
  const mbist::Model before_reset = bench.model;
  bench.collar_power_on_reset();

  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    write_chain(test, bench.access, partition, saved[partition]);
    bench.model.update(partition, saved[partition]);
  }
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    const std::vector<bool> seen = read_chain(test, bench.access, partition, layout.chain_bits(partition));
    test.check(seen == bench.model.chain(partition), "restored chain of partition " + std::to_string(partition) + ":" +
                                                         describe_segment(layout, partition, seen));
    const std::vector<mbist::Repair> repairs = chain_repairs(layout, partition, seen);
    const std::vector<int> positions = collar_positions(layout, partition);
    for (size_t index = 0; index < positions.size(); ++index)
      test.check(repairs[index] == before_reset.collar(partition, positions[index]).committed,
                 "restored repair of partition " + std::to_string(partition) + " position " +
                     std::to_string(positions[index]) + " differs from the saved one");
  }

  // Every restored spare serves its word
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    for (int position : collar_positions(layout, partition)) {
      for (const mbist::Spare& spare : bench.model.collar(partition, position).committed) {
        if (!spare.valid) continue;
        const uint64_t data = random();
        func_write(bench.harness, partition, position, spare.addr, data);
        bench.model.functional_write(partition, position, spare.addr, data);
        test.check_eq(func_read(bench.harness, partition, position, spare.addr),
                      bench.model.functional_read(partition, position, spare.addr),
                      "restored spare of partition " + std::to_string(partition) + " position " +
                          std::to_string(position) + " at address " + std::to_string(spare.addr));
      }
    }
  }

  const mbist::Session next = bench.run(test, config);
  test.check_eq(next.result, int(mbist::kResultPass), "model result with the repairs restored");
  test.check_eq(next.repairs, 0u, "model counted a repair with the repairs restored");
}

// Fresh analysis empties the pending repair and keeps every retired bit: a collar whose
// restored repair has a retired spare and a valid one runs with FRESH set, and its
// failing words take the free spares while the retired one stays retired
WKL_TEST(mbist_fresh_keeps_retired) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 61 + 17);
  const int cluster = int(random() % mbist::kClusters);
  const mbist::Layout& layout = bench.model.layout();
  const int position = 2;  // four spares
  const mbist::CollarParams& params = layout.at(cluster, position);
  test.check(params.spares == 4, "the harness has no collar with four spares at position 2");

  // Spare 0 retired, spare 1 valid at address 3
  std::vector<bool> bits = bench.model.chain(cluster);
  size_t offset = 0;
  for (int other : collar_positions(layout, cluster)) {
    if (other == position) break;
    offset += size_t(layout.at(cluster, other).segment_bits());
  }
  const size_t spares = offset + size_t(2 + params.width);
  const size_t field = size_t(params.address_width() + 2);
  bits[spares + 1] = true;
  bits[spares + field] = true;
  for (int bit = 0; bit < params.address_width(); ++bit) bits[spares + field + 2 + size_t(bit)] = (3 >> bit) & 1;
  write_chain(test, bench.access, cluster, bits);
  bench.model.update(cluster, bits);
  check_committed(test, bench.access, bench.model, cluster, "restored repair");

  add_macro_fault(cluster, position, stuck_at(1, int(random() % params.width), 1));
  add_macro_fault(cluster, position, stuck_at(2, int(random() % params.width), 0));
  mbist::Config config = four_word_config();
  config.fresh = true;
  const mbist::Session session = bench.run(test, config);
  test.check_eq(session.result, int(mbist::kResultRepaired), "model result of the fresh analysis");
  check_committed(test, bench.access, bench.model, cluster, "after the fresh analysis");
  const mbist::Repair& committed = bench.model.collar(cluster, position).committed;
  test.check(committed[0].retired && !committed[0].valid, "model brought the retired spare back");
  test.check(!(committed[1].valid && committed[1].addr == 3), "model kept the old repair in a fresh analysis");
}

// An LBIST session after a repair leaves every collar's chain segment and every macro word
// as they were, and the repaired word is still served by its spare. No active level rises
// and no command leaves during it. A collar left out of the position mask sees every
// command of an MBIST session with its active level low and ignores it.
WKL_TEST(mbist_lbist_after_repair) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 67 + 19);
  const int cluster = int(random() % mbist::kClusters);
  place_faults(random, cluster);
  const mbist::Config config = four_word_config();
  bench.run(test, config);

  const mbist::Layout& layout = bench.model.layout();
  int repaired = -1;
  for (const mbist::Spare& spare : bench.model.collar(cluster, 0).committed)
    if (spare.valid) repaired = spare.addr;
  test.check(repaired >= 0, "model committed no spare");
  const uint64_t data = random() & 0xFFFF;
  func_write(bench.harness, cluster, 0, repaired, data);
  bench.model.functional_write(cluster, 0, repaired, data);

  std::array<std::vector<bool>, mbist::kPartitions> chains;
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    chains[partition] = read_chain(test, bench.access, partition, layout.chain_bits(partition));
  const std::map<int, macro::Macro> macros = macro::all();

  // LBIST session on the harness's chains
  Config lbist = small_config(test.seed(), 8, 8);
  predict_passing(test, lbist, bench.harness.setup());
  bool active = false, command = false;
  int watch = bench.harness.add_callback([&](Harness& h) {
    if (CommandMonitor::any_active(h)) active = true;
    for (int partition = 0; partition < mbist::kPartitions; ++partition)
      if (CommandMonitor::command_word(h, partition) >> 19) command = true;
  });
  run_session(test, bench.harness, lbist);
  bench.harness.remove_callback(watch);
  test.check(!active && !command, "an active level or a collar command during the LBIST session");

  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    const std::vector<bool> seen = read_chain(test, bench.access, partition, layout.chain_bits(partition));
    test.check(seen == chains[partition], "chain of partition " + std::to_string(partition) +
                                              " changed in the LBIST session:" + describe_segment(layout, partition, seen));
  }
  for (const auto& [id, before] : macros) {
    const macro::Macro& after = macro::get(id);
    for (int address = 0; address < before.depth(); ++address)
      test.check_eq(after.peek(address), before.peek(address), "macro " + std::to_string(id) + " word " +
                                                                   std::to_string(address) + " after the LBIST session");
  }
  test.check_eq(func_read(bench.harness, cluster, 0, repaired), data, "repaired word after the LBIST session");

  // Position 1 left out of the mask: its faulty macro is never tested or written
  add_macro_fault(cluster, 1, stuck_at(int(random() % 4), int(random() % 16), 1));
  mbist::Config masked = config;
  masked.positions_cluster = ~(1u << 1);
  const std::map<int, macro::Macro> before_masked = macro::all();
  const std::vector<bool> chain_before = read_chain(test, bench.access, cluster, layout.chain_bits(cluster));
  const mbist::Session session = bench.run(test, masked);
  test.check_eq(session.fail_map[cluster] & 2u, 0u, "model failed the masked position");
  const macro::Macro& ignored = macro::get(macro::macro_id(cluster, 1));
  const macro::Macro& ignored_before = before_masked.at(macro::macro_id(cluster, 1));
  for (int address = 0; address < ignored.depth(); ++address)
    test.check_eq(ignored.peek(address), ignored_before.peek(address),
                  "word " + std::to_string(address) + " of the collar with its active level low");
  const std::vector<bool> chain_after = read_chain(test, bench.access, cluster, layout.chain_bits(cluster));
  const std::vector<mbist::Repair> repairs_before = chain_repairs(layout, cluster, chain_before);
  const std::vector<mbist::Repair> repairs_after = chain_repairs(layout, cluster, chain_after);
  test.check(repairs_before[1] == repairs_after[1], "repair of the collar with its active level low changed");
}

// Every partition's scan enable stays low and lbist_chain_scan_in keeps its value for a
// whole MBIST session that follows an LBIST session
WKL_TEST(mbist_scan_enable_low) {
  Bench bench(test);
  Config lbist = small_config(test.seed(), 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  run_session(test, bench.harness, lbist);

  uint32_t scan_in = CommandMonitor::scan_in(bench.harness);
  uint64_t busy_cycles = 0, scan_enable = 0, scan_in_changes = 0;
  int watch = bench.harness.add_callback([&](Harness& h) {
    if (!h.ports().busy) return;
    busy_cycles++;
    if (h.ports().part_se != 0 || h.ports().part_se_before != 0) scan_enable++;
    if (CommandMonitor::scan_in(h) != scan_in) scan_in_changes++;
  });
  std::mt19937_64 random(test.seed() * 71 + 23);
  place_faults(random, int(random() % mbist::kClusters));
  bench.run(test, four_word_config());
  bench.harness.remove_callback(watch);
  test.check(busy_cycles > 100, "the MBIST session was too short to tell");
  test.check_eq(scan_enable, uint64_t(0), "cycles with a partition scan enable high in the MBIST session");
  test.check_eq(scan_in_changes, uint64_t(0), "cycles in which lbist_chain_scan_in changed in the MBIST session");
}

// Starts from APB and from the scheduler in every cycle of a repair-chain shift. A start
// while CHAIN_BUSY is high is refused (pslverr, or a counted scheduler skip) and changes
// nothing, a start after it is accepted, and the bits shifted out are those of a copy of
// the chain kept here, so no shift was cut short or repeated.
WKL_TEST(mbist_start_during_chain_shift) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 73 + 29);
  const mbist::Config config = four_word_config();
  program_mbist(bench.access, config);
  write_ok(test, bench.harness, kRegMbistSched, 1);
  const uint64_t busy = 2 * uint64_t(bench.stages) + 34;
  const int partition = int(random() % mbist::kPartitions);
  write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
  write_ok(test, bench.harness, kRegChainCtrl, kChainCapture);
  bench.harness.step(busy);
  std::vector<bool> chain = bench.model.chain(partition);

  for (int source = 0; source < 2; ++source) {
    const std::string name = source == 0 ? "APB" : "scheduler";
    int refused = 0, accepted = 0;
    uint64_t last_refused = 0, first_accepted = ~0ull;
    for (uint64_t offset = 2; offset <= busy + 6; ++offset) {
      const std::string what = name + " start " + std::to_string(offset) + " edges after the shift write";
      const uint32_t pattern = uint32_t(random());
      const Counters before = read_counters(bench.access);
      const uint32_t skips = read_ok(test, bench.harness, WKL_REG_COUNT_SKIP);
      bench.drain.clear();
      bool refused_now = false;
      if (source == 0) {
        ApbHandle shift = bench.harness.queue_write(kRegChainData, pattern);
        bench.harness.wait(shift);
        ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart, 0xF, shift->end_edge + offset);
        bench.harness.wait(start);
        refused_now = start->error;
      } else {
        // The attempt comes SCHED_PERIOD edges after the write that sets it, and the
        // chain write ends three edges after that write. The scheduler is stopped after
        // its first attempt.
        ApbHandle period = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, uint32_t(offset + 3));
        ApbHandle shift = bench.harness.queue_write(kRegChainData, pattern);
        bench.harness.wait(shift);
        ApbHandle stop = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, 0, 0xF, period->end_edge + offset + 4);
        bench.harness.wait(stop);
        test.check(!stop->error, what + ": SCHED_PERIOD write failed");
        refused_now = read_ok(test, bench.harness, WKL_REG_COUNT_SKIP) != skips;
      }
      wait_idle(test, bench.harness, 20000);
      const Counters after = read_counters(bench.access);
      if (refused_now) {
        refused++;
        last_refused = offset;
        test.check_eq(after.run, before.run, what + ": COUNT_RUN after a refused start");
        test.check(bench.drain.start == 0, what + ": a refused start reached the collars");
      } else {
        accepted++;
        first_accepted = std::min(first_accepted, offset);
        test.check_eq(after.run - before.run, 1u, what + ": COUNT_RUN after an accepted start");
        test.check(bench.drain.start != 0, what + ": an accepted start sent no START");
      }

      // Out bit j is the bit nearest the chain end before shift j
      wait_chain_idle(test, bench.access);
      uint32_t expected = 0;
      for (size_t bit = 0; bit < 32; ++bit) {
        if (chain.back()) expected |= 1u << bit;
        chain.pop_back();
        chain.insert(chain.begin(), (pattern >> bit) & 1);
      }
      test.check_eq(read_ok(test, bench.harness, kRegChainData), expected, what + ": CHAIN_DATA");
    }
    test.note(name + ": " + std::to_string(refused) + " refused, " + std::to_string(accepted) +
              " accepted, last refused at " + std::to_string(last_refused) + ", first accepted at " +
              std::to_string(first_accepted) + ", CHAIN_BUSY for " + std::to_string(busy) + " edges");
    test.check(refused > 0 && accepted > 0, name + ": the sweep did not cross the end of the shift");
    test.check(last_refused < first_accepted, name + ": a start was accepted inside the shift and refused after it");
    test.check(last_refused + 3 >= busy && first_accepted <= busy + 3,
               name + ": the refusal window does not end with CHAIN_BUSY");
  }
}
