// Stored-pattern sessions in which an error beat or a bus reset meets an abort or the end of CHECK

#include <map>

#include "stored_cases.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Phase seen by STATUS reads served back to back, by offset from the start edge
std::map<uint64_t, uint32_t> status_phases(TestContext& test, Harness& harness, uint64_t start) {
  std::map<uint64_t, uint32_t> phases;
  while (true) {
    ApbHandle read = harness.queue_read(WKL_REG_STATUS);
    harness.wait(read);
    test.check(!read->error, "STATUS read failed");
    phases[read->serve_edge - start] = status_phase(read->rdata);
    if (!(read->rdata & WKL_STATUS_BUSY_MASK)) break;
    if (phases.size() > 400000) test.fail("the reference session never ended");
  }
  return phases;
}

uint32_t phase_at(const std::map<uint64_t, uint32_t>& phases, uint64_t offset) {
  auto found = phases.upper_bound(offset);
  return found == phases.begin() ? uint32_t(WKL_PHASE_IDLE) : std::prev(found)->second;
}

AccelConfig fixed_acknowledge() {
  AccelConfig accel;
  accel.ack_delay_min = 5;
  accel.ack_delay_max = 5;
  accel.ack_hold_min = 3;
  accel.ack_hold_max = 3;
  return accel;
}

// What a session left behind, read once it has ended
struct Outcome {
  uint32_t result = 0;
  uint32_t errors = 0;
  uint32_t cause = 0;
  uint64_t bad = 0;
  uint32_t aborts = 0;
  uint32_t fails = 0;
  uint32_t fence = 0;
  uint64_t safe_since = 0;
  bool safe = false;

  std::string text() const {
    return "RESULT " + std::to_string(result) + ", ERROR " + hex(errors) + ", CAUSE " + std::to_string(cause) +
           ", IMAGE_BAD_ADDR " + hex(bad) + ", COUNT_ABORT +" + std::to_string(aborts) + ", COUNT_FAIL +" +
           std::to_string(fails) + ", FENCE " + hex(fence);
  }
};

Outcome finish_session(TestContext& test, Harness& harness, const StoredCounters& before, uint64_t bound) {
  wait_idle(test, harness, bound);
  harness.step(4);
  Outcome seen;
  seen.safe = harness.accel().functional_safe();
  seen.safe_since = harness.accel().safe_since();
  seen.result = status_result(read_ok(test, harness, WKL_REG_STATUS));
  seen.errors = read_ok(test, harness, WKL_REG_ERROR) & kStoredErrorClasses;
  seen.cause = read_ok(test, harness, kRegImageStatus) & kImageStatusCause;
  seen.bad = bad_address(test, harness);
  seen.aborts = read_ok(test, harness, WKL_REG_COUNT_ABORT) - before.abort;
  seen.fails = read_ok(test, harness, WKL_REG_COUNT_FAIL) - before.fail;
  seen.fence = read_ok(test, harness, WKL_REG_FENCE);
  return seen;
}

bool aborted_with(const Outcome& seen, uint32_t errors, StoredCause cause, uint64_t bad) {
  return seen.result == WKL_RESULT_ABORTED && seen.errors == errors && seen.cause == uint32_t(cause) &&
         seen.bad == bad && seen.aborts == 1 && seen.fails == 0 && seen.fence == 0;
}

bool completed_clean(const Outcome& seen) {
  return seen.result == WKL_RESULT_PASS && seen.errors == 0 && seen.cause == 0 && seen.bad == 0 && seen.aborts == 0 &&
         seen.fails == 0 && seen.fence == 0;
}

// Aborted at every offset up to some edge and completed at every one after it
void check_crossover(TestContext& test, const std::vector<std::pair<int64_t, char>>& outcomes, const std::string& what,
                     int64_t& last_aborted) {
  std::string row;
  for (const auto& [offset, kind] : outcomes) row += " " + std::to_string(offset) + ":" + kind;
  test.note(what + ", A aborted, C completed, M neither:" + row);
  size_t first_completed = outcomes.size();
  for (size_t index = 0; index < outcomes.size(); ++index)
    if (outcomes[index].second == 'C') {
      first_completed = index;
      break;
    }
  bool ordered = first_completed > 0 && first_completed < outcomes.size();
  for (size_t index = 0; index < outcomes.size(); ++index)
    if (outcomes[index].second != (index < first_completed ? 'A' : 'C')) ordered = false;
  test.check(ordered, what + ": not aborted up to one edge and completed after it:" + row);
  last_aborted = outcomes[first_completed - 1].first;
}

}  // namespace

// An error beat accepted on edge X while a CTRL.ABORT has its wait cycle ending on X + d,
// for d from -3 to 3. An error found on the edge that takes the abort, or before it, is
// recorded. One found after it is dropped with its beat.
WKL_TEST(stored_abort_error_beat) {
  std::mt19937_64 random(test.seed() * 0xE4B + 9);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 40, length);
  config.settle = 4;
  const StoredCase run = passing_case(test, setup, config, 4, 1, random());
  test.check(run.image.words.size() > 128, "the image fits in the prefetch buffer, so no beat arrives in the passes");

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.accel().configure(fixed_acknowledge());
  harness.reset();
  stored_memory(harness, random(), 24, &run);
  program_stored(test, harness, run);

  // Reference session: beat edges and phases
  std::map<uint64_t, uint64_t> beat_offset;
  clear_outcome(test, harness);
  harness.axi().clear_log();
  uint64_t begin = 0;
  const int recorder = harness.add_callback([&](Harness& h) {
    for (const AxiBeatRecord& beat : h.axi().beats())
      if (!beat_offset.count(beat.addr)) beat_offset[beat.addr] = h.cycle() - begin;
  });
  begin = start_stored(test, harness);
  beat_offset.clear();
  const std::map<uint64_t, uint32_t> phases = status_phases(test, harness, begin);
  harness.remove_callback(recorder);
  harness.step(4);
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_PASS),
                "reference session result");

  // A record beat accepted well inside the passes
  std::vector<std::pair<uint64_t, uint64_t>> candidates;
  auto in_passes = [&](uint64_t offset) {
    const uint32_t phase = phase_at(phases, offset);
    return phase == WKL_PHASE_SHIFT || phase == WKL_PHASE_CAPTURE;
  };
  for (const auto& [addr, offset] : beat_offset) {
    const uint64_t word = (addr - run.window.base) / 8;
    if (word < run.image.header.record_word(1) || word >= run.image.trailer()) continue;
    if (in_passes(offset - 8) && in_passes(offset) && in_passes(offset + 8)) candidates.push_back({addr, offset});
  }
  if (candidates.empty()) test.fail("no record beat is accepted in the passes of the reference session");
  const uint64_t addr = candidates[candidates.size() / 2].first;
  const uint64_t offset = candidates[candidates.size() / 2].second;
  test.note("erroring beat: word " + std::to_string((addr - run.window.base) / 8) + ", accepted " +
            std::to_string(offset) + " edges after the start");

  StoredCases log(test, harness);
  for (int delta = -3; delta <= 3; ++delta) log.run([&, delta] {
    const std::string what = "abort taken " + std::to_string(std::abs(delta)) + (delta < 0 ? " edges before" : " edges after") +
                             " the error beat";
    wait_drained(test, harness, 20000);
    clear_outcome(test, harness);
    harness.axi().clear_log();
    harness.axi().clear_all_errors();
    harness.axi().set_error(addr, kAxiSlverr);
    const StoredCounters before = stored_counters(test, harness);
    uint64_t error_edge = 0;
    const int watcher = harness.add_callback([&](Harness& h) {
      for (const AxiBeatRecord& beat : h.axi().beats())
        if (beat.addr == addr && !error_edge) error_edge = h.cycle();
    });

    const uint64_t start = start_stored(test, harness);
    const uint64_t target = start + offset + uint64_t(int64_t(delta));
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, target - 1);
    harness.wait(abort);
    const Outcome seen = finish_session(test, harness, before, stored_cycle_bound(run, 24));
    harness.remove_callback(watcher);
    harness.axi().clear_all_errors();

    test.check(!abort->error, what + ": CTRL.ABORT failed");
    test.check_eq(abort->serve_edge, target, what + ": wait cycle of CTRL.ABORT ends on");
    test.check_eq(error_edge, start + offset, what + ": edge that accepts the error beat");
    if (delta >= 0) {
      test.check(aborted_with(seen, kStoredErrorImage | kStoredErrorAbort, StoredCause::kSlverr, addr),
                 what + ": expected aborted, ERROR 0x28, CAUSE 7, IMAGE_BAD_ADDR " + hex(addr) + ", seen " + seen.text());
    } else {
      test.check(aborted_with(seen, kStoredErrorAbort, StoredCause::kNone, 0),
                 what + ": expected aborted, ERROR 0x8, CAUSE 0, IMAGE_BAD_ADDR 0, seen " + seen.text());
    }
    const uint64_t first = std::min(abort->serve_edge, start + offset);
    test.check(seen.safe && seen.safe_since <= first + kStoredSafeBound,
               what + ": functional-safe " + std::to_string(seen.safe_since - first) + " cycles after the abort");
    wait_drained(test, harness, 20000);
    harness.axi().check(test);
    check_accelerator(test, harness);
  });
  log.run([&] {
    wait_drained(test, harness, 20000);
    run_stored(test, harness, run, "a session after the aborts", {false});
  });
  log.finish();
}

// rst_axi_n falls on edges from well before to well after the end of CHECK (N = 2, L = 6,
// I = 4, E = 1, latency 4). Every session ends aborted with the bus-reset cause or
// completes untouched, and the aborted offsets come first. The CTRL.ABORT sweep over the
// same edges places the window and must itself cross over once.
WKL_TEST(stored_bus_reset_check_end) {
  std::mt19937_64 random(test.seed() * 0xB0CE + 2);
  const uint32_t length = 6;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 2, length);
  config.settle = 4;
  const StoredCase run = passing_case(test, setup, config, 4, 1, random());
  const uint64_t bound = stored_cycle_bound(run, 4);

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.accel().configure(fixed_acknowledge());
  harness.reset();
  stored_memory(harness, random(), 4, &run);
  program_stored(test, harness, run);

  // Reference session
  clear_outcome(test, harness);
  harness.axi().clear_log();
  uint64_t last_beat = 0;
  size_t beats_seen = 0;
  const int recorder = harness.add_callback([&](Harness& h) {
    if (h.axi().beats().size() != beats_seen) last_beat = h.cycle();
    beats_seen = h.axi().beats().size();
  });
  const uint64_t begin = start_stored(test, harness);
  const std::map<uint64_t, uint32_t> phases = status_phases(test, harness, begin);
  harness.remove_callback(recorder);
  harness.step(4);
  test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_PASS),
                "reference session result");
  test.check_eq(harness.axi().beats().size(), run.image.words.size(), "beats of the reference session");
  uint64_t restore = 0;
  uint64_t shift = 0;
  for (const auto& [offset, phase] : phases) {
    if (phase == WKL_PHASE_RESTORE && !restore) restore = offset;
    if (phase == WKL_PHASE_SHIFT && !shift) shift = offset;
  }
  test.check(restore != 0 && shift != 0, "the reference session showed no SHIFT or no RESTORE");
  // The image fits the buffer, and FILL waits for its last word
  test.check(last_beat - begin < shift, "a beat of the reference session arrived after FILL");
  test.note("RESTORE seen " + std::to_string(restore) + " edges after the start, last beat " +
            std::to_string(last_beat - begin));

  StoredCases log(test, harness);

  // CTRL.ABORT taken on each edge around the end of CHECK
  std::vector<std::pair<int64_t, char>> abort_outcomes;
  for (int64_t offset = int64_t(restore) - 12; offset <= int64_t(restore) + 8; ++offset) log.run([&, offset] {
    const std::string what = "CTRL.ABORT " + std::to_string(offset) + " edges after the start";
    wait_drained(test, harness, 20000);
    clear_outcome(test, harness);
    const StoredCounters before = stored_counters(test, harness);
    const uint64_t start = start_stored(test, harness);
    ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK, 0xF, start + uint64_t(offset) - 1);
    harness.wait(abort);
    test.check_eq(abort->serve_edge, start + uint64_t(offset), what + ": wait cycle of CTRL.ABORT ends on");
    const Outcome seen = finish_session(test, harness, before, bound);
    char kind = 'M';
    if (aborted_with(seen, kStoredErrorAbort, StoredCause::kNone, 0))
      kind = 'A';
    else if (completed_clean(seen))
      kind = 'C';
    abort_outcomes.push_back({offset, kind});
    test.check(kind != 'M', what + ": neither aborted with ERROR 0x8 nor completed clean, seen " + seen.text());
    if (kind == 'A')
      test.check(seen.safe && seen.safe_since <= abort->serve_edge + kStoredSafeBound,
                 what + ": functional-safe " + std::to_string(seen.safe_since - abort->serve_edge) +
                     " cycles after the abort");
    harness.axi().check(test);
    check_accelerator(test, harness);
  });
  int64_t last_abort = 0;
  log.run([&] { check_crossover(test, abort_outcomes, "CTRL.ABORT edge after the start", last_abort); });
  if (abort_outcomes.empty() || last_abort == 0) {
    log.finish();
    test.fail("no CTRL.ABORT crossover to place the bus-reset sweep");
  }

  // rst_axi_n falling in the cycle that ends on each edge X around it
  std::vector<std::pair<int64_t, char>> reset_outcomes;
  for (int64_t offset = last_abort - 24; offset <= last_abort + 10; ++offset) log.run([&, offset] {
    const std::string what = "rst_axi_n falling before the edge " + std::to_string(offset) + " after the start";
    wait_drained(test, harness, 20000);
    clear_outcome(test, harness);
    const StoredCounters before = stored_counters(test, harness);
    const uint64_t start = start_stored(test, harness);
    const uint64_t edge = start + uint64_t(offset);
    test.check(harness.cycle() < edge - 1, what + ": the start ended after the edge");
    harness.step(edge - 1 - harness.cycle());
    harness.set_bus_reset(true);
    harness.step(8);
    harness.set_bus_reset(false);
    const Outcome seen = finish_session(test, harness, before, bound);
    char kind = 'M';
    if (aborted_with(seen, kStoredErrorImage | kStoredErrorAbort, StoredCause::kBusReset, 0))
      kind = 'A';
    else if (completed_clean(seen))
      kind = 'C';
    reset_outcomes.push_back({offset, kind});
    test.check(kind != 'M', what + ": neither aborted with ERROR 0x28, CAUSE 12 and COUNT_ABORT + 1 nor completed "
                                   "with no cause and no ERROR, seen " + seen.text());
    if (kind == 'A')
      test.check(seen.safe && seen.safe_since <= edge + kStoredSafeBound,
                 what + ": functional-safe " + std::to_string(seen.safe_since - edge) + " cycles after the bus reset");
    harness.axi().check(test);
    check_accelerator(test, harness);
  });
  int64_t last_reset = 0;
  log.run([&] {
    check_crossover(test, reset_outcomes, "rst_axi_n edge after the start", last_reset);
    test.note("last aborting edge: CTRL.ABORT " + std::to_string(last_abort) + ", bus reset " +
              std::to_string(last_reset));
  });
  log.run([&] {
    wait_drained(test, harness, 20000);
    run_stored(test, harness, run, "a session after the bus resets", {false});
  });
  log.finish();
}

// The image above fits the prefetch buffer, and FILL waits for its last word, so no beat
// arrives in CHECK there. Here the image is longer than the buffer and the burst that
// holds the trailer is answered late, so that its error beat arrives from pass N to well
// after the last vote. CHECK waits for the trailer, so every case must abort with the
// error's cause.
WKL_TEST(stored_error_beat_check_end) {
  std::mt19937_64 random(test.seed() * 0xEC4E + 6);
  const uint32_t length = 6;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  const uint64_t base = 0x00A5'C3E1'0000ull;

  // The last burst starts after the word that holds record N's pattern number, check word
  // and mask words, so holding it back leaves pass N free to run
  uint32_t patterns = 30;
  for (;; ++patterns) {
    StoredHeader header;
    header.patterns = patterns;
    header.shift_length = length;
    header.init_cycles = 4;
    header.mask_entries = 1;
    const uint64_t last_burst = (header.trailer_word() + 1) / 16 * 16;
    if (last_burst > header.record_word(patterns)) break;
  }

  for (bool golden : {true, false}) {
    Config config = stored_registers(random(), patterns, length);
    config.settle = 4;
    config.golden_enable = golden;
    const StoredCase run = passing_case(test, setup, config, 4, 1, random(), base);
    const uint64_t trailer = run.image.trailer();
    const uint64_t last_burst = (trailer + 1) / 16 * 16;
    const std::string label = std::string(golden ? "golden check on" : "golden check off") + ", N = " +
                              std::to_string(patterns);

    Harness harness(test, setup);
    harness.set_apb_max_gap(0);
    harness.accel().configure(fixed_acknowledge());
    harness.reset();
    stored_memory(harness, random(), 4, &run);
    program_stored(test, harness, run);

    // Reference: the handshake of the last burst and the first edge of CHECK
    clear_outcome(test, harness);
    harness.axi().clear_log();
    HandshakeEdges handshakes(harness);
    const uint64_t begin = start_stored(test, harness);
    const std::map<uint64_t, uint32_t> phases = status_phases(test, harness, begin);
    harness.step(4);
    test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_PASS),
                  label + ": reference session result");
    const auto& bursts = harness.axi().bursts();
    test.check(!bursts.empty() && bursts.back().addr == base + 8 * last_burst,
               label + ": the last burst does not start at word " + std::to_string(last_burst));
    const uint64_t last_handshake = handshakes.edges().back() - begin;
    const size_t total = bursts.size();
    uint64_t check = 0;
    for (const auto& [offset, phase] : phases)
      if (phase == WKL_PHASE_CHECK && !check) check = offset;
    test.check(check > last_handshake + 16, label + ": the last burst is handshaken too close to CHECK");
    test.note(label + ": CHECK seen " + std::to_string(check) + " and the last burst handshaken " +
              std::to_string(last_handshake) + " edges after the start");

    StoredCases log(test, harness);
    for (uint64_t word : {trailer, trailer + 1}) {
      for (int64_t delta : {-8, -2, 0, 2, 8, 20, 40, 80}) {
        const int64_t latency = int64_t(check) + delta - int64_t(last_handshake) - int64_t(word - last_burst);
        log.run([&, word, delta, latency] {
          const std::string what = label + ", SLVERR on trailer word " + std::to_string(word - trailer) +
                                   ", answered " + std::to_string(delta) + " edges from the start of CHECK";
          const uint64_t addr = base + 8 * word;
          wait_drained(test, harness, 20000);
          clear_outcome(test, harness);
          harness.axi().clear_log();
          harness.axi().clear_all_errors();
          harness.axi().set_error(addr, kAxiSlverr);
          harness.axi().set_latency(4);
          const StoredCounters before = stored_counters(test, harness);

          // Lengthen the latency once every burst but the last has been handshaken
          uint64_t error_edge = 0;
          const int watcher = harness.add_callback([&](Harness& h) {
            if (h.axi().bursts().size() + 1 == total) h.axi().set_latency(int(latency));
            for (const AxiBeatRecord& beat : h.axi().beats())
              if (beat.addr == addr && !error_edge) error_edge = h.cycle();
          });
          const uint64_t start = start_stored(test, harness);
          const Outcome seen = finish_session(test, harness, before, stored_cycle_bound(run, uint64_t(latency)));
          harness.remove_callback(watcher);
          harness.axi().clear_all_errors();
          harness.axi().set_latency(4);

          test.check(error_edge != 0, what + ": the error beat was never accepted");
          const int64_t late = int64_t(error_edge - start) - int64_t(check) - delta;
          test.check(late >= -2 && late <= 2, what + ": the error beat was accepted " +
                                                  std::to_string(error_edge - start) + " edges after the start, not near " +
                                                  std::to_string(int64_t(check) + delta));
          test.check(aborted_with(seen, kStoredErrorImage | kStoredErrorAbort, StoredCause::kSlverr, addr),
                     what + " (accepted " + std::to_string(error_edge - start) +
                         " edges after the start): expected aborted, ERROR 0x28, CAUSE 7, IMAGE_BAD_ADDR " + hex(addr) +
                         ", seen " + seen.text());
          test.check(seen.safe && seen.safe_since <= error_edge + kStoredSafeBound,
                     what + ": functional-safe " + std::to_string(seen.safe_since - error_edge) +
                         " cycles after the error beat");
          wait_drained(test, harness, 20000);
          harness.axi().check(test);
          check_accelerator(test, harness);
        });
      }
    }
    log.run([&] {
      wait_drained(test, harness, 20000);
      run_stored(test, harness, run, label + ": a session after the error beats", {false});
    });
    log.finish();
  }
}
