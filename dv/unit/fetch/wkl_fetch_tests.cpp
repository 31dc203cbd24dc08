// Unit tests of the pattern fetch unit against the image writer and the AXI slave model
#include <algorithm>
#include <random>

#include "fetch_bench.h"

using namespace wkl;
using namespace wkl::fetch;
using model::Image;
using model::ImageHeader;
using model::RecordWords;

namespace {

constexpr uint64_t kBase = 0x12'3400'0000ull;
constexpr uint64_t kPage = 4096;

struct Stored {
  ImageHeader header;
  std::vector<RecordWords> records;
  std::shared_ptr<Image> image;
  uint64_t base = kBase;
  uint32_t golden_cluster = 0;
  uint32_t golden_shared = 0;

  uint64_t bytes() const { return image->bytes(); }
  uint64_t words() const { return image->words().size(); }
  uint64_t addr(uint64_t word) const { return base + 8 * word; }
};

struct Shape {
  uint32_t patterns = 3;
  uint32_t length = 16;
  uint32_t init = 4;
  uint32_t entries = 1;
};

// Random records and response settings for one image shape
Stored make_stored(std::mt19937_64& random, const Shape& shape, uint64_t base = kBase, bool random_settings = true) {
  Stored stored;
  stored.base = base;
  ImageHeader& header = stored.header;
  header.patterns = shape.patterns;
  header.shift_length = shape.length;
  header.init_cycles = shape.init;
  header.mask_entries = shape.entries;
  if (random_settings) {
    header.single_pulse = random() & 1;
    header.pe_force_capture = random() & 1;
    header.capture_enable = uint32_t(random()) & 0x1FFFF;
    header.macro_bound = uint32_t(random()) & 0x1FFFF;
    header.static_mask_cluster = random() & random() & ((1ull << 60) - 1);
    header.static_mask_shared = random() & random();
    for (auto& entry : header.windows) entry = (random() & 1) ? uint32_t(random()) & 0xFFFFFF : 0;
  }
  stored.records.resize(shape.patterns + 1);
  for (uint32_t pattern = 0; pattern <= shape.patterns; ++pattern) {
    RecordWords& record = stored.records[pattern];
    for (uint32_t word = 0; word < 2 * shape.entries; ++word) record.mask.push_back(uint16_t(random()));
    if (pattern == shape.patterns) continue;
    for (uint32_t word = 0; word < shape.init; ++word) record.init.push_back(uint16_t(random()));
    for (uint32_t word = 0; word < shape.length; ++word) record.shift.push_back(uint16_t(random()));
  }
  stored.golden_cluster = uint32_t(random());
  stored.golden_shared = uint32_t(random());
  stored.image = std::make_shared<Image>(header, stored.records, stored.golden_cluster, stored.golden_shared);
  return stored;
}

// Memory and registers for one image, the window the image plus spare bytes
void place(Bench& bench, const Stored& stored, uint64_t spare = 0, uint64_t noise = 0) {
  bench.slave().load(stored.base, stored.image->words());
  Registers regs = Registers::matching(stored.header, stored.base, stored.bytes() + spare);
  regs.noise = noise;
  regs.cache = uint32_t(noise >> 7) & 0xF;
  regs.prot = uint32_t(noise >> 13) & 0x7;
  bench.set_registers(regs);
  AxiSlaveConfig config = bench.slave().config();
  config.window_base = stored.base;
  config.window_size = stored.bytes() + spare;
  config.arcache = int(regs.cache);
  config.arprot = int(regs.prot);
  bench.slave().configure(config);
}

// The bursts of the specification: the header, then words 16 to the end, each burst up
// to 16 beats, cut at 4 KB boundaries and at the end of its part
std::vector<std::pair<uint64_t, int>> expected_bursts(const Stored& stored, uint64_t last_word) {
  std::vector<std::pair<uint64_t, int>> bursts;
  const uint64_t parts[2][2] = {{0, 16}, {16, last_word}};
  for (const auto& part : parts) {
    for (uint64_t word = part[0]; word < part[1];) {
      const uint64_t addr = stored.addr(word);
      const uint64_t to_page = (kPage - addr % kPage) / 8;
      const uint64_t beats = std::min<uint64_t>({16, to_page, part[1] - word});
      bursts.push_back({addr, int(beats)});
      word += beats;
    }
  }
  return bursts;
}

void check_bursts(TestContext& test, Bench& bench, const Stored& stored, size_t first_offer, const std::string& what) {
  const auto expected = expected_bursts(stored, stored.words());
  const auto& offers = bench.offers();
  test.check_eq(offers.size() - first_offer, expected.size(), what + ": bursts offered");
  for (size_t index = 0; index < expected.size(); ++index) {
    const Offer& offer = offers[first_offer + index];
    test.check_eq(offer.addr, expected[index].first, what + ": address of burst " + std::to_string(index));
    test.check_eq(offer.beats, expected[index].second, what + ": beats of burst " + std::to_string(index));
  }
}

// Every port result of a session that ran to its end on a good image
void check_complete(TestContext& test, Bench& bench, const Stored& stored, const SessionLog& log,
                    size_t first_offer, const std::string& what) {
  test.check(log.ended && !log.aborted, what + ": session did not complete" +
                                            (log.timed_out ? ", timed out waiting for the " + log.timeout_stage : ""));
  test.check(log.header_done && log.header_ok, what + ": header refused");
  test.check_eq(log.frame_patterns, stored.header.patterns, what + ": N");
  test.check_eq(log.frame_length, stored.header.shift_length, what + ": L");
  test.check_eq(log.frame_init, stored.header.init_cycles, what + ": I");
  test.check_eq(log.frame_entries, stored.header.mask_entries, what + ": E");
  const std::vector<uint16_t> expected = stored.image->session_words();
  test.check_eq(log.words.size(), expected.size(), what + ": words taken");
  for (size_t index = 0; index < expected.size(); ++index)
    if (log.words[index] != expected[index])
      test.fail(what + ": word " + std::to_string(index) + " is " + hex(log.words[index]) + ", expected " +
                hex(expected[index]));
  test.check(!log.record_bad, what + ": record " + std::to_string(log.record_bad_pass) + " reported bad");
  test.check(log.trailer_done && log.trailer_ok, what + ": trailer CRC refused");
  test.check_eq(log.golden_cluster, stored.golden_cluster, what + ": golden cluster");
  test.check_eq(log.golden_shared, stored.golden_shared, what + ": golden shared");
  test.check_eq(log.unit_aborts, 0, what + ": abort pulses");
  test.check_eq(log.errors, 0, what + ": image errors");
  test.check_eq(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), what + ": cause");
  test.check_eq(uint64_t(bench.top().regs_bad_addr), uint64_t(0), what + ": bad address");
  test.check(bench.top().regs_header_ok, what + ": header_ok for the registers");
  test.check_eq(uint64_t(bench.top().regs_skip_periods), log.skips, what + ": skipped periods");
  check_bursts(test, bench, stored, first_offer, what);

  // No data burst before the header is accepted
  for (size_t index = first_offer; index < bench.offers().size(); ++index)
    if (bench.offers()[index].addr >= stored.addr(16))
      test.check(bench.offers()[index].edge > log.header_edge,
                 what + ": data burst at " + hex(bench.offers()[index].addr) + " offered on edge " +
                     std::to_string(bench.offers()[index].edge) + ", the header was accepted on edge " +
                     std::to_string(log.header_edge));
}

// One session from start to end on a placed image
const SessionLog& run_session(Bench& bench, size_t* first_offer = nullptr) {
  bench.slave().clear_log();
  if (first_offer) *first_offer = bench.offers().size();
  return bench.run();
}

AxiSlaveConfig slave_config(uint64_t seed, int latency) {
  AxiSlaveConfig config;
  config.seed = seed;
  config.latency = latency;
  return config;
}

// Runs a fresh good session after whatever came before and checks it completely
void check_next_session(TestContext& test, Bench& bench, std::mt19937_64& random, const std::string& what,
                        uint64_t base = kBase + 0x10000) {
  test.check(bench.drain(200000), what + ": drain stage never emptied");
  const Stored stored = make_stored(random, Shape{2, 8, 4, 1}, base);
  place(bench, stored);
  size_t first = 0;
  const SessionLog& log = run_session(bench, &first);
  check_complete(test, bench, stored, log, first, what + ", next session");
}

}  // namespace

// Header accepted with random response settings, noise in every other register field,
// bases on and off page boundaries (a header across one is two bursts) and spare window
WKL_TEST(fetch_header_accept) {
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 1);
  Bench bench(test, slave_config(test.seed(), 12));
  const uint64_t bases[] = {kBase, kBase + kPage - 64, kBase + 2 * kPage - 8, kBase + 3 * kPage - 120,
                            kBase + 5 * kPage - 128, kBase + 0x7FF8};
  int index = 0;
  for (uint64_t base : bases) {
    const Stored stored = make_stored(random, Shape{uint32_t(1 + index), uint32_t(5 + 7 * index), 4 + uint32_t(index),
                                                    uint32_t(index % 5)},
                                      base);
    place(bench, stored, index % 2 ? 8 * uint64_t(random() % 64) : 0, random());
    size_t first = 0;
    const SessionLog& log = run_session(bench, &first);
    check_complete(test, bench, stored, log, first, "base " + hex(base));
    test.check(bench.drain(), "base " + hex(base) + ": drain stage never emptied");
    ++index;
  }
  bench.check_bus();
}

// Words in frame order at the extremes of every frame field, with record checks passing
WKL_TEST(fetch_stream_order) {
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 2);
  Bench bench(test, slave_config(test.seed(), 6));
  const std::vector<Shape> shapes{{1, 1, 4, 0},  {2, 4, 4, 1},   {3, 256, 15, 4}, {5, 3, 15, 0},
                                  {4, 17, 7, 3}, {40, 29, 5, 2}, {2, 255, 4, 4},  {9, 64, 4, 1}};
  for (const Shape& shape : shapes) {
    const Stored stored = make_stored(random, shape);
    place(bench, stored);
    size_t first = 0;
    bench.timing().capture = 9 + int(random() % 30);
    const SessionLog& log = run_session(bench, &first);
    const std::string what = "N " + std::to_string(shape.patterns) + " L " + std::to_string(shape.length) + " I " +
                             std::to_string(shape.init) + " E " + std::to_string(shape.entries);
    check_complete(test, bench, stored, log, first, what);
    test.check(bench.drain(), what + ": drain stage never emptied");
  }
  bench.check_bus();
}

// Read latency 1, 256 and 1,024 with one beat per cycle: once the buffer is full no
// period finds its word missing. At 4,000 periods are skipped and the words stay right.
namespace {
void latency_case(TestContext& test, int latency, bool skips_allowed) {
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 3 + uint64_t(latency));
  Bench bench(test, slave_config(test.seed(), latency));
  bench.timing().fill_limit = 40000;
  bench.timing().header_limit = 40000;
  bench.timing().trailer_limit = 40000;
  const Stored stored = make_stored(random, Shape{12, 200, 6, 2});
  place(bench, stored);
  size_t first = 0;
  const SessionLog& log = run_session(bench, &first);
  const std::string what = "latency " + std::to_string(latency);
  check_complete(test, bench, stored, log, first, what);

  // The fill waits for a full buffer: 128 words past the header, minus the two that the
  // unpacking queue may hold
  uint64_t received = 0;
  for (const AxiBeatRecord& beat : bench.slave().beats())
    if (beat.edge <= log.fill_edge && beat.addr >= stored.addr(16)) ++received;
  const uint64_t needed = std::min<uint64_t>(128, stored.words() - 16);
  test.check(received + 2 >= needed,
             what + ": filled with " + std::to_string(received) + " data words received, " + std::to_string(needed) +
                 " needed");
  if (skips_allowed) {
    test.check(log.skips > 0, what + ": no period skipped");
  } else {
    test.check_eq(log.skips, uint64_t(0), what + ": skipped periods");
  }
  test.note(what + ": " + std::to_string(log.words.size()) + " words, " + std::to_string(log.skips) +
            " skipped periods, fill after " + std::to_string(log.fill_edge - log.start_edge) + " cycles");
  bench.check_bus();
}
}  // namespace

WKL_TEST(fetch_latency_1) { latency_case(test, 1, false); }
WKL_TEST(fetch_latency_256) { latency_case(test, 256, false); }
WKL_TEST(fetch_latency_1024) { latency_case(test, 1024, false); }
WKL_TEST(fetch_latency_4000) { latency_case(test, 4000, true); }

// Random gaps between beats, ARREADY back-pressure and latency spread
WKL_TEST(fetch_gaps_backpressure) {
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 4);
  AxiSlaveConfig config = slave_config(test.seed(), 30);
  config.latency_spread = 300;
  config.gap_percent = 30;
  config.gap_max = 12;
  config.arready_low_percent = 70;
  Bench bench(test, config);
  uint64_t skips = 0;
  for (int session = 0; session < 4; ++session) {
    const Stored stored = make_stored(random, Shape{uint32_t(3 + session * 5), uint32_t(40 + 50 * session), 4, 2},
                                      kBase + 8 * uint64_t(random() % 2048));
    place(bench, stored, 0, random());
    size_t first = 0;
    const SessionLog& log = run_session(bench, &first);
    check_complete(test, bench, stored, log, first, "session " + std::to_string(session));
    skips += log.skips;
    test.check(bench.drain(), "drain stage never emptied");
  }
  test.check(bench.slave().gap_edges() > 100, "too few gaps");
  test.note(std::to_string(skips) + " skipped periods, " + std::to_string(bench.slave().gap_edges()) + " gap cycles");
  bench.check_bus();
}
