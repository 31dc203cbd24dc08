// Compressed sessions end to end on the tester channels

#include "comp_util.h"

using namespace wkl;
using namespace wkl::tests;

// Reset values, saturation and locking of the compressed configuration
WKL_HYBRID_TEST(comp_config_regs) {
  Harness harness(test, env::uniform_setup(4));
  harness.reset();
  test.check((read_ok(test, harness, WKL_REG_BUILD) & WKL_BUILD_HYBRID_MASK) != 0, "BUILD.HYBRID clear");
  test.check_eq(read_ok(test, harness, kRegCompCfg), 0x400u, "COMP_CFG reset value");
  test.check_eq(read_ok(test, harness, kRegChanClusterEnable), 0xFFFFu, "CHAN_CLUSTER_ENABLE reset value");

  // MASK_ENTRIES stored saturated to 4, INIT_CYCLES to 4..15
  struct Case {
    uint32_t written;
    uint32_t stored;
  };
  const Case cases[] = {{0xFFFFFFFFu, 0xF13u}, {0x0000021Du, 0x411u}, {0x00000E0Cu, 0xE0Cu},
                        {0x00000000u, 0x400u}, {0x00000502u, 0x502u}, {0x00000F18u, 0xF10u}};
  for (const Case& item : cases) {
    write_ok(test, harness, kRegCompCfg, item.written);
    test.check_eq(read_ok(test, harness, kRegCompCfg), item.stored, "COMP_CFG after writing " + hex(item.written));
  }
  write_ok(test, harness, kRegChanClusterEnable, 0xFFFF1234u);
  test.check_eq(read_ok(test, harness, kRegChanClusterEnable), 0x1234u, "CHAN_CLUSTER_ENABLE width");

  // Both are locked while a compressed session waits in SYNC
  CompConfig config = comp_config(test.seed(), 1, 4);
  program_comp(test, harness, config);
  start_session(test, harness);
  test.check(harness.step_until([](const Harness& h) { return h.ports().part_se != 0; }, 2000),
             "scan enable never rose");
  harness.step(20);
  test.check_eq(status_phase(read_ok(test, harness, WKL_REG_STATUS)), kPhaseSync, "STATUS.PHASE before the start word");
  test.check(harness.write(kRegCompCfg, 0x0), "COMP_CFG write in SYNC not refused");
  test.check(harness.write(kRegChanClusterEnable, 0x1), "CHAN_CLUSTER_ENABLE write in SYNC not refused");
  test.check_eq(read_ok(test, harness, kRegCompCfg), config.comp_cfg(), "COMP_CFG after the refused write");
  write_ok(test, harness, WKL_REG_CTRL, WKL_CTRL_ABORT_MASK);
  wait_idle(test, harness, 5000);
  check_accelerator(test, harness);
}

// Random channel words through several small configurations, every output word
// compared with the model
WKL_HYBRID_TEST(comp_patterns) {
  env::ChainSetup setup = env::uniform_setup(16, 5);
  Harness harness(test, setup);
  harness.reset();
  struct Case {
    uint32_t patterns, entries, init, chan_enable, capture_enable;
    bool single_pulse;
  };
  const Case cases[] = {
      {3, 1, 4, 0xFFFF, 0x1FFFF, false}, {2, 2, 6, 0x0007, 0x1FFFF, false}, {4, 0, 4, 0x0001, 0x1F0F0, true},
      {2, 4, 15, 0x8421, 0x0FFFF, false}, {1, 3, 9, 0x7FFF, 0x1FFFF, false},
  };
  uint64_t words = 0;
  int index = 0;
  for (const Case& item : cases) {
    CompConfig config = comp_config(test.seed() + index, item.patterns, 16, item.entries, item.init);
    config.chan_cluster_enable = item.chan_enable;
    config.base.capture_enable = item.capture_enable;
    config.base.single_pulse = item.single_pulse;
    const std::string what = "case " + std::to_string(index);
    CompRun run = run_comp_session(test, harness, config, random_words(config, test.seed() * 31 + index), what);
    test.check(unknown_channel_bits(run.expected) == 0, what + ": model has unknown channel bits");
    words += run.words_compared;
    ++index;
  }
  check_accelerator(test, harness);
  test.note(std::to_string(words) + " channel words compared");
}

// One end-to-end session at the full shift length
WKL_HYBRID_TEST(comp_full_length) {
  env::ChainSetup setup = env::uniform_setup(256, 11);
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 3, 256, 2, 4);
  config.chan_cluster_enable = 0x0421;
  CompRun run = run_comp_session(test, harness, config, random_words(config, test.seed()), "L 256");
  check_accelerator(test, harness);
  test.note(std::to_string(run.words_compared) + " channel words compared");
}

// Chains of different lengths, the longest setting L
WKL_HYBRID_TEST(comp_unequal_lengths) {
  env::ChainSetup setup = env::random_setup(test.seed() * 7 + 1, 24, 0);
  Harness harness(test, setup);
  harness.reset();
  CompConfig config = comp_config(test.seed(), 3, uint32_t(env::longest_chain(setup)), 1, 5);
  config.chan_cluster_enable = 0x0013;
  run_comp_session(test, harness, config, random_words(config, test.seed() + 2), "unequal lengths");
  check_accelerator(test, harness);
}

// Unequal lengths with no mask entries, where pass N opens with its capture periods and
// the short chains unload the stimulus of pass N, which must be 0
WKL_HYBRID_TEST(comp_unequal_lengths_no_mask) {
  env::ChainSetup setup = env::random_setup(test.seed() * 13 + 5, 24, 0);
  Harness harness(test, setup);
  harness.reset();
  const uint32_t settles[] = {1, 8};
  int index = 0;
  for (uint32_t settle : settles) {
    for (bool single : {false, true}) {
      CompConfig config = comp_config(test.seed() + index, 2, uint32_t(env::longest_chain(setup)), 0, 4, settle);
      config.base.single_pulse = single;
      config.chan_cluster_enable = 0x0013;
      const std::string what = "E 0, settle " + std::to_string(settle) + (single ? " single pulse" : " launch-capture");
      run_comp_session(test, harness, config, random_words(config, test.seed() + 200 + index), what);
      ++index;
    }
  }
  check_accelerator(test, harness);
}

// The channel grid holds at settle 1, 8 and 20 in both capture modes, whatever the
// delay of the start word and the TCK phase
WKL_HYBRID_TEST(comp_settle) {
  env::ChainSetup setup = env::uniform_setup(8, 3);
  Harness harness(test, setup);
  harness.reset();
  const uint32_t settles[] = {1, 8, 20};
  int index = 0;
  for (uint32_t settle : settles) {
    for (bool single : {false, true}) {
      CompConfig config = comp_config(test.seed() + index, 3, 8, 1, 4, settle);
      config.base.single_pulse = single;
      config.chan_cluster_enable = 0x0001;
      TckConfig tck;
      tck.first_edge_ps = 1 + uint64_t(index) * 3271;
      harness.set_tck(tck);
      CompRunOptions options;
      options.sync_delay = uint64_t(index % 4);
      const std::string what = "settle " + std::to_string(settle) + (single ? " single pulse" : " launch-capture");
      run_comp_session(test, harness, config, random_words(config, test.seed() + 100 + index), what, options);
      ++index;
    }
  }
  check_accelerator(test, harness);
}

// H-04: LBIST, compressed and LBIST sessions in a row. The compressed session neither
// fails on the goldens of the LBIST session nor changes the fence, errors or fail count.
WKL_HYBRID_TEST(comp_lbist_mix) {
  env::ChainSetup setup = env::uniform_setup(12, 9);
  Harness harness(test, setup);
  harness.reset();
  Config lbist = small_config(test.seed(), 6, 12);
  Session expected = predict_passing(test, lbist, setup);

  // LBIST that passes
  write_ok(test, harness, kRegCompCfg, 0);
  run_session(test, harness, lbist);
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 1u, "COUNT_RUN after the first LBIST session");

  // Compressed with the same goldens in place
  CompConfig config = comp_config(test.seed(), 2, 12, 1, 4);
  config.base.golden_cluster = lbist.golden_cluster;
  config.base.golden_shared = lbist.golden_shared;
  config.base.seeds = lbist.seeds;
  run_comp_session(test, harness, config, random_words(config, test.seed() + 5), "compressed after LBIST");

  // LBIST again, which must pass with the same signatures
  write_ok(test, harness, kRegCompCfg, 0);
  run_session(test, harness, lbist);
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 3u, "COUNT_RUN after three sessions");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), 0u, "COUNT_FAIL after three sessions");

  // A failing LBIST session fences a cluster, and a compressed session leaves that alone
  harness.add_fault({true, 6, 17, 3, 1});
  Session failing = predict(lbist, harness.setup());
  test.check(failing.result == model::kResultFail && (failing.failed_clusters & (1u << 6)),
             "the fault in cluster 6 is not seen by the LBIST model");
  run_session(test, harness, lbist);
  check_session(test, harness, failing, {true, false, false, true});
  const Snapshot fenced = take_snapshot(test, harness);
  test.check((fenced.fence & (1u << 6)) && (fenced.error & WKL_ERROR_SIGNATURE_MASK) && fenced.fail == 1,
             "failing LBIST session did not fence cluster 6, set ERROR.SIGNATURE and count a fail");
  run_comp_session(test, harness, config, random_words(config, test.seed() + 6), "compressed after a fail");

  // Cleared and fixed, LBIST passes again
  harness.clear_faults();
  write_ok(test, harness, WKL_REG_ERROR, WKL_ERROR_ALL_MASK);
  write_ok(test, harness, WKL_REG_FENCE, 0xFFFF);
  write_ok(test, harness, kRegCompCfg, 0);
  run_session(test, harness, lbist);
  check_session(test, harness, expected);
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_RUN), 6u, "COUNT_RUN after six sessions");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_FAIL), 1u, "COUNT_FAIL after six sessions");
  test.check_eq(read_ok(test, harness, WKL_REG_COUNT_ABORT), 0u, "COUNT_ABORT after six sessions");
  check_accelerator(test, harness);
}
