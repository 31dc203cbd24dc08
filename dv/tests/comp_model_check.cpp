// The compressed-session model against a plain cycle-by-cycle simulation

#include "comp_util.h"
#include "wkl_tables.h"

using namespace wkl;
using namespace wkl::tests;

namespace {

// One session shifted cycle by cycle through every partition's chains. It shares only
// the capture function with the model, and walks the frames by their counts.
struct CycleReference {
  const CompConfig& config;
  const env::ChainSetup& setup;
  std::array<uint64_t, 64> column{};

  CycleReference(const CompConfig& c, const env::ChainSetup& s) : config(c), setup(s) {
    for (int row = 0; row < 64; ++row)
      for (int bit = 0; bit < 64; ++bit)
        if ((tables::PRPG_NEXT_MASK[row] >> bit) & 1) column[bit] |= 1ull << row;
  }

  uint64_t step(uint64_t state, uint16_t word) const {
    uint64_t next = 0;
    for (int bit = 0; bit < 64; ++bit)
      if ((state >> bit) & 1) next ^= column[bit];
    for (int channel = 0; channel < 16; ++channel)
      if ((word >> channel) & 1) next ^= 1ull << tables::PRPG_INJECT_STAGE[channel];
    return next;
  }

  static bool output(uint64_t state, uint64_t mask) {
    bool bit = false;
    for (int index = 0; index < 64; ++index)
      if (((mask >> index) & 1) && ((state >> index) & 1)) bit = !bit;
    return bit;
  }

  static bool covers(uint32_t entry, bool shared, int chain, int cycle) {
    if (!(entry & 1) || (((entry >> 1) & 1) != uint32_t(shared)) || int((entry >> 2) & 0x3F) != chain) return false;
    return int((entry >> 8) & 0xFF) <= cycle && cycle <= int((entry >> 16) & 0xFF);
  }

  // Returns the number of periods
  size_t run(const std::vector<uint16_t>& words, std::vector<std::vector<uint16_t>>& channel,
             std::vector<std::vector<uint16_t>>& unknown) const {
    const int patterns = int(config.base.patterns);
    const int length = int(config.base.shift_length);
    const int entries = std::min<int>(int(config.mask_entries & 7), 4);
    const int init = std::clamp<int>(int(config.init_cycles & 15), 4, 15);
    const int settle = std::clamp<int>(int(config.base.settle & 31), 1, 20);
    const int capture_periods = (2 * settle + 2) / 4;
    std::array<env::PartitionState, env::kPartitions> state;
    for (auto& partition : state) partition.reset();
    size_t m = 1;
    auto next_word = [&]() {
      const uint16_t word = m < words.size() ? words[m] : 0;
      ++m;
      return word;
    };

    for (int pass = 0; pass <= patterns; ++pass) {
      if (pass > 0) m += size_t(capture_periods);
      std::vector<uint32_t> stream;
      for (int entry = 0; entry < entries; ++entry) {
        const uint32_t low = next_word();
        const uint32_t high = next_word();
        stream.push_back(low | (high << 16));
      }
      uint64_t x = 0;
      if (pass < patterns)
        for (int count = 0; count < init; ++count) x = step(x, next_word());

      std::vector<uint16_t> pass_channel(length), pass_unknown(length);
      for (int cycle = 0; cycle < length; ++cycle) {
        uint16_t word = 0;
        if (pass < patterns)
          word = next_word();
        else
          ++m;
        std::array<bool, env::kSharedChains> cluster_in{}, shared_in{};
        for (int chain = 0; chain < env::kSharedChains; ++chain) {
          if (chain < env::kClusterChains) cluster_in[chain] = output(x, tables::PS_CLUSTER_MASK[chain]);
          shared_in[chain] = output(x, tables::PS_SHARED_MASK[chain]);
        }
        if (pass < patterns) x = step(x, word);

        // Observe cell 0, mask and compact
        uint16_t out = 0, out_unknown = 0;
        for (int partition = 0; partition < env::kPartitions; ++partition) {
          const bool shared = partition == env::kSharedPartition;
          if (!shared && !((config.chan_cluster_enable >> partition) & 1)) continue;
          for (int chain = 0; chain < env::chain_count(partition); ++chain) {
            bool masked = shared ? ((config.base.static_mask_shared >> chain) & 1)
                                 : ((config.base.static_mask_cluster >> chain) & 1);
            for (uint32_t entry : config.base.windows) masked = masked || covers(entry, shared, chain, cycle);
            for (uint32_t entry : stream) masked = masked || covers(entry, shared, chain, cycle);
            if (masked) continue;
            const uint16_t columns =
                shared ? tables::COMPACTOR_SHARED_COLUMN[chain] : tables::COMPACTOR_CLUSTER_COLUMN[chain];
            if (state[partition].value[chain][0]) out ^= columns;
            if (!state[partition].known[chain][0]) out_unknown |= columns;
          }
        }
        pass_channel[cycle] = out;
        pass_unknown[cycle] = out_unknown;
        for (int partition = 0; partition < env::kPartitions; ++partition)
          env::shift(setup, partition, state[partition],
                     partition == env::kSharedPartition ? shared_in : cluster_in);
      }
      if (pass > 0) {
        channel.push_back(pass_channel);
        unknown.push_back(pass_unknown);
      }

      // Capture pulses
      if (pass < patterns) {
        for (int pulse = 0; pulse < (config.base.single_pulse ? 1 : 2); ++pulse) {
          for (int partition = 0; partition < env::kPartitions; ++partition) {
            for (int chain = 0; chain < env::chain_count(partition); ++chain) {
              const int chain_length = env::chain_length(setup, partition, chain);
              for (int cell = chain_length; cell < env::kMaxLength; ++cell) state[partition].known[chain][cell] = false;
            }
          }
          const auto before = state;
          for (int partition = 0; partition < env::kPartitions; ++partition)
            if ((config.base.capture_enable >> partition) & 1)
              env::capture(setup, partition, !config.iso_off, state[partition], nullptr, before.data());
        }
      }
    }
    return m - 1;
  }
};

}  // namespace

// Random configurations with X cells, faults, stuck isolation wires, masks and every
// field at and past its saturation
WKL_HYBRID_TEST(comp_model_reference) {
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 77);
  uint64_t known_ones = 0;
  uint64_t unknown_bits = 0;
  for (int run = 0; run < 24; ++run) {
    const int length = 1 + int(random() % 20);
    env::ChainSetup setup = env::random_setup(random(), length, int(random() % 4));
    for (int count = int(random() % 3); count > 0; --count)
      setup.faults.push_back({true, int(random() % 17), int(random() % 60), int(random() % length), int(random() & 1)});
    if (random() & 1) setup.wire_faults.push_back({int(random() % 17), int(random() % 8), int(random() & 1)});

    CompConfig config = comp_config(random(), 1 + uint32_t(random() % 4), uint32_t(env::longest_chain(setup)),
                                    uint32_t(random() % 8), uint32_t(random() % 16), uint32_t(random() % 32));
    config.iso_off = random() & 1;
    config.chan_cluster_enable = uint32_t(random()) & 0xFFFF;
    config.base.capture_enable = uint32_t(random()) & 0x1FFFF;
    config.base.single_pulse = random() & 1;
    if (random() % 3 == 0) config.base.static_mask_cluster = random() & random() & ((1ull << 60) - 1);
    if (random() % 3 == 0) config.base.static_mask_shared = random() & random();
    for (int window = 0; window < int(random() % 5); ++window) config.base.windows[window] = uint32_t(random());
    std::vector<uint16_t> words = random_words(config, random());

    // Some stream entries that hit real chains and cycles
    for (int pass = 1; pass <= int(config.base.patterns); ++pass)
      for (int entry = 0; entry < config.entries(); ++entry)
        if (random() & 1)
          put_mask_entry(config, words, pass, entry,
                         window_entry(random() & 1, int(random() % 64), int(random() % length),
                                      int(random() % length)) | (uint32_t(random()) & 0xFF000000u));

    const CompSession session = model::CompModel(config, setup).run(words);
    std::vector<std::vector<uint16_t>> channel, unknown;
    const size_t periods = CycleReference(config, setup).run(words, channel, unknown);
    const std::string what = "run " + std::to_string(run);
    test.check_eq(session.channel.size(), channel.size(), what + ": passes");
    test.check_eq(session.periods.size(), periods, what + ": periods");
    for (size_t pass = 0; pass < channel.size(); ++pass) {
      for (size_t cycle = 0; cycle < channel[pass].size(); ++cycle) {
        const std::string where = what + " pass " + std::to_string(pass + 1) + " cycle " + std::to_string(cycle);
        test.check_eq(session.channel_unknown[pass][cycle], unknown[pass][cycle], where + ": unknown bits");
        test.check_eq(session.channel[pass][cycle] & ~unknown[pass][cycle], channel[pass][cycle] & ~unknown[pass][cycle],
                      where + ": channel word");
        known_ones += uint64_t(__builtin_popcount(channel[pass][cycle] & ~unknown[pass][cycle]));
        unknown_bits += uint64_t(__builtin_popcount(unknown[pass][cycle]));
      }
    }
  }

  test.check(known_ones > 1000 && unknown_bits > 0, "too few channel bits compared");
  test.note(std::to_string(known_ones) + " known channel bits of 1 and " + std::to_string(unknown_bits) +
            " unknown bits agree");

  // The frame example of the specification: N 2, L 16, E 1, I 4, S 8
  CompConfig example = comp_config(1, 2, 16, 1, 4, 8);
  const auto periods = model::comp_schedule(example);
  test.check_eq(example.capture_periods(), 4, "C at settle 8");
  test.check_eq(periods.size(), size_t(70), "periods of the example");
  test.check_eq(model::comp_words_taken(example), uint64_t(46), "words taken in the example");
  test.check(periods[21].kind == model::PeriodKind::kShift && periods[22].kind == model::PeriodKind::kCapture &&
                 periods[47].pass == 1 && periods[48].pass == 2 && periods.back().kind == model::PeriodKind::kShift,
             "frames of 22, 26 and 22 periods in the example");
}
