// Mask stream, unknown values and the output channel compactor in compressed sessions

#include "comp_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// Mask-stream entries that cover the unload cycle of every X cell, placed in frames
// first_pass to N. Bits 31 to 24 carry junk, which the block must ignore.
void mask_x_cells(const CompConfig& config, const env::ChainSetup& setup, std::vector<uint16_t>& words,
                  int first_pass) {
  std::vector<uint32_t> entries;
  for (const env::Cell& cell : setup.cluster_x) entries.push_back(window_entry(false, cell.chain, cell.cell, cell.cell));
  for (const env::Cell& cell : setup.shared_x) entries.push_back(window_entry(true, cell.chain, cell.cell, cell.cell));
  if (int(entries.size()) > config.entries()) throw TestFailure("more X cells than mask-stream entries");
  for (int pass = first_pass; pass <= int(config.base.patterns); ++pass) {
    for (size_t entry = 0; entry < entries.size(); ++entry)
      put_mask_entry(config, words, pass, int(entry), entries[entry] | (uint32_t(0xA5 + pass + entry) << 24));
    for (int entry = int(entries.size()); entry < config.entries(); ++entry)
      put_mask_entry(config, words, pass, entry, 0xFF000000u | (uint32_t(entry) << 8));
  }
}

CompSession predict_comp(const CompConfig& config, const env::ChainSetup& setup, const std::vector<uint16_t>& words) {
  return model::CompModel(config, setup).run(words);
}

}  // namespace

// X cells in both classes masked cycle by cycle by the stream, with the window entry
// layout, so that every channel bit is known. These tests capture with a single pulse,
// because a second pulse spreads the unknown values beyond the X cells.
WKL_HYBRID_TEST(comp_x_mask_stream) {
  env::ChainSetup setup = env::uniform_setup(16, 21);
  setup.cluster_x = {{5, 3}, {40, 12}};
  setup.shared_x = {{7, 0}, {63, 15}};
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 3, 16, 4, 5);
  config.chan_cluster_enable = 0x0005;
  config.base.single_pulse = true;
  std::vector<uint16_t> words = random_words(config, test.seed() + 1);
  test.check(unknown_channel_bits(predict_comp(config, setup, words)) != 0,
             "without the mask stream the model sees no X on the channels");
  mask_x_cells(config, setup, words, 1);
  CompRun run = run_comp_session(test, harness, config, words, "masked X");
  test.check_eq(unknown_channel_bits(run.expected), 0u, "unknown channel bits with every X masked");
  check_accelerator(test, harness);
}

// DR-02 and DR-08: one unmasked cluster-class X beside a stuck-at fault in another
// chain of one cluster. The fault shows on the channel bits that the X does not reach,
// and no MISR, fail entry or fence bit moves.
WKL_HYBRID_TEST(comp_x_unmasked_fault) {
  env::ChainSetup setup = env::uniform_setup(16, 23);
  setup.cluster_x = {{10, 4}};
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 4, 16, 1, 4);
  config.base.single_pulse = true;
  std::vector<uint16_t> words = random_words(config, test.seed() + 3);
  const CompSession clean = predict_comp(config, setup, words);

  env::ChainSetup faulty = setup;
  faulty.faults.push_back({true, 3, 22, 4, 1});
  harness.set_setup(faulty);
  const CompSession expected = predict_comp(config, faulty, words);
  test.check(unknown_channel_bits(expected) != 0, "the X does not reach the channels");
  test.check(channels_differ(clean, expected), "the fault does not reach a known channel bit");

  // SIGNATURE and FENCE read while the patterns shift
  std::vector<ApbHandle> reads;
  CompRunOptions options;
  options.on_sync = [&](Harness& h, const TesterBfm& bfm) {
    const uint64_t middle = bfm.pulse_edge(bfm.period(model::PeriodKind::kShift, 2, 8));
    reads.push_back(h.queue_read(WKL_REG_SIGNATURE(3), middle));
    reads.push_back(h.queue_read(WKL_REG_SIGNATURE(model::kShared), middle + 4));
    reads.push_back(h.queue_read(WKL_REG_FENCE, middle + 8));
    reads.push_back(h.queue_read(WKL_REG_FIRST_FAIL(3), middle + 12));
  };
  run_comp_session(test, harness, config, words, "unmasked X with a fault", options);
  for (const ApbHandle& read : reads) {
    test.check(read->done && !read->error, "read during the session failed");
    test.check_eq(read->rdata, 0u, "register " + hex(read->addr) + " during the session");
  }
  check_accelerator(test, harness);
}

// A cycle in which every chain of every partition is masked, and a session with every
// chain masked throughout, give channel words of 0 there
WKL_HYBRID_TEST(comp_all_masked) {
  env::ChainSetup setup = env::uniform_setup(10, 29);
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 3, 10, 4, 4);
  config.chan_cluster_enable = 0x0001;
  config.base.static_mask_cluster = ((1ull << 60) - 1) & ~3ull;
  config.base.static_mask_shared = ~0ull & ~0xCull;
  std::vector<uint16_t> words = random_words(config, test.seed() + 7);
  const int cycle = 5;
  const uint32_t entries[] = {window_entry(false, 0, cycle, cycle), window_entry(false, 1, cycle, cycle),
                              window_entry(true, 2, cycle, cycle), window_entry(true, 3, cycle, cycle)};
  for (int pass = 1; pass <= 3; ++pass)
    for (int entry = 0; entry < 4; ++entry) put_mask_entry(config, words, pass, entry, entries[entry]);
  CompRun run = run_comp_session(test, harness, config, words, "one cycle all masked");
  bool other_words = false;
  for (const auto& pass : run.expected.channel) {
    test.check_eq(pass[cycle], 0u, "model channel word in the masked cycle");
    for (uint16_t word : pass) other_words = other_words || word != 0;
  }
  test.check(other_words, "the unmasked chains give only zero channel words");

  config.base.static_mask_cluster = (1ull << 60) - 1;
  config.base.static_mask_shared = ~0ull;
  run = run_comp_session(test, harness, config, random_words(config, test.seed() + 8), "every cycle masked");
  for (const auto& pass : run.expected.channel)
    for (uint16_t word : pass) test.check_eq(word, 0u, "model channel word with every chain masked");
  check_accelerator(test, harness);
}

// DR-08: the last pattern's response has X cells that only the mask-only frame of
// pass N can mask. Pass N takes no word in its shift periods and loads 0.
WKL_HYBRID_TEST(comp_final_unload) {
  env::ChainSetup setup = env::uniform_setup(12, 31);
  setup.cluster_x = {{33, 7}};
  setup.shared_x = {{9, 2}};
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 2, 12, 2, 4);
  config.chan_cluster_enable = 0x0100;
  config.base.single_pulse = true;
  std::vector<uint16_t> words = random_words(config, test.seed() + 9);
  mask_x_cells(config, setup, words, 1);
  std::vector<uint16_t> unmasked_last = words;
  for (int entry = 0; entry < 2; ++entry) put_mask_entry(config, unmasked_last, 2, entry, 0);
  const CompSession without = predict_comp(config, setup, unmasked_last);
  test.check(unknown_channel_bits(without) != 0, "the final unload shows no X without its mask frame");
  for (size_t pass = 0; pass + 1 < without.channel_unknown.size(); ++pass)
    for (uint16_t bits : without.channel_unknown[pass]) test.check_eq(bits, 0u, "X outside the final unload");

  // Chain contents after the last shift pulse
  bool loaded_checked = false;
  std::string load_error;
  CompRunOptions options;
  options.on_sync = [&](Harness& h, const TesterBfm& bfm) {
    const uint64_t last = bfm.last_pulse_edge();
    h.add_callback([&, last](Harness& inner) {
      if (inner.cycle() != last || loaded_checked) return;
      loaded_checked = true;
      for (int partition = 0; partition < env::kPartitions && load_error.empty(); ++partition)
        for (int chain = 0; chain < env::chain_count(partition); ++chain)
          if (inner.chains(partition).value[chain].any())
            load_error = "partition " + std::to_string(partition) + " chain " + std::to_string(chain) +
                         " not 0 after the load of pass N";
    });
  };
  CompRun run = run_comp_session(test, harness, config, words, "mask-only frame", options);
  test.check(loaded_checked, "chains not read after the last shift pulse");
  test.check(load_error.empty(), load_error);
  test.check_eq(unknown_channel_bits(run.expected), 0u, "unknown channel bits with the final frame masked");
  check_accelerator(test, harness);
}

// R2-2: a defect at the same cell of all 16 clusters cancels with an even number of
// clusters in CHAN_CLUSTER_ENABLE and shows with an odd number
WKL_HYBRID_TEST(comp_odd_clusters) {
  env::ChainSetup setup = env::uniform_setup(12, 37);
  Harness harness(test, setup);
  harness.reset();
  auto common_defect = [&](int value) {
    env::ChainSetup common = setup;
    for (int cluster = 0; cluster < env::kClusters; ++cluster) common.faults.push_back({true, cluster, 12, 5, value});
    return common;
  };
  struct Case {
    uint32_t enable;
    bool odd;
  };
  const Case cases[] = {{0xFFFF, false}, {0x00FF, false}, {0x7FFF, true}, {0x0001, true}, {0x0700, true}};
  int index = 0;
  for (const Case& item : cases) {
    CompConfig config = comp_config(test.seed() + index, 3, 12, 1, 4);
    std::vector<uint16_t> words = random_words(config, test.seed() + 40 + index);

    // Some stimuli make the cell capture 1 in every pattern, so the stuck value is
    // flipped to 0 whenever one cluster alone would not show it
    CompConfig single = config;
    single.chan_cluster_enable = 0x0001;
    const CompSession clean = predict_comp(single, setup, words);
    int value = 1;
    if (!channels_differ(clean, predict_comp(single, common_defect(value), words))) value = 0;
    const env::ChainSetup common = common_defect(value);
    test.check(channels_differ(clean, predict_comp(single, common, words)), "common defect excited by neither value");
    harness.set_setup(common);

    config.chan_cluster_enable = item.enable;
    const bool differ = channels_differ(predict_comp(config, setup, words), predict_comp(config, common, words));
    const std::string what = "CHAN_CLUSTER_ENABLE " + hex(item.enable);
    test.check(differ == item.odd, what + (item.odd ? ": common defect not visible" : ": common defect visible"));
    run_comp_session(test, harness, config, words, what);
    ++index;
  }
  check_accelerator(test, harness);
}

// R2-5: a stuck wire into one cluster's isolation cell shows on the channels with
// ISO_OFF, and isolation stays low through the whole session. With isolation on the
// wire is not seen.
WKL_HYBRID_TEST(comp_iso_off_wire) {
  env::ChainSetup setup = env::uniform_setup(16, 41);
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 4, 16, 1, 4);
  std::vector<uint16_t> words = random_words(config, test.seed() + 11);

  // Pick the stuck value that the patterns expose
  env::ChainSetup stuck = setup;
  CompConfig off = config;
  off.iso_off = true;
  const CompSession clean_off = predict_comp(off, setup, words);
  stuck.wire_faults = {{4, 2, 1}};
  if (!channels_differ(clean_off, predict_comp(off, stuck, words))) stuck.wire_faults = {{4, 2, 0}};
  test.check(channels_differ(clean_off, predict_comp(off, stuck, words)), "the stuck wire is never exposed");
  test.check(!channels_differ(predict_comp(config, setup, words), predict_comp(config, stuck, words)),
             "the stuck wire is visible with isolation on");
  harness.set_setup(stuck);

  // Isolation off for the whole session
  AccelConfig accel = harness.accel().config();
  accel.isolation_off_allowed = true;
  harness.accel().configure(accel);
  uint64_t iso_edges = 0;
  const int monitor = harness.add_callback([&](Harness& h) {
    if (h.ports().busy && h.ports().part_iso != 0) ++iso_edges;
  });
  run_comp_session(test, harness, off, words, "ISO_OFF");
  test.check_eq(iso_edges, uint64_t(0), "edges with lbist_part_iso high in the ISO_OFF session");
  harness.remove_callback(monitor);

  // Isolation on at every test pulse, checked by the accelerator model
  accel.isolation_off_allowed = false;
  harness.accel().configure(accel);
  run_comp_session(test, harness, config, words, "isolation on");
  check_accelerator(test, harness);
}
