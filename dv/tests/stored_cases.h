// Stored-pattern test bodies that run in both builds

#pragma once

#include <set>

#include "stored_util.h"

namespace wkl::tests {

// A harness whose accelerator acknowledges on the first cycle and whose memory answers
// after a fixed latency, with ARCACHE and ARPROT checked by the monitor
inline void stored_memory(Harness& harness, uint64_t seed, int latency, const StoredCase* run = nullptr) {
  AxiSlaveConfig axi = harness.axi().config();
  axi.seed = seed;
  axi.latency = latency;
  if (run) {
    axi.window_base = run->window.base;
    axi.window_size = run->window.size;
    axi.arcache = int(run->image_cfg & 0xF);
    axi.arprot = int((run->image_cfg >> 4) & 0x7);
  }
  harness.axi().configure(axi);
}

inline void quick_acknowledge(Harness& harness) {
  AccelConfig accel = harness.accel().config();
  accel.ack_delay_min = 1;
  accel.ack_delay_max = 1;
  harness.accel().configure(accel);
}

// Every memory word of the image read once, in ascending order, and nothing else
inline void check_reads(TestContext& test, Harness& harness, const StoredCase& run, const std::string& what) {
  const auto& beats = harness.axi().beats();
  test.check_eq(beats.size(), run.image.words.size(), what + ": beats read");
  for (size_t index = 0; index < beats.size(); ++index) {
    if (beats[index].addr != run.window.base + 8 * index)
      test.fail(what + ": beat " + std::to_string(index) + " read " + hex(beats[index].addr) + ", expected " +
                hex(run.window.base + 8 * index));
  }
}

// Random windows and static masks, which the header repeats
inline void random_response_settings(Config& config, std::mt19937_64& random) {
  config.static_mask_cluster = random() & random() & random() & ((1ull << 60) - 1);
  config.static_mask_shared = random() & random() & random();
  for (int window = 0; window < 5; ++window)
    config.windows[random() % 16] = stored_window(random() % 2, int(random() % 64), int(random() % 40),
                                                  int(random() % 40));
  config.single_pulse = random() % 3 == 0;
  config.pe_force_capture = random() % 2;
  config.macro_bound = uint32_t(random() & 0x1FFFF);
}

// Random stream entries in every record, over any chain and cycle
inline void random_entries(StoredImage& image, std::mt19937_64& random) {
  for (uint64_t pattern = 0; pattern <= image.header.patterns; ++pattern)
    for (uint32_t entry = 0; entry < image.header.mask_entries; ++entry)
      if (random() % 3 != 0)
        image.set_entry(pattern, entry,
                        stored_window(random() % 2, int(random() % 64), int(random() % image.header.shift_length),
                                      int(random() % image.header.shift_length)) |
                            (random() % 4 == 0 ? 0xFF000000u : 0));
  image.seal();
}

// A full session from a memory of the given latency with an acknowledge on the first
// cycle: no skipped period, every word read once, and every result as the model says
inline void stored_latency_case(TestContext& test, int latency, uint32_t patterns, uint32_t length,
                                uint32_t entries, uint32_t init) {
  std::mt19937_64 random(test.seed() * 0x51ED27 + uint64_t(latency));
  const env::ChainSetup setup = env::random_setup(random(), int(length), 0);
  Harness harness(test, setup);
  quick_acknowledge(harness);
  harness.reset();

  Config config = stored_registers(random(), patterns, length);
  random_response_settings(config, random);
  StoredCase run;
  run.config = config;
  run.image = make_stored_image(stored_header(config, init, entries), random());
  random_entries(run.image, random);
  run.window = stored_window_of(run.image);
  run.window.size += 8 * (random() % 64);
  run.image_cfg = uint32_t(random() & 0x7F);
  seal_passing(test, run, setup);
  stored_memory(harness, random(), latency, &run);

  const std::string what = "latency " + std::to_string(latency);
  StoredRunOptions options;
  options.skips = false;
  const StoredRun result = run_stored(test, harness, run, what, options);
  test.check_eq(result.expected.session.result, int(model::kResultPass), what + ": model result");
  check_reads(test, harness, run, what);
  test.check(harness.axi().max_bursts_owed() <= 8, what + ": more than 8 bursts owed");
  test.note(what + ": " + std::to_string(result.end - result.start) + " cycles, " +
            std::to_string(harness.axi().max_bursts_owed()) + " bursts and " +
            std::to_string(harness.axi().max_beats_owed()) + " beats owed at most");
}

// A fault that appears in one cluster before the capture of a pattern of interval 1 is
// named by FIRST_FAIL, VOTE_FAIL and FENCE with that pattern and interval
inline void stored_faulty_cluster_case(TestContext& test) {
  std::mt19937_64 random(test.seed() * 0xFA17 + 11);
  const uint32_t length = 24;
  const env::ChainSetup setup = env::uniform_setup(int(length), random());
  Config config = stored_registers(random(), 160, length);
  StoredCase run = passing_case(test, setup, config, 5, 1, random());

  const int cluster = 9;
  const int late_pattern = 90;
  env::Fault fault;
  StoredPrediction expected;
  bool found = false;
  for (int attempt = 0; attempt < 200 && !found; ++attempt) {
    fault = {true, cluster, int(random() % 60), int(random() % length), int(random() % 2)};
    env::ChainSetup faulty = setup;
    faulty.faults = {fault};
    expected = predict_stored(run, faulty, late_pattern);
    found = expected.session.first_fail[cluster].valid && expected.session.first_fail[cluster].pattern == late_pattern;
  }
  test.check(found, "no fault found that pattern 90 detects");
  test.check_eq(expected.session.vote_fail[cluster], 1, "model vote of the late fault");
  test.check_eq(uint32_t(expected.session.failed_clusters), 1u << cluster, "model's failed clusters");

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, random(), 40, &run);
  uint64_t shifts = 0;
  env::ChainSetup faulty = setup;
  faulty.faults = {fault};
  StoredRunOptions options;
  options.model_setup = &faulty;
  options.on_edge = [&](Harness& h) {
    if ((h.ports().part_pulse & 1) && (h.ports().part_se_before & 1)) {
      shifts++;
      if (shifts == uint64_t(late_pattern) * length + 1) h.add_fault(fault);
    }
  };
  const StoredRun result = run_stored(test, harness, run, "faulty cluster", options, late_pattern);
  test.check_eq(result.expected.session.result, int(model::kResultFail), "model result");
  const uint32_t first = read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster));
  test.check_eq(WKL_FIELD_GET(first, WKL_FIRST_FAIL_PATTERN_MASK, WKL_FIRST_FAIL_PATTERN_SHIFT), uint32_t(late_pattern),
                "FIRST_FAIL pattern");
  test.check_eq(read_ok(test, harness, WKL_REG_VOTE_FAIL(cluster)), WKL_VOTE_FAIL_VALID_MASK | 1u, "VOTE_FAIL");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 1u << cluster, "FENCE");
}

// One refused header: the start is accepted, the session ends from HEADER with the cause
// and bad address, and the accelerator is never requested
struct HeaderCase {
  std::string name;
  StoredCause cause;
  std::function<void(StoredCase&)> change;
};

inline void stored_header_refused_case(TestContext& test) {
  std::mt19937_64 random(test.seed() * 0x4EAD + 3);
  const env::ChainSetup setup = env::uniform_setup(16);
  Harness harness(test, setup);
  harness.reset();
  Config config = stored_registers(random(), 6, 16);
  config.pe_force_capture = true;
  config.windows[3] = stored_window(false, 7, 40, 40);
  config.static_mask_cluster = 1ull << 12;
  const StoredCase good = passing_case(test, setup, config, 4, 2, random());
  stored_memory(harness, random(), 24);

  auto header_bits = [](int word, int lsb, uint64_t value) {
    return [=](StoredCase& run) { run.image.words[size_t(word)] ^= value << lsb; };
  };
  auto registers = [](std::function<void(Config&)> change) {
    return [=](StoredCase& run) { change(run.config); };
  };
  const std::vector<HeaderCase> cases = {
      {"a window past the top of the address space", StoredCause::kWindow,
       [](StoredCase& run) {
         run.window.base = (1ull << 40) - 0x400;
         run.window.size = 0x800;
       }},
      {"a wrong identifier", StoredCause::kIdentifier, header_bits(0, 4, 1)},
      {"format version 2", StoredCause::kVersion, header_bits(0, 32, 3)},
      {"a reserved bit of word 0", StoredCause::kFormat, header_bits(0, 63, 1)},
      {"I of 3", StoredCause::kFormat, header_bits(1, 24, 4 ^ 3)},
      {"E of 6", StoredCause::kFormat, header_bits(1, 28, 2 ^ 6)},
      {"a reserved bit of word 2", StoredCause::kFormat, header_bits(2, 20, 1)},
      {"bit 24 of a window entry", StoredCause::kFormat, header_bits(7, 24, 1)},
      {"a bit of word 15", StoredCause::kFormat, header_bits(15, 0, 1)},
      {"an image one word over IMAGE_SIZE", StoredCause::kSize, [](StoredCase& run) { run.window.size -= 8; }},
      {"SINGLE_PULSE differing", StoredCause::kSettings, registers([](Config& c) { c.single_pulse = !c.single_pulse; })},
      {"PE_FORCE_CAPTURE differing", StoredCause::kSettings,
       registers([](Config& c) { c.pe_force_capture = !c.pe_force_capture; })},
      {"CAPTURE_ENABLE differing", StoredCause::kSettings, registers([](Config& c) { c.capture_enable ^= 1u << 16; })},
      {"MACRO_BOUND differing", StoredCause::kSettings, registers([](Config& c) { c.macro_bound ^= 1u << 5; })},
      {"STATIC_MASK_CLU0 bit 7 left set", StoredCause::kSettings,
       registers([](Config& c) { c.static_mask_cluster |= 1ull << 7; })},
      {"a shared static mask bit", StoredCause::kSettings, registers([](Config& c) { c.static_mask_shared ^= 1ull << 63; })},
      {"a window entry differing in LAST", StoredCause::kSettings, registers([](Config& c) { c.windows[3] ^= 1u << 16; })},
      {"a window entry the header lacks", StoredCause::kSettings,
       registers([](Config& c) { c.windows[14] = stored_window(true, 63, 9, 2); })},
  };

  StoredCases log(test, harness);
  for (const HeaderCase& header_case : cases) log.run([&] {
    StoredCase run = good;
    header_case.change(run);
    const std::string what = "header with " + header_case.name;
    program_stored(test, harness, run);
    clear_outcome(test, harness);
    harness.axi().clear_log();
    const StoredCounters before = stored_counters(test, harness);
    const uint32_t fence = read_ok(test, harness, WKL_REG_FENCE);
    const uint32_t hist = read_ok(test, harness, WKL_REG_HIST_STATUS);
    const uint64_t requests = harness.accel().requests();
    std::string touched;
    const int callback = harness.add_callback([&](Harness& h) {
      const PortSnapshot& ports = h.ports();
      if (!touched.empty()) return;
      if (ports.quiesce_req) touched = "lbist_acc_quiesce_req";
      if (ports.part_se) touched = "lbist_part_se";
      if (ports.part_iso) touched = "lbist_part_iso";
      if (ports.part_macro_wblock) touched = "lbist_part_macro_wblock";
      if (ports.pe_clk_force) touched = "lbist_clu_pe_clk_force";
      if (ports.part_rst_n != 0x1FFFF) touched = "lbist_part_rst_n";
      if (ports.part_pulse != 0x1FFFF) touched = "lbist_part_clk";
      if (!touched.empty()) touched += " at edge " + std::to_string(h.cycle());
    });
    const StoredPrediction expected = predict_stored(run, setup);
    test.check(expected.header_check == header_case.cause,
               what + ": the model gives cause " + std::to_string(int(expected.header_check)));
    start_stored(test, harness);
    wait_idle(test, harness, 20000);
    harness.remove_callback(callback);
    harness.step(4);
    test.check(touched.empty(), what + ": " + touched + " changed");
    test.check_eq(harness.accel().requests(), requests, what + ": quiesce requests");
    check_stored_end(test, harness, run.window.base, expected, before, what);
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), fence, what + ": FENCE");
    test.check_eq(read_ok(test, harness, WKL_REG_HIST_STATUS), hist, what + ": HIST_STATUS");

    // Only the header is read, in one or two bursts, and nothing for a bad window
    uint64_t last = 0;
    for (const AxiBurstRecord& burst : harness.axi().bursts()) last = std::max(last, burst.addr + 8 * burst.beats);
    if (header_case.cause == StoredCause::kWindow) {
      test.check(harness.axi().bursts().empty(), what + ": a burst was issued");
    } else {
      test.check(last <= run.window.base + 128, what + ": a burst past the header was issued");
    }
    wait_drained(test, harness, 4000);
    harness.axi().check(test);
    check_accelerator(test, harness);
  });

  // The good header still passes after all of them
  log.run([&] { run_stored(test, harness, good, "the good header after the refusals"); });
  log.finish();
}

// A bad record aborts before its pass shifts (design review P-02). The setup's X cells
// are masked by the mask stream alone, and the corruption unmasks one.
struct RecordCase {
  std::string name;
  StoredCause cause;
  uint64_t record;
};

inline void stored_record_check_case(TestContext& test) {
  std::mt19937_64 random(test.seed() * 0x2EC0 + 5);
  const uint32_t length = 20;
  env::ChainSetup setup = env::uniform_setup(int(length), random());
  setup.cluster_x = {{11, 6}};
  setup.shared_x = {{40, 13}};
  Config config = stored_registers(random(), 110, length);
  config.single_pulse = true;
  StoredCase good;
  good.config = config;
  good.image = make_stored_image(stored_header(config, 4, 2), random());
  for (uint64_t pattern = 1; pattern <= config.patterns; ++pattern) {
    good.image.set_entry(pattern, 0, stored_window(false, 11, 6, 6));
    good.image.set_entry(pattern, 1, stored_window(true, 40, 13, 13));
  }
  good.image.seal();
  good.window = stored_window_of(good.image);
  seal_passing(test, good, setup);

  Harness harness(test, setup);
  harness.reset();
  stored_memory(harness, random(), 64);

  const std::vector<RecordCase> cases = {
      {"a mask bit of record 70 that unmasks an X cell", StoredCause::kCheck, 70},
      {"pattern number 5 in record 77", StoredCause::kNumber, 77},
      {"a mask bit of record 0", StoredCause::kCheck, 0},
      {"a mask bit of the mask-only record", StoredCause::kCheck, config.patterns},
      {"a flipped check word in record 101", StoredCause::kCheck, 101},
  };
  StoredCases log(test, harness);
  for (const RecordCase& record_case : cases) log.run([&] {
    StoredCase run = good;
    StoredImage& image = run.image;
    const uint64_t record = record_case.record;
    if (record_case.cause == StoredCause::kNumber) {
      image.set_channel(image.record_index(record, 0), 5);
      std::vector<uint16_t> covered{5};
      for (uint32_t word = 0; word < 4; ++word) covered.push_back(image.channel(image.record_index(record, image.mask_offset(word))));
      image.set_channel(image.record_index(record, image.check_offset()), model::stored_check_word(covered));
    } else if (record_case.name.find("check word") != std::string::npos) {
      const uint64_t at = image.record_index(record, image.check_offset());
      image.set_channel(at, uint16_t(image.channel(at) ^ 0x0100));
    } else {
      // Chain 11 becomes chain 10 in entry 0
      const uint64_t at = image.record_index(record, image.mask_offset(0));
      image.set_channel(at, uint16_t(image.channel(at) ^ (1u << 2)));
    }
    image.seal_crc();
    const std::string what = record_case.name;

    const StoredPrediction expected = predict_stored(run, setup);
    test.check_eq(expected.bad_record, int64_t(record), what + ": model's bad record");
    test.check(expected.record_cause == record_case.cause, what + ": model's cause");
    test.check(expected.session.all_known(), what + ": an unknown bit reached the model's MISRs");
    test.check(expected.session.pushes.empty(), what + ": the model pushed fail entries");

    // Without the check the corrupted entry would unmask the X cell
    if (record == 70) {
      StoredCase unchecked = run;
      unchecked.image.seal();
      test.check(!predict_stored(unchecked, setup).session.all_known(),
                 what + ": the corrupted entry unmasks nothing in the model");
    }

    const StoredRun result = run_stored(test, harness, run, what);
    test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE");
    test.check_eq(read_ok(test, harness, WKL_REG_FAIL_STATUS), 0u, what + ": FAIL_STATUS");
    for (int partition = 0; partition < model::kPartitions; ++partition)
      test.check_eq(read_ok(test, harness, WKL_REG_SIGNATURE(partition)), expected.session.signature[partition],
                    what + ": SIGNATURE" + std::to_string(partition) + " against the passes before the record");
    wait_drained(test, harness, 20000);
  });
  log.run([&] { run_stored(test, harness, good, "the good image after the bad records"); });
  log.finish();
}

}  // namespace wkl::tests
