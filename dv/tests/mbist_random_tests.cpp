// Memory BIST on fixed seeds: random march tables, faults, aborts and repair-chain
// accesses, MBIST sessions mixed with LBIST sessions and the scheduler, and directed
// cases for register fields, refusals and the memory fail FIFO

#include <functional>
#include <random>

#include "mbist_random_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

constexpr int kFaultKinds = 7;

struct Bench {
  Harness harness;
  mbist::Model model;
  Access access;
  CommandMonitor monitor;
  DrainMonitor drain;
  int stages = 0;

  // A fixed acknowledge delay makes the edges from a start to MARCH the same every time
  explicit Bench(TestContext& test, int ack_delay = 0)
      : harness(test, env::uniform_setup(8)), model(harness_layout()), access(apb_access(test, harness)) {
    harness.set_apb_max_gap(0);
    if (ack_delay > 0) {
      AccelConfig fixed;
      fixed.ack_delay_min = fixed.ack_delay_max = ack_delay;
      fixed.ack_hold_min = fixed.ack_hold_max = 2;
      harness.accel().configure(fixed);
    }
    harness.reset();
    model.load_macros(macro::all());
    stages = harness_stages(harness);
    monitor.attach(harness);
    harness.add_callback([this](Harness& h) { drain.observe(h); });
  }

  // First edge with a capture, update or shift on a partition's chain port since clear
  uint64_t chain_pulse = 0;

  void watch_chain_port() {
    harness.add_callback([this](Harness& h) {
      const auto& chain = h.dut().tb_mem_chain;
      for (int partition = 0; partition < mbist::kPartitions; ++partition) {
        const int index = partition * 4;
        const uint32_t control = (chain[index / 32] >> (index % 32)) & 0xE;
        if (control != 0 && chain_pulse == 0) chain_pulse = h.ports().cycle;
      }
    });
  }

  mbist::Session run(TestContext& test, const mbist::Config& config, bool clear_status = true) {
    return run_checked(test, harness, model, monitor, access, config, clear_status);
  }

  void collar_power_on_reset(uint32_t partitions) {
    harness.set_collar_por(partitions);
    harness.step(2);
    harness.set_collar_por(0);
    harness.step(1);
    for (int partition = 0; partition < mbist::kPartitions; ++partition)
      if ((partitions >> partition) & 1)
        for (int position : collar_positions(model.layout(), partition)) model.power_on_reset(partition, position);
  }

  // Macro faults of the six hook types, and as a seventh a stuck bit in a spare word
  void add_random_faults(std::mt19937_64& random, int count, int first_kind = -1) {
    for (int index = 0; index < count; ++index) {
      const auto [partition, position] = random_collar(random, model.layout());
      const mbist::CollarParams& params = model.layout().at(partition, position);
      const int kind = index == 0 && first_kind >= 0 ? first_kind : int(random() % kFaultKinds);
      const int spare = params.spares > 0 ? int(random() % uint64_t(params.spares)) : 0;
      const int id = macro::macro_id(partition, position);
      if (kind == kFaultKinds - 1 && params.spares > 0 && macro::spare_hook_bit(id, spare) >= 0)
        macro::set_spare_stuck(id, spare, int(random() & 1));
      else
        add_macro_fault(partition, position, random_fault(random, params, kind % (kFaultKinds - 1)));
    }
  }
};

void clear_all_faults() {
  for (const auto& entry : macro::all()) {
    macro::get(entry.first).clear_faults();
    macro::clear_spare_faults(entry.first);
  }
}

// What the last MBIST session left in the fail map, the FIFO's drop count and PASS2
struct Leftover {
  std::array<uint32_t, mbist::kPartitions> fail_map{};
  uint32_t dropped = 0;
  bool pass2 = false;
};

Leftover leftover_of(const mbist::Session& session) { return {session.fail_map, session.dropped, session.pass2}; }

// An MBIST session that ended before MARCH leaves the previous session's fail map, drop
// count, PASS2 and collar status, fences nothing and sets no memory class
void check_untouched(TestContext& test, Bench& bench, const Leftover& leftover, const Counters& before,
                     uint32_t errors, const std::string& what) {
  const Access& access = bench.access;
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    test.check_eq(access.read(kRegMbistFailMap + 4 * uint32_t(partition)), leftover.fail_map[partition],
                  what + ": MBIST_FAIL_MAP" + std::to_string(partition));
  test.check_eq(access.read(kRegMemFailStatus), leftover.dropped << 16, what + ": MEM_FAIL_STATUS");
  test.check_eq(access.read(kRegMbistStatus), uint32_t(mbist::kResultAborted) | uint32_t(leftover.pass2) << 3,
                what + ": MBIST_STATUS");
  const uint32_t status = access.read(WKL_REG_STATUS);
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
  test.check(status & kStatusMbist, what + ": STATUS.MBIST");
  test.check_eq(access.read(WKL_REG_ERROR) & kErrorAll, errors, what + ": ERROR");
  test.check_eq(access.read(WKL_REG_FENCE), 0u, what + ": FENCE");
  const Counters after = read_counters(access);
  test.check_eq(after.run - before.run, 1u, what + ": COUNT_RUN increment");
  test.check_eq(after.mbist - before.mbist, 1u, what + ": COUNT_MBIST increment");
  test.check_eq(after.abort - before.abort, 1u, what + ": COUNT_ABORT increment");
  test.check_eq(after.fail + after.repair + after.transient, before.fail + before.repair + before.transient,
                what + ": COUNT_FAIL, COUNT_REPAIR and COUNT_TRANSIENT");
  test.check(!bench.drain.active_seen && bench.drain.end_command == 0, what + ": a collar saw an active level");
}

enum class Outcome { kBeforeMarch, kInMarch, kCompleted };

// An MBIST session cut by an abort that the sequencer took on edge taken, against the
// session that would have completed: before MARCH nothing changes, once COMMIT has left
// by taken + 1 the session completes, and otherwise the fails of the operations that
// left by taken + 1 are the outcome and the drain follows the DISCARD. The bench's model
// takes the collars' state, and a RELEASE off its edge is added to late.
Outcome check_abort_outcome(TestContext& test, Bench& bench, const mbist::Model& completed,
                            const mbist::Session& full, const mbist::Config& config, uint64_t march, uint64_t taken,
                            uint32_t extra, const Counters& before, Leftover& leftover, std::string& late,
                            const std::string& what) {
  const DrainMonitor& drain = bench.drain;
  if (drain.start == 0) {
    check_untouched(test, bench, leftover, before, kErrorAbort | extra, what);
    return Outcome::kBeforeMarch;
  }
  test.check_eq(drain.start, march, what + ": edge M");
  if (drain.start + full.commit_offset(bench.stages) <= taken + 1) {
    bench.model = completed;
    MbistCheck options;
    options.extra_errors = extra;
    check_mbist(test, bench.access, full, before, options);
    leftover = leftover_of(full);
    return Outcome::kCompleted;
  }
  const std::string drain_late = check_drain(test, drain, taken, bench.stages, what);
  if (!drain_late.empty() && late.empty()) late = drain_late;
  const StreamClock clock(config, full.stream, bench.stages);
  const AbortedPrediction prediction = predict_aborted(full, clock, taken + 1 - march);
  check_aborted_prediction(test, bench.access, prediction, before, extra, what);
  abort_collar_status(bench.model, completed, config, prediction);
  forget_spare_words(bench.model);
  leftover = {prediction.fail_map, 0, prediction.pass2};
  return Outcome::kInMarch;
}

// Repair-chain image of one partition as software tracks it: shifts move it one place per
// bit away from the input, and the bit at the far end comes out
struct ChainImage {
  std::vector<bool> bits;
  uint32_t last_out = 0;

  // Out bits of one 32-bit shift with the given data and byte strobes
  uint32_t shift(uint32_t data, uint32_t strobes) {
    uint32_t out = 0;
    for (int bit = 0; bit < 32; ++bit) {
      if (bits.back()) out |= 1u << bit;
      bits.pop_back();
      bits.insert(bits.begin(), ((data >> bit) & 1) && ((strobes >> (bit / 8)) & 1));
    }
    return out;
  }
};

// One CHAIN_DATA write, checked: CHAIN_DATA keeps the previous word while the shift runs
// and then reads the bits that left the chain. For a select above 16 every bit out is 0.
void shift_checked(TestContext& test, Bench& bench, ChainImage& image, uint32_t data, uint32_t strobes, bool none,
                   const std::string& what) {
  ApbHandle write = bench.harness.queue_write(kRegChainData, data, strobes);
  bench.harness.wait(write);
  test.check(!write->error, what + ": CHAIN_DATA write refused");
  test.check_eq(read_ok(test, bench.harness, kRegChainData), image.last_out, what + ": CHAIN_DATA during the shift");
  wait_chain_idle(test, bench.access);
  const uint32_t expected = none ? 0u : image.shift(data, strobes);
  test.check_eq(read_ok(test, bench.harness, kRegChainData), expected, what + ": CHAIN_DATA after the shift");
  image.last_out = expected;
}

void chain_control(TestContext& test, Bench& bench, uint32_t control, const std::string& what) {
  wait_chain_idle(test, bench.access);
  ApbHandle write = bench.harness.queue_write(kRegChainCtrl, control);
  bench.harness.wait(write);
  test.check(!write->error, what + ": CHAIN_CTRL write refused");
  wait_chain_idle(test, bench.access);
}

}  // namespace

// Ten sessions in a row on one bench: random march tables, backgrounds, depths and
// position masks, repair on and off, fresh analysis now and then, and random faults of
// every macro hook type and stuck bits in spare words, in random collars, so that
// committed repairs carry from session to session. Every session is checked against the
// model in full, every chain after it, and functional traffic runs through the repairs
// between sessions. ERROR and FENCE are left uncleared before some sessions, so a fenced
// cluster is tested again.
WKL_TEST(mbist_random_sessions) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 101 + 7);
  std::array<int, 5> results{};
  for (int session = 0; session < 10; ++session) {
    // Faults accumulate, so a random collar is cured now and then and every macro
    // every few sessions, to keep repairable sessions in the mix
    if (random() % 3 == 0) clear_all_faults();
    if (random() % 2 == 0) {
      const auto [partition, position] = random_collar(random, bench.model.layout());
      macro::get(macro::macro_id(partition, position)).clear_faults();
    }
    bench.add_random_faults(random, 1 + int(random() % 2), session % kFaultKinds);
    if (random() % 5 == 0) bench.collar_power_on_reset(1u << (random() % mbist::kPartitions));

    const mbist::Config config = random_mbist_config(random);
    test.note("session " + std::to_string(session) + ": " + describe(config));
    const mbist::Session expected = bench.run(test, config, random() % 3 != 0);
    results[expected.result]++;
    check_chains(test, bench.access, bench.model);
    functional_traffic(test, bench.harness, bench.model, random, 8);
  }
  test.note("results: " + std::to_string(results[mbist::kResultPass]) + " pass, " +
            std::to_string(results[mbist::kResultRepaired]) + " repaired, " +
            std::to_string(results[mbist::kResultFail]) + " fail");
}

// Aborts from CTRL.ABORT, the abort pin, a lost PLL lock and a parity error at a random
// edge of a random phase, and quiesce timeouts, each followed by a completed session.
// The aborted outcome is predicted from the session that would have completed: the fails
// of the operations that left by A + 1 are the fail map and the FIFO, the collars keep
// their committed repairs and show the status of those fails in their chains, and the
// drain lands on the edges of the specification, within the 192-cycle bound.
WKL_TEST(mbist_random_aborts) {
  Bench bench(test, 6);
  std::mt19937_64 random(test.seed() * 103 + 11);
  const uint64_t k = uint64_t(bench.stages);

  // A fault-free session gives the edges from the end of the start write to M
  program_mbist(bench.access, small_mbist_config());
  const uint64_t first = start_mbist(test, bench.harness);
  wait_idle(test, bench.harness, 20000);
  test.check(bench.drain.start > first, "no START in the first session");
  const uint64_t to_march = bench.drain.start - first;
  Leftover leftover;

  std::array<int, 5> sources{};
  int before_march = 0, in_march = 0, completed_count = 0;
  std::string first_late;
  for (int round = 0; round < 16; ++round) {
    bench.add_random_faults(random, 1 + int(random() % 2));
    const mbist::Config config = random_mbist_config(random, 300);

    // Every fail must reach the FIFO for the prediction, so faults that drop one go
    mbist::Model completed = bench.model;
    completed.load_macros(macro::all());
    mbist::Session full = completed.run(config);
    if (full.dropped != 0 || full.fifo.size() >= size_t(mbist::kFifoDepth)) {
      clear_all_faults();
      completed = bench.model;
      completed.load_macros(macro::all());
      full = completed.run(config);
    }
    test.check(!full.unknown_read, "the model read a spare word that it does not know");

    // Every source meets several phases
    const int source = round % 5;
    const int phase = (round / 5 + 2 * round) % 5;
    const char* names[] = {"CTRL.ABORT", "the abort pin", "lock loss", "a parity error", "a quiesce timeout"};
    bench.access.write(WKL_REG_ERROR, kErrorAll);
    bench.access.write(WKL_REG_FENCE, 0xFFFF);
    program_mbist(bench.access, config);
    if (source == 4) {
      bench.access.write(WKL_REG_QUIESCE_TIMEOUT, 20 + uint32_t(random() % 40));
      AccelConfig never = bench.harness.accel().config();
      never.ack_never = true;
      bench.harness.accel().configure(never);
    }
    bench.access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
    const Counters before = read_counters(bench.access);
    bench.drain.clear();
    const uint64_t start = start_mbist(test, bench.harness);
    const uint64_t march = start + to_march;

    // A target edge in the round's phase, as an offset from M
    int64_t offset = 0;
    switch (phase) {
      case 0: offset = -int64_t(random() % std::max<uint64_t>(to_march - 3, 1)) - 1; break;
      case 1: offset = int64_t(random() % (full.stream + 2 * k + 8)); break;
      case 2:
        offset = int64_t(full.pass2 ? full.stream + 2 * k + 8 + random() % (full.stream + 2 * k + 8)
                                    : random() % (full.stream + 2 * k + 8));
        break;
      case 3: offset = int64_t(full.collect_offset(bench.stages)) - 1 + int64_t(random() % 11); break;
      default: offset = int64_t(full.commit_offset(bench.stages)) - 2 + int64_t(random() % (3 * k + 18)); break;
    }
    const uint64_t target = std::max<uint64_t>(uint64_t(int64_t(march) + offset), bench.harness.cycle() + 3);
    const std::string what = std::string("round ") + std::to_string(round) + ", abort by " + names[source] +
                             " near M" + (offset >= 0 ? " + " : " - ") + std::to_string(std::abs(offset));
    uint64_t edge = 0, taken = 0;
    uint32_t extra = 0;
    switch (source) {
      case 0: {
        ApbHandle abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - 1);
        bench.harness.wait(abort);
        test.check(!abort->error, what + ": CTRL.ABORT refused");
        edge = taken = abort->serve_edge;
        break;
      }
      case 1:
      case 2:
        bench.harness.step(target - 2 - bench.harness.cycle());
        if (source == 1) bench.harness.set_abort_pin(true);
        if (source == 2) bench.harness.drop_lock();
        bench.harness.step(1);
        edge = bench.harness.cycle();
        taken = edge + 2;
        break;
      case 3: {
        ApbHandle inject = bench.harness.queue_write(WKL_REG_ERR_INJECT, 0x80000000u, 0xF, target - 2);
        bench.harness.wait(inject);
        edge = inject->serve_edge;
        taken = edge + 1;
        extra = WKL_ERROR_PARITY_MASK;
        break;
      }
      default: break;
    }
    wait_idle(test, bench.harness, 50000);
    bench.harness.step(2);
    sources[source]++;

    // Back to a clean start: pin low, locked, parity rewritten, acknowledges again
    bench.harness.set_abort_pin(false);
    bench.harness.relock();
    if (source == 3) bench.access.write(WKL_REG_SEED_LO(0), bench.access.read(WKL_REG_SEED_LO(0)));
    if (source == 4) {
      AccelConfig normal = bench.harness.accel().config();
      normal.ack_never = false;
      bench.harness.accel().configure(normal);
      bench.access.write(WKL_REG_QUIESCE_TIMEOUT, 0x1000);
    }
    bench.harness.step(8);

    const DrainMonitor& drain = bench.drain;
    if (source == 4) {
      before_march++;
      check_untouched(test, bench, leftover, before, kErrorWatchdog | kErrorAbort, what);
    } else {
      const Outcome outcome =
          check_abort_outcome(test, bench, completed, full, config, march, taken, extra, before, leftover, first_late, what);
      before_march += outcome == Outcome::kBeforeMarch;
      in_march += outcome == Outcome::kInMarch;
      completed_count += outcome == Outcome::kCompleted;
    }
    if (source != 4) {
      test.check(bench.harness.accel().functional_safe(), what + ": not functional-safe after the session");
      const uint64_t safe = bench.harness.accel().safe_since();
      test.check(safe <= edge + kMbistSafeBound,
                 what + ": functional-safe " + std::to_string(int64_t(safe - edge)) + " edges after the abort");
    }
    test.check(!drain.scan_enable_seen, what + ": a scan enable rose");
    test.check(bench.access.read(WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK, what + ": IRQ_STATUS.DONE");
    test.check_eq(bench.harness.ports().alarm, bench.access.read(WKL_REG_ERROR) & kErrorAll,
                  what + ": lbist_soc_alarm against ERROR");
    test.check_eq(bench.harness.ports().fence, bench.access.read(WKL_REG_FENCE), what + ": lbist_soc_fence");
    check_chains(test, bench.access, bench.model);
    check_accelerator(test, bench.harness);

    // A completed session after every abort
    const mbist::Session next = bench.run(test, random_mbist_config(random, 300));
    leftover = leftover_of(next);
    check_chains(test, bench.access, bench.model);
  }
  test.note("sources: " + std::to_string(sources[0]) + " CTRL.ABORT, " + std::to_string(sources[1]) + " pin, " +
            std::to_string(sources[2]) + " lock, " + std::to_string(sources[3]) + " parity, " +
            std::to_string(sources[4]) + " quiesce timeout; " + std::to_string(before_march) + " before MARCH, " +
            std::to_string(in_march) + " in MARCH or COLLECT, " + std::to_string(completed_count) + " completed");
  test.check(first_late.empty(), first_late);
}

// MBIST sessions mixed with LBIST sessions: APB starts of both types in random order, then
// the scheduler with MBIST_SCHED.EVERY at 2 or 3. The LBIST sessions leave every macro,
// chain and MBIST register alone, STATUS.MBIST follows the last session's type, and the
// counters add up the model's results over the scheduled sessions.
WKL_TEST(mbist_lbist_mixed) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 107 + 13);
  Config lbist = small_config(test.seed(), 6, 8);
  const Session lbist_expected = predict_passing(test, lbist, bench.harness.setup());
  program(test, bench.harness, lbist);
  bench.add_random_faults(random, 2);

  uint64_t lbist_length = 0;
  Leftover leftover;
  bool any_mbist = false;
  for (int session = 0; session < 6; ++session) {
    if (session == 0 || random() % 2 == 0) {
      const std::string what = "LBIST session " + std::to_string(session);
      bench.access.write(WKL_REG_ERROR, kErrorAll);
      bench.access.write(WKL_REG_FENCE, 0xFFFF);
      bench.access.write(WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
      const Counters before = read_counters(bench.access);
      const uint64_t start = start_session(test, bench.harness);
      test.check(!(read_ok(test, bench.harness, WKL_REG_STATUS) & kStatusMbist), what + ": STATUS.MBIST in the session");
      lbist_length = wait_idle(test, bench.harness, 100000) - start;
      check_session(test, bench.harness, lbist_expected);
      const Counters after = read_counters(bench.access);
      test.check_eq(after.run - before.run, 1u, what + ": COUNT_RUN increment");
      test.check_eq(after.mbist + after.repair + after.transient + after.fail + after.abort,
                    before.mbist + before.repair + before.transient + before.fail + before.abort,
                    what + ": MBIST and fail counters");
      for (int partition = 0; partition < mbist::kPartitions; ++partition)
        test.check_eq(bench.access.read(kRegMbistFailMap + 4 * uint32_t(partition)), leftover.fail_map[partition],
                      what + ": MBIST_FAIL_MAP" + std::to_string(partition));
      test.check_eq(bench.access.read(kRegMemFailStatus), leftover.dropped << 16, what + ": MEM_FAIL_STATUS");
      if (any_mbist) test.check_eq((bench.access.read(kRegMbistStatus) >> 3) & 1, uint32_t(leftover.pass2), what + ": PASS2");
      check_macros(test, bench.model);
      check_chains(test, bench.access, bench.model);
    } else {
      leftover = leftover_of(bench.run(test, random_mbist_config(random, 600)));
      any_mbist = true;
    }
  }

  // Scheduled sessions, told apart by the active levels
  const uint32_t every = 2 + uint32_t(random() % 2);
  const size_t sessions = 2 * every;
  const mbist::Config config = random_mbist_config(random, 600);
  bench.access.write(WKL_REG_ERROR, kErrorAll);
  bench.access.write(WKL_REG_FENCE, 0xFFFF);
  program_mbist(bench.access, config);
  bench.model.load_macros(macro::all());
  std::vector<mbist::Session> predicted;
  uint32_t fails = 0, repairs = 0, transients = 0, fence = 0;
  bool memory = false;
  for (size_t index = 0; index < sessions / every; ++index) {
    predicted.push_back(bench.model.run(config));
    const mbist::Session& session = predicted.back();
    test.check(!session.unknown_read, "the model read a spare word that it does not know");
    fails += session.result == mbist::kResultFail;
    repairs += session.repairs;
    transients += session.transients;
    fence |= session.fence;
    memory = memory || session.memory_error;
  }
  uint64_t mbist_length = 0;
  for (const mbist::Session& session : predicted)
    mbist_length = std::max(mbist_length, session.release_offset(bench.stages) + 200);
  const uint32_t period = uint32_t(std::max(lbist_length, mbist_length) + 300);

  SessionTypes watch;
  const std::vector<bool>& types = watch.mbist;
  watch.attach(bench.harness);
  const Counters before = read_counters(bench.access);
  const uint32_t skips = read_ok(test, bench.harness, WKL_REG_COUNT_SKIP);
  write_ok(test, bench.harness, kRegMbistSched, every);
  write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, period);
  if (!bench.harness.step_until([&](const Harness&) { return types.size() >= sessions; }, period * (sessions + 2)))
    test.fail("the scheduler ran " + std::to_string(types.size()) + " sessions");
  write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
  wait_idle(test, bench.harness, 20000);
  watch.detach(bench.harness);

  const std::string what = "EVERY " + std::to_string(every);
  for (size_t index = 0; index < types.size(); ++index)
    test.check_eq(types[index], (index + 1) % every == 0,
                  what + ": scheduled session " + std::to_string(index + 1) + " is an MBIST session");
  const Counters after = read_counters(bench.access);
  test.check_eq(after.run - before.run, uint32_t(types.size()), what + ": COUNT_RUN increment");
  test.check_eq(after.mbist - before.mbist, uint32_t(sessions / every), what + ": COUNT_MBIST increment");
  test.check_eq(after.fail - before.fail, fails, what + ": COUNT_FAIL increment");
  test.check_eq(after.abort - before.abort, 0u, what + ": COUNT_ABORT increment");
  test.check_eq(after.repair - before.repair, repairs, what + ": COUNT_REPAIR increment");
  test.check_eq(after.transient - before.transient, transients, what + ": COUNT_TRANSIENT increment");
  test.check_eq(read_ok(test, bench.harness, WKL_REG_COUNT_SKIP), skips, what + ": COUNT_SKIP");
  test.check_eq(bench.access.read(WKL_REG_ERROR) & kErrorAll, memory ? kErrorMemory : 0u, what + ": ERROR");
  test.check_eq(bench.access.read(WKL_REG_FENCE), fence, what + ": FENCE");
  const mbist::Session& last = predicted.back();
  test.check(bench.access.read(WKL_REG_STATUS) & kStatusMbist, what + ": STATUS.MBIST after an MBIST session");
  test.check_eq(bench.access.read(kRegMbistStatus), uint32_t(last.result) | uint32_t(last.pass2) << 3,
                what + ": MBIST_STATUS");
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    test.check_eq(bench.access.read(kRegMbistFailMap + 4 * uint32_t(partition)), last.fail_map[partition],
                  what + ": MBIST_FAIL_MAP" + std::to_string(partition));
  const uint32_t fail_status = bench.access.read(kRegMemFailStatus);
  test.check_eq(fail_status, uint32_t(last.fifo.size()) | last.dropped << 16, what + ": MEM_FAIL_STATUS");
  for (const mbist::FifoEntry& entry : last.fifo)
    test.check_eq(bench.access.read(kRegMemFailEntry), entry.reg(), what + ": memory fail entry " + describe(entry));
  check_macros(test, bench.model);
  check_chains(test, bench.access, bench.model);
  check_accelerator(test, bench.harness);
}

// Repair chains at random points: random images restored into random partitions, saves
// and restores around power-on resets of random collars, completed sessions, a core reset
// alone between chain accesses, selects above 16, byte strobes, and APB starts racing
// every chain operation. A start is refused exactly while CHAIN_BUSY is high (from the
// edge W_a that ends the chain write's wait cycle to W_a + K + 3 or W_a + 2K + 34), the
// operation reaches the chain port on W_a + 1, and an accepted
// start runs a session that the model predicts from the repair the operation left.
WKL_TEST(mbist_random_chain) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 109 + 17);
  const mbist::Layout& layout = bench.model.layout();
  const uint64_t k = uint64_t(bench.stages);
  std::vector<std::string> race_misses;
  int refused = 0, accepted = 0;
  bench.watch_chain_port();
  auto random_strobes = [&] { return random() % 3 == 0 ? uint32_t(random() % 16) : 0xFu; };

  for (int round = 0; round < 24; ++round) {
    const int partition = int(random() % mbist::kPartitions);
    const std::string what = "round " + std::to_string(round) + ", partition " + std::to_string(partition);
    switch (random() % 8) {
      case 0: {
        // A random image, status bits included, which the update ignores
        std::vector<bool> bits(size_t(layout.chain_bits(partition)));
        for (size_t bit = 0; bit < bits.size(); ++bit) bits[bit] = random() & 1;
        write_chain(test, bench.access, partition, bits);
        bench.model.update(partition, bits);
        test.check(read_chain(test, bench.access, partition, int(bits.size())) == bench.model.chain(partition),
                   what + ": chain after a random restore");
        break;
      }
      case 1: {
        // Save every chain, power-on reset some partitions' collars, restore those
        std::array<std::vector<bool>, mbist::kPartitions> saved;
        for (int index = 0; index < mbist::kPartitions; ++index)
          saved[index] = read_chain(test, bench.access, index, layout.chain_bits(index));
        const uint32_t partitions = uint32_t(random()) & ((1u << mbist::kPartitions) - 1);
        bench.collar_power_on_reset(partitions);
        for (int index = 0; index < mbist::kPartitions; ++index) {
          if (!((partitions >> index) & 1)) continue;
          write_chain(test, bench.access, index, saved[index]);
          bench.model.update(index, saved[index]);
        }
        check_chains(test, bench.access, bench.model);
        break;
      }
      case 2: {
        bench.add_random_faults(random, 1);
        bench.run(test, random_mbist_config(random, 400));
        check_chains(test, bench.access, bench.model);
        break;
      }
      case 3: {
        // Capture, shift, core reset alone, and go on shifting after it: the segments
        // kept what they held, so the bits out follow on, and the update commits them
        write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
        ChainImage image{bench.model.chain(partition), read_ok(test, bench.harness, kRegChainData)};
        chain_control(test, bench, kChainCapture, what);
        const int before_reset = 1 + int(random() % 2);
        for (int word = 0; word < before_reset; ++word)
          shift_checked(test, bench, image, uint32_t(random()), random_strobes(), false, what + " before the reset");
        bench.harness.step(random() % 8);
        bench.harness.reset();
        bench.harness.step(2);
        clear_collar_status(bench.model);
        test.check_eq(read_ok(test, bench.harness, kRegChainData), 0u, what + ": CHAIN_DATA after a core reset");
        test.check_eq(read_ok(test, bench.harness, kRegChainSelect), 0u, what + ": CHAIN_SELECT after a core reset");
        write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
        image.last_out = 0;
        for (int word = 0; word < 2; ++word)
          shift_checked(test, bench, image, uint32_t(random()), random_strobes(), false, what + " after the reset");
        chain_control(test, bench, kChainUpdate, what);
        bench.model.update(partition, image.bits);
        test.check(read_chain(test, bench.access, partition, layout.chain_bits(partition)) == bench.model.chain(partition),
                   what + ": chain after the update that followed a core reset");
        break;
      }
      case 4: {
        // A select above 16 reaches no collar and shifts out 0
        const uint32_t none = 17 + uint32_t(random() % 15);
        write_ok(test, bench.harness, kRegChainSelect, none);
        test.check_eq(read_ok(test, bench.harness, kRegChainSelect), none, what + ": CHAIN_SELECT");
        ChainImage image{{}, read_ok(test, bench.harness, kRegChainData)};
        chain_control(test, bench, kChainCapture, what);
        shift_checked(test, bench, image, uint32_t(random()), 0xF, true, what + " with select " + std::to_string(none));
        chain_control(test, bench, kChainUpdate, what);
        check_chains(test, bench.access, bench.model);
        break;
      }
      default: {
        // Capture, then the raced operation and an APB MBIST start at a random edge
        const mbist::Config config = random_mbist_config(random, 200);
        program_mbist(bench.access, config);
        bench.access.write(WKL_REG_ERROR, kErrorAll);
        bench.access.write(WKL_REG_FENCE, 0xFFFF);
        write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
        ChainImage image{bench.model.chain(partition), read_ok(test, bench.harness, kRegChainData)};
        chain_control(test, bench, kChainCapture, what);
        if (random() % 2 == 0) shift_checked(test, bench, image, uint32_t(random()), random_strobes(), false, what);
        const int operation = int(random() % 3);
        const uint32_t data = uint32_t(random());
        const uint32_t strobes = random_strobes();
        const Counters before = read_counters(bench.access);
        bench.drain.clear();
        bench.chain_pulse = 0;
        ApbHandle chain = operation == 2 ? bench.harness.queue_write(kRegChainData, data, strobes)
                                         : bench.harness.queue_write(kRegChainCtrl, operation == 0 ? kChainCapture
                                                                                                   : kChainUpdate);
        const uint64_t busy = operation == 2 ? 2 * k + 34 : k + 3;
        bench.harness.wait(chain);
        test.check(!chain->error, what + ": chain write refused");
        // W_a is taken as the edge that ends the write's wait cycle, as for CTRL.ABORT
        const uint64_t written = chain->serve_edge;
        if (bench.chain_pulse != written + 1)
          race_misses.push_back("chain pulse on the port " + std::to_string(int64_t(bench.chain_pulse - written)) +
                                " edges after W_a");
        const uint64_t at = std::max(bench.harness.cycle() + 1, written + random() % (busy + 4));
        ApbHandle start = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart, 0xF, at);
        bench.harness.wait(start);
        const bool inside = start->serve_edge <= written + busy;
        if (start->error != inside)
          race_misses.push_back(std::string(operation == 2 ? "shift" : operation == 0 ? "capture" : "update") +
                                ": start served " + std::to_string(start->serve_edge - written) + " edges after W_a " +
                                (start->error ? "refused" : "accepted"));
        if (operation == 2) image.shift(data, strobes);
        if (operation == 1) bench.model.update(partition, image.bits);
        if (start->error) {
          refused++;
          test.check_eq(read_counters(bench.access).run, before.run, what + ": COUNT_RUN after a refused start");
          bench.harness.step(2 * k + 40);
          test.check(bench.drain.start == 0, what + ": a refused start reached the collars");
          break;
        }
        accepted++;
        bench.model.load_macros(macro::all());
        const mbist::Session expected = bench.model.run(config);
        wait_idle(test, bench.harness, 100000);
        check_mbist(test, bench.access, expected, before);
        check_macros(test, bench.model);
        check_chains(test, bench.access, bench.model);
        break;
      }
    }
    if (random() % 3 == 0) functional_traffic(test, bench.harness, bench.model, random, 4);
  }
  test.note(std::to_string(refused) + " raced starts refused, " + std::to_string(accepted) + " accepted");
  if (!race_misses.empty())
    test.fail(std::to_string(race_misses.size()) + " raced starts against the CHAIN_BUSY window, first: " +
              race_misses.front());
}

// Repair disabled: pass 2 still runs and confirms, but DISCARD is sent, a collar with a
// kept spare fails and is fenced, nothing is committed and only transients are counted.
// A collar whose only fail was transient passes. The session-done interrupt and the
// memory interrupt follow their enable bits. The same faults then repair with REPAIR set.
WKL_TEST(mbist_repair_disabled) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 113 + 19);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 2, stuck_at(int(random() % 24), int(random() % 32), 1));
  add_macro_fault(mbist::kShared, 3, transient_at(int(random() % 48), 1ull << (random() % 64)));

  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, WKL_IRQ_ENABLE_DONE_MASK);
  mbist::Config config = small_mbist_config();
  config.repair = false;
  const mbist::Session off = bench.run(test, config);
  test.check_eq(off.result, int(mbist::kResultFail), "model result with repair off");
  test.check_eq(off.fence, 1u << cluster, "model fence with repair off");
  test.check(off.transients == 1 && off.repairs == 0, "model counts with repair off");
  test.check(bench.harness.ports().irq, "lbist_soc_irq low with IRQ_STATUS.DONE and IRQ_ENABLE.DONE set");
  write_ok(test, bench.harness, WKL_REG_IRQ_STATUS, WKL_IRQ_STATUS_DONE_MASK);
  bench.harness.step(2);
  test.check(!bench.harness.ports().irq, "lbist_soc_irq high with only ERROR.MEMORY set and not enabled");
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, WKL_IRQ_ENABLE_DONE_MASK | WKL_IRQ_ENABLE_MEMORY_MASK);
  bench.harness.step(2);
  test.check(bench.harness.ports().irq, "lbist_soc_irq low with ERROR.MEMORY enabled");
  check_chains(test, bench.access, bench.model);
  for (const mbist::Spare& spare : bench.model.collar(cluster, 2).committed)
    test.check(!spare.valid, "model committed a spare with repair off");

  config.repair = true;
  const mbist::Session on = bench.run(test, config);
  test.check_eq(on.result, int(mbist::kResultRepaired), "model result with repair on");
  check_chains(test, bench.access, bench.model);
}

// Every MBIST register marked L refuses a write during an MBIST session and during an
// LBIST session, and so do LBIST registers during an MBIST session. MBIST_SCHED,
// CHAIN_SELECT and IRQ_ENABLE take writes during a session, the chain registers refuse
// them, and a start of either type fails. A CTRL write with MBIST_START and ABORT aborts
// the session and fails. The session still runs with the values from before it.
WKL_TEST(mbist_locking) {
  Bench bench(test);
  Config lbist = small_config(test.seed(), 40, 8);
  const Session lbist_expected = predict_passing(test, lbist, bench.harness.setup());
  program(test, bench.harness, lbist);
  mbist::Config config = small_mbist_config();
  config.depth_cluster = 200;
  config.depth_shared = 200;
  program_mbist(bench.access, config);

  struct Locked {
    uint32_t addr;
    uint32_t value;
  };
  std::vector<Locked> mbist_locked = {{kRegMbistCfg, 0x13}, {kRegMbistDepth, 0x00030003}, {kRegMbistPosClu, 1},
                                      {kRegMbistPosShr, 1},  {kRegMarchLength, 2},          {kRegPauseLength, 7}};
  for (int element = 0; element < mbist::kElements; ++element)
    mbist_locked.push_back({kRegMarchElem + 4 * uint32_t(element), 0x00000301});
  const std::vector<Locked> lbist_locked = {{WKL_REG_PATTERNS, 3},        {WKL_REG_SHIFT_LENGTH, 1},
                                            {WKL_REG_CLOCK_CFG, 0x205},   {WKL_REG_COMPARE_ENABLE, 0xF},
                                            {WKL_REG_QUIESCE_TIMEOUT, 9}, {WKL_REG_WATCHDOG_LIMIT, 9},
                                            {WKL_REG_SEED_LO(3), 1},      {WKL_REG_GOLDEN_SHARED, 1}};

  auto refuse_all = [&](const std::vector<Locked>& registers, const std::string& what) {
    for (const Locked& reg : registers) {
      const uint32_t value = read_ok(test, bench.harness, reg.addr);
      test.check(bench.harness.write(reg.addr, reg.value), what + ": write to " + hex(reg.addr) + " accepted");
      test.check_eq(read_ok(test, bench.harness, reg.addr), value, what + ": " + hex(reg.addr) + " after the write");
    }
  };

  // MBIST session, long enough for the register traffic
  bench.model.load_macros(macro::all());
  const Counters before = read_counters(bench.access);
  const mbist::Session expected = bench.model.run(config);
  start_mbist(test, bench.harness);
  refuse_all(mbist_locked, "MBIST session");
  refuse_all(lbist_locked, "MBIST session");
  test.check(bench.harness.write(WKL_REG_CTRL, kCtrlMbistStart), "MBIST start during an MBIST session accepted");
  test.check(bench.harness.write(WKL_REG_CTRL, WKL_CTRL_START_MASK), "LBIST start during an MBIST session accepted");
  test.check(bench.harness.write(kRegChainCtrl, kChainCapture), "chain capture during a session accepted");
  test.check(bench.harness.write(kRegChainData, 1), "chain shift during a session accepted");
  test.check(!bench.harness.write(kRegChainSelect, 5), "CHAIN_SELECT write during a session refused");
  test.check(!bench.harness.write(kRegMbistSched, 3), "MBIST_SCHED write during a session refused");
  test.check(!bench.harness.write(WKL_REG_IRQ_ENABLE, 0x3F), "IRQ_ENABLE write during a session refused");
  test.check(read_ok(test, bench.harness, WKL_REG_STATUS) & WKL_STATUS_BUSY_MASK, "the session ended during the writes");
  wait_idle(test, bench.harness, 100000);
  check_mbist(test, bench.access, expected, before);
  test.check_eq(read_ok(test, bench.harness, kRegChainSelect), 5u, "CHAIN_SELECT");
  test.check_eq(read_ok(test, bench.harness, kRegMbistSched), 3u, "MBIST_SCHED");
  write_ok(test, bench.harness, kRegMbistSched, 0);
  write_ok(test, bench.harness, WKL_REG_IRQ_ENABLE, 0);

  // LBIST session
  bench.access.write(WKL_REG_ERROR, kErrorAll);
  start_session(test, bench.harness);
  refuse_all(mbist_locked, "LBIST session");
  test.check(bench.harness.write(WKL_REG_CTRL, kCtrlMbistStart), "MBIST start during an LBIST session accepted");
  test.check(bench.harness.write(kRegChainCtrl, kChainUpdate), "chain update during an LBIST session accepted");
  test.check(read_ok(test, bench.harness, WKL_REG_STATUS) & WKL_STATUS_BUSY_MASK, "the LBIST session ended early");
  wait_idle(test, bench.harness, 100000);
  check_session(test, bench.harness, lbist_expected);
  check_chains(test, bench.access, bench.model);

  // MBIST_START with ABORT in one write: the abort is taken and the write fails
  bench.access.write(WKL_REG_ERROR, kErrorAll);
  start_mbist(test, bench.harness);
  bench.harness.step(100);
  test.check(bench.harness.write(WKL_REG_CTRL, kCtrlMbistStart | WKL_CTRL_ABORT_MASK),
             "CTRL write with MBIST_START and ABORT accepted during a session");
  wait_idle(test, bench.harness, 20000);
  test.check_eq(read_ok(test, bench.harness, kRegMbistStatus) & 7, uint32_t(mbist::kResultAborted),
                "MBIST_STATUS.RESULT after MBIST_START with ABORT");
  test.check(bench.harness.write(WKL_REG_CTRL, kCtrlMbistStart | WKL_CTRL_ABORT_MASK),
             "CTRL write with MBIST_START and ABORT accepted while idle");
  test.check(!bench.harness.write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK), "CTRL.ABORT while idle refused");
  test.check(!(read_ok(test, bench.harness, WKL_REG_STATUS) & WKL_STATUS_BUSY_MASK), "a session started");
}

// MBIST_START under every start rule: refused with pslverr while the abort pin is high,
// while pll_lock is low, with a standing parity error and while the acknowledge is still
// high after a release timeout, with STATUS.START_ALLOWED low and nothing counted, and
// accepted once the cause is gone. The scheduler counts its refused MBIST attempts as
// skipped, and a skipped attempt does not advance the session-type count.
WKL_TEST(mbist_start_refusals) {
  Bench bench(test, 6);
  Config lbist = small_config(test.seed(), 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  program(test, bench.harness, lbist);
  mbist::Config config = small_mbist_config();
  config.depth_cluster = 4;
  config.depth_shared = 4;
  program_mbist(bench.access, config);

  auto refused = [&](const std::string& what) {
    bench.harness.step(4);
    const uint32_t runs = read_ok(test, bench.harness, WKL_REG_COUNT_RUN);
    test.check(!(read_ok(test, bench.harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK),
               what + ": STATUS.START_ALLOWED high");
    test.check(bench.harness.write(WKL_REG_CTRL, kCtrlMbistStart), what + ": MBIST start accepted");
    test.check_eq(read_ok(test, bench.harness, WKL_REG_COUNT_RUN), runs, what + ": COUNT_RUN");
    test.check(!(read_ok(test, bench.harness, WKL_REG_STATUS) & WKL_STATUS_BUSY_MASK), what + ": BUSY");
  };
  auto accepted = [&](const std::string& what) {
    bench.harness.step(4);
    test.check(read_ok(test, bench.harness, WKL_REG_STATUS) & WKL_STATUS_START_ALLOWED_MASK,
               what + ": STATUS.START_ALLOWED low");
    start_mbist(test, bench.harness);
    wait_idle(test, bench.harness, 20000);
    bench.access.write(WKL_REG_ERROR, kErrorAll);
  };

  bench.harness.set_abort_pin(true);
  refused("abort pin high");
  bench.harness.set_abort_pin(false);
  accepted("abort pin low again");
  bench.harness.drop_lock();
  refused("pll_lock low");
  bench.harness.relock();
  accepted("locked again");
  write_ok(test, bench.harness, WKL_REG_ERR_INJECT, 0x80000000u | 17);
  refused("parity error on GOLDEN_SHARED");
  write_ok(test, bench.harness, WKL_REG_GOLDEN_SHARED, read_ok(test, bench.harness, WKL_REG_GOLDEN_SHARED));
  accepted("parity rewritten");

  // An acknowledge left high after RELEASE timed out
  AccelConfig stuck = bench.harness.accel().config();
  stuck.ack_stuck = true;
  bench.harness.accel().configure(stuck);
  write_ok(test, bench.harness, WKL_REG_QUIESCE_TIMEOUT, 20);
  start_mbist(test, bench.harness);
  wait_idle(test, bench.harness, 20000);
  test.check_eq(read_ok(test, bench.harness, kRegMbistStatus) & 7, uint32_t(mbist::kResultAborted),
                "MBIST_STATUS.RESULT after a release timeout");
  refused("acknowledge high after a release timeout");
  stuck.ack_stuck = false;
  bench.harness.accel().configure(stuck);
  bench.harness.step(20);
  accepted("acknowledge low again");

  // Scheduler with EVERY 2: attempt 1 starts LBIST, attempt 2 meets the pin and is
  // skipped, attempt 3 is start number 2 and so an MBIST session
  SessionTypes watch;
  const std::vector<bool>& types = watch.mbist;
  watch.attach(bench.harness);
  const uint32_t period = 3000;
  const uint32_t skips = read_ok(test, bench.harness, WKL_REG_COUNT_SKIP);
  write_ok(test, bench.harness, kRegMbistSched, 2);
  write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, period);
  test.check(bench.harness.step_until([&](const Harness&) { return types.size() >= 1; }, 2 * period),
             "no first scheduled session");
  bench.harness.set_abort_pin(true);
  bench.harness.step(period + 10);
  bench.harness.set_abort_pin(false);
  test.check(bench.harness.step_until([&](const Harness&) { return types.size() >= 2; }, 2 * period),
             "no second scheduled session");
  write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
  wait_idle(test, bench.harness, 20000);
  watch.detach(bench.harness);
  test.check_eq(read_ok(test, bench.harness, WKL_REG_COUNT_SKIP) - skips, 1u, "COUNT_SKIP with the pin high");
  test.check(!types[0] && types[1], std::string("scheduled session types around a skipped attempt: expected LBIST then ") +
                                        "MBIST, seen " + (types[0] ? "MBIST" : "LBIST") + " then " +
                                        (types[1] ? "MBIST" : "LBIST"));
  check_accelerator(test, bench.harness);
}

// Memory fail FIFO read during the session. With fewer fails than the FIFO holds, the
// entries read during and after the session are the model's FIFO in order, and the drops
// of fails that met another in one cycle are counted as without pops. Then a collar
// without spares and a stuck column fails 36 reads in each pass, more than the FIFO holds,
// and software pops it from the moment it is full, while a fail arrives in every cycle:
// every entry read is one of those fails, in order, entries read plus drops account for
// every fail, and some pops made room for a later fail.
WKL_TEST(mbist_fifo_pop_during_session) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 127 + 23);
  const int first = int(random() % mbist::kClusters);
  const int second = (first + 1 + int(random() % 15)) % mbist::kClusters;
  const int address = int(random() % 32);
  for (int cluster : {first, second}) add_macro_fault(cluster, 0, stuck_at(address, 4, 1));
  add_macro_fault(mbist::kShared, 0, stuck_at(int(random() % 64), 40, 0));

  auto pop_while_busy = [&](std::vector<uint32_t>& seen) {
    while (bench.harness.ports().busy) {
      const uint32_t entry = read_ok(test, bench.harness, kRegMemFailEntry);
      if (entry >> 31) seen.push_back(entry);
    }
    for (uint32_t entry = read_ok(test, bench.harness, kRegMemFailEntry); entry >> 31;
         entry = read_ok(test, bench.harness, kRegMemFailEntry))
      seen.push_back(entry);
  };

  mbist::Config config = small_mbist_config();
  program_mbist(bench.access, config);
  bench.model.load_macros(macro::all());
  const mbist::Session expected = bench.model.run(config);
  test.check(expected.fifo.size() < size_t(mbist::kFifoDepth) && expected.dropped > 0,
             "model: the faults do not give drops below a full FIFO");
  start_mbist(test, bench.harness);
  std::vector<uint32_t> seen;
  pop_while_busy(seen);
  test.check_eq(seen.size(), expected.fifo.size(), "entries read during and after the session");
  for (size_t index = 0; index < std::min(seen.size(), expected.fifo.size()); ++index)
    test.check_eq(seen[index], expected.fifo[index].reg(), "entry " + std::to_string(index) + " read");
  test.check_eq(read_ok(test, bench.harness, kRegMemFailStatus), expected.dropped << 16, "MEM_FAIL_STATUS");

  // Cluster position 1 has no spares: every r0 of March C- fails at a stuck-at-1 bit
  clear_all_faults();
  const int cluster = int(random() % mbist::kClusters);
  for (int word = 0; word < 12; ++word) add_macro_fault(cluster, 1, stuck_at(word, 3, 1));
  config.depth_cluster = 12;
  config.depth_shared = 12;
  program_mbist(bench.access, config);
  const std::vector<uint32_t> fails = stuck_column_fails(config, 12, cluster, 1, 16, 1, 3);
  bench.model.load_macros(macro::all());
  const mbist::Session full = bench.model.run(config);
  test.check_eq(full.fifo.size() + full.dropped, fails.size(), "model fails of the stuck column");
  start_mbist(test, bench.harness);
  for (uint32_t entries = 0; entries < uint32_t(mbist::kFifoDepth) && bench.harness.ports().busy;)
    entries = read_ok(test, bench.harness, kRegMemFailStatus) & 0x7F;
  seen.clear();
  pop_while_busy(seen);
  size_t next = 0;
  for (uint32_t entry : seen) {
    while (next < fails.size() && fails[next] != entry) ++next;
    test.check(next < fails.size(), "entry " + hex(entry) + " read out of order or never failed");
    ++next;
  }
  const uint32_t dropped = read_ok(test, bench.harness, kRegMemFailStatus) >> 16;
  test.note(std::to_string(seen.size()) + " entries read, " + std::to_string(dropped) + " dropped, of " +
            std::to_string(fails.size()) + " fails");
  test.check_eq(seen.size() + dropped, fails.size(), "entries read and dropped against the fails");
  test.check(seen.size() > size_t(mbist::kFifoDepth), "the pops into a full FIFO made no room for another entry");
}

// Every collar of every partition fails nearly every read: the drop count saturates at
// 0xFFFF and the FIFO holds the first 64 fails
WKL_TEST(mbist_drop_count_saturates) {
  Bench bench(test);
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    for (int position : collar_positions(bench.model.layout(), partition)) {
      for (int address = 0; address < bench.model.layout().at(partition, position).depth; ++address) {
        macro::Fault none;
        none.kind = macro::FaultKind::kDecoderNone;
        none.address = address;
        add_macro_fault(partition, position, none);
      }
    }
  }
  // w1 and five r1 reads, then seven elements of six r1 reads
  mbist::Config config = small_mbist_config();
  config.depth_shared = 32;
  config.march_length = 8;
  config.march[0] = 0x000AAB06;
  for (int element = 1; element < mbist::kElements; ++element)
    config.march[element] = 0x000AAA06u | uint32_t(element & 1) << 3;
  const mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.dropped, mbist::kDropLimit, "model drop count");
  test.check_eq(expected.result, int(mbist::kResultFail), "model result");

  // The next session clears the count on M
  clear_all_faults();
  const mbist::Session clean = bench.run(test, small_mbist_config());
  test.check_eq(clean.dropped, 0u, "model drop count of the next session");
}

// Small watchdog limits: the watchdog restarts on every operation, pause cycle and wait
// for fail bits, so a session with a long retention pause, unequal class depths and two
// passes completes as the model predicts at WATCHDOG_LIMIT 4 and 16
WKL_TEST(mbist_watchdog_small_limit) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 131 + 29);
  add_macro_fault(int(random() % mbist::kClusters), 0, stuck_at(int(random() % 20), 6, 0));
  mbist::Config config = small_mbist_config();
  config.depth_cluster = 20;
  config.depth_shared = 3;
  config.pause_length = 60;
  config.march[2] |= 1u << 4;
  for (uint32_t limit : {16u, 4u}) {
    write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, limit);
    bench.run(test, config);
  }
  write_ok(test, bench.harness, WKL_REG_WATCHDOG_LIMIT, 0x1000);
}

// Register fields of the memory BIST addition: bits outside a field read 0, and
// COUNTER_CLEAR clears COUNT_MBIST, COUNT_REPAIR and COUNT_TRANSIENT one at a time
WKL_TEST(mbist_register_fields) {
  Bench bench(test);
  const std::vector<std::pair<uint32_t, uint32_t>> fields = {
      {kRegMbistDepth, 0x0FFF0FFF}, {kRegMbistPosClu, 0xFFFFFFFF}, {kRegMbistPosShr, 0xFFFFFFFF},
      {kRegPauseLength, 0x000FFFFF}, {kRegMbistSched, 0x000000FF}, {kRegChainSelect, 0x0000001F},
      {WKL_REG_IRQ_ENABLE, 0x0000007F}};
  for (const auto& [addr, mask] : fields) {
    const uint32_t reset = read_ok(test, bench.harness, addr);
    write_ok(test, bench.harness, addr, 0xFFFFFFFF);
    test.check_eq(read_ok(test, bench.harness, addr), mask, hex(addr) + " with every bit written");
    write_ok(test, bench.harness, addr, 0x5A5A5A5A);
    test.check_eq(read_ok(test, bench.harness, addr), 0x5A5A5A5Au & mask, hex(addr) + " with 0x5A5A5A5A written");
    write_ok(test, bench.harness, addr, reset);
  }
  test.check_eq(read_ok(test, bench.harness, kRegChainCtrl), 0u, "CHAIN_CTRL read");
  test.check_eq(read_ok(test, bench.harness, WKL_REG_CTRL), 0u, "CTRL read");

  // One repair and one transient
  add_macro_fault(7, 0, stuck_at(5, 9, 1));
  add_macro_fault(mbist::kShared, 0, transient_at(9, 0x4));
  const mbist::Session expected = bench.run(test, small_mbist_config());
  test.check(expected.repairs == 1 && expected.transients == 1, "model counts");
  const std::vector<std::pair<uint32_t, uint32_t>> clears = {{WKL_COUNTER_CLEAR_TRANSIENT_MASK, kRegCountTransient},
                                                             {WKL_COUNTER_CLEAR_REPAIR_MASK, kRegCountRepair},
                                                             {WKL_COUNTER_CLEAR_MBIST_MASK, kRegCountMbist}};
  for (const auto& [bit, cleared] : clears) {
    const Counters before = read_counters(bench.access);
    write_ok(test, bench.harness, WKL_REG_COUNTER_CLEAR, bit);
    const Counters after = read_counters(bench.access);
    test.check_eq(read_ok(test, bench.harness, cleared), 0u, "counter cleared by COUNTER_CLEAR " + hex(bit));
    test.check_eq(after.run, before.run, "COUNT_RUN after COUNTER_CLEAR " + hex(bit));
    if (cleared != kRegCountMbist) test.check_eq(after.mbist, before.mbist, "COUNT_MBIST after COUNTER_CLEAR " + hex(bit));
    if (cleared != kRegCountRepair)
      test.check_eq(after.repair, before.repair, "COUNT_REPAIR after COUNTER_CLEAR " + hex(bit));
  }
}

// CTRL.ABORT at every edge from before M to after COMMIT of a four-word session with two
// passes, a repair, a transient and an unrepairable collar, with the whole outcome
// predicted from the completed session: fail map, FIFO, PASS2 at its boundary, counters,
// the drain, and the status and repair that every collar shows in its chain
WKL_TEST(mbist_abort_sweep_predicted) {
  Bench bench(test, 6);
  std::mt19937_64 random(test.seed() * 149 + 41);
  const int cluster = int(random() % mbist::kClusters);
  const int other = (cluster + 1 + int(random() % 15)) % mbist::kClusters;
  // The stuck cell and the transient sit at different addresses, so that no two fails
  // meet in one cycle
  const int stuck = int(random() % 4);
  const int corrupted = (stuck + 1 + int(random() % 3)) % 4;
  const int stuck_bit = int(random() % 16);
  const uint64_t mask = 1ull << (random() % 64);
  auto install = [&] {
    clear_all_faults();
    add_macro_fault(cluster, 0, stuck_at(stuck, stuck_bit, 1));
    for (int address : {0, 1, 2}) add_macro_fault(other, 0, stuck_at(address, 2, 0));
    add_macro_fault(mbist::kShared, 3, transient_at(corrupted, mask));
  };
  mbist::Config config;
  config.depth_cluster = 4;
  config.depth_shared = 4;
  program_mbist(bench.access, config);
  const uint64_t first = start_mbist(test, bench.harness);
  wait_idle(test, bench.harness, 20000);
  const uint64_t to_march = bench.drain.start - first;
  Leftover leftover;
  std::string late;
  std::array<int, 3> outcomes{};
  uint64_t span = 0;
  for (int64_t offset = -4; span == 0 || offset < int64_t(span); ++offset) {
    install();
    bench.collar_power_on_reset((1u << mbist::kPartitions) - 1);
    mbist::Model completed = bench.model;
    completed.load_macros(macro::all());
    const mbist::Session full = completed.run(config);
    test.check(full.pass2 && full.dropped == 0 && full.result == mbist::kResultFail,
               "model: the faults do not give the case, dropped " + std::to_string(full.dropped) + ", result " +
                   std::to_string(full.result));
    span = full.commit_offset(bench.stages) + 4;

    const std::string what = "abort at M " + std::string(offset < 0 ? "- " : "+ ") + std::to_string(std::abs(offset));
    bench.access.write(WKL_REG_ERROR, kErrorAll);
    bench.access.write(WKL_REG_FENCE, 0xFFFF);
    const Counters before = read_counters(bench.access);
    bench.drain.clear();
    const uint64_t start = start_mbist(test, bench.harness);
    const uint64_t march = start + to_march;
    ApbHandle abort = bench.harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF,
                                                std::max(bench.harness.cycle() + 1, uint64_t(int64_t(march) + offset - 1)));
    bench.harness.wait(abort);
    wait_idle(test, bench.harness, 20000);
    bench.harness.step(2);
    const Outcome outcome = check_abort_outcome(test, bench, completed, full, config, march, abort->serve_edge, 0,
                                                before, leftover, late, what);
    outcomes[int(outcome)]++;
    for (int partition : {cluster, other, mbist::kShared}) {
      const std::vector<bool> seen = read_chain(test, bench.access, partition, bench.model.layout().chain_bits(partition));
      test.check(seen == bench.model.chain(partition),
                 what + ": chain of partition " + std::to_string(partition) + ": expected" +
                     describe_segment(bench.model.layout(), partition, bench.model.chain(partition)) + ", seen" +
                     describe_segment(bench.model.layout(), partition, seen));
    }
  }
  test.note(std::to_string(outcomes[0]) + " before MARCH, " + std::to_string(outcomes[1]) + " in MARCH or COLLECT, " +
            std::to_string(outcomes[2]) + " completed");
  test.check(late.empty(), late);
}

// A core reset alone at every edge of a chain update and of a chain shift. The stage
// bits clear and the segments keep what they hold: an update changes the committed
// repair only when it reached the collars, on W_a + K + 2, and a shift leaves the
// segments moved by the shifts done by then, on W_a + K + 2 + j, which a shift after the
// reset brings out.
WKL_TEST(mbist_core_reset_during_chain_operation) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 151 + 43);
  const mbist::Layout& layout = bench.model.layout();
  const uint64_t k = uint64_t(bench.stages);
  auto core_reset = [&] {
    bench.harness.set_reset(true);
    bench.harness.step(3);
    bench.harness.set_reset(false);
    bench.harness.step(3);
    clear_collar_status(bench.model);
  };
  auto random_image = [&](int partition) {
    std::vector<bool> bits(size_t(layout.chain_bits(partition)));
    for (size_t bit = 0; bit < bits.size(); ++bit) bits[bit] = random() & 1;
    return bits;
  };
  std::vector<std::string> misses;

  for (uint64_t delay = 0; delay <= k + 4; ++delay) {
    const int partition = int(random() % mbist::kPartitions);
    const std::string what = "core reset " + std::to_string(delay) + " edges after an update";
    const std::vector<bool> restored = random_image(partition);
    write_chain(test, bench.access, partition, restored);
    bench.model.update(partition, restored);
    const std::vector<bool> next = random_image(partition);

    // Shift the next image in and update, with the reset racing the update
    const int words = (int(next.size()) + 31) / 32;
    const int pad = 32 * words - int(next.size());
    for (int word = 0; word < words; ++word) {
      uint32_t data = 0;
      for (int bit = 0; bit < 32; ++bit) {
        const int shifted = 32 * word + bit;
        if (shifted >= pad && next[size_t(32 * words - 1 - shifted)]) data |= 1u << bit;
      }
      wait_chain_idle(test, bench.access);
      bench.access.write(kRegChainData, data);
    }
    wait_chain_idle(test, bench.access);
    ApbHandle update = bench.harness.queue_write(kRegChainCtrl, kChainUpdate);
    bench.harness.wait(update);
    const uint64_t written = update->serve_edge;
    if (bench.harness.cycle() < written + delay) bench.harness.step(written + delay - bench.harness.cycle());
    const bool reached = written + k + 2 <= bench.harness.cycle();
    core_reset();
    if (reached) bench.model.update(partition, next);
    const std::vector<bool> seen = read_chain(test, bench.access, partition, layout.chain_bits(partition));
    if (seen != bench.model.chain(partition))
      misses.push_back(what + ": expected the update " + (reached ? "" : "not ") + "to have taken effect, seen" +
                       describe_segment(layout, partition, seen));
  }

  for (uint64_t delay = 0; delay <= 2 * k + 36; delay += 1 + random() % 3) {
    const int partition = int(random() % mbist::kPartitions);
    const std::string what = "core reset " + std::to_string(delay) + " edges after a shift";
    const std::vector<bool> restored = random_image(partition);
    write_chain(test, bench.access, partition, restored);
    bench.model.update(partition, restored);
    write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
    chain_control(test, bench, kChainCapture, what);
    ChainImage image{bench.model.chain(partition), 0};
    const uint32_t data = uint32_t(random());
    ApbHandle shift = bench.harness.queue_write(kRegChainData, data);
    bench.harness.wait(shift);
    const uint64_t written = shift->serve_edge;
    if (bench.harness.cycle() < written + delay) bench.harness.step(written + delay - bench.harness.cycle());
    const uint64_t now = bench.harness.cycle();
    const uint64_t done = now < written + k + 2 ? 0 : std::min<uint64_t>(now - (written + k + 2) + 1, 32);
    core_reset();
    for (uint64_t bit = 0; bit < done; ++bit) {
      image.bits.pop_back();
      image.bits.insert(image.bits.begin(), (data >> bit) & 1);
    }
    test.check_eq(read_ok(test, bench.harness, kRegChainData), 0u, what + ": CHAIN_DATA after the reset");
    write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
    std::vector<bool> out;
    for (int word = 0; word < (int(image.bits.size()) + 31) / 32; ++word) {
      wait_chain_idle(test, bench.access);
      bench.access.write(kRegChainData, 0);
      wait_chain_idle(test, bench.access);
      const uint32_t word_out = bench.access.read(kRegChainData);
      for (int bit = 0; bit < 32; ++bit) out.push_back((word_out >> bit) & 1);
    }
    std::vector<bool> expected(image.bits.rbegin(), image.bits.rend());
    out.resize(expected.size());
    if (out != expected)
      misses.push_back(what + ": the segments do not hold the chain moved by " + std::to_string(done) + " shifts");
    test.check(read_chain(test, bench.access, partition, layout.chain_bits(partition)) == bench.model.chain(partition),
               what + ": committed repair changed");
  }
  if (!misses.empty())
    test.fail(std::to_string(misses.size()) + " resets against the chain timing, first: " + misses.front());
}

// A power-on reset of one cluster's collars in the retention pause of a running session,
// with no operation in flight. The collars lose their restored repair and sit out the
// rest of the session: they return no fail, answer UNREPAIRABLE and are failed, so the
// session fails with the memory class and fences the cluster, their spares count as
// neither kept nor released, and their chain segments show UNREPAIRABLE alone with an
// empty repair. Another cluster keeps its repair, and every macro outside the cluster
// holds what the model wrote.
WKL_TEST(mbist_collar_power_on_reset_in_session) {
  Bench bench(test, 6);
  std::mt19937_64 random(test.seed() * 157 + 47);
  const mbist::Layout& layout = bench.model.layout();
  const int cluster = int(random() % mbist::kClusters);
  const int other = (cluster + 1 + int(random() % 15)) % mbist::kClusters;
  for (int partition : {cluster, other}) {
    for (int position : {0, 2}) {
      mbist::Repair& committed = bench.model.collar(partition, position).committed;
      for (int spare = 0; spare < layout.at(partition, position).spares; ++spare)
        committed[spare] = {true, false, int(random() % 24)};
    }
    const std::vector<bool> bits = bench.model.chain(partition);
    write_chain(test, bench.access, partition, bits);
  }

  // Up w0, up (r0, w1) with a pause after it, down (r1, w0), up r0
  mbist::Config config = small_mbist_config();
  config.march_length = 4;
  config.march = {0x00000101, 0x00000C12, 0x0000060A, 0x00000001, 0x1, 0x1, 0x1, 0x1};
  config.pause_length = 60;
  mbist::Model predicted = bench.model;
  predicted.load_macros(macro::all());
  program_mbist(bench.access, config);
  const Counters before = read_counters(bench.access);
  const mbist::Session full = predicted.run(config);
  test.check_eq(full.result, int(mbist::kResultPass), "model result without the reset");
  const StreamClock clock(config, full.stream, bench.stages);

  bench.drain.clear();
  start_mbist(test, bench.harness);
  test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.start != 0; }, 4000), "no MARCH");
  // The cluster class pauses after its first three operations per address, and the last
  // of them has reached the collars K + 4 edges after it left
  const uint64_t pause = bench.drain.start + 1 + 3 * uint64_t(config.depth_cluster);
  bench.harness.step(pause + uint64_t(bench.stages) + 8 + random() % 30 - bench.harness.cycle());
  const uint64_t reset_edge = bench.harness.cycle();
  bench.harness.set_collar_por(1u << cluster);
  bench.harness.step(2);
  bench.harness.set_collar_por(0);
  wait_idle(test, bench.harness, 20000);
  const mbist::Session expected =
      sit_out(full, predicted, config, clock, cluster, bench.drain.start, reset_edge, bench.stages);
  test.check_eq(expected.result, int(mbist::kResultFail), "predicted result with the reset");
  bench.model = predicted;
  check_mbist(test, bench.access, expected, before);
  check_chains(test, bench.access, bench.model);
  for (int partition = 0; partition < mbist::kPartitions; ++partition) {
    if (partition == cluster) continue;
    for (int position : collar_positions(layout, partition)) {
      const macro::Macro& seen = macro::get(macro::macro_id(partition, position));
      macro::Macro& model_macro = bench.model.macro(partition, position);
      for (int address = 0; address < seen.depth(); ++address)
        test.check_eq(seen.peek(address), model_macro.peek(address),
                      "macro word " + std::to_string(address) + " of partition " + std::to_string(partition) +
                          " position " + std::to_string(position));
    }
  }
}

// A scheduler attempt and an APB MBIST start, a chain shift or an MBIST_DEPTH write in
// nearby cycles. An APB start in the attempt's own cycle starts the session once and the
// attempt counts as skipped. A chain write in that cycle is refused and the scheduler's
// session starts, while a chain write one cycle earlier makes the attempt a counted skip.
// A depth write in that cycle is refused and the session runs over the old depth.
WKL_TEST(mbist_scheduler_same_cycle) {
  Bench bench(test, 6);
  Config lbist = small_config(test.seed(), 4, 8);
  predict_passing(test, lbist, bench.harness.setup());
  program(test, bench.harness, lbist);
  mbist::Config config;
  config.depth_cluster = 4;
  config.depth_shared = 4;
  program_mbist(bench.access, config);
  const uint32_t period = 4000;

  // Edges from an APB start's serve edge, and from the serve edge of the SCHED_PERIOD
  // write that arms an attempt, to the first busy cycle
  uint64_t first_busy = 0;
  bench.harness.add_callback([&](Harness& h) {
    if (h.ports().busy && first_busy == 0) first_busy = h.ports().cycle;
  });
  ApbHandle alone = bench.harness.queue_write(WKL_REG_CTRL, kCtrlMbistStart);
  bench.harness.wait(alone);
  wait_idle(test, bench.harness, 20000);
  const uint64_t apb_to_busy = first_busy - alone->serve_edge;
  first_busy = 0;
  ApbHandle arm = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, period);
  bench.harness.wait(arm);
  test.check(bench.harness.step_until([&](const Harness&) { return first_busy != 0; }, period + 10), "no attempt");
  const uint64_t sched_to_busy = first_busy - arm->serve_edge;
  write_ok(test, bench.harness, WKL_REG_SCHED_PERIOD, 0);
  wait_idle(test, bench.harness, 20000);

  std::vector<std::string> misses;
  const char* kinds[] = {"APB start", "chain shift", "MBIST_DEPTH write"};
  for (int kind = 0; kind < 3; ++kind) {
    // The scheduler starts MBIST sessions for the depth write, to show the depth used
    write_ok(test, bench.harness, kRegMbistSched, kind == 2 ? 1 : 0);
    for (int64_t delta = -3; delta <= 3; ++delta) {
      write_ok(test, bench.harness, kRegMbistDepth, config.depth_reg());
      const std::string what = std::string(kinds[kind]) + " served " + std::to_string(delta) +
                               " cycles from the attempt";
      bench.access.write(WKL_REG_ERROR, kErrorAll);
      const uint32_t skips = read_ok(test, bench.harness, WKL_REG_COUNT_SKIP);
      const Counters before = read_counters(bench.access);
      bench.drain.clear();
      ApbHandle armed = bench.harness.queue_write(WKL_REG_SCHED_PERIOD, period);
      bench.harness.wait(armed);
      // The cycle in which an APB start would give the same first busy cycle
      const uint64_t attempt = armed->serve_edge + sched_to_busy - apb_to_busy;
      const uint64_t target = uint64_t(int64_t(attempt) + delta);
      // Served two edges after the setup cycle
      const uint32_t addr = kind == 0 ? WKL_REG_CTRL : kind == 1 ? kRegChainData : kRegMbistDepth;
      const uint32_t data = kind == 0 ? kCtrlMbistStart : kind == 1 ? 0x1234 : 0x00070007;
      ApbHandle other = bench.harness.queue_write(addr, data, 0xF, target - 2);
      bench.harness.wait(other);
      ApbHandle stop =
          bench.harness.queue_write(WKL_REG_SCHED_PERIOD, 0, 0xF, std::max(bench.harness.cycle() + 1, attempt + 4));
      bench.harness.wait(stop);
      wait_idle(test, bench.harness, 20000);
      wait_chain_idle(test, bench.access);
      const int64_t seen = int64_t(other->serve_edge) - int64_t(attempt);
      const uint32_t skipped = read_ok(test, bench.harness, WKL_REG_COUNT_SKIP) - skips;
      const uint32_t runs = read_counters(bench.access).run - before.run;
      const bool mbist_session = bench.drain.start != 0;
      std::string expected;
      if (kind == 0) {
        // APB first or in the same cycle: its MBIST session, the attempt skipped
        if (seen <= 0 && !(!other->error && skipped == 1 && runs == 1 && mbist_session))
          expected = "the APB start accepted, an MBIST session and the attempt skipped";
        if (seen > 0 && !(other->error && skipped == 0 && runs == 1 && !mbist_session))
          expected = "the APB start refused and the scheduler's LBIST session";
      } else if (kind == 1) {
        if (seen < 0 && !(!other->error && skipped == 1 && runs == 0))
          expected = "the shift accepted and the attempt skipped";
        if (seen >= 0 && !(other->error && skipped == 0 && runs == 1))
          expected = "the shift refused and the scheduler's session";
      } else {
        // March C- over 4 or 8 words in one pass: the first query leaves N + 2K + 8 edges
        // after M, with N = 10 D
        const uint64_t query = bench.drain.first_query - bench.drain.start;
        const uint64_t depth = (query - 2 * uint64_t(bench.stages) - 8) / 10;
        if (seen < 0 && !(!other->error && runs == 1 && depth == 8))
          expected = "the write accepted and a session over 8 words";
        if (seen >= 0 && !(other->error && runs == 1 && depth == 4))
          expected = "the write refused and a session over the old 4 words";
        if (!expected.empty()) expected += ", the session ran over " + std::to_string(depth);
      }
      if (!expected.empty())
        misses.push_back(what + " (served " + std::to_string(seen) + "): expected " + expected + ", seen pslverr " +
                         std::to_string(other->error) + ", " + std::to_string(skipped) + " skipped, " +
                         std::to_string(runs) + " started" + (mbist_session ? " (MBIST)" : ""));
    }
  }
  if (!misses.empty()) test.fail(std::to_string(misses.size()) + " cases, first: " + misses.front());
}

// Class depths at the reset value of 4,096 with a short table, up w0 and down (r0, w1, r1):
// the address counter runs the whole 12-bit range in both orders, every collar takes only
// the addresses below its own depth, and a stuck cell in the last word of the deepest
// shared bank and in the first word of a cluster file are found and repaired
WKL_TEST(mbist_full_depth) {
  Bench bench(test);
  add_macro_fault(mbist::kShared, 0, stuck_at(63, 63, 1));
  add_macro_fault(3, 1, stuck_at(0, 15, 0));
  add_macro_fault(9, 2, stuck_at(23, 0, 1));
  mbist::Config config;
  config.march_length = 2;
  config.march = {0x00000101, 0x00002C0B, 0x1, 0x1, 0x1, 0x1, 0x1, 0x1};
  const mbist::Session expected = bench.run(test, config);
  test.check_eq(expected.stream, uint64_t(4 * 4096), "model stream length");
  test.check_eq(expected.result, int(mbist::kResultFail), "model result, with a fail in the file without spares");
  check_chains(test, bench.access, bench.model);
}

// Two spares on one address after a chain update, with different words: a functional read
// returns the lower-numbered spare and a write goes to both. In a session whose first
// read finds the lower spare bad, a free spare takes the address and the bad one is
// retired, while the higher one stays in service and serves the address in pass 2, and
// the new spare is kept only when the macro word behind them fails again.
WKL_TEST(mbist_duplicate_spares) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 163 + 53);
  const int cluster = int(random() % mbist::kClusters);
  const int position = 2;
  const int address = 3 + int(random() % 20);
  const int partner = (address + 1) % 24;
  auto restore = [&](const std::vector<mbist::Spare>& spares) {
    for (size_t spare = 0; spare < spares.size(); ++spare)
      bench.model.collar(cluster, position).committed[spare] = spares[spare];
    const std::vector<bool> bits = bench.model.chain(cluster);
    write_chain(test, bench.access, cluster, bits);
  };
  auto write_word = [&](int at, uint64_t data) {
    func_write(bench.harness, cluster, position, at, data);
    bench.model.functional_write(cluster, position, at, data);
  };
  auto read_word = [&](int at, const std::string& what) {
    const uint64_t seen = func_read(bench.harness, cluster, position, at);
    test.check_eq(seen, bench.model.functional_read(cluster, position, at), what);
    return seen;
  };

  // Spare 0 holds 0xFFFFFFFF and spare 1 holds 0x12345678, then both move onto one address
  restore({{true, false, address}, {true, false, partner}});
  write_word(address, 0xFFFFFFFF);
  write_word(partner, 0x12345678);
  restore({{true, false, address}, {true, false, address}});
  test.check_eq(read_word(address, "read of the doubled address"), 0xFFFFFFFFull, "read served by spare 0");
  write_word(address, 0x0BADCAFE);
  restore({{true, false, partner}, {true, false, address}});
  test.check_eq(read_word(address, "spare 1 after the write to both"), 0x0BADCAFEull, "spare 1 took the write");
  test.check_eq(read_word(partner, "spare 0 after the write to both"), 0x0BADCAFEull, "spare 0 took the write");

  // Spare 0 bad for the first read of the session, which reads before it writes, so every
  // macro word starts at 0. With the macro word behind the address good, the free spare
  // that took the address is released in pass 2. With it stuck, the pass-2 compare behind
  // spare 1, which serves the read, confirms the new spare and it is kept.
  mbist::Config config = small_mbist_config();
  config.march_length = 7;
  config.march = {0x00000001, 0x00000101, 0x00000C02, 0x00000602, 0x00000C0A, 0x0000060A, 0x00000001, 0x00000001};
  for (const bool stuck : {false, true}) {
    const std::string what = stuck ? "with the macro word stuck" : "with the macro word good";
    bench.collar_power_on_reset(1u << cluster);
    for (const auto& entry : macro::all())
      for (int at = 0; at < entry.second.depth(); ++at) macro::get(entry.first).poke(at, 0);
    restore({{true, false, address}, {true, false, partner}});
    write_word(address, 0xFFFFFFFF);
    write_word(partner, 0);
    restore({{true, false, address}, {true, false, address}});
    if (stuck) add_macro_fault(cluster, position, stuck_at(address, int(random() % 32), 1));
    const mbist::Session expected = bench.run(test, config);
    const mbist::Repair& committed = bench.model.collar(cluster, position).committed;
    test.check(committed[0].retired && !committed[0].valid, what + ": model did not retire spare 0");
    test.check(committed[1].valid && committed[1].addr == address, what + ": model dropped spare 1");
    test.check_eq(expected.result, int(stuck ? mbist::kResultRepaired : mbist::kResultPass), what + ": model result");
    test.check_eq(committed[2].valid, stuck, what + ": model spare 2");
    check_chains(test, bench.access, bench.model);
  }
}

// An abort in MARCH followed by a release timeout: the session keeps its abort class and
// adds the watchdog class, counts one abort, fences by the fail map and commits nothing
WKL_TEST(mbist_abort_then_release_timeout) {
  Bench bench(test, 6);
  std::mt19937_64 random(test.seed() * 167 + 59);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), 5, 1));
  mbist::Config config = small_mbist_config();
  config.depth_cluster = 4;
  config.depth_shared = 4;
  program_mbist(bench.access, config);
  write_ok(test, bench.harness, WKL_REG_QUIESCE_TIMEOUT, 24);
  AccelConfig stuck = bench.harness.accel().config();
  stuck.ack_stuck = true;
  bench.harness.accel().configure(stuck);

  const Counters before = read_counters(bench.access);
  bench.drain.clear();
  start_mbist(test, bench.harness);
  test.check(bench.harness.step_until([&](const Harness&) { return bench.drain.pass2 != 0; }, 4000), "no pass 2");
  bench.harness.step(5);
  write_ok(test, bench.harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
  wait_idle(test, bench.harness, 20000);
  stuck.ack_stuck = false;
  bench.harness.accel().configure(stuck);
  bench.harness.step(20);

  std::array<uint32_t, mbist::kPartitions> fail_map{};
  for (int partition = 0; partition < mbist::kPartitions; ++partition)
    fail_map[partition] = read_ok(test, bench.harness, kRegMbistFailMap + 4 * uint32_t(partition));
  test.check_eq(fail_map[cluster], 1u, "MBIST_FAIL_MAP of the faulty cluster");
  test.check_eq(read_ok(test, bench.harness, WKL_REG_ERROR) & kErrorAll, kErrorAbort | kErrorWatchdog | kErrorMemory,
                "ERROR");
  test.check_eq(read_ok(test, bench.harness, WKL_REG_FENCE), mbist::aborted_fence(fail_map), "FENCE");
  test.check_eq(read_ok(test, bench.harness, kRegMbistStatus) & 7, uint32_t(mbist::kResultAborted), "MBIST_STATUS.RESULT");
  const Counters after = read_counters(bench.access);
  test.check_eq(after.abort - before.abort, 1u, "COUNT_ABORT increment");
  test.check_eq(after.fail - before.fail, 0u, "COUNT_FAIL increment");
  test.check_eq(after.repair - before.repair, 0u, "COUNT_REPAIR increment");
  check_committed(test, bench.access, bench.model, cluster, "after the aborted session");
}

// The edges on which MBIST registers change, read by an APB access served on each edge
// around them. A read served on edge S returns the cycle that begins on S - 1, so a value
// that changes on edge B is seen from S = B + 1. STATUS.PHASE moves to MARCH on M, to
// COLLECT on the first query, to COMMIT on the DISCARD and to RELEASE on the edge the PE
// clock force falls. MBIST_STATUS.PASS2 rises on the PASS2 edge, and the fail map word of
// the last session clears on M. Repair is off, so every session repeats the same fails.
// CHAIN_DATA, CHAIN_BUSY and START_ALLOWED are read in the same way around the ends of a
// shift and a capture.
WKL_TEST(mbist_register_edges) {
  Bench bench(test, 6);
  std::mt19937_64 random(test.seed() * 173 + 61);
  const int cluster = int(random() % mbist::kClusters);
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  mbist::Config config;
  config.repair = false;
  config.depth_cluster = 4;
  config.depth_shared = 4;
  program_mbist(bench.access, config);

  // Reference session: the edges after the end of the start write
  struct Edges {
    uint64_t march, pass2, query, end, release;
  };
  auto session_edges = [&](uint64_t start) {
    const DrainMonitor& drain = bench.drain;
    return Edges{drain.start - start, drain.pass2 - start, drain.first_query - start, drain.end_command - start,
                 drain.release - start};
  };
  bench.drain.clear();
  const uint64_t first = start_mbist(test, bench.harness);
  wait_idle(test, bench.harness, 20000);
  const Edges reference = session_edges(first);
  test.check(bench.drain.pass2 != 0, "the reference session ran no pass 2");

  struct Probe {
    std::string name;
    uint32_t addr;
    uint64_t Edges::*edge;
    std::function<uint32_t(uint32_t)> field;
    uint32_t before, after;
    // HOLD's length is not specified, so QUIESCE may still show before M
    uint32_t also_before = ~0u;
  };
  auto phase = [](uint32_t value) { return status_phase(value); };
  const std::vector<Probe> probes = {
      {"STATUS.PHASE at M", WKL_REG_STATUS, &Edges::march, phase, WKL_PHASE_HOLD, WKL_PHASE_MARCH, WKL_PHASE_QUIESCE},
      {"STATUS.PHASE at the first query", WKL_REG_STATUS, &Edges::query, phase, WKL_PHASE_MARCH, WKL_PHASE_COLLECT},
      {"STATUS.PHASE at DISCARD", WKL_REG_STATUS, &Edges::end, phase, WKL_PHASE_COLLECT, WKL_PHASE_COMMIT},
      {"STATUS.PHASE at RELEASE", WKL_REG_STATUS, &Edges::release, phase, WKL_PHASE_COMMIT, WKL_PHASE_RELEASE},
      {"MBIST_STATUS.PASS2 at PASS2", kRegMbistStatus, &Edges::pass2, [](uint32_t value) { return (value >> 3) & 1; },
       0, 1},
      {"MBIST_FAIL_MAP at M", kRegMbistFailMap + 4 * uint32_t(cluster), &Edges::march,
       [](uint32_t value) { return value; }, 1, 0}};

  std::vector<std::string> misses;
  for (const Probe& probe : probes) {
    int64_t earliest = 1000, latest = -1000;
    for (int64_t delta = -2; delta <= 2; ++delta) {
      bench.drain.clear();
      const uint64_t start = start_mbist(test, bench.harness);
      const uint64_t edge = start + reference.*(probe.edge);
      ApbHandle read = bench.harness.queue_read(probe.addr, uint64_t(int64_t(edge) + delta - 1));
      bench.harness.wait(read);
      wait_idle(test, bench.harness, 20000);
      const Edges seen = session_edges(start);
      test.check(seen.march == reference.march && seen.release == reference.release, probe.name + ": the session moved");
      const int64_t served = int64_t(read->serve_edge) - int64_t(edge);
      earliest = std::min(earliest, served);
      latest = std::max(latest, served);
      const uint32_t expected = served >= 1 ? probe.after : probe.before;
      const uint32_t value = probe.field(read->rdata);
      if (value != expected && !(served < 1 && value == probe.also_before))
        misses.push_back(probe.name + ": read served " + std::to_string(served) + " edges after it: expected " +
                         std::to_string(expected) + ", seen " + std::to_string(value));
    }
    test.check(earliest <= 0 && latest >= 2, probe.name + ": the reads did not straddle the edge");
  }

  // CHAIN_DATA takes the bits out on W_a + 2K + 34, and CHAIN_BUSY falls then for a shift
  // and on W_a + K + 3 for a capture
  // Another partition than the one with the fault, whose collar status the model did not
  // follow through these sessions
  const uint64_t k = uint64_t(bench.stages);
  const int partition = (cluster + 1 + int(random() % (mbist::kPartitions - 1))) % mbist::kPartitions;
  write_ok(test, bench.harness, kRegChainSelect, uint32_t(partition));
  ChainImage image{bench.model.chain(partition), read_ok(test, bench.harness, kRegChainData)};
  chain_control(test, bench, kChainCapture, "chain edges");
  for (int64_t delta = -2; delta <= 2; ++delta) {
    for (const bool busy_bit : {false, true}) {
      const uint32_t data = uint32_t(random());
      ApbHandle shift = bench.harness.queue_write(kRegChainData, data);
      bench.harness.wait(shift);
      const uint64_t edge = shift->serve_edge + 2 * k + 34;
      ApbHandle read = bench.harness.queue_read(busy_bit ? WKL_REG_STATUS : kRegChainData,
                                                std::max(bench.harness.cycle() + 1, uint64_t(int64_t(edge) + delta - 1)));
      bench.harness.wait(read);
      const uint32_t previous = image.last_out;
      image.last_out = image.shift(data, 0xF);
      const int64_t served = int64_t(read->serve_edge) - int64_t(edge);
      const uint32_t expected = busy_bit ? (served >= 1 ? 0u : 1u) : (served >= 1 ? image.last_out : previous);
      const uint32_t value = busy_bit ? (read->rdata & kStatusChainBusy) >> 16 : read->rdata;
      if (busy_bit && ((read->rdata & WKL_STATUS_START_ALLOWED_MASK) != 0) == (expected != 0))
        misses.push_back("START_ALLOWED read served " + std::to_string(served) + " edges after W_a + 2K + 34 " +
                         "is not the inverse of CHAIN_BUSY");
      if (value != expected)
        misses.push_back(std::string(busy_bit ? "CHAIN_BUSY" : "CHAIN_DATA") + " read served " +
                         std::to_string(served) + " edges after W_a + 2K + 34: expected " + hex(expected) + ", seen " +
                         hex(value));
      wait_chain_idle(test, bench.access);
    }
    ApbHandle capture = bench.harness.queue_write(kRegChainCtrl, kChainCapture);
    bench.harness.wait(capture);
    const uint64_t edge = capture->serve_edge + k + 3;
    ApbHandle read = bench.harness.queue_read(WKL_REG_STATUS,
                                              std::max(bench.harness.cycle() + 1, uint64_t(int64_t(edge) + delta - 1)));
    bench.harness.wait(read);
    const int64_t served = int64_t(read->serve_edge) - int64_t(edge);
    if (((read->rdata & kStatusChainBusy) != 0) != (served < 1))
      misses.push_back("CHAIN_BUSY read served " + std::to_string(served) + " edges after W_a + K + 3 of a capture");
    wait_chain_idle(test, bench.access);
    image = ChainImage{bench.model.chain(partition), image.last_out};
  }
  if (!misses.empty()) test.fail(std::to_string(misses.size()) + " reads off the edges, first: " + misses.front());
}

// Chain controls reach only the selected partition: a capture of one partition, then a
// shift and an update of another, move and commit what the other partition's segments
// held from before, and the first partition's capture is still there to shift out
WKL_TEST(mbist_chain_select_switch) {
  Bench bench(test);
  std::mt19937_64 random(test.seed() * 179 + 67);
  const mbist::Layout& layout = bench.model.layout();
  add_macro_fault(int(random() % mbist::kClusters), 2, stuck_at(int(random() % 24), 3, 1));
  bench.run(test, small_mbist_config());
  for (int round = 0; round < 4; ++round) {
    const int first = int(random() % mbist::kPartitions);
    const int second = (first + 1 + int(random() % (mbist::kPartitions - 1))) % mbist::kPartitions;
    const std::string what = "capture of " + std::to_string(first) + ", shift and update of " + std::to_string(second);

    // A read of the second chain leaves zeros in its segments
    read_chain(test, bench.access, second, layout.chain_bits(second));
    write_ok(test, bench.harness, kRegChainSelect, uint32_t(first));
    chain_control(test, bench, kChainCapture, what);
    write_ok(test, bench.harness, kRegChainSelect, uint32_t(second));
    ChainImage held{std::vector<bool>(size_t(layout.chain_bits(second)), false),
                    read_ok(test, bench.harness, kRegChainData)};
    shift_checked(test, bench, held, uint32_t(random()), 0xF, false, what);
    chain_control(test, bench, kChainUpdate, what);
    bench.model.update(second, held.bits);

    // The first chain still holds its capture
    write_ok(test, bench.harness, kRegChainSelect, uint32_t(first));
    ChainImage captured{bench.model.chain(first), held.last_out};
    shift_checked(test, bench, captured, 0, 0xF, false, what + ", first chain");
    check_chains(test, bench.access, bench.model);
  }
}

// A core reset alone on every edge around COMMIT of a session with one repair. Every
// collar keeps a whole committed repair: the one from before the session while COMMIT
// has not reached it, and the new one once it has, never a mix of the two. The
// specification has COMMIT registered by the collar K + 1 edges after it leaves but does
// not give the edge of the commit itself, so the change may come K + 1 or K + 2 edges
// after COMMIT leaves, and must not come back.
WKL_TEST(mbist_core_reset_around_commit) {
  Bench bench(test, 6);
  std::mt19937_64 random(test.seed() * 191 + 73);
  const int cluster = int(random() % mbist::kClusters);
  const uint64_t k = uint64_t(bench.stages);
  mbist::Config config;
  config.depth_cluster = 4;
  config.depth_shared = 4;
  program_mbist(bench.access, config);

  // Reference session: the edges from the end of the start write to COMMIT
  add_macro_fault(cluster, 0, stuck_at(int(random() % 4), int(random() % 16), 1));
  bench.drain.clear();
  const uint64_t first = start_mbist(test, bench.harness);
  wait_idle(test, bench.harness, 20000);
  const uint64_t to_commit = bench.drain.end_command - first;
  test.check_eq(bench.drain.end_op, 6u, "the reference session sent no COMMIT");

  std::vector<std::string> misses;
  int64_t first_new = -1;
  for (uint64_t offset = 0; offset <= k + 4; ++offset) {
    bench.collar_power_on_reset((1u << mbist::kPartitions) - 1);
    bench.model.load_macros(macro::all());
    mbist::Model completed = bench.model;
    completed.run(config);
    clear_collar_status(completed);
    clear_collar_status(bench.model);
    program_mbist(bench.access, config);
    const uint64_t start = start_mbist(test, bench.harness);
    bench.harness.step(start + to_commit + offset - bench.harness.cycle());
    bench.harness.set_reset(true);
    bench.harness.step(3);
    bench.harness.set_reset(false);
    bench.harness.step(3);
    const std::vector<bool> seen = read_chain(test, bench.access, cluster, bench.model.layout().chain_bits(cluster));
    const std::string what = "reset " + std::to_string(offset) + " edges after COMMIT left";
    if (seen == completed.chain(cluster)) {
      if (first_new < 0) first_new = int64_t(offset);
    } else if (seen != bench.model.chain(cluster) || first_new >= 0) {
      misses.push_back(what + ": seen" + describe_segment(bench.model.layout(), cluster, seen));
    }
  }
  if (!misses.empty()) test.fail(std::to_string(misses.size()) + " resets, first: " + misses.front());
  test.note("the new repair stands from a reset " + std::to_string(first_new) + " edges after COMMIT left");
  test.check(first_new == int64_t(k + 1) || first_new == int64_t(k + 2),
             "the commit came " + std::to_string(first_new) + " edges after COMMIT left");
}
