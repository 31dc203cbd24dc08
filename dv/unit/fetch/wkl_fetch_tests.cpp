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

// The binary is built for one value of the unit's ADDR_WIDTH
#ifndef WKL_FETCH_ADDR_WIDTH
#define WKL_FETCH_ADDR_WIDTH 40
#endif
constexpr int kAddressWidth = WKL_FETCH_ADDR_WIDTH;
constexpr uint64_t kAddressTop = 1ull << kAddressWidth;
constexpr uint64_t kBase = kAddressWidth > 32 ? 0x12'3400'0000ull : 0x8340'0000ull;
constexpr uint64_t kPage = 4096;

// Collects every failed check of a session, so that one run names all that went wrong
class Checks {
 public:
  Checks(TestContext& test, std::string what) : test_(test), what_(std::move(what)) {}
  void check(bool condition, const std::string& text) {
    if (!condition) failures_.push_back(text);
  }
  template <typename A, typename B>
  void equal(const A& seen, const B& expected, const std::string& text) {
    if (!(seen == expected))
      failures_.push_back(text + " " + hex(uint64_t(seen)) + ", expected " + hex(uint64_t(expected)));
  }
  void done() {
    if (failures_.empty()) return;
    std::string text = what_ + ":";
    for (size_t index = 0; index < failures_.size() && index < 6; ++index)
      text += (index ? "; " : " ") + failures_[index];
    if (failures_.size() > 6) text += "; and " + std::to_string(failures_.size() - 6) + " more";
    test_.fail(text);
  }

 private:
  TestContext& test_;
  std::string what_;
  std::vector<std::string> failures_;
};

// Runs on after a failed case and fails the test at its end with every case that failed
class Outcome {
 public:
  explicit Outcome(TestContext& test) : test_(test) {}
  void add(const std::string& text) { failures_.push_back(text); }
  void run(const std::function<void()>& body) {
    try {
      body();
    } catch (const TestFailure& failure) {
      add(failure.what());
    }
  }
  void done() const {
    if (failures_.empty()) return;
    std::string text = std::to_string(failures_.size()) + " cases failed:";
    for (size_t index = 0; index < failures_.size() && index < 8; ++index) text += " [" + failures_[index] + "]";
    test_.fail(text);
  }

 private:
  TestContext& test_;
  std::vector<std::string> failures_;
};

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
  int stride() const { return image->layout().stride(); }
  uint64_t record_word(int pattern) const { return image->layout().record_word(pattern); }
  uint64_t trailer_word() const { return image->layout().trailer_word(); }
  // Session words up to and including the mask words of record p
  size_t words_through_masks(int pattern) const {
    const auto& layout = image->layout();
    return size_t(2 * layout.mask_entries) * size_t(pattern + 1) +
           size_t(layout.init_cycles + layout.shift_length) * size_t(pattern);
  }
};

struct Shape {
  uint32_t patterns = 3;
  uint32_t length = 16;
  uint32_t init = 4;
  uint32_t entries = 1;
};

std::string shape_text(const Shape& shape) {
  return "N " + std::to_string(shape.patterns) + " L " + std::to_string(shape.length) + " I " +
         std::to_string(shape.init) + " E " + std::to_string(shape.entries);
}

// Random records and response settings for one image shape
Stored make_stored(std::mt19937_64& random, const Shape& shape, uint64_t base = kBase) {
  Stored stored;
  stored.base = base;
  ImageHeader& header = stored.header;
  header.patterns = shape.patterns;
  header.shift_length = shape.length;
  header.init_cycles = shape.init;
  header.mask_entries = shape.entries;
  header.single_pulse = random() & 1;
  header.pe_force_capture = random() & 1;
  header.capture_enable = uint32_t(random()) & 0x1FFFF;
  header.macro_bound = uint32_t(random()) & 0x1FFFF;
  header.static_mask_cluster = random() & random() & ((1ull << 60) - 1);
  header.static_mask_shared = random() & random();
  for (auto& entry : header.windows) entry = (random() & 1) ? uint32_t(random()) & 0xFFFFFF : 0;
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
Registers place(Bench& bench, const Stored& stored, uint64_t spare = 0, uint64_t noise = 0) {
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
  return regs;
}

// The bursts of the specification: the header, then words 16 to the end, each burst up
// to 16 beats, cut at 4 KB boundaries and at the end of its part
std::vector<std::pair<uint64_t, int>> expected_bursts(const Stored& stored, bool data) {
  std::vector<std::pair<uint64_t, int>> bursts;
  const uint64_t parts[2][2] = {{0, 16}, {16, stored.words()}};
  for (int part = 0; part < (data ? 2 : 1); ++part) {
    for (uint64_t word = parts[part][0]; word < parts[part][1];) {
      const uint64_t addr = stored.addr(word);
      const uint64_t to_page = (kPage - addr % kPage) / 8;
      const uint64_t beats = std::min<uint64_t>({16, to_page, parts[part][1] - word});
      bursts.push_back({addr, int(beats)});
      word += beats;
    }
  }
  return bursts;
}

void check_bursts(Checks& checks, Bench& bench, const Stored& stored, size_t first_offer, bool data) {
  const auto expected = expected_bursts(stored, data);
  const auto& offers = bench.offers();
  checks.equal(offers.size() - first_offer, expected.size(), "bursts offered");
  for (size_t index = 0; index < expected.size() && first_offer + index < offers.size(); ++index) {
    const Offer& offer = offers[first_offer + index];
    if (offer.addr != expected[index].first || offer.beats != expected[index].second) {
      checks.check(false, "burst " + std::to_string(index) + " at " + hex(offer.addr) + " of " +
                              std::to_string(offer.beats) + " beats, expected " + hex(expected[index].first) + " of " +
                              std::to_string(expected[index].second));
      break;
    }
  }
}

void check_stopped(Checks& checks, const SessionLog& log) {
  checks.check(log.after_stop == 0, log.after_stop_text);
}

// Every port result of a session that ran to its end on a good image
void check_complete(TestContext& test, Bench& bench, const Stored& stored, const SessionLog& log,
                    size_t first_offer, const std::string& what) {
  Checks checks(test, what);
  checks.check(log.ended && !log.aborted,
               "session did not complete" +
                   (log.timed_out ? ", the stand-in timed out waiting for the " + log.timeout_stage : std::string()));
  checks.check(log.header_done && log.header_ok, "header refused with cause " + std::to_string(log.error_cause));
  checks.equal(log.frame_patterns, stored.header.patterns, "N");
  checks.equal(log.frame_length, stored.header.shift_length, "L");
  checks.equal(log.frame_init, stored.header.init_cycles, "I");
  checks.equal(log.frame_entries, stored.header.mask_entries, "E");
  const std::vector<uint16_t> expected = stored.image->session_words();
  checks.equal(log.words.size(), expected.size(), "words taken");
  for (size_t index = 0; index < std::min(expected.size(), log.words.size()); ++index) {
    if (log.words[index] != expected[index]) {
      checks.check(false, "word " + std::to_string(index) + " is " + hex(log.words[index]) + ", expected " +
                              hex(expected[index]));
      break;
    }
  }
  checks.check(!log.record_bad, "record " + std::to_string(log.record_bad_pass) + " reported bad");
  checks.check(log.trailer_done, "no trailer verdict");
  checks.check(!log.trailer_done || log.trailer_ok, "trailer CRC refused");
  if (log.trailer_done) {
    checks.equal(log.golden_cluster, stored.golden_cluster, "golden cluster");
    checks.equal(log.golden_shared, stored.golden_shared, "golden shared");
  }
  checks.equal(log.unit_aborts, 0, "abort pulses");
  checks.equal(log.errors, 0, "image error pulses");
  checks.equal(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), "cause");
  checks.equal(uint64_t(bench.top().regs_bad_addr), uint64_t(0), "bad address");
  checks.check(bench.top().regs_header_ok, "header OK not shown to the registers");
  checks.equal(uint64_t(bench.top().regs_skip_periods), log.skips, "skipped periods");
  check_bursts(checks, bench, stored, first_offer, true);
  check_stopped(checks, log);

  // No data burst before the cycle after the header is accepted, which is on the edge
  // after the verdict
  for (size_t index = first_offer; index < bench.offers().size(); ++index) {
    const Offer& offer = bench.offers()[index];
    if (offer.addr >= stored.addr(16) && offer.edge <= log.header_edge + 1) {
      checks.check(false, "data burst at " + hex(offer.addr) + " offered in the cycle ending on edge " +
                              std::to_string(offer.edge) + ", the header was accepted on edge " +
                              std::to_string(log.header_edge + 1));
      break;
    }
  }
  checks.done();
}

// One session from start to end on a placed image
const SessionLog& run_session(Bench& bench, size_t* first_offer = nullptr) {
  bench.settle();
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

// Runs a fresh good session after whatever came before and checks it completely. The
// image is new, so a stale beat of an earlier session would show.
void check_next_session(TestContext& test, Bench& bench, std::mt19937_64& random, const std::string& what,
                        uint64_t base = kBase) {
  test.check(bench.drain(200000), what + ": the drain stage never emptied");
  const Stored stored = make_stored(random, Shape{2, 8, 4, 1}, base);
  place(bench, stored);
  size_t first = 0;
  const SessionLog& log = run_session(bench, &first);
  check_complete(test, bench, stored, log, first, what + ", next session");
}

// A session that the unit refuses or aborts with an image error
struct ErrorExpect {
  uint32_t cause = kCauseNone;
  uint64_t addr = 0;
  bool header_refused = false;
  // 1 for one abort pulse, 0 for none, -1 when either is right
  int abort_pulse = 0;
};

void check_error(TestContext& test, Bench& bench, const SessionLog& log, const ErrorExpect& expect,
                 const std::string& what) {
  Checks checks(test, what);
  checks.check(log.ended, "session did not end");
  checks.equal(log.errors, 1, "image error pulses");
  checks.equal(log.error_cause, expect.cause, "cause with the error pulse");
  checks.equal(log.error_addr, expect.addr, "bad address with the error pulse");
  checks.equal(uint32_t(bench.top().regs_cause), expect.cause, "cause held");
  checks.equal(uint64_t(bench.top().regs_bad_addr), expect.addr, "bad address held");
  if (expect.header_refused) {
    checks.check(log.header_done && !log.header_ok, "header not refused");
    checks.check(!bench.top().regs_header_ok, "header OK shown to the registers");
    checks.check(log.words.empty(), "words delivered after a refused header");
  }
  if (expect.abort_pulse >= 0)
    checks.check(log.unit_aborts == expect.abort_pulse,
                 "abort pulses " + std::to_string(log.unit_aborts) + ", expected " +
                     std::to_string(expect.abort_pulse));
  check_stopped(checks, log);
  checks.done();
}

}  // namespace

// Header accepted with random response settings, noise in every other register field,
// bases on and off page boundaries (a header across one is two bursts), spare window, and
// a window that ends exactly at the top of the address space
WKL_TEST(fetch_header_accept) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 1);
  Bench bench(test, slave_config(test.seed(), 12));
  std::vector<uint64_t> bases{kBase, kBase + kPage - 64, kBase + 2 * kPage - 8, kBase + 3 * kPage - 120,
                              kBase + 5 * kPage - 128, kBase + 0x7FF8};
  for (size_t index = 0; index <= bases.size(); ++index) {
    try {
      const Shape shape{uint32_t(1 + index), uint32_t(5 + 7 * index), 4 + uint32_t(index), uint32_t(index % 5)};
      Stored stored = make_stored(random, shape);
      if (index == bases.size()) {
        stored.base = kAddressTop - stored.bytes();
      } else {
        stored.base = bases[index];
      }
      place(bench, stored, index % 2 ? 8 * uint64_t(random() % 64) : 0, random());
      size_t first = 0;
      const SessionLog& log = run_session(bench, &first);
      check_complete(test, bench, stored, log, first, "base " + hex(stored.base) + ", " + shape_text(shape));
      test.check(bench.drain(), "base " + hex(stored.base) + ": the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }

  // Window entries with a chain above 59 or LAST below FIRST are legal and must match
  Stored odd = make_stored(random, Shape{2, 4, 4, 1});
  odd.header.windows[3] = 0x00020F01 | (61u << 2);
  odd.header.windows[9] = 0x00010503;
  odd.image = std::make_shared<Image>(odd.header, odd.records, odd.golden_cluster, odd.golden_shared);
  place(bench, odd);
  size_t first = 0;
  const SessionLog& log = run_session(bench, &first);
  check_complete(test, bench, odd, log, first, "odd window entries");
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// Each refusal cause of the header check, alone and beside a later one, with the bad
// address of the first failing check. No data burst follows a refused header.
WKL_TEST(fetch_header_refusals) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 5);
  Bench bench(test, slave_config(test.seed(), 9));

  struct Case {
    std::string name;
    uint32_t cause;
    int bad_word;  // -1 for IMAGE_BASE
    std::function<void(Stored&, Registers&)> apply;
  };
  auto bits = [](int word, int lsb, int width, uint64_t value) {
    return [=](Stored& stored, Registers&) { stored.image->set_bits(uint64_t(word), lsb, width, value); };
  };
  auto flip = [](int word, int bit) {
    return [=](Stored& stored, Registers&) { stored.image->flip_bit(uint64_t(word), bit); };
  };
  auto both = [](std::function<void(Stored&, Registers&)> first, std::function<void(Stored&, Registers&)> second) {
    return [=](Stored& stored, Registers& regs) {
      first(stored, regs);
      second(stored, regs);
    };
  };
  std::vector<Case> cases{
      {"identifier", kCauseIdent, -1, flip(0, 5)},
      {"identifier 0", kCauseIdent, -1, bits(0, 0, 32, 0)},
      {"version 2", kCauseVersion, -1, bits(0, 32, 16, 2)},
      {"version 0", kCauseVersion, -1, bits(0, 32, 16, 0)},
      {"identifier before version", kCauseIdent, -1, both(bits(0, 32, 16, 3), bits(0, 31, 1, 1))},
      {"version before format", kCauseVersion, -1, both(bits(0, 32, 16, 3), bits(0, 60, 1, 1))},
      {"word 0 reserved", kCauseFormat, 0, bits(0, 48, 16, 0x8000)},
      {"I 3", kCauseFormat, 1, bits(1, 24, 4, 3)},
      {"I 0", kCauseFormat, 1, bits(1, 24, 4, 0)},
      {"E 5", kCauseFormat, 1, bits(1, 28, 3, 5)},
      {"E 7", kCauseFormat, 1, bits(1, 28, 3, 7)},
      {"word 1 bit 31", kCauseFormat, 1, bits(1, 31, 1, 1)},
      {"word 1 bit 34", kCauseFormat, 1, bits(1, 34, 1, 1)},
      {"word 1 bit 63", kCauseFormat, 1, bits(1, 63, 1, 1)},
      {"word 2 bit 17", kCauseFormat, 2, bits(2, 17, 1, 1)},
      {"word 2 bit 49", kCauseFormat, 2, bits(2, 49, 1, 1)},
      {"word 3 bit 60", kCauseFormat, 3, bits(3, 60, 1, 1)},
      {"window 4 bits 31:24", kCauseFormat, 7, bits(7, 24, 8, 0x40)},
      {"window 7 bits 63:56", kCauseFormat, 8, bits(8, 56, 8, 0x01)},
      {"word 13", kCauseFormat, 13, bits(13, 0, 1, 1)},
      {"word 14", kCauseFormat, 14, bits(14, 40, 1, 1)},
      {"word 15", kCauseFormat, 15, bits(15, 63, 1, 1)},
      {"lowest format word", kCauseFormat, 1, both(bits(14, 3, 1, 1), bits(1, 24, 4, 2))},
      {"format before size", kCauseFormat, 13,
       both(bits(13, 9, 1, 1), [](Stored& stored, Registers& regs) { regs.size = uint32_t(stored.bytes() - 8); })},
      {"format before settings", kCauseFormat, 15,
       both(bits(15, 9, 1, 1), [](Stored&, Registers& regs) { regs.capture_enable ^= 1; })},
      {"size one word short", kCauseSize, 1,
       [](Stored& stored, Registers& regs) { regs.size = uint32_t(stored.bytes() - 8); }},
      {"size of the header alone", kCauseSize, 1, [](Stored&, Registers& regs) { regs.size = 128; }},
      {"size before settings", kCauseSize, 1,
       [](Stored& stored, Registers& regs) {
         regs.size = uint32_t(stored.bytes() - 16);
         regs.capture_enable ^= 0x10000;
       }},
      {"single pulse", kCauseSettings, 1, [](Stored&, Registers& regs) { regs.single_pulse = !regs.single_pulse; }},
      {"PE force", kCauseSettings, 1, [](Stored&, Registers& regs) { regs.pe_force_capture = !regs.pe_force_capture; }},
      {"capture enable", kCauseSettings, 2, [](Stored&, Registers& regs) { regs.capture_enable ^= 0x100; }},
      {"macro bound bit 16 in the image", kCauseSettings, 2, flip(2, 48)},
      {"macro bound bit 16 in the register", kCauseSettings, 2,
       [](Stored&, Registers& regs) { regs.macro_bound ^= 0x10000; }},
      {"macro bound bit 0", kCauseSettings, 2, flip(2, 32)},
      {"capture enable bit 16", kCauseSettings, 2, flip(2, 16)},
      {"cluster static mask", kCauseSettings, 3,
       [](Stored&, Registers& regs) { regs.static_mask_cluster ^= 1ull << 59; }},
      {"shared static mask", kCauseSettings, 4, flip(4, 63)},
      {"single pulse in the image", kCauseSettings, 1, flip(1, 32)},
      {"window 9 in the image", kCauseSettings, 9, flip(9, 32 + 23)},
      {"window 0", kCauseSettings, 5, [](Stored&, Registers& regs) { regs.windows[0] ^= 0x800000; }},
      {"window 15", kCauseSettings, 12, [](Stored&, Registers& regs) { regs.windows[15] ^= 0x1; }},
      {"lowest settings word", kCauseSettings, 3,
       [](Stored&, Registers& regs) {
         regs.windows[6] ^= 0x4;
         regs.static_mask_cluster ^= 1ull << 7;
       }},
  };

  for (const Case& entry : cases) {
    try {
      Stored stored = make_stored(random, Shape{uint32_t(2 + random() % 3), 8, 4, uint32_t(random() % 5)},
                                  kBase + 8 * uint64_t(random() % 1024));
      Registers regs = Registers::matching(stored.header, stored.base, stored.bytes());
      entry.apply(stored, regs);
      bench.slave().load(stored.base, stored.image->words());
      regs.noise = random();
      bench.set_registers(regs);
      AxiSlaveConfig config = bench.slave().config();
      config.window_base = stored.base;
      config.window_size = stored.bytes();
      bench.slave().configure(config);
      size_t first = 0;
      const SessionLog& log = run_session(bench, &first);
      ErrorExpect expect;
      expect.cause = entry.cause;
      expect.addr = entry.bad_word < 0 ? stored.base : stored.addr(uint64_t(entry.bad_word));
      expect.header_refused = true;
      check_error(test, bench, log, expect, entry.name);
      Checks bursts(test, entry.name);
      check_bursts(bursts, bench, stored, first, false);
      bursts.done();
      test.check(bench.drain(), entry.name + ": the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }

  // A window past the top of the address space is refused before any read: one word
  // past it, a page past it, and the largest size from the last word
  struct Window {
    uint64_t base_below_top;
    uint64_t size;
  };
  const Window windows[] = {{240, 248}, {4096, 8192}, {8, 0xFFFFFFF8}};
  for (const Window& window : windows) {
    try {
      Stored stored = make_stored(random, Shape{2, 8, 4, 1}, kAddressTop - window.base_below_top);
      place(bench, stored);
      Registers regs = Registers::matching(stored.header, stored.base, window.size);
      bench.set_registers(regs);
      size_t first = 0;
      const SessionLog& log = run_session(bench, &first);
      const std::string what = "window of " + hex(window.size) + " bytes at " + hex(stored.base);
      ErrorExpect expect;
      expect.cause = kCauseWindow;
      expect.addr = stored.base;
      expect.header_refused = true;
      check_error(test, bench, log, expect, what);
      test.check_eq(bench.offers().size(), first, what + ": bursts offered");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }

  // And the unit still runs a good session afterwards
  outcome.run([&] { check_next_session(test, bench, random, "after the refusals"); });
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// Words in frame order at the extremes of every frame field, with record checks passing
WKL_TEST(fetch_stream_order) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 2);
  Bench bench(test, slave_config(test.seed(), 6));
  const std::vector<Shape> shapes{{1, 1, 4, 0},  {2, 4, 4, 1},   {3, 256, 15, 4}, {5, 3, 15, 0},
                                  {4, 17, 7, 3}, {40, 29, 5, 2}, {2, 255, 4, 4},  {9, 64, 4, 1}};
  for (const Shape& shape : shapes) {
    try {
      const Stored stored = make_stored(random, shape);
      place(bench, stored);
      size_t first = 0;
      bench.timing().capture = 9 + int(random() % 30);
      const SessionLog& log = run_session(bench, &first);
      check_complete(test, bench, stored, log, first, shape_text(shape));
      test.check(bench.drain(), shape_text(shape) + ": the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// A record with a wrong check word or pattern number: the unit reports it bad before the
// pass that uses it shifts, raises the image error with its address and delivers nothing
// after its mask words. Each case runs twice, the second time with the sequencer
// aborting in the cycle after the bad record shows, so that the abort meets the unit's
// own image error.
WKL_TEST(fetch_record_check) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 6);
  Bench bench(test, slave_config(test.seed(), 5));
  struct Case {
    Shape shape;
    int pattern;
    bool number;
    bool check;
  };
  const std::vector<Case> cases{{{4, 12, 4, 2}, 2, false, true}, {{4, 12, 4, 2}, 0, false, true},
                                {{4, 12, 4, 2}, 4, false, true}, {{4, 12, 4, 2}, 1, true, false},
                                {{4, 12, 4, 2}, 4, true, false}, {{3, 9, 5, 1}, 1, true, true},
                                {{3, 9, 5, 0}, 2, true, false},  {{3, 9, 5, 0}, 3, false, true},
                                {{6, 30, 4, 4}, 5, false, true}, {{6, 30, 4, 3}, 6, true, false}};
  for (size_t index = 0; index < 2 * cases.size(); ++index) {
    const Case& entry = cases[index % cases.size()];
    bench.timing().abort_on_bad_record = index >= cases.size();
    try {
      Stored stored = make_stored(random, entry.shape);
      const auto& layout = stored.image->layout();
      if (entry.number) stored.image->set_channel_word(layout.number_index(entry.pattern), uint16_t(entry.pattern + 1));
      if (entry.check) {
        if (entry.shape.entries > 0) {
          const uint64_t index = layout.mask_index(entry.pattern, int(random() % (2 * entry.shape.entries)));
          stored.image->set_channel_word(index, uint16_t(stored.image->channel_word(index) ^ (1u << (random() % 16))));
        } else {
          const uint64_t index = layout.check_index(entry.pattern);
          stored.image->set_channel_word(index, uint16_t(stored.image->channel_word(index) ^ 0x0400));
        }
      }
      stored.image->reseal_crc();
      place(bench, stored);
      const SessionLog& log = run_session(bench);
      const std::string what = shape_text(entry.shape) + ", record " + std::to_string(entry.pattern) +
                               (entry.number ? " with a wrong number" : "") +
                               (entry.check ? " with a wrong check" : "") +
                               (bench.timing().abort_on_bad_record ? ", aborted at once by the sequencer" : "");
      ErrorExpect expect;
      expect.cause = entry.number ? kCauseNumber : kCauseCheck;
      const uint64_t record = stored.record_word(entry.pattern);
      expect.addr = entry.number ? stored.addr(record)
                                 : stored.addr(record + uint64_t(2 * entry.shape.entries + 1) / 4);
      // The unit's own abort is moot when the sequencer's meets it, but its error is not
      expect.abort_pulse = bench.timing().abort_on_bad_record ? -1 : 1;
      check_error(test, bench, log, expect, what);

      // Every word before the record's check word may be delivered, and none after it
      Checks checks(test, what);
      checks.check(log.record_bad, "record never reported bad");
      const size_t delivered = stored.words_through_masks(entry.pattern);
      const size_t masks = 2 * size_t(entry.shape.entries);
      checks.check(log.words.size() + masks >= delivered && log.words.size() <= delivered,
                   std::to_string(log.words.size()) + " words delivered, expected " +
                       std::to_string(delivered - masks) +
                       " to " + std::to_string(delivered));
      const auto expected = stored.image->session_words();
      for (size_t index = 0; index < std::min(delivered, log.words.size()); ++index)
        if (log.words[index] != expected[index]) {
          checks.check(false, "word " + std::to_string(index) + " differs");
          break;
        }
      checks.check(!log.trailer_done, "trailer verdict after a bad record");
      checks.done();
      test.check(bench.drain(), what + ": the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { check_next_session(test, bench, random, "after the bad records"); });
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// The trailer CRC passes on good images and fails on a change anywhere it covers that
// the record checks can't see. A mismatch is an image error without an abort.
WKL_TEST(fetch_trailer_crc) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 7);
  Bench bench(test, slave_config(test.seed(), 7));
  struct Case {
    std::string name;
    std::function<void(Stored&)> apply;
    bool golden_flipped;
  };
  const std::vector<Case> cases{
      {"shift word", [](Stored& stored) {
         const uint64_t index = stored.image->layout().shift_index(1, 3);
         stored.image->set_channel_word(index, uint16_t(stored.image->channel_word(index) ^ 0x8000));
       }, false},
      {"init word", [](Stored& stored) {
         const uint64_t index = stored.image->layout().init_index(0, 0);
         stored.image->set_channel_word(index, uint16_t(stored.image->channel_word(index) ^ 0x0001));
       }, false},
      {"mask word with its check word resealed", [](Stored& stored) {
         const uint64_t index = stored.image->layout().mask_index(2, 1);
         stored.image->set_channel_word(index, uint16_t(stored.image->channel_word(index) ^ 0x0010));
         stored.image->reseal_check(2);
       }, false},
      {"unused shift word of record N", [](Stored& stored) {
         const int patterns = int(stored.header.patterns);
         stored.image->set_channel_word(stored.image->layout().shift_index(patterns, 2), 0x5A5A);
       }, false},
      {"padding",
       [](Stored& stored) { stored.image->flip_bit(stored.record_word(1) + uint64_t(stored.stride()) - 1, 63); },
       false},
      {"golden cluster", [](Stored& stored) { stored.image->flip_bit(stored.trailer_word(), 3); }, true},
      {"golden shared", [](Stored& stored) { stored.image->flip_bit(stored.trailer_word(), 60); }, true},
      {"CRC word", [](Stored& stored) { stored.image->flip_bit(stored.trailer_word() + 1, 17); }, false},
  };
  // L 14, I 5, E 2 leave three padding words in every record
  const Shape shape{4, 14, 5, 2};
  for (const Case& entry : cases) {
    try {
      Stored stored = make_stored(random, shape);
      const uint32_t crc = stored.image->stored_crc();
      entry.apply(stored);
      place(bench, stored);
      const SessionLog& log = run_session(bench);
      ErrorExpect expect;
      expect.cause = kCauseCrc;
      expect.addr = stored.addr(stored.trailer_word() + 1);
      check_error(test, bench, log, expect, entry.name);
      Checks checks(test, entry.name);
      checks.check(log.header_ok, "header refused");
      checks.check(!log.record_bad, "a record reported bad");
      checks.check(log.trailer_done && !log.trailer_ok, "trailer CRC not refused");
      checks.check(log.words == stored.image->session_words(), "words delivered differ from the image");
      if (log.trailer_done) {
        checks.equal(log.golden_cluster, stored.image->golden_cluster(), "golden cluster as stored");
        checks.equal(log.golden_shared, stored.image->golden_shared(), "golden shared as stored");
      }
      checks.check(entry.name == "CRC word" || stored.image->stored_crc() == crc, "case changed the stored CRC");
      checks.done();
      test.check(bench.drain(), entry.name + ": the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { check_next_session(test, bench, random, "after the CRC mismatches"); });
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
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
  test.note(what + ": " + std::to_string(log.words.size()) + " words, " + std::to_string(log.skips) +
            " skipped periods, fill after " + std::to_string(log.fill_edge - log.start_edge) + " cycles");

  // FILL ends with at least 113 of the 128 buffer words holding image words, or the whole
  // image received
  Checks checks(test, what);
  uint64_t received = 0;
  bool last = false;
  for (const AxiBeatRecord& beat : bench.slave().beats()) {
    if (beat.edge > log.fill_edge) continue;
    if (beat.addr >= stored.addr(16)) ++received;
    if (beat.addr == stored.addr(stored.words() - 1)) last = true;
  }
  checks.check(received >= 113 || last, "filled with " + std::to_string(received) + " data words received");
  if (skips_allowed)
    checks.check(log.skips > 0, "no period skipped");
  else
    checks.equal(log.skips, uint64_t(0), "skipped periods");
  checks.done();
  check_complete(test, bench, stored, log, first, what);
  bench.check_bus();
}
}  // namespace

WKL_TEST(fetch_latency_1) { latency_case(test, 1, false); }
WKL_TEST(fetch_latency_256) { latency_case(test, 256, false); }
WKL_TEST(fetch_latency_1024) { latency_case(test, 1024, false); }
WKL_TEST(fetch_latency_4000) { latency_case(test, 4000, true); }

// Random gaps between beats, ARREADY back-pressure and latency spread
WKL_TEST(fetch_gaps_backpressure) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 4);
  AxiSlaveConfig config = slave_config(test.seed(), 30);
  config.latency_spread = 300;
  config.gap_percent = 30;
  config.gap_max = 12;
  config.arready_low_percent = 70;
  Bench bench(test, config);
  uint64_t skips = 0;
  for (int session = 0; session < 4; ++session) {
    try {
      const Shape shape{uint32_t(3 + session * 5), uint32_t(40 + 50 * session), 4, 2};
      const Stored stored = make_stored(random, shape, kBase + 8 * uint64_t(random() % 2048));
      place(bench, stored, 0, random());
      size_t first = 0;
      const SessionLog& log = run_session(bench, &first);
      check_complete(test, bench, stored, log, first, shape_text(shape));
      skips += log.skips;
      test.check(bench.drain(), "the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  test.check(bench.slave().gap_edges() > 100, "too few gaps");
  test.note(std::to_string(skips) + " skipped periods, " + std::to_string(bench.slave().gap_edges()) + " gap cycles");
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// SLVERR and DECERR on a header beat, a record beat and each trailer beat
WKL_TEST(fetch_error_responses) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 8);
  Bench bench(test, slave_config(test.seed(), 20));
  const Shape shape{5, 20, 4, 2};
  struct Case {
    std::string name;
    uint8_t resp;
    std::function<uint64_t(const Stored&)> word;
    bool header;
  };
  const std::vector<Case> cases{
      {"SLVERR on header word 0", kAxiSlverr, [](const Stored&) { return uint64_t(0); }, true},
      {"DECERR on header word 7", kAxiDecerr, [](const Stored&) { return uint64_t(7); }, true},
      {"SLVERR on header word 15", kAxiSlverr, [](const Stored&) { return uint64_t(15); }, true},
      {"DECERR on record 0's first word", kAxiDecerr, [](const Stored&) { return uint64_t(16); }, false},
      {"SLVERR on a record 3 word", kAxiSlverr, [](const Stored& s) { return s.record_word(3) + 2; }, false},
      {"DECERR on record N", kAxiDecerr, [](const Stored& s) { return s.record_word(int(s.header.patterns)) + 1; },
       false},
      {"SLVERR on trailer word T", kAxiSlverr, [](const Stored& s) { return s.trailer_word(); }, false},
      {"DECERR on trailer word T + 1", kAxiDecerr, [](const Stored& s) { return s.trailer_word() + 1; }, false},
  };
  for (const Case& entry : cases) {
    try {
      const Stored stored = make_stored(random, shape);
      place(bench, stored);
      const uint64_t word = entry.word(stored);
      bench.slave().clear_all_errors();
      bench.slave().set_error(stored.addr(word), entry.resp);
      const SessionLog& log = run_session(bench);
      ErrorExpect expect;
      expect.cause = entry.resp == kAxiSlverr ? kCauseSlverr : kCauseDecerr;
      expect.addr = stored.addr(word);
      expect.abort_pulse = entry.header ? -1 : 1;
      check_error(test, bench, log, expect, entry.name);

      // The error is raised on the edge after the beat's handshake
      Checks checks(test, entry.name);
      uint64_t beat_edge = 0;
      for (const AxiBeatRecord& beat : bench.slave().beats())
        if (beat.addr == stored.addr(word) && beat.resp == entry.resp) beat_edge = beat.edge;
      checks.check(beat_edge != 0, "error beat never accepted");
      checks.equal(log.error_edge, beat_edge + 1, "edge of the image error");
      if (entry.header) {
        checks.check(!log.header_ok, "header accepted with an error beat");
        checks.check(log.unit_aborts == 1 || log.header_done, "the session was neither aborted nor refused");
      }
      checks.check(!log.trailer_done || !log.trailer_ok, "trailer accepted with an error beat");
      checks.done();
      bench.slave().clear_all_errors();
      test.check(bench.drain(), entry.name + ": the drain stage never emptied");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { check_next_session(test, bench, random, "after the error responses"); });
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// A memory that takes addresses and never answers: the header never arrives, the abort
// leaves the beats owed, and the drain stage stays busy until the memory answers or the
// bus is reset. The same silence in mid-session starves the loop.
WKL_TEST(fetch_silent_memory) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 9);
  Bench bench(test, slave_config(test.seed(), 10));
  bench.timing().header_limit = 3000;
  bench.timing().loop_limit = 3000;

  // Silent from the start, then answering late
  Stored stored = make_stored(random, Shape{4, 40, 4, 1});
  place(bench, stored);
  bench.slave().set_silent(true);
  SessionLog log = run_session(bench);
  test.check(log.timed_out && log.timeout_stage == "header" && !log.header_done, "silent header: not stuck in header");
  test.check_eq(log.errors, 0, "silent header: image errors");
  test.check_eq(bench.slave().beats_owed(), 16, "silent header: beats owed");
  bench.step(500);
  test.check(bench.top().drain_busy, "silent header: drain busy fell with beats owed");
  bench.slave().set_silent(false);
  test.check(bench.drain(2000), "silent header: the drain stage never emptied after the memory answered");
  outcome.run([&] { check_next_session(test, bench, random, "after the late answer", kBase); });

  // Silent after the fill, ended by the stand-in's watchdog, then a bus reset clears it
  stored = make_stored(random, Shape{10, 100, 4, 2});
  place(bench, stored);
  bench.set_hook([&](Bench& b) {
    if (b.stage() == Stage::kLoop && b.log().words.size() == 300) b.slave().set_silent(true);
  });
  log = run_session(bench);
  bench.set_hook(nullptr);
  test.check(log.timed_out && log.timeout_stage == "next word", "silent loop: not starved");
  test.check(log.skips > 100, "silent loop: too few skipped periods");
  test.check_eq(uint64_t(bench.top().regs_skip_periods), log.skips, "silent loop: skipped periods");
  test.check(bench.top().drain_busy, "silent loop: drain busy low with beats owed");
  const std::vector<uint16_t> expected = stored.image->session_words();
  test.check(std::equal(log.words.begin(), log.words.end(), expected.begin()), "silent loop: words differ");
  bench.bus_reset(true);
  bench.step(3);
  bench.bus_reset(false);
  bench.slave().set_silent(false);
  test.check(bench.drain(10), "silent loop: the bus reset did not empty the drain stage");
  outcome.run([&] { check_next_session(test, bench, random, "after the bus reset"); });
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// Aborts while bursts are in flight: no burst after the abort, every owed beat accepted
// and dropped (with its error response, if any), the drain stage empty after the last,
// and a new image read right
WKL_TEST(fetch_abort_in_flight) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 10);
  AxiSlaveConfig config = slave_config(test.seed(), 1024);
  config.latency_spread = 64;
  Bench bench(test, config);
  bench.timing().fill_limit = 40000;
  const std::vector<std::pair<Stage, int>> points{{Stage::kHeader, 5},  {Stage::kHeader, 1030}, {Stage::kFill, 3},
                                                  {Stage::kFill, 600},  {Stage::kLoop, 10},     {Stage::kLoop, 3000},
                                                  {Stage::kLoop, 9000}, {Stage::kTrailer, 1}};
  int index = 0;
  for (const auto& point : points) {
    try {
      const std::string what = "abort " + std::to_string(index++);
      const Stored stored = make_stored(random, Shape{30, 160, 4, 2});
      place(bench, stored);
      bench.slave().clear_log();
      const size_t first = bench.offers().size();
      uint64_t in_stage = 0;
      int owed_at_abort = -1;
      // In every other case the beats still owed at the abort come back with error
      // responses, which the stopped unit must drop with their words
      const bool errors_after = index % 2 == 0;
      bench.set_hook([&](Bench& b) {
        if (b.stage() == point.first && ++in_stage == uint64_t(point.second)) {
          owed_at_abort = b.slave().beats_owed();
          b.abort();
          if (errors_after)
            for (uint64_t word = 0; word < stored.words(); ++word)
              b.slave().set_error(stored.addr(word), word % 2 ? kAxiSlverr : kAxiDecerr);
        }
      });
      bench.settle();
      bench.start();
      const SessionLog& log = bench.run();
      bench.set_hook(nullptr);
      test.check(log.aborted && owed_at_abort >= 0, what + ": abort never placed");
      Checks checks(test, what);
      checks.equal(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), "cause");
      for (size_t offer = first; offer < bench.offers().size(); ++offer)
        checks.check(bench.offers()[offer].edge <= log.abort_edge + 1,
                     "burst at " + hex(bench.offers()[offer].addr) + " first offered in the cycle ending on edge " +
                         std::to_string(bench.offers()[offer].edge) + ", abort on edge " +
                         std::to_string(log.abort_edge));
      checks.equal(log.errors, 0, "image errors");
      check_stopped(checks, log);
      checks.done();
      test.check(bench.drain(10000), what + ": the drain stage never emptied");
      test.check_eq(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), what + ": cause after the drain");
      bench.slave().clear_all_errors();
      test.note(what + " in stage " + std::to_string(int(point.first)) + " with " + std::to_string(owed_at_abort) +
                " beats owed" + (errors_after ? ", answered with error responses" : ""));
      // The next image lies at the same base, so a stale beat would be read as its own
      check_next_session(test, bench, random, what, kBase);
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// Design review P-01: a core reset alone with beats owed. The drain stage keeps the
// owed count and the offered address, the beats are dropped, and the next session's
// header read, started once the drain stage is empty, takes none of them.
WKL_TEST(fetch_core_reset_owed) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 11);
  AxiSlaveConfig config = slave_config(test.seed(), 1024);
  Bench bench(test, config);
  bench.timing().fill_limit = 40000;
  for (int round = 0; round < 4; ++round) {
    try {
      const std::string what = "core reset " + std::to_string(round);
      const Stored stored = make_stored(random, Shape{30, 160, 4, 2});
      place(bench, stored);
      AxiSlaveConfig wait = bench.slave().config();
      wait.arready_wait = round == 3 ? 40 : -1;
      bench.slave().configure(wait);
      bench.settle();
      bench.start();
      if (round < 3) {
        // In the loop, with the data bursts of a 1,024-cycle memory in flight
        test.check(bench.step_until([&] { return bench.stage() == Stage::kLoop; }, 60000),
                   what + ": loop never reached");
        bench.step(round == 0 ? 1500 : round == 1 ? 3000 : 6000);
      } else {
        // The header address is still waiting for ARREADY
        test.check(bench.step_until([&] { return bool(bench.top().arvalid); }, 100), what + ": no address offered");
        bench.step(5);
      }
      const int owed = bench.slave().beats_owed();
      const bool offered = bench.top().arvalid;
      bench.core_reset(true);
      // In round 1 the owed beats come back with error responses, dropped like the others
      if (round == 1)
        for (uint64_t word = 0; word < stored.words(); ++word) bench.slave().set_error(stored.addr(word), kAxiSlverr);
      bench.step(1 + random() % 8);
      bench.core_reset(false);
      Checks checks(test, what);
      checks.check(!bench.top().word_available && !bench.top().header_done && !bench.top().regs_header_ok,
                   "verdicts or a word left after the core reset");
      checks.equal(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), "cause after the core reset");
      checks.equal(uint64_t(bench.top().regs_skip_periods), uint64_t(0), "skipped periods after the core reset");
      checks.check(owed > 0 || offered, "nothing owed at the reset");
      checks.done();
      wait.arready_wait = -1;
      bench.slave().configure(wait);
      test.note(what + ": " + std::to_string(owed) + " beats owed" + (offered ? ", an address offered" : ""));

      // Start in the first cycle that the drain rule allows, with a new image at the same
      // base, so that a stale beat would be read as the new header
      test.check(bench.step_until([&] { return !bench.top().drain_busy; }, 20000), what + ": drain never emptied");
      test.check_eq(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), what + ": cause after the drain");
      bench.slave().clear_all_errors();
      const Stored next = make_stored(random, Shape{3, 20, 4, 1}, kBase);
      place(bench, next);
      size_t first = 0;
      const SessionLog& log = run_session(bench, &first);
      check_complete(test, bench, next, log, first, what + ", next session");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// A bus reset alone: in HEADER, in the loop and while idle with beats owed. The session
// is aborted with cause BUS_RESET, nothing crosses the bus until the drain stage leaves
// reset, and a session started in the first cycle after that reads its image right.
WKL_TEST(fetch_bus_reset) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 12);
  Bench bench(test, slave_config(test.seed(), 300));
  bench.timing().fill_limit = 40000;
  // The bus reset takes up to four edges to abort, so the trailer verdict is kept that long
  bench.timing().check_cycles = 8;
  const std::vector<std::pair<Stage, int>> points{{Stage::kHeader, 3}, {Stage::kHeader, 250}, {Stage::kFill, 50},
                                                  {Stage::kLoop, 700}, {Stage::kTrailer, 1}};
  int index = 0;
  for (const auto& point : points) {
    try {
      const std::string what = "bus reset " + std::to_string(index++);
      const Stored stored = make_stored(random, Shape{10, 120, 4, 2});
      place(bench, stored);
      uint64_t in_stage = 0;
      uint64_t reset_edge = 0;
      bench.set_hook([&](Bench& b) {
        if (reset_edge == 0 && b.stage() == point.first && ++in_stage == uint64_t(point.second)) {
          reset_edge = b.edge() + 1;
          b.bus_reset(true);
        }
      });
      bench.settle();
      bench.start();
      bench.step_until([&] { return reset_edge != 0 || !bench.running(); }, 200000);
      bench.set_hook(nullptr);
      test.check(reset_edge != 0, what + ": reset never placed");
      bench.step(2 + random() % 5);
      bench.bus_reset(false);
      const SessionLog& log = bench.run();
      ErrorExpect expect;
      expect.cause = kCauseBusReset;
      expect.addr = 0;
      expect.abort_pulse = 1;
      check_error(test, bench, log, expect, what);
      test.check(!log.trailer_done || point.first == Stage::kTrailer, what + ": trailer verdict after the reset");
      // The status falls two edges after the drain stage leaves reset, and the start
      // follows at once
      test.check(bench.step_until([&] { return !bench.top().bus_reset_status; }, 10), what + ": still in bus reset");
      const Stored next = make_stored(random, Shape{3, 20, 4, 1});
      place(bench, next);
      size_t first = 0;
      const SessionLog& next_log = run_session(bench, &first);
      check_complete(test, bench, next, next_log, first, what + ", next session");
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }

  // Idle with beats owed after an abort: the bus reset empties the drain stage at once
  const Stored stored = make_stored(random, Shape{10, 120, 4, 2});
  place(bench, stored);
  uint64_t fill_cycles = 0;
  bench.set_hook([&](Bench& b) {
    if (b.stage() == Stage::kFill && ++fill_cycles == 40) b.abort();
  });
  bench.run();
  bench.set_hook(nullptr);
  bench.step(5);
  test.check(bench.slave().beats_owed() > 0 && bench.top().drain_busy, "idle: nothing owed after the abort");
  bench.bus_reset(true);
  bench.step(3);
  test.check(!bench.top().drain_busy, "idle: drain busy in the bus reset");
  bench.step(1);
  bench.bus_reset(false);
  test.check(bench.step_until([&] { return !bench.top().bus_reset_status; }, 10), "idle: still in bus reset");
  test.check_eq(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone),
                "idle: a bus reset outside a session is an error");
  outcome.run([&] { check_next_session(test, bench, random, "idle bus reset"); });
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// Design review P-05: an abort on every edge around an address handshake. The offered
// address stays until its handshake, a handshake on the abort edge is owed like any
// other, and a session started after the drain reads its own image.
WKL_TEST(fetch_abort_around_handshake) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 13);
  AxiSlaveConfig config = slave_config(test.seed(), 200);
  config.arready_wait = 4;
  const Stored stored = make_stored(random, Shape{20, 100, 4, 2});

  // A reference run gives the edges, which repeat exactly in every run below
  uint64_t handshake = 0;
  uint64_t offer_edge = 0;
  {
    Bench bench(test, config);
    place(bench, stored);
    const size_t first = bench.offers().size();
    bench.start();
    bench.step_until([&] { return bench.offers().size() >= first + 4 && bench.offers()[first + 3].handshake_edge; },
                     20000);
    offer_edge = bench.offers()[first + 3].edge;
    handshake = bench.offers()[first + 3].handshake_edge;
    test.check(handshake == offer_edge + 4, "reference run: handshake edge");
  }
  for (int offset = -7; offset <= 3; ++offset) {
    try {
      const std::string what =
          "abort on handshake edge " + std::string(offset >= 0 ? "+" : "") + std::to_string(offset);
      Bench bench(test, config);
      place(bench, stored);
      const size_t first = bench.offers().size();
      const uint64_t abort_edge = handshake + uint64_t(int64_t(offset));
      bench.set_hook([&](Bench& b) {
        if (b.edge() + 1 == abort_edge) b.abort();
      });
      bench.start();
      const SessionLog& log = bench.run();
      bench.set_hook(nullptr);
      test.check_eq(log.abort_edge, abort_edge, what + ": abort edge");
      Checks checks(test, what);
      for (size_t offer = first; offer < bench.offers().size(); ++offer) {
        const Offer& seen = bench.offers()[offer];
        checks.check(seen.edge <= log.abort_edge + 1,
                     "burst at " + hex(seen.addr) + " first offered in the cycle ending on edge " +
                         std::to_string(seen.edge));
      }
      check_stopped(checks, log);
      checks.done();
      test.check(bench.drain(5000), what + ": the drain stage never emptied");
      check_next_session(test, bench, random, what, kBase);
      bench.check_bus();
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.done();
}

// A session started in the first cycle after a core reset ends, and in the first cycle
// after the drain stage leaves a bus reset, with the beats of both arriving at once
WKL_TEST(fetch_first_cycle_after_reset) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 14);
  Bench bench(test, slave_config(test.seed(), 1));
  for (int round = 0; round < 3; ++round) {
    try {
      Stored stored = make_stored(random, Shape{2, 10, 4, 1});
      place(bench, stored);
      bench.core_reset(true);
      bench.step(1 + round);
      bench.core_reset(false);
      const uint64_t release = bench.edge();
      size_t first = bench.offers().size();
      bench.slave().clear_log();
      bench.settle();
      bench.start();
      const SessionLog& log = bench.run();
      test.check_eq(log.start_edge, release + 1, "start after core reset: start edge");
      check_complete(test, bench, stored, log, first, "start after core reset " + std::to_string(round));

      stored = make_stored(random, Shape{2, 10, 4, 1});
      place(bench, stored);
      bench.bus_reset(true);
      bench.step(1 + round);
      bench.bus_reset(false);
      test.check(bench.leave_bus_reset(), "still in bus reset");
      first = bench.offers().size();
      bench.slave().clear_log();
      bench.settle();
      bench.start();
      const SessionLog& after_bus = bench.run();
      check_complete(test, bench, stored, after_bus, first, "start after bus reset " + std::to_string(round));
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// The session levels to the sequencer say nothing before a session has run them. After
// the power-on reset, and after a core reset that follows a complete session, no header
// verdict, fill, record verdict or trailer verdict may show until the next start.
WKL_TEST(fetch_levels_after_reset) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 16);
  Bench bench(test, slave_config(test.seed(), 1));
  auto check_quiet = [&](const std::string& when) {
    for (int cycle = 0; cycle < 8; ++cycle) {
      const auto& top = bench.top();
      const std::string at = when + ", cycle " + std::to_string(cycle) + ": ";
      test.check(!top.header_done, at + "header done");
      test.check(!top.header_ok, at + "header ok");
      test.check(!top.filled, at + "filled");
      test.check(!top.record_checked, at + "record checked");
      test.check(!top.record_bad, at + "record bad");
      test.check(!top.trailer_done, at + "trailer done");
      test.check(!top.trailer_ok, at + "trailer ok");
      test.check(!top.fetch_abort, at + "abort");
      bench.step();
    }
  };
  outcome.run([&] { check_quiet("after the power-on reset"); });
  for (int round = 0; round < 2; ++round) {
    try {
      Stored stored = make_stored(random, Shape{2, 6 + uint32_t(round), 4, 1});
      place(bench, stored);
      size_t first = 0;
      const SessionLog& log = run_session(bench, &first);
      check_complete(test, bench, stored, log, first, "session " + std::to_string(round));
      test.check(bench.drain(), "session " + std::to_string(round) + ": the drain stage never emptied");
      bench.core_reset(true);
      bench.step(2);
      bench.core_reset(false);
      check_quiet("after the core reset of round " + std::to_string(round));
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.run([&] { bench.check_bus(); });
  outcome.done();
}

// An abort taken on the edge on which the header would be accepted wins: HEADER_OK stays
// clear and no data burst is offered. The header is accepted on the edge after the one
// that raises the verdict, so the sweep runs from the edge before the verdict to the
// edge after the acceptance.
WKL_TEST(fetch_abort_on_header_accept) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 15);
  const AxiSlaveConfig config = slave_config(test.seed(), 40);
  const Stored stored = make_stored(random, Shape{6, 50, 4, 2});
  uint64_t verdict = 0;
  {
    Bench bench(test, config);
    place(bench, stored);
    const SessionLog& log = run_session(bench);
    verdict = log.header_edge;
    test.check(log.header_ok && verdict != 0, "reference run: header not accepted");
  }
  const uint64_t accept = verdict + 1;
  for (int offset = -2; offset <= 1; ++offset) {
    try {
      const std::string what = "abort on the acceptance edge " + std::string(offset >= 0 ? "+" : "") +
                               std::to_string(offset);
      Bench bench(test, config);
      place(bench, stored);
      const size_t first = bench.offers().size();
      const uint64_t abort_edge = accept + uint64_t(int64_t(offset));
      bench.set_hook([&](Bench& b) {
        if (b.edge() + 1 == abort_edge) b.abort();
      });
      const SessionLog& log = run_session(bench);
      bench.set_hook(nullptr);
      Checks checks(test, what);
      checks.equal(log.abort_edge, abort_edge, "abort edge");
      size_t data_bursts = 0;
      for (size_t offer = first; offer < bench.offers().size(); ++offer)
        if (bench.offers()[offer].addr >= stored.addr(16)) ++data_bursts;
      if (offset <= 0) {
        checks.check(!bench.top().regs_header_ok, "HEADER_OK set after the abort won");
        checks.equal(data_bursts, size_t(0), "data bursts");
      } else {
        checks.check(bench.top().regs_header_ok, "HEADER_OK clear although the header was accepted");
      }
      checks.check(log.words.empty(), "words delivered");
      checks.equal(log.errors, 0, "image errors");
      check_stopped(checks, log);
      checks.done();
      test.check(bench.drain(5000), what + ": the drain stage never emptied");
      bench.check_bus();
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.done();
}

// An error response accepted on the edge that takes an abort is an image error found on
// that edge, so it is recorded beside the abort. The sweep places the abort from the edge
// before the error beat's acceptance to the edge after it, on a header beat and on a
// data beat, and likewise around the edge on which a bad record is found.
WKL_TEST(fetch_error_on_abort_edge) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 17);
  const AxiSlaveConfig config = slave_config(test.seed(), 20);
  const Stored stored = make_stored(random, Shape{6, 40, 4, 2});
  struct Case {
    std::string name;
    uint64_t word;
    uint8_t resp;
  };
  // An abort from one edge before to one edge after the edge on which an error is found.
  // The sequencer posts ERROR.IMAGE from the cause-set level of the cycle after the end,
  // which is the cycle after the abort edge when the abort ends HEADER.
  const auto sweep_abort = [&](const std::string& name, const Stored& image,
                               const std::function<void(Bench&)>& prepare, uint64_t found, uint32_t cause,
                               uint64_t addr) {
    for (int offset = -1; offset <= 1; ++offset) {
      try {
        const std::string what = name + " " + (offset >= 0 ? "+" : "") + std::to_string(offset);
        Bench bench(test, config);
        place(bench, image);
        prepare(bench);
        const uint64_t abort_edge = found + uint64_t(int64_t(offset));
        bool set_after_abort = false;
        bench.set_hook([&](Bench& b) {
          if (b.edge() + 1 == abort_edge) b.abort();
          if (b.edge() == abort_edge) set_after_abort = b.top().cause_set;
        });
        const SessionLog& log = run_session(bench);
        bench.set_hook(nullptr);
        test.check_eq(log.abort_edge, abort_edge, what + ": abort edge");
        test.check(set_after_abort == (offset >= 0), what + ": cause set in the cycle after the abort edge");
        if (offset < 0) {
          Checks checks(test, what);
          checks.equal(log.errors, 0, "image error pulses");
          checks.equal(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), "cause");
          check_stopped(checks, log);
          checks.done();
        } else {
          ErrorExpect expect;
          expect.cause = cause;
          expect.addr = addr;
          expect.abort_pulse = -1;
          check_error(test, bench, log, expect, what);
          test.check_eq(log.error_edge, found + 1, what + ": edge of the image error");
        }
        test.check(bench.drain(5000), what + ": the drain stage never emptied");
        bench.check_bus();
      } catch (const TestFailure& failure) {
        outcome.add(failure.what());
      }
    }
  };

  const std::vector<Case> cases{{"SLVERR on header word 15", 15, kAxiSlverr},
                                {"DECERR on a record 2 word", stored.record_word(2) + 1, kAxiDecerr}};
  for (const Case& entry : cases) {
    const uint64_t addr = stored.addr(entry.word);
    const uint32_t cause = entry.resp == kAxiSlverr ? kCauseSlverr : kCauseDecerr;

    // The reference run gives the acceptance edge, which repeats exactly below
    uint64_t accept = 0;
    {
      Bench bench(test, config);
      place(bench, stored);
      bench.slave().set_error(addr, entry.resp);
      run_session(bench);
      for (const AxiBeatRecord& beat : bench.slave().beats())
        if (beat.addr == addr && beat.resp == entry.resp) accept = beat.edge;
      test.check(accept != 0, entry.name + ": reference run: error beat never accepted");
    }
    sweep_abort(entry.name + ", abort on acceptance edge", stored,
                [&](Bench& bench) { bench.slave().set_error(addr, entry.resp); }, accept, cause, addr);
  }

  // A bad record found on the edge of the abort counts the same way. The record's
  // verdict rises on the edge on which it is found.
  Stored bad = make_stored(random, Shape{6, 40, 4, 2});
  bad.image->set_channel_word(bad.image->layout().number_index(2), uint16_t(3));
  bad.image->reseal_crc();
  uint64_t found = 0;
  {
    Bench bench(test, config);
    place(bench, bad);
    bench.set_hook([&](Bench& b) {
      if (found == 0 && b.top().record_checked && b.top().record_bad) found = b.edge();
    });
    run_session(bench);
    test.check(found != 0, "bad record: reference run: record never found bad");
  }
  sweep_abort("bad record, abort on the edge it is found", bad, [](Bench&) {}, found, kCauseNumber,
              bad.addr(bad.record_word(2)));

  // An abort that ends HEADER on the acceptance edge of the last header beat leaves
  // nothing owed, so a sequencer may start again as soon as the synchronized drain flag
  // allows. The old beat is judged in the cycle after the abort edge, and must neither
  // stop the new session nor leave it a cause, while the old session still counts its
  // error.
  outcome.run([&] {
    const std::string what = "start in the cycle after the abort edge";
    const uint64_t addr = stored.addr(15);
    uint64_t accept = 0;
    {
      Bench bench(test, config);
      place(bench, stored);
      bench.slave().set_error(addr, kAxiSlverr);
      run_session(bench);
      for (const AxiBeatRecord& beat : bench.slave().beats())
        if (beat.addr == addr) accept = beat.edge;
    }
    Bench bench(test, config);
    place(bench, stored);
    bench.slave().set_error(addr, kAxiSlverr);
    bool old_set = false;
    bool restarted = false;
    size_t first = 0;
    bench.set_hook([&](Bench& b) {
      if (b.edge() + 1 == accept) {
        b.abort();
        b.top().seq_fetch_clear = 1;
      }
      if (b.edge() == accept && !restarted) {
        old_set = b.top().cause_set;
        b.slave().clear_all_errors();
        restarted = true;
      }
    });
    bench.start();
    test.check(bench.step_until([&] { return restarted; }, 20000), what + ": abort never placed");
    bench.set_hook(nullptr);
    test.check(old_set, what + ": the old session's error not counted");
    test.check(bench.step_until([&] { return !bench.top().drain_busy && !bench.top().bus_reset_status; }, 100),
               what + ": the start rules never allowed a start");
    first = bench.offers().size();
    bench.start();
    test.check(bench.log().start_edge > accept, what + ": start edge");
    const SessionLog& log = bench.run();
    check_complete(test, bench, stored, log, first, what + ", new session");
  });
  outcome.done();
}

// The unit sees a bus reset through its synchronizer, two edges after the first edge
// for which the reset pin is low. A bus reset that the unit sees on the edge on which the
// session completes, or later, comes after the end and records nothing. One edge earlier
// it aborts the session with cause BUS_RESET, because its abort is then taken on the edge
// of the end.
WKL_TEST(fetch_bus_reset_at_end) {
  Outcome outcome(test);
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 18);
  const AxiSlaveConfig config = slave_config(test.seed(), 4);
  const Stored stored = make_stored(random, Shape{2, 6, 4, 1});
  uint64_t end = 0;
  {
    Bench bench(test, config);
    place(bench, stored);
    size_t first = 0;
    const SessionLog& log = run_session(bench, &first);
    check_complete(test, bench, stored, log, first, "reference run");
    end = log.end_edge;
  }
  for (int offset = -2; offset <= 1; ++offset) {
    try {
      const std::string what = "bus reset seen on the end edge " + std::string(offset >= 0 ? "+" : "") +
                               std::to_string(offset);
      Bench bench(test, config);
      place(bench, stored);
      const uint64_t seen = end + uint64_t(int64_t(offset));
      bench.set_hook([&](Bench& b) {
        if (b.edge() + 3 == seen) b.bus_reset(true);
      });
      const SessionLog& log = run_session(bench);
      bench.set_hook(nullptr);
      bench.step(3);
      bench.bus_reset(false);
      if (offset < 0) {
        ErrorExpect expect;
        expect.cause = kCauseBusReset;
        expect.abort_pulse = 1;
        check_error(test, bench, log, expect, what);
        test.check(log.aborted, what + ": session not aborted");
      } else {
        Checks checks(test, what);
        checks.check(log.ended && !log.aborted, "session did not complete");
        checks.equal(log.errors, 0, "image error pulses");
        checks.equal(log.unit_aborts, 0, "abort pulses");
        checks.equal(uint32_t(bench.top().regs_cause), uint32_t(kCauseNone), "cause");
        checks.equal(uint64_t(bench.top().regs_bad_addr), uint64_t(0), "bad address");
        check_stopped(checks, log);
        checks.done();
      }
      check_next_session(test, bench, random, what);
      bench.check_bus();
    } catch (const TestFailure& failure) {
      outcome.add(failure.what());
    }
  }
  outcome.done();
}
