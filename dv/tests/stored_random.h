// Random stored-pattern sessions and random image faults on fixed seeds, for both builds

#pragma once

#include <algorithm>

#include "stored_cases.h"

namespace wkl::tests {

// One random session: registers, image, chains and the memory that serves it
struct RandomStored {
  StoredCase run;
  env::ChainSetup setup;
  AxiSlaveConfig memory;
  // A memory inside the budget of the specification, so no period may be skipped
  bool within_budget = false;
  std::string what;
};

struct RandomStoredOptions {
  bool within_budget = false;
  bool allow_fault = true;
  bool allow_unknown = true;
  // Every cluster captures and none is faulty, so no cluster can fail however the
  // session ends
  bool clean_clusters = false;
  uint32_t min_entries = 0;
};

inline uint64_t draw(std::mt19937_64& random, uint64_t low, uint64_t high) {
  return low + random() % (high - low + 1);
}

// Window entry over any chain with cycles mostly inside the shift length
inline uint32_t random_window(std::mt19937_64& random, uint32_t length) {
  const int first = int(random() % 4 == 0 ? random() % 256 : random() % length);
  const int last = int(random() % 4 == 0 ? random() % 256 : random() % length);
  uint32_t entry = stored_window(random() % 2, int(random() % 64), first, last);
  if (random() % 6 == 0) entry &= ~1u;
  return entry;
}

// Response settings that the registers and the header both carry
inline void random_settings(Config& config, std::mt19937_64& random, const RandomStoredOptions& options) {
  config.static_mask_cluster = random() & random() & random() & ((1ull << 60) - 1);
  config.static_mask_shared = random() & random() & random();
  config.windows = {};
  const int windows = int(random() % 6);
  for (int window = 0; window < windows; ++window)
    config.windows[random() % model::kWindows] = random_window(random, config.shift_length);
  config.single_pulse = random() % 3 == 0;
  config.pe_force_capture = random() % 2;
  config.macro_bound = uint32_t(random() & 0x1FFFF);
  config.capture_enable = 0x1FFFF;
  if (random() % 3 == 0) config.capture_enable &= ~(1u << model::kShared);
  if (!options.clean_clusters && random() % 4 == 0) config.capture_enable &= ~(1u << (random() % model::kClusters));
  config.compare_enable = 0xFFFF;
  if (random() % 3 == 0) {
    do {
      config.compare_enable = uint32_t(random() & 0xFFFF);
    } while (__builtin_popcount(config.compare_enable) < 3);
  }
}

// Memory of one session: latency 1 to 2,000 with random gaps and ARREADY back-pressure,
// or one inside the budget (latency up to 1,024 and one beat per cycle)
inline AxiSlaveConfig random_memory(std::mt19937_64& random, bool within_budget) {
  AxiSlaveConfig memory;
  memory.seed = random();
  if (within_budget) {
    memory.latency = int(draw(random, 1, 1024));
    return memory;
  }
  memory.latency = int(draw(random, 1, 2000));
  if (random() % 4 != 0) {
    memory.gap_percent = int(draw(random, 5, 40));
    memory.gap_max = int(draw(random, 1, 40));
  }
  if (random() % 4 != 0) memory.arready_low_percent = int(draw(random, 10, 70));
  return memory;
}

// X cells that no static mask or window covers, masked by the image's stream alone. One
// capture pulse keeps the unknown values in the X cells, so one entry covers each.
inline void add_stream_masked_unknowns(TestContext& test, RandomStored& session, std::mt19937_64& random) {
  Config& config = session.run.config;
  env::ChainSetup& setup = session.setup;
  config.single_pulse = true;
  // Cluster 0 stands for the class when the unknown cells are found
  config.capture_enable |= 1u;
  auto pick = [&](int partition) {
    const std::vector<env::Cell> isolation = env::isolation_cells(setup, partition);
    while (true) {
      env::Cell cell;
      cell.chain = int(random() % uint64_t(env::chain_count(partition)));
      cell.cell = int(random() % uint64_t(env::chain_length(setup, partition, cell.chain)));
      if (std::none_of(isolation.begin(), isolation.end(),
                       [&](const env::Cell& other) { return other.chain == cell.chain && other.cell == cell.cell; }))
        return cell;
    }
  };
  const env::Cell cluster_cell = pick(0);
  setup.cluster_x = {cluster_cell};
  config.static_mask_cluster &= ~(1ull << cluster_cell.chain);
  std::vector<std::pair<int, int>> unmasked{{0, cluster_cell.chain}};
  if (random() % 2) {
    const env::Cell shared_cell = pick(model::kShared);
    setup.shared_x = {shared_cell};
    config.static_mask_shared &= ~(1ull << shared_cell.chain);
    unmasked.push_back({1, shared_cell.chain});
  }
  for (uint32_t& window : config.windows)
    for (const auto& [cls, chain] : unmasked)
      if ((window & 1) && int((window >> 1) & 1) == cls && int((window >> 2) & 0x3F) == chain) window = 0;
  if (session.run.image.header.mask_entries < unmasked.size())
    test.fail(session.what + ": fewer mask entries than X chains");
}

// Writes the trailer's goldens from the fault-free model. A cluster that does not
// capture fails in any case, so the cluster golden is that of a capturing cluster.
inline void seal_random(TestContext& test, StoredCase& run, const env::ChainSetup& setup) {
  env::ChainSetup clean = setup;
  clean.faults.clear();
  const StoredPrediction first = predict_stored(run, clean);
  test.check(first.header_check == StoredCause::kNone, "the model refuses the image's header");
  test.check(first.bad_record < 0, "the image has a bad record");
  test.check(first.session.all_known(), "fault-free stored session has an unmasked unknown bit");
  int golden = 0;
  while (!(run.config.capture_enable & (1u << golden))) ++golden;
  run.image.set_goldens(first.session.signature[golden], first.session.signature[model::kShared]);
  run.image.seal_crc();
}

// Builds a random session with goldens from the fault-free model
inline RandomStored random_stored(TestContext& test, std::mt19937_64& random, const std::string& what,
                                  const RandomStoredOptions& options = {}) {
  RandomStored session;
  session.what = what;
  const uint32_t patterns = uint32_t(draw(random, 1, 130));
  const uint32_t length = uint32_t(draw(random, 1, 64));
  const uint32_t init = uint32_t(draw(random, 4, 15));
  uint32_t entries = uint32_t(draw(random, options.min_entries, 4));
  const bool unknowns = options.allow_unknown && random() % 3 == 0;
  if (unknowns) entries = std::max(entries, 2u);

  session.setup = env::random_setup(random(), int(length), 0);
  Config config = stored_registers(random(), patterns, length);
  random_settings(config, random, options);
  session.run.config = config;
  session.run.image = make_stored_image(stored_header(config, init, entries), random());
  if (unknowns) {
    add_stream_masked_unknowns(test, session, random);
    session.run.image.header = stored_header(session.run.config, init, entries);
    const std::vector<uint64_t> header = encode_stored_header(session.run.image.header);
    std::copy(header.begin(), header.end(), session.run.image.words.begin());
  }
  random_entries(session.run.image, random);

  // Entries 0 and 1 of every unloading pass cover the unknown cells
  uint64_t stream_cells = 0;
  if (unknowns) {
    const std::vector<model::PassMasks> unknown = stored_unknown_cells(session.run, session.setup);
    for (uint64_t pass = 1; pass <= patterns; ++pass) {
      uint32_t entry = 0;
      for (int cls = 0; cls < 2; ++cls)
        for (int chain = 0; chain < model::kSharedChains; ++chain) {
          const model::Bits256& cells = unknown[pass][cls][chain];
          if (!cells.any()) continue;
          int last = 0;
          for (int cell = 0; cell < int(length); ++cell)
            if (cells.get(cell)) last = cell;
          test.check(entry < 2, what + ": unknown cells in more than two chains of pass " + std::to_string(pass));
          session.run.image.set_entry(pass, entry++, stored_window(cls == 1, chain, cells.first_set(), last));
          stream_cells += uint64_t(last - cells.first_set() + 1);
        }
    }
    session.run.image.seal();
    StoredCase unmasked = session.run;
    for (uint64_t pass = 0; pass <= patterns; ++pass)
      for (uint32_t entry = 0; entry < entries; ++entry) unmasked.image.set_entry(pass, entry, 0);
    unmasked.image.seal();
    if (patterns > 0 && stream_cells > 0)
      test.check(!predict_stored(unmasked, session.setup).session.all_known(),
                 what + ": the X cells are masked without the mask stream");
  }

  // Base anywhere in the 40-bit space, often close below a 4 KB boundary
  uint64_t base = (random() & ((1ull << 39) - 1)) & ~7ull;
  if (random() % 2) base = (base & ~0xFFFull) + 0x1000 - 8 * draw(random, 1, 40);
  session.run.window = stored_window_of(session.run.image, base);
  session.run.window.size += 8 * (random() % 64);
  session.run.image_cfg = uint32_t(random() & 0x7F);
  seal_random(test, session.run, session.setup);

  if (options.allow_fault && !options.clean_clusters && random() % 3 == 0) {
    const int cluster = int(random() % model::kClusters);
    const int chain = int(random() % model::kClusterChains);
    session.setup.faults = {{true, cluster, chain, int(random() % uint64_t(session.setup.cluster_length[chain])),
                             int(random() % 2)}};
  }

  session.within_budget = options.within_budget;
  session.memory = random_memory(random, options.within_budget);
  session.what += ": N " + std::to_string(patterns) + ", L " + std::to_string(length) + ", I " + std::to_string(init) +
                  ", E " + std::to_string(entries) + ", latency " + std::to_string(session.memory.latency) +
                  (session.memory.gap_percent ? ", gaps" : "") +
                  (session.memory.arready_low_percent ? ", ARREADY low" : "") +
                  (session.setup.faults.empty() ? "" : ", faulty cluster " +
                                                           std::to_string(session.setup.faults[0].cluster)) +
                  (unknowns ? ", stream-masked X" : "");
  return session;
}

// Chains, memory and window of a session into the harness
inline void prepare_stored(Harness& harness, const RandomStored& session) {
  harness.set_setup(session.setup);
  AxiSlaveConfig memory = session.memory;
  memory.window_base = session.run.window.base;
  memory.window_size = session.run.window.size;
  memory.arcache = int(session.run.image_cfg & 0xF);
  memory.arprot = int((session.run.image_cfg >> 4) & 0x7);
  harness.axi().configure(memory);
  harness.axi().clear_all_errors();
  harness.axi().clear_log();
}

// Model and registers side by side, for the report of a failed session
inline std::string describe_outcome(TestContext& test, Harness& harness, const RandomStored& session) {
  const StoredPrediction expected = predict_stored(session.run, session.setup);
  const Config& config = session.run.config;
  std::string text = "registers CAPTURE_ENABLE " + hex(config.capture_enable) + ", COMPARE_ENABLE " +
                     hex(config.compare_enable) + ", SINGLE_PULSE " + std::to_string(config.single_pulse) +
                     ", PE_FORCE_CAPTURE " + std::to_string(config.pe_force_capture) + ", SETTLE " +
                     std::to_string(config.settle) + ", static masks " + hex(config.static_mask_cluster) + " and " +
                     hex(config.static_mask_shared) + "; trailer goldens " + hex(expected.golden_cluster) + " and " +
                     hex(expected.golden_shared) + "; model FENCE " + hex(expected.session.failed_clusters) +
                     ", seen " + hex(read_ok(test, harness, WKL_REG_FENCE)) + "; SIGNATURE model/seen:";
  for (int partition = 0; partition < model::kPartitions; ++partition)
    text += " " + std::to_string(partition) + " " + hex(expected.session.signature[partition]) + "/" +
            hex(read_ok(test, harness, WKL_REG_SIGNATURE(partition)));
  return text;
}

// Runs one session to its end and compares everything with the model
inline void run_random_stored(TestContext& test, Harness& harness, const RandomStored& session) {
  prepare_stored(harness, session);
  StoredRunOptions options;
  options.skips = !session.within_budget;
  StoredRun result;
  try {
    result = run_stored(test, harness, session.run, session.what, options);
  } catch (const TestFailure& failure) {
    test.fail(std::string(failure.what()) + "; " + describe_outcome(test, harness, session));
  }
  check_reads(test, harness, session.run, session.what);
  test.note(session.what + ": result " + std::to_string(result.expected.session.result) + ", " +
            std::to_string(result.end - result.start) + " cycles, " + std::to_string(result.skipped) +
            " periods skipped");
}

inline void stored_random_sessions_case(TestContext& test) {
  std::mt19937_64 random(test.seed() * 0x5A4D0 + 25);
  Harness harness(test, env::uniform_setup(8));
  harness.reset();
  StoredCases log(test, harness);
  for (int index = 0; index < 8; ++index) log.run([&] {
    RandomStoredOptions options;
    options.within_budget = index % 3 == 0;
    const RandomStored session = random_stored(test, random, "session " + std::to_string(index), options);
    run_random_stored(test, harness, session);
  });
  log.finish();
}

// The image faults, and the faults of the bus and the block, that one session can take
enum class StoredFault {
  kHeader,
  kMaskBit,
  kRecordNumber,
  kTrailer,
  kErrorResponse,
  kBusReset,
  kCoreReset,
  kAbort,
};

inline const char* fault_name(StoredFault fault) {
  static const char* names[] = {"a bad header field", "a flipped mask bit",  "a wrong record number",
                                "a corrupted trailer", "an error response",  "a bus reset",
                                "a core reset",        "an abort"};
  return names[int(fault)];
}

// A field of the header or of the registers that the header check refuses
inline std::string break_header(StoredCase& run, std::mt19937_64& random) {
  std::vector<uint64_t>& words = run.image.words;
  switch (random() % 9) {
    case 0:
      words[0] ^= 1ull << (random() % 32);
      return "identifier";
    case 1:
      words[0] ^= uint64_t(draw(random, 1, 0xFFFF)) << 32;
      return "version";
    case 2: {
      // A reserved bit of word 0, 1, 2 or 3, of a window entry or of words 13 to 15
      static const std::pair<int, int> reserved[] = {{0, 48}, {1, 31}, {1, 34}, {2, 17}, {2, 49}, {3, 60},
                                                     {5, 24}, {8, 56}, {13, 0}, {15, 60}};
      const auto& [word, bit] = reserved[random() % 10];
      words[size_t(word)] ^= 1ull << (bit + int(random() % 4));
      return "reserved bit of word " + std::to_string(word);
    }
    case 3:
      words[1] = (words[1] & ~(0xFull << 24)) | (uint64_t(random() % 4) << 24);
      return "I below 4";
    case 4:
      words[1] = (words[1] & ~(0x7ull << 28)) | (uint64_t(draw(random, 5, 7)) << 28);
      return "E above 4";
    case 5:
      run.window.size = run.image.bytes() - 8 * draw(random, 1, 3);
      return "IMAGE_SIZE below the image";
    case 6:
      run.config.capture_enable ^= 1u << (random() % 17);
      return "CAPTURE_ENABLE differing";
    case 7:
      run.config.static_mask_cluster ^= 1ull << (random() % 60);
      return "a cluster static mask bit differing";
    default: {
      uint32_t& window = run.config.windows[random() % model::kWindows];
      window ^= 1u << (random() % 24);
      return "a window entry differing";
    }
  }
}

// Beat count and delay after which a timed fault is applied, always with at least eight
// beats of the image still to come, so that the session is in HEADER to CHECK
struct FaultMoment {
  uint64_t beat = 0;
  uint64_t delay = 0;
  bool owed = false;
};

inline void step_to_moment(TestContext& test, Harness& harness, const RandomStored& session, const FaultMoment& moment) {
  const uint64_t total = session.run.image.words.size();
  uint64_t armed = 0;
  const bool reached = harness.step_until(
      [&](const Harness& h) {
        const uint64_t beats = harness.axi().beats().size();
        if (moment.owed && harness.axi().beats_owed() == 0) return false;
        if (beats + 8 >= total) return true;
        if (beats < moment.beat) return false;
        if (!armed) armed = h.cycle();
        return h.cycle() >= armed + moment.delay;
      },
      stored_cycle_bound(session.run, uint64_t(session.memory.latency)));
  if (!reached) test.fail(session.what + ": the fault's moment never came");
}

// What a session aborted before any cluster could fail leaves behind. The signatures
// depend on the abort cycle and are not compared.
inline void check_aborted(TestContext& test, Harness& harness, const RandomStored& session, const StoredCounters& before,
                          uint32_t errors, StoredCause cause, uint64_t bad, int header_ok, const std::string& what) {
  const uint32_t status = read_ok(test, harness, WKL_REG_STATUS);
  test.check(!(status & WKL_STATUS_BUSY_MASK), what + ": STATUS.BUSY");
  test.check_eq(status_result(status), uint32_t(WKL_RESULT_ABORTED), what + ": STATUS.RESULT");
  test.check((status & kStatusStored) != 0, what + ": STATUS.STORED");
  const uint32_t error = read_ok(test, harness, WKL_REG_ERROR);
  test.check_eq(error & kStoredErrorClasses, errors, what + ": ERROR");
  test.check_eq(harness.ports().alarm, error & kStoredErrorClasses, what + ": lbist_soc_alarm against ERROR");
  const uint32_t image_status = read_ok(test, harness, kRegImageStatus);
  test.check_eq(image_status & kImageStatusCause, uint32_t(cause), what + ": IMAGE_STATUS.CAUSE");
  if (header_ok >= 0)
    test.check_eq((image_status & kImageStatusHeaderOk) != 0, header_ok == 1, what + ": IMAGE_STATUS.HEADER_OK");
  test.check_eq(bad_address(test, harness), bad, what + ": IMAGE_BAD_ADDR");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), before.run + 1, what + ": COUNT_RUN");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), before.fail, what + ": COUNT_FAIL");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), before.abort + 1, what + ": COUNT_ABORT");
  test.check_eq(read_ok(test, harness, WKL_REG_FENCE), 0u, what + ": FENCE");
  test.check_eq(harness.ports().fence, 0u, what + ": lbist_soc_fence");
  test.check_eq(read_ok(test, harness, WKL_REG_FAIL_STATUS) & WKL_FAIL_STATUS_COUNT_MASK, 0u, what + ": fail entries");
  for (int cluster = 0; cluster < model::kClusters; ++cluster)
    test.check_eq(read_ok(test, harness, WKL_REG_FIRST_FAIL(cluster)), 0u, what + ": FIRST_FAIL" + std::to_string(cluster));
  test.check((read_ok(test, harness, WKL_REG_IRQ_STATUS) & WKL_IRQ_STATUS_DONE_MASK) != 0, what + ": IRQ_STATUS.DONE");
  test.check(harness.accel().functional_safe(), what + ": not functional-safe after the session");
  (void)session;
}

// HEADER_OK as the beats read so far fix it: clear before the sixteenth header beat,
// set once a data beat has been read, and open in between
inline int header_ok_from_beats(uint64_t beats) {
  if (beats < 16) return 0;
  if (beats > 16) return 1;
  return -1;
}

// One session with an image fault that the model predicts in full
inline void run_image_fault(TestContext& test, Harness& harness, RandomStored& session, StoredFault fault,
                            std::mt19937_64& random) {
  StoredCase& run = session.run;
  StoredImage& image = run.image;
  const uint64_t patterns = image.header.patterns;
  std::string detail;
  switch (fault) {
    case StoredFault::kHeader:
      detail = break_header(run, random);
      break;
    case StoredFault::kMaskBit: {
      const uint64_t record = random() % (patterns + 1);
      const uint32_t word = uint32_t(random() % (2 * image.header.mask_entries));
      const uint64_t at = image.record_index(record, image.mask_offset(word));
      image.set_channel(at, uint16_t(image.channel(at) ^ (1u << (random() % 16))));
      image.seal_crc();
      detail = "record " + std::to_string(record) + ", mask word " + std::to_string(word);
      break;
    }
    case StoredFault::kRecordNumber: {
      const uint64_t record = random() % (patterns + 1);
      const uint16_t number = uint16_t(record + draw(random, 1, 0xFFFF));
      image.set_channel(image.record_index(record, 0), number);
      // With a check word over the wrong number too, or without
      if (random() % 2) {
        std::vector<uint16_t> covered{number};
        for (uint32_t word = 0; word < 2 * image.header.mask_entries; ++word)
          covered.push_back(image.channel(image.record_index(record, image.mask_offset(word))));
        image.set_channel(image.record_index(record, image.check_offset()), model::stored_check_word(covered));
      }
      image.seal_crc();
      detail = "number " + std::to_string(number) + " in record " + std::to_string(record);
      break;
    }
    default: {
      const uint64_t trailer = image.trailer();
      switch (random() % 3) {
        case 0:
          image.words[trailer] ^= 1ull << (random() % 64);
          image.seal_crc();
          detail = "golden bit, CRC resealed";
          break;
        case 1:
          image.words[trailer] ^= 1ull << (random() % 64);
          detail = "golden bit, CRC kept";
          break;
        default:
          image.words[trailer + 1] ^= 1ull << (random() % 32);
          detail = "CRC bit";
          break;
      }
      break;
    }
  }
  const std::string what = session.what + ", " + fault_name(fault) + " (" + detail + ")";
  prepare_stored(harness, session);
  const StoredPrediction expected = predict_stored(run, harness.setup());
  if (fault == StoredFault::kHeader) test.check(expected.header_check != StoredCause::kNone, what + ": model accepts the header");
  if (fault == StoredFault::kMaskBit || fault == StoredFault::kRecordNumber)
    test.check(expected.bad_record >= 0, what + ": model finds no bad record");
  const uint64_t requests = harness.accel().requests();
  StoredRunOptions options;
  options.skips = !session.within_budget;
  const StoredRun result = run_stored(test, harness, run, what, options);
  if (fault == StoredFault::kHeader) {
    test.check_eq(harness.accel().requests(), requests, what + ": the accelerator was requested");
    for (const AxiBurstRecord& burst : harness.axi().bursts())
      test.check(burst.addr + 8 * uint64_t(burst.beats) <= run.window.base + 128, what + ": a burst past the header");
  }
  StoredCause cause = expected.header_check;
  if (cause == StoredCause::kNone) cause = expected.record_cause;
  if (cause == StoredCause::kNone && !expected.crc_ok) cause = StoredCause::kCrc;
  // A bad record aborts with bursts still owed, and the next stored-pattern start is
  // refused until they have drained
  wait_drained(test, harness, 40000);
  test.note(what + ": result " + std::to_string(result.expected.session.result) + ", cause " +
            std::to_string(int(cause)));
}

// One session with a fault of the bus or the block at a random moment
inline void run_timed_fault(TestContext& test, Harness& harness, RandomStored& session, StoredFault fault,
                            std::mt19937_64& random, bool pin = false) {
  const StoredCase& run = session.run;
  const uint64_t total = run.image.words.size();
  std::string what = session.what + ", " + fault_name(fault);
  prepare_stored(harness, session);
  program_stored(test, harness, run);
  clear_outcome(test, harness);
  const StoredCounters before = stored_counters(test, harness);
  const uint64_t requests = harness.accel().requests();

  if (fault == StoredFault::kErrorResponse) {
    const uint64_t word = random() % total;
    const uint8_t resp = random() % 2 ? kAxiSlverr : kAxiDecerr;
    const uint64_t addr = run.window.base + 8 * word;
    harness.axi().set_error(addr, resp);
    what += " on word " + std::to_string(word);
    uint64_t error_edge = 0;
    size_t seen = 0;
    const int callback = harness.add_callback([&](Harness& h) {
      const auto& beats = h.axi().beats();
      for (; seen < beats.size(); ++seen)
        if (beats[seen].addr == addr && !error_edge) error_edge = h.cycle();
    });
    start_stored(test, harness);
    wait_idle(test, harness, stored_cycle_bound(run, uint64_t(session.memory.latency)));
    harness.step(4);
    harness.remove_callback(callback);
    test.check(error_edge != 0, what + ": the erroring beat was never read");
    check_aborted(test, harness, session, before, kStoredErrorImage | kStoredErrorAbort,
                  resp == kAxiSlverr ? StoredCause::kSlverr : StoredCause::kDecerr, addr, word < 16 ? 0 : 1, what);
    if (word < 16) {
      test.check_eq(harness.accel().requests(), requests, what + ": the accelerator was requested");
    } else {
      test.check(harness.accel().safe_since() <= error_edge + kStoredSafeBound,
                 what + ": functional-safe " + std::to_string(harness.accel().safe_since() - error_edge) +
                     " cycles after the erroring beat");
    }
    harness.axi().clear_all_errors();
  }

  FaultMoment moment;
  moment.beat = random() % (total - 8);
  moment.delay = random() % 600;
  moment.owed = fault == StoredFault::kCoreReset;

  if (fault == StoredFault::kBusReset) {
    start_stored(test, harness);
    step_to_moment(test, harness, session, moment);
    const uint64_t beats = harness.axi().beats().size();
    harness.set_bus_reset(true);
    const uint64_t asserted = harness.cycle();
    what += " after " + std::to_string(beats) + " beats";
    harness.step(draw(random, 1, 60));
    test.check((read_ok(test, harness, kRegImageStatus) & kImageStatusBusReset) != 0, what + ": BUS_RESET low");
    test.check(!(read_ok(test, harness, WKL_REG_STATUS) & kStatusStoredAllowed), what + ": STORED_ALLOWED in bus reset");
    wait_idle(test, harness, 4000);
    harness.step(2);
    harness.set_bus_reset(false);
    harness.step(4);
    check_aborted(test, harness, session, before, kStoredErrorImage | kStoredErrorAbort, StoredCause::kBusReset, 0,
                  header_ok_from_beats(beats), what);
    const uint64_t safe_after = harness.accel().safe_since() - std::min(harness.accel().safe_since(), asserted + 1);
    test.check(safe_after <= kStoredSafeBound,
               what + ": functional-safe " + std::to_string(safe_after) + " cycles after the bus reset");
  }

  if (fault == StoredFault::kAbort) {
    start_stored(test, harness);
    step_to_moment(test, harness, session, moment);
    uint64_t abort_edge = 0;
    if (pin) {
      // The pin passes a two-flop synchronizer
      harness.set_abort_pin(true);
      harness.step(2);
      abort_edge = harness.cycle();
    } else {
      ApbHandle abort = harness.queue_write(WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
      harness.wait(abort);
      test.check(!abort->error, what + ": CTRL.ABORT failed");
      abort_edge = abort->serve_edge;
    }
    const uint64_t beats = harness.axi().beats().size();
    what += std::string(pin ? " from the pin" : " from CTRL.ABORT") + " after " + std::to_string(beats) + " beats";
    const uint64_t end = wait_idle(test, harness, 4000);
    harness.step(4);
    harness.set_abort_pin(false);
    harness.step(4);
    check_aborted(test, harness, session, before, kStoredErrorAbort, StoredCause::kNone, 0, header_ok_from_beats(beats),
                  what);
    const uint64_t safe_after = harness.accel().safe_since() - std::min(harness.accel().safe_since(), abort_edge);
    test.check(safe_after <= kStoredSafeBound,
               what + ": functional-safe " + std::to_string(safe_after) + " cycles after the abort");
    if (beats < 16 && !pin) {
      test.check_eq(harness.accel().requests(), requests, what + ": the accelerator was requested");
      test.check(end <= abort_edge + 4, what + ": BUSY fell " + std::to_string(end - abort_edge) +
                                                 " cycles after an abort in HEADER");
    }
  }

  if (fault == StoredFault::kCoreReset) {
    start_stored(test, harness);
    step_to_moment(test, harness, session, moment);
    what += " with " + std::to_string(harness.axi().beats_owed()) + " beats owed";
    harness.set_reset(true);
    harness.step(draw(random, 1, 8));
    harness.set_reset(false);
    harness.step(3);
    const int owed = harness.axi().beats_owed();
    const uint32_t image_status = read_ok(test, harness, kRegImageStatus);
    if (owed >= 4) test.check((image_status & kImageStatusDrain) != 0, what + ": IMAGE_STATUS.DRAIN low with beats owed");
    test.check_eq(image_status & (kImageStatusCause | kImageStatusHeaderOk), 0u, what + ": IMAGE_STATUS after reset");
    test.check_eq(read_ok(test, harness, kRegSkipPeriods), 0u, what + ": SKIP_PERIODS after reset");
    test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 0u, what + ": COUNT_RUN after reset");
    test.check(!harness.ports().busy, what + ": busy after reset");
    if (harness.axi().beats_owed() >= 8)
      test.check(!try_start_stored(harness), what + ": a stored-pattern start was accepted with beats owed");
  }

  wait_drained(test, harness, 40000);
  harness.axi().check(test);
  check_accelerator(test, harness);
  test.note(what);
}

// Each fault in a random order, twice, and after each a clean session that must match
// the model, so that nothing of the faulty session leaks into the next
inline void stored_random_errors_case(TestContext& test) {
  std::mt19937_64 random(test.seed() * 0xE5A0 + 25);
  Harness harness(test, env::uniform_setup(8));
  harness.set_apb_max_gap(0);
  harness.reset();
  std::vector<StoredFault> faults;
  for (int round = 0; round < 2; ++round) {
    std::vector<StoredFault> order;
    for (int fault = 0; fault <= int(StoredFault::kAbort); ++fault) order.push_back(StoredFault(fault));
    std::shuffle(order.begin(), order.end(), random);
    faults.insert(faults.end(), order.begin(), order.end());
  }

  StoredCases log(test, harness);
  for (size_t index = 0; index < faults.size(); ++index) {
    const StoredFault fault = faults[index];
    log.run([&] {
      const bool timed = fault >= StoredFault::kErrorResponse;
      RandomStoredOptions options;
      options.within_budget = random() % 3 == 0;
      options.clean_clusters = timed;
      options.allow_unknown = !timed;
      options.min_entries = fault == StoredFault::kMaskBit ? 1 : 0;
      RandomStored session = random_stored(test, random, "fault " + std::to_string(index), options);
      // The first round aborts from CTRL.ABORT and the second from the pin
      if (timed)
        run_timed_fault(test, harness, session, fault, random, index >= faults.size() / 2);
      else
        run_image_fault(test, harness, session, fault, random);
    });
    log.run([&] {
      const RandomStored clean = random_stored(test, random, "clean session after fault " + std::to_string(index));
      run_random_stored(test, harness, clean);
    });
  }
  log.finish();
}

}  // namespace wkl::tests
