// Shift period and capture window timing at the partition ports

#include "Vwkl_lbist_insys.h"
#include "session_util.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

struct EdgeRecord {
  uint64_t cycle = 0;
  uint32_t pulse = 0;
  uint32_t se_before = 0;
  uint32_t se = 0;
  uint32_t macro_hold = 0;
  uint32_t force = 0;
  uint64_t scan_in = 0;  // hash of lbist_chain_scan_in after the edge
};

uint64_t scan_in_hash(Harness& harness) {
  uint64_t hash = 0xcbf29ce484222325ULL;
  for (int word = 0; word < env::kChains / 32; ++word) {
    hash ^= harness.dut().lbist_chain_scan_in[word];
    hash *= 0x100000001b3ULL;
  }
  return hash;
}

void check_timing(TestContext& test, const Config& config, uint64_t seed) {
  const uint32_t all = 0x1FFFF;
  env::ChainSetup setup = env::uniform_setup(int(config.shift_length));
  Harness harness(test, setup);
  harness.reset();
  Config run = config;
  Session expected = predict_passing(test, run, setup);

  std::vector<EdgeRecord> edges;
  int callback = harness.add_callback([&](Harness& h) {
    if (!h.ports().busy) return;
    const PortSnapshot& ports = h.ports();
    edges.push_back({ports.cycle, ports.part_pulse, ports.part_se_before, ports.part_se, ports.part_macro_hold,
                     ports.pe_clk_force, scan_in_hash(h)});
  });
  run_session(test, harness, run);
  harness.remove_callback(callback);
  check_session(test, harness, expected);

  const int settle = int(std::min<uint32_t>(std::max<uint32_t>(config.settle & 0x1F, 1), 20));
  const int length = int(config.shift_length);
  const bool single = config.single_pulse;
  const std::string name = "settle " + std::to_string(settle) + (single ? " single pulse" : " launch-capture") +
                           " seed " + std::to_string(seed);

  // Shift pulses and their passes
  std::vector<size_t> shifts;
  for (size_t index = 0; index < edges.size(); ++index) {
    if (edges[index].pulse & edges[index].se_before & 1) shifts.push_back(index);
  }
  test.check_eq(shifts.size(), size_t(config.patterns + 1) * length, name + ": shift pulses");
  for (size_t index : shifts) {
    test.check_eq(edges[index].pulse, all, name + ": shift pulse not on every partition");
    test.check(index >= 2 && index + 1 < edges.size(), name + ": shift pulse at the edge of the record");
    for (size_t other = index - 2; other <= index + 1; ++other) {
      if (edges[other].scan_in != edges[index].scan_in) {
        test.fail(name + ": scan-in changed within two cycles of the shift pulse at cycle " +
                  std::to_string(edges[index].cycle));
      }
    }
  }

  for (uint32_t pass = 0; pass <= config.patterns; ++pass) {
    // Shift period inside a pass, PE force on while shifting
    for (int cycle = 1; cycle < length; ++cycle) {
      size_t previous = shifts[pass * length + cycle - 1];
      size_t current = shifts[pass * length + cycle];
      test.check_eq(edges[current].cycle - edges[previous].cycle, uint64_t(4), name + ": shift period");
      for (size_t index = previous + 1; index < current; ++index) {
        test.check_eq(edges[index].pulse, 0u, name + ": pulse between shift pulses");
      }
      test.check_eq(edges[previous + 2].force, 0xFFFFu, name + ": PE clock force while shifting");
      test.check_eq(edges[previous + 2].macro_hold, 0u, name + ": macro hold while shifting");
    }
    if (pass == config.patterns) break;

    // Capture window after the pass
    size_t last = shifts[pass * length + length - 1];
    size_t next = shifts[(pass + 1) * length];
    const uint64_t p = edges[last].cycle;
    const std::string window = name + ", window after pass " + std::to_string(pass);
    test.check_eq(edges[next].cycle - p, uint64_t(single ? 2 + 2 * settle : 3 + 2 * settle),
                  window + ": first shift pulse of the next pass");
    uint64_t se_rise = 0;
    for (size_t index = last + 1; index < next; ++index) {
      const EdgeRecord& edge = edges[index];
      uint64_t offset = edge.cycle - p;
      uint32_t pulses = 0;
      if (offset == uint64_t(1 + settle)) pulses = config.capture_enable & all;
      if (!single && offset == uint64_t(2 + settle)) pulses = config.capture_enable & all;
      test.check_eq(edge.pulse, pulses, window + ": pulses at P + " + std::to_string(offset));
      if (offset == 1) test.check_eq(edge.se, 0u, window + ": scan enable at P + 1");
      if (se_rise == 0 && offset > 1 && edge.se == all) se_rise = offset;
      if (offset >= 2 && offset <= uint64_t(settle)) {
        test.check_eq(edge.force, config.pe_force_capture ? 0xFFFFu : 0u, window + ": PE clock force in capture");
      }
      if (offset >= 1 && offset < uint64_t(single ? 2 + settle : 3 + settle)) {
        test.check_eq(edge.macro_hold, config.macro_bound & all, window + ": macro hold");
      }
    }
    test.check_eq(se_rise, uint64_t(single ? 2 + settle : 3 + settle), window + ": scan enable rise");
  }
  check_accelerator(test, harness);
}

}  // namespace

// Capture windows at several settle values, in both capture modes, with partial capture,
// macro-bound and PE-force settings
WKL_TEST(timing_capture_window) {
  std::mt19937_64 random(test.seed() + 5);
  const uint32_t settles[] = {8, 1, 20, 3};
  for (int index = 0; index < 4; ++index) {
    Config config = small_config(random(), 4, 6);
    config.settle = settles[index];
    config.single_pulse = index % 2 == 1;
    config.pe_force_capture = index >= 2;
    config.capture_enable = index == 0 ? 0x1FFFF : uint32_t(random() & 0x1FFFF) | 1;
    config.macro_bound = index == 0 ? 0x1FFFF : uint32_t(random() & 0x1FFFF);
    check_timing(test, config, index);
  }
}
