// Stored-pattern sessions: latencies, skipped periods, faults, X masking and image errors

#include "stored_cases.h"

using namespace wkl;
using namespace wkl::tests;

WKL_TEST(stored_latency_1) { stored_latency_case(test, 1, 64, 32, 1, 4); }

WKL_TEST(stored_latency_256) { stored_latency_case(test, 256, 128, 48, 2, 6); }

// With the acknowledge on the first cycle, the first pattern still starts from a full
// buffer (design review P-04)
WKL_TEST(stored_latency_1024) { stored_latency_case(test, 1024, 192, 64, 4, 4); }

// A memory far slower than the budget skips periods but changes no result: the same
// image at latency 1 and at 4,000 with random gaps leaves the same registers
WKL_TEST(stored_latency_4000) {
  std::mt19937_64 random(test.seed() * 4000 + 1);
  const uint32_t length = 40;
  const env::ChainSetup setup = env::random_setup(random(), int(length), 0);
  Config config = stored_registers(random(), 96, length);
  config.watchdog_limit = 0x10000;
  StoredCase run;
  run.config = config;
  run.image = make_stored_image(stored_header(config, 5, 2), random());
  random_entries(run.image, random);
  run.window = stored_window_of(run.image);
  // A fault shows the fail entries, first fails and vote under skipping too
  env::ChainSetup faulty = setup;
  faulty.faults = {{true, 4, 17, 0, 1}};
  seal_passing(test, run, setup);

  std::array<uint32_t, model::kPartitions> unstalled{};
  for (int latency : {1, 4000}) {
    Harness harness(test, faulty);
    harness.reset();
    stored_memory(harness, random(), latency, &run);
    if (latency > 1) {
      AxiSlaveConfig axi = harness.axi().config();
      axi.latency_spread = 600;
      axi.gap_percent = 20;
      axi.gap_max = 40;
      harness.axi().configure(axi);
    }
    const std::string what = "latency " + std::to_string(latency);
    const StoredRun result = run_stored(test, harness, run, what);
    test.check_eq(result.expected.session.failed_clusters, uint16_t(1u << 4), what + ": model's failed clusters");
    if (latency == 1) {
      test.check_eq(result.skipped, 0u, what + ": SKIP_PERIODS");
      for (int partition = 0; partition < model::kPartitions; ++partition)
        unstalled[partition] = read_ok(test, harness, WKL_REG_SIGNATURE(partition));
    } else {
      test.check(result.skipped > 0, what + ": no skipped period");
      for (int partition = 0; partition < model::kPartitions; ++partition)
        test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(partition)), unstalled[partition],
                      what + ": SIGNATURE" + std::to_string(partition) + " against the unstalled run");
      test.note(std::to_string(result.skipped) + " skipped periods in " + std::to_string(result.end - result.start) +
                " cycles");
    }
    check_reads(test, harness, run, what);
  }
}

// With no mask entries the frame of pass N opens with a shift period, and the chains
// shorter than L unload its stimulus, which must be 0. At settle 1 with a single pulse
// no window cycle lies between the last shift period of pass N - 1 and pass N.
WKL_TEST(stored_no_mask_short_chains) {
  std::mt19937_64 random(test.seed() * 0x3D1 + 5);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::random_setup(random(), int(length), 0);
  struct Case {
    uint32_t patterns, settle;
    bool single_pulse;
  };
  const Case cases[] = {{1, 1, true}, {2, 1, false}, {2, 8, false}, {3, 20, true}};
  for (const Case& item : cases) {
    Harness harness(test, setup);
    quick_acknowledge(harness);
    harness.reset();
    Config config = stored_registers(random(), item.patterns, length);
    config.settle = item.settle;
    config.single_pulse = item.single_pulse;
    StoredCase run = passing_case(test, setup, config, 4, 0, random());
    stored_memory(harness, random(), 1, &run);
    const std::string what = "N " + std::to_string(item.patterns) + ", settle " + std::to_string(item.settle) +
                             (item.single_pulse ? " single pulse" : " launch-capture");
    StoredRunOptions options;
    options.skips = false;
    const StoredRun result = run_stored(test, harness, run, what, options);
    test.check_eq(result.expected.session.result, int(model::kResultPass), what + ": model result");
    check_reads(test, harness, run, what);
  }
}

// The worked example of the specification at S = 8: the shift pulses of passes 1 and 2
// against the last shift pulse of pass 0
WKL_TEST(stored_frame_timing) {
  const env::ChainSetup setup = env::uniform_setup(4, 3);
  Config config;
  config.patterns = 2;
  config.shift_length = 4;
  config.pe_force_capture = true;
  config.windows[0] = 0x0003021D;
  StoredCase run;
  run.config = config;
  run.image = make_stored_image(stored_header(config, 4, 1), 1);
  for (uint32_t word = 0; word < 4; ++word) {
    run.image.set_channel(run.image.record_index(0, run.image.init_offset(word)), uint16_t(0xA001 + word));
    run.image.set_channel(run.image.record_index(1, run.image.init_offset(word)), uint16_t(0xA101 + word));
    run.image.set_channel(run.image.record_index(0, run.image.shift_offset(word)), uint16_t(0xB001 + word));
    run.image.set_channel(run.image.record_index(1, run.image.shift_offset(word)), uint16_t(0xB101 + word));
  }
  run.image.set_entry(1, 0, 0x00020115);
  run.image.set_entry(2, 0, 0x0003000F);
  run.image.seal();
  run.window = stored_window_of(run.image);
  seal_passing(test, run, setup);

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, 5, 1, &run);
  std::vector<uint64_t> pulses;
  StoredRunOptions options;
  options.skips = false;
  options.on_edge = [&](Harness& h) {
    if ((h.ports().part_pulse & 1) && (h.ports().part_se_before & 1)) pulses.push_back(h.cycle());
  };
  run_stored(test, harness, run, "worked example", options);
  test.check_eq(pulses.size(), size_t(12), "shift pulses");
  const uint64_t last = pulses[3];
  const uint64_t offsets[] = {43, 47, 51, 55, 82, 86, 90, 94};
  for (int index = 0; index < 8; ++index)
    test.check_eq(pulses[size_t(4 + index)] - last, offsets[index],
                  "shift pulse " + std::to_string(4 + index) + " after the last of pass 0");
}

WKL_TEST(stored_faulty_cluster) { stored_faulty_cluster_case(test); }

// X cells masked by the image's mask stream alone, with no static mask or window: the
// signatures are all predictable, and the model without the stream would not know them
WKL_TEST(stored_xmask_stream) {
  std::mt19937_64 random(test.seed() * 0x3A5C + 9);
  const uint32_t length = 28;
  env::ChainSetup setup = env::random_setup(random(), int(length), 0);
  setup.cluster_x = {{3, 0}, {47, int(length) - 1}};
  setup.shared_x = {{0, 5}, {63, 17}};
  for (const env::Cell& cell : setup.cluster_x) setup.cluster_length[cell.chain] = int(length);
  for (const env::Cell& cell : setup.shared_x) setup.shared_length[cell.chain] = int(length);
  Config config = stored_registers(random(), 100, length);
  // One capture pulse keeps the unknown values in the X cells, so four entries cover them
  config.single_pulse = true;

  StoredCase run;
  run.config = config;
  run.image = make_stored_image(stored_header(config, 4, 4), random());
  run.window = stored_window_of(run.image);
  const std::vector<model::PassMasks> unknown = stored_unknown_cells(run, setup);
  uint64_t masked_cells = 0;
  for (uint64_t pass = 1; pass <= config.patterns; ++pass) {
    uint32_t entry = 0;
    for (int cls = 0; cls < 2; ++cls) {
      for (int chain = 0; chain < model::kSharedChains; ++chain) {
        const model::Bits256& cells = unknown[pass][cls][chain];
        if (!cells.any()) continue;
        int last = 0;
        for (int cell = 0; cell < int(length); ++cell)
          if (cells.get(cell)) last = cell;
        test.check(entry < 4, "pass " + std::to_string(pass) + " has unknown cells in more than four chains");
        run.image.set_entry(pass, entry++, stored_window(cls == 1, chain, cells.first_set(), last));
        masked_cells += uint64_t(last - cells.first_set() + 1);
      }
    }
  }
  run.image.seal();
  test.check(masked_cells > 0, "no unknown cell to mask");

  StoredCase unmasked = run;
  for (uint64_t pass = 0; pass <= config.patterns; ++pass)
    for (uint32_t entry = 0; entry < 4; ++entry) unmasked.image.set_entry(pass, entry, 0);
  unmasked.image.seal();
  test.check(!predict_stored(unmasked, setup).session.all_known(), "the X cells are known without the mask stream");
  const StoredPrediction expected = seal_passing(test, run, setup);
  test.check(expected.session.all_known(), "an unknown bit passes the mask stream in the model");

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, random(), 100, &run);
  run_stored(test, harness, run, "X cells under the mask stream");
  test.note(std::to_string(masked_cells) + " cells masked by the stream");
}

WKL_TEST(stored_header_refused) { stored_header_refused_case(test); }

WKL_TEST(stored_record_check) { stored_record_check_case(test); }

// A trailer CRC mismatch: image class, no golden check, cross-cluster failures kept
WKL_TEST(stored_crc_mismatch) {
  std::mt19937_64 random(test.seed() * 0xC3C + 2);
  const uint32_t length = 16;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 70, length);
  const StoredCase good = passing_case(test, setup, config, 4, 1, random());

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, random(), 32, &good);

  struct CrcCase {
    std::string name;
    bool fault;
    bool golden_enable;
    bool bad_crc;
  };
  const std::vector<CrcCase> cases = {
      {"a wrong CRC with wrong goldens", false, true, true},
      {"a wrong CRC with a faulty cluster", true, true, true},
      {"a wrong CRC with GOLDEN_ENABLE clear", true, false, true},
      {"a good CRC with GOLDEN_ENABLE clear", true, false, false},
  };
  StoredCases log(test, harness);
  for (const CrcCase& crc_case : cases) log.run([&] {
    StoredCase run = good;
    run.config.golden_enable = crc_case.golden_enable;
    if (crc_case.bad_crc) {
      // Goldens that every cluster would fail, then a CRC one bit off
      run.image.set_goldens(~uint32_t(run.image.words[run.image.trailer()]), 0x5A5A5A5A);
      run.image.seal_crc();
      run.image.words[run.image.trailer() + 1] ^= 1ull << 17;
    }
    harness.clear_faults();
    if (crc_case.fault) harness.add_fault({true, 12, 33, 7, 0});
    const StoredRun result = run_stored(test, harness, run, crc_case.name);
    const Session& session = result.expected.session;
    test.check_eq(session.golden_failed, uint16_t(0), crc_case.name + ": model's golden failures");
    if (crc_case.fault) test.check(session.failed_clusters == (1u << 12), crc_case.name + ": model's failed clusters");
    test.check_eq(session.result, crc_case.bad_crc || crc_case.fault ? int(model::kResultFail) : int(model::kResultPass),
                  crc_case.name + ": model's result");
  });
  log.finish();
}

// An error response on a header, a record and a trailer beat
WKL_TEST(stored_error_response) {
  std::mt19937_64 random(test.seed() * 0xE440 + 4);
  const uint32_t length = 24;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 80, length);
  const StoredCase good = passing_case(test, setup, config, 4, 1, random());
  const uint64_t trailer = good.image.trailer();

  Harness harness(test, setup);
  harness.set_apb_max_gap(0);
  harness.reset();
  stored_memory(harness, random(), 200, &good);
  program_stored(test, harness, good);

  struct ErrorCase {
    std::string name;
    uint64_t word;
    uint8_t resp;
  };
  const std::vector<ErrorCase> cases = {
      {"SLVERR on header word 5", 5, kAxiSlverr},
      {"DECERR on header word 0", 0, kAxiDecerr},
      {"DECERR on a word of record 40", good.image.header.record_word(40) + 2, kAxiDecerr},
      {"SLVERR on a word of record 75", good.image.header.record_word(75) + 1, kAxiSlverr},
      {"SLVERR on trailer word 0", trailer, kAxiSlverr},
      {"DECERR on trailer word 1", trailer + 1, kAxiDecerr},
  };
  StoredCases log(test, harness);
  for (const ErrorCase& error_case : cases) log.run([&] {
    const std::string what = error_case.name;
    const uint64_t addr = good.window.base + 8 * error_case.word;
    harness.axi().clear_all_errors();
    harness.axi().set_error(addr, error_case.resp);
    harness.axi().clear_log();
    clear_outcome(test, harness);
    const StoredCounters before = stored_counters(test, harness);
    const uint64_t requests = harness.accel().requests();
    // The edge that accepts the erroring beat
    uint64_t error_edge = 0;
    size_t beats_seen = 0;
    const int callback = harness.add_callback([&](Harness& h) {
      const auto& beats = h.axi().beats();
      for (; beats_seen < beats.size(); ++beats_seen)
        if (beats[beats_seen].addr == addr && !error_edge) error_edge = h.cycle();
    });
    start_stored(test, harness);
    wait_idle(test, harness, stored_cycle_bound(good, 200));
    harness.step(4);
    harness.remove_callback(callback);

    test.check(error_edge != 0, what + ": the erroring beat was never read");
    const bool in_header = error_case.word < 16;
    const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
    test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), kStoredErrorImage | kStoredErrorAbort, what + ": ERROR");
    test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusCause,
                  uint32_t(error_case.resp == kAxiSlverr ? StoredCause::kSlverr : StoredCause::kDecerr),
                  what + ": IMAGE_STATUS.CAUSE");
    test.check_eq(bad_address(test, harness), addr, what + ": IMAGE_BAD_ADDR");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, what + ": COUNT_ABORT");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), before.fail, what + ": COUNT_FAIL");
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE");
    test.check_eq(read_ok(test, harness, WKL_REG_FAIL_STATUS) & WKL_FAIL_STATUS_COUNT_MASK, 0u,
                  what + ": fail entries of a fault-free session");
    if (in_header) {
      test.check_eq(harness.accel().requests(), requests, what + ": the accelerator was requested");
      test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusHeaderOk, 0u, what + ": HEADER_OK");
    } else {
      test.check(harness.accel().functional_safe(), what + ": not functional-safe after the session");
      test.check(harness.accel().safe_since() <= error_edge + kStoredSafeBound,
                 what + ": functional-safe " + std::to_string(harness.accel().safe_since() - error_edge) +
                     " cycles after the erroring beat");
    }
    wait_drained(test, harness, 20000);
    harness.axi().check(test);
    check_accelerator(test, harness);
  });

  log.run([&] {
    harness.axi().clear_all_errors();
    run_stored(test, harness, good, "a good session after the error responses", {false});
  });
  log.finish();
}

// A memory that stops answering: the watchdog ends the session in HEADER, in FILL and in
// the pattern loop, and the owed beats hold back stored-pattern starts alone
WKL_TEST(stored_silent_memory) {
  std::mt19937_64 random(test.seed() * 0x5113 + 6);
  const uint32_t length = 20;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 90, length);
  config.watchdog_limit = 3000;
  const StoredCase good = passing_case(test, setup, config, 4, 1, random());

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, random(), 150, &good);
  program_stored(test, harness, good);

  struct SilentCase {
    std::string name;
    uint64_t beats_first;  // beats answered before the memory goes silent
    uint32_t phase;        // phase the watchdog ends
  };
  const std::vector<SilentCase> cases = {
      {"silent from the start", 0, kPhaseHeader},
      {"silent after the header", 16, kPhaseFill},
      {"silent in the pattern loop", 400, WKL_PHASE_SHIFT},
  };
  StoredCases log(test, harness);
  for (const SilentCase& silent : cases) log.run([&] {
    const std::string what = silent.name;
    harness.axi().clear_log();
    harness.axi().set_silent(silent.beats_first == 0);
    clear_outcome(test, harness);
    const StoredCounters before = stored_counters(test, harness);
    uint32_t last_phase = 0;
    const int callback = harness.add_callback([&](Harness& h) {
      if (h.axi().beats().size() >= silent.beats_first) h.axi().set_silent(true);
    });
    start_stored(test, harness);
    // Watch the phase through APB until the session ends
    while (true) {
      const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
      if (!(status & WKL_STATUS_BUSY_MASK)) break;
      const uint32_t phase = status_phase(status);
      if (phase != WKL_PHASE_RESTORE && phase != WKL_PHASE_RELEASE) last_phase = phase;
      if (harness.cycle() > 2000000) test.fail(what + ": the session never ended");
    }
    harness.remove_callback(callback);
    harness.step(4);
    if (silent.phase == WKL_PHASE_SHIFT) {
      test.check(last_phase == WKL_PHASE_SHIFT || last_phase == WKL_PHASE_CAPTURE,
                 what + ": ended from phase " + std::to_string(last_phase));
    } else {
      test.check_eq(last_phase, silent.phase, what + ": phase before the end");
    }
    test.check_eq(status_result(read_ok(test, harness, WKL_REG_STATUS)), uint32_t(WKL_RESULT_ABORTED),
                  what + ": STATUS.RESULT");
    test.check_eq(read_ok(test, harness, WKL_REG_ERROR), kStoredErrorWatchdog | kStoredErrorAbort, what + ": ERROR");
    test.check_eq(read_ok(test, harness, kRegImageStatus) & kImageStatusCause, 0u, what + ": IMAGE_STATUS.CAUSE");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, what + ": COUNT_ABORT");
    test.check(harness.accel().functional_safe(), what + ": not functional-safe after the session");

    // Beats are owed: a stored-pattern start is refused, an LBIST session runs and passes
    test.check((read_ok(test, harness, kRegImageStatus) & kImageStatusDrain) != 0, what + ": IMAGE_STATUS.DRAIN");
    test.check(!(read_ok(test, harness, WKL_REG_STATUS) & kStatusStoredAllowed), what + ": STATUS.STORED_ALLOWED");
    test.check(!try_start_stored(harness), what + ": a stored-pattern start was accepted with beats owed");
    Config lbist = small_config(random(), 20, length);
    predict_passing(test, lbist, setup);
    clear_outcome(test, harness);
    run_session(test, harness, lbist);
    check_session(test, harness, predict(lbist, setup));
    test.check((read_ok(test, harness, kRegImageStatus) & kImageStatusDrain) != 0,
               what + ": DRAIN fell while the memory was silent");

    harness.axi().set_silent(false);
    wait_drained(test, harness, 20000);
    program_stored(test, harness, good);
    run_stored(test, harness, good, what + ": the next stored-pattern session", {false});
    harness.axi().check(test);
  });
  log.finish();
}
