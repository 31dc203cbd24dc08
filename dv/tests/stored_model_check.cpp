// The stored-pattern model against a plain cycle-by-cycle simulation of the image

#include <random>
#include <sstream>

#include "env.h"
#include "response_reference.h"
#include "stored_image.h"
#include "test_registry.h"
#include "wkl_model_image.h"
#include "wkl_model_stored.h"
#include "wkl_tables.h"

using namespace wkl;
using namespace wkl::tests;
using model::Config;
using model::Session;

namespace {

// One session run cell by cell from the image's memory words, with the header decoded
// here again, the ring generator and phase shifter by row parity, and the buffer running
// empty at random. An empty buffer holds a period whole, so it may change nothing.
struct StoredReference {
  const Config& registers;
  const env::ChainSetup& setup;
  const std::vector<uint64_t>& image;
  std::mt19937_64 stall;
  int stall_percent = 0;

  Session session;
  bool stopped = false;
  uint64_t skipped = 0;
  uint64_t taken = 0;
  bool crc_ok = true;

  uint16_t channel(uint64_t index) const {
    const uint64_t word = index / 4 < image.size() ? image[index / 4] : 0;
    return uint16_t((word >> (16 * (index % 4))) & 0xFFFF);
  }

  static uint64_t ring_step(uint64_t x, uint16_t word) {
    uint64_t next = 0;
    for (int row = 0; row < 64; ++row) next |= uint64_t(__builtin_parityll(x & tables::PRPG_NEXT_MASK[row])) << row;
    for (int c = 0; c < 16; ++c)
      if ((word >> c) & 1) next ^= 1ull << tables::PRPG_INJECT_STAGE[c];
    return next;
  }

  // CRC-16/CCITT a byte at a time, high byte of each word first
  static uint16_t crc16(const std::vector<uint16_t>& words) {
    uint16_t crc = 0xFFFF;
    for (uint16_t word : words) {
      for (int byte : {word >> 8, word & 0xFF}) {
        crc ^= uint16_t(byte << 8);
        for (int bit = 0; bit < 8; ++bit) crc = uint16_t((crc & 0x8000) ? (crc << 1) ^ 0x1021 : crc << 1);
      }
    }
    return crc;
  }

  // Reflected CRC-32 from a table
  static uint32_t crc32(const std::vector<uint64_t>& words, uint64_t count) {
    uint32_t table[256];
    for (uint32_t n = 0; n < 256; ++n) {
      uint32_t c = n;
      for (int k = 0; k < 8; ++k) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      table[n] = c;
    }
    uint32_t crc = 0xFFFFFFFFu;
    for (uint64_t index = 0; index < count; ++index) {
      const uint64_t word = index < words.size() ? words[index] : 0;
      for (int byte = 0; byte < 8; ++byte) crc = table[(crc ^ uint32_t(word >> (8 * byte))) & 0xFF] ^ (crc >> 8);
    }
    return ~crc;
  }

  // One period that needs a word: empty periods first, then the word
  uint16_t take(uint64_t& cursor) {
    while (int(stall() % 100) < stall_percent) skipped++;
    taken++;
    return channel(cursor++);
  }

  void run() {
    session = Session();
    session.vote_fail.fill(-1);
    session.signature_known.fill(true);
    const uint64_t w1 = image[1];
    const int patterns = int(w1 & 0xFFFF) + 1;
    const int length = int((w1 >> 16) & 0xFF) + 1;
    const int init = int((w1 >> 24) & 0xF);
    const int entries = int((w1 >> 28) & 0x7);
    const bool single_pulse = (w1 >> 32) & 1;
    const uint32_t capture_enable = uint32_t(image[2] & 0x1FFFF);
    const uint64_t static_cluster = image[3] & ((1ull << 60) - 1);
    const uint64_t static_shared = image[4];
    std::array<uint32_t, 16> windows{};
    for (int w = 0; w < 16; ++w) windows[w] = uint32_t(image[5 + w / 2] >> (32 * (w % 2))) & 0xFFFFFF;
    const uint64_t stride = uint64_t(2 + 2 * entries + init + length + 3) / 4;
    const uint32_t enabled = registers.compare_enable & 0xFFFF;

    auto covers = [](uint32_t entry, int shared, int chain, int cycle) {
      if (!(entry & 1) || int((entry >> 1) & 1) != shared || int((entry >> 2) & 0x3F) != chain) return false;
      return int((entry >> 8) & 0xFF) <= cycle && cycle <= int((entry >> 16) & 0xFF);
    };

    std::array<env::PartitionState, 17> chains;
    for (auto& state : chains) state.reset();
    std::array<uint32_t, 17> misr{};
    std::array<bool, 17> misr_known;
    misr_known.fill(true);

    for (int pass = 0; pass <= patterns; ++pass) {
      uint64_t cursor = (16 + uint64_t(pass) * stride) * 4;
      const uint16_t number = channel(cursor++);
      std::vector<uint16_t> masks;
      for (int word = 0; word < 2 * entries; ++word) masks.push_back(take(cursor));
      const uint16_t check = channel(cursor++);
      std::vector<uint16_t> covered{number};
      covered.insert(covered.end(), masks.begin(), masks.end());
      if (number != uint16_t(pass) || check != crc16(covered)) {
        stopped = true;
        break;
      }
      std::vector<uint32_t> stream;
      for (int entry = 0; entry < entries; ++entry)
        stream.push_back(uint32_t(masks[2 * entry]) | (uint32_t(masks[2 * entry + 1]) << 16));

      uint64_t x = 0;
      if (pass < patterns)
        for (int word = 0; word < init; ++word) x = ring_step(x, take(cursor));

      for (int cycle = 0; cycle < length; ++cycle) {
        std::array<uint16_t, 17> word{};
        std::array<uint16_t, 17> unknown{};
        for (int p = 0; p < 17; ++p) {
          const int shared = p == 16;
          for (int chain = 0; chain < env::chain_count(p); ++chain) {
            bool masked = shared ? ((static_shared >> chain) & 1) : ((static_cluster >> chain) & 1);
            for (uint32_t entry : windows) masked = masked || covers(entry, shared, chain, cycle);
            for (uint32_t entry : stream) masked = masked || covers(entry, shared, chain, cycle);
            if (masked) continue;
            const uint16_t column =
                shared ? tables::COMPACTOR_SHARED_COLUMN[chain] : tables::COMPACTOR_CLUSTER_COLUMN[chain];
            if (chains[p].value[chain][0]) word[p] ^= column;
            if (!chains[p].known[chain][0]) unknown[p] |= column;
          }
        }

        std::array<bool, 64> cluster_in{}, shared_in{};
        if (pass < patterns) {
          for (int k = 0; k < 64; ++k) {
            cluster_in[k] = k < 60 && __builtin_parityll(x & tables::PS_CLUSTER_MASK[k]);
            shared_in[k] = __builtin_parityll(x & tables::PS_SHARED_MASK[k]);
          }
          x = ring_step(x, take(cursor));
        }
        for (int p = 0; p < 17; ++p) env::shift(setup, p, chains[p], p == 16 ? shared_in : cluster_in);

        if (pass == 0) continue;
        for (int p = 0; p < 17; ++p) {
          misr[p] = model::misr_step(misr[p], word[p]);
          if (unknown[p]) misr_known[p] = false;
        }
        reference_compare(session, word, unknown, enabled, cycle, pass - 1);
      }

      if (pass >= 1 && ((pass - 1) % 64 == 63 || pass == patterns)) reference_vote(session, misr, misr_known, enabled);

      if (pass < patterns) {
        for (int p = 0; p < 17; ++p) {
          if (!((capture_enable >> p) & 1)) continue;
          for (int pulse = 0; pulse < (single_pulse ? 1 : 2); ++pulse) {
            for (int chain = 0; chain < env::chain_count(p); ++chain) {
              const int chain_length = env::chain_length(setup, p, chain);
              for (int cell = chain_length; cell < env::kMaxLength; ++cell) chains[p].known[chain][cell] = false;
            }
            env::capture(setup, p, true, chains[p], nullptr);
          }
        }
      }
    }

    session.signature = misr;
    session.signature_known = misr_known;
    session.failed_clusters = session.compare_failed | session.vote_failed;
    if (stopped) {
      session.result = model::kResultAborted;
      session.errors = model::kErrorImage | model::kErrorAbort;
      return;
    }

    const uint64_t trailer = 16 + uint64_t(patterns + 1) * stride;
    crc_ok = uint32_t(image[trailer + 1]) == crc32(image, trailer + 1);
    if (crc_ok && (registers.golden_enable)) {
      for (int c = 0; c < 16; ++c) {
        if (((enabled >> c) & 1) && misr[c] != uint32_t(image[trailer])) session.golden_failed |= 1u << c;
      }
      session.shared_mismatch = misr[16] != uint32_t(image[trailer] >> 32);
    }
    session.failed_clusters |= session.golden_failed;
    const bool fail = session.failed_clusters != 0 || session.shared_mismatch;
    session.result = fail || !crc_ok ? model::kResultFail : model::kResultPass;
    session.errors = (fail ? model::kErrorSignature : 0u) | (crc_ok ? 0u : model::kErrorImage);
  }
};

#define EXPECT_SAME(field)                                                                  \
  do {                                                                                      \
    if (!(fast.field == slow.field)) {                                                      \
      std::ostringstream text;                                                              \
      text << what << ": model and cycle reference differ in " #field;                      \
      test.fail(text.str());                                                                \
    }                                                                                       \
  } while (0)

void compare_sessions(TestContext& test, const Session& fast, const Session& slow, const std::string& what) {
  EXPECT_SAME(signature);
  EXPECT_SAME(signature_known);
  EXPECT_SAME(intervals.size());
  for (size_t i = 0; i < fast.intervals.size(); ++i) {
    EXPECT_SAME(intervals[i].snapshot);
    EXPECT_SAME(intervals[i].known);
    EXPECT_SAME(intervals[i].no_majority);
    EXPECT_SAME(intervals[i].majority);
    EXPECT_SAME(intervals[i].failed);
  }
  EXPECT_SAME(pushes);
  EXPECT_SAME(push_count);
  EXPECT_SAME(slot_drops);
  EXPECT_SAME(failing_cycles);
  EXPECT_SAME(no_majority_cycles);
  EXPECT_SAME(unknown_compare_cycles);
  for (int c = 0; c < 16; ++c) EXPECT_SAME(first_fail[c].reg());
  EXPECT_SAME(vote_fail);
  EXPECT_SAME(failed_clusters);
  EXPECT_SAME(result);
  EXPECT_SAME(errors);
  EXPECT_SAME(history_count);
  EXPECT_SAME(history_no_majority);
  EXPECT_SAME(unrecorded);
}

}  // namespace

// Random images over random setups with X cells, faults, static masks, windows and
// mask-stream entries, some with a bad record or a bad CRC, each run with and without an
// empty buffer
WKL_TEST(stored_model_reference) {
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 0x5354);

  // Check word and CRC against their published check values ("12345678" in one word)
  const uint64_t text = 0x3837363534333231ull;
  test.check_eq(model::stored_image_crc({text}, 1), 0x9AE0DAAFu, "CRC-32 of 12345678");
  test.check_eq(model::stored_check_word({0x3132, 0x3334, 0x3536, 0x3738}), 0xA12Bu, "CRC-16 of 12345678");
  test.check_eq(model::stored_check_word({0x3132, 0x3334, 0x3536, 0x3738}),
                StoredReference::crc16({0x3132, 0x3334, 0x3536, 0x3738}), "CRC-16 of the reference");

  uint64_t stopped = 0, crc_bad = 0, failing = 0, unknown = 0, skipped = 0, stream_masked = 0;
  const int cases = 24;
  for (int index = 0; index < cases; ++index) {
    const std::string what = "case " + std::to_string(index);
    const int max_length = 1 + int(random() % 40);
    env::ChainSetup setup = index % 3 == 0 ? env::uniform_setup(max_length, random())
                                           : env::random_setup(random(), max_length, int(random() % 4));
    Config config;
    config.patterns = 1 + uint32_t(random() % 140);
    config.shift_length = uint32_t(std::min(256, max_length + int(random() % 3)));
    config.single_pulse = random() % 4 == 0;
    config.compare_enable = index % 5 == 0 ? uint32_t(random() & 0xFFFF) : 0xFFFF;
    config.capture_enable = index % 6 == 1 ? uint32_t(random() & 0x1FFFF) : 0x1FFFF;
    config.golden_enable = index % 7 != 3;
    config.static_mask_cluster = random() & random() & random() & ((1ULL << 60) - 1);
    config.static_mask_shared = random() & random() & random();
    for (auto& entry : config.windows) {
      if (random() % 3 == 0) {
        entry = stored_window(random() % 2, int(random() % 64), int(random() % 48), int(random() % 48));
      }
    }
    for (int f = int(random() % 3); f > 0; --f) {
      env::Fault fault;
      fault.active = true;
      fault.cluster = int(random() % 17);
      fault.chain = int(random() % env::chain_count(fault.cluster));
      fault.cell = int(random() % env::chain_length(setup, fault.cluster, fault.chain));
      fault.value = int(random() % 2);
      setup.faults.push_back(fault);
    }

    const uint32_t entries = uint32_t(random() % 5);
    StoredImage image = make_stored_image(stored_header(config, 4 + uint32_t(random() % 12), entries), random());
    for (uint64_t pattern = 0; pattern <= config.patterns; ++pattern) {
      for (uint32_t entry = 0; entry < entries; ++entry) {
        if (random() % 2) {
          image.set_entry(pattern, entry,
                          stored_window(random() % 2, int(random() % 64), int(random() % 48), int(random() % 48)) |
                              (uint32_t(random()) & 0xFF000000u));
        }
      }
    }
    // X cells masked by the stream alone in some passes
    for (const env::Cell& cell : setup.cluster_x) {
      if (entries > 0 && random() % 2) {
        const uint64_t pattern = 1 + random() % config.patterns;
        image.set_entry(pattern, 0, stored_window(false, cell.chain, cell.cell, cell.cell));
        stream_masked++;
      }
    }
    image.set_goldens(uint32_t(random()), uint32_t(random()));
    image.seal();

    const int damage = int(random() % 6);
    if (damage == 1) {
      // A flipped mask or number bit in one record
      const uint64_t pattern = random() % (config.patterns + 1);
      const uint32_t offset = entries > 0 && random() % 2 ? image.mask_offset(uint32_t(random() % (2 * entries))) : 0;
      const uint64_t at = image.record_index(pattern, offset);
      image.set_channel(at, uint16_t(image.channel(at) ^ (1u << (random() % 16))));
      image.seal_crc();
    } else if (damage == 2) {
      // A flipped bit of an init or shift word, seen by the CRC alone
      const uint64_t pattern = random() % config.patterns;
      const uint64_t at = image.record_index(pattern, image.init_offset(0) + uint32_t(random() % 4));
      image.set_channel(at, uint16_t(image.channel(at) ^ 1));
    } else if (damage == 3) {
      // Goldens that match, so a clean image passes unless a fault shows
      model::StoredModel first(config, setup, image.words);
      const model::StoredPrediction run = first.run();
      image.set_goldens(run.session.signature[0], run.session.signature[16]);
      image.seal_crc();
    }

    const model::StoredPrediction prediction = model::StoredModel(config, setup, image.words).run();
    test.check(prediction.header_check == model::StoredCause::kNone, what + ": header refused");
    for (int stall_percent : {0, 40}) {
      StoredReference reference{config, setup, image.words, std::mt19937_64(random()), stall_percent};
      reference.run();
      compare_sessions(test, prediction.session, reference.session,
                       what + (stall_percent ? " with an empty buffer" : ""));
      test.check_eq(prediction.crc_ok, reference.crc_ok, what + ": CRC verdict");
      test.check_eq(prediction.bad_record >= 0, reference.stopped, what + ": bad record");
      if (!reference.stopped) test.check_eq(reference.taken, prediction.words_taken, what + ": words taken");
      skipped += reference.skipped;
    }
    stopped += prediction.bad_record >= 0;
    crc_bad += !prediction.crc_ok && prediction.bad_record < 0;
    failing += prediction.session.failed_clusters != 0;
    unknown += !prediction.session.all_known();
  }
  test.check(stopped > 0 && crc_bad > 0 && failing > 0 && skipped > 0 && stream_masked > 0,
             "the random cases missed a bad record, a bad CRC, a failing cluster or an empty buffer");
  test.note(std::to_string(cases) + " random images agree with the cycle reference (" + std::to_string(stopped) +
            " bad records, " + std::to_string(crc_bad) + " bad CRCs, " + std::to_string(failing) +
            " with failing clusters, " + std::to_string(unknown) + " with unknown bits, " +
            std::to_string(skipped) + " empty periods)");

  // Header checks in their order
  Config registers;
  registers.patterns = 3;
  registers.shift_length = 8;
  StoredImage good = make_stored_image(stored_header(registers, 4, 1), 7);
  const model::StoredWindow fits{0x1000, good.bytes(), 40};
  test.check(model::check_stored_header(good.words, registers, fits).cause == model::StoredCause::kNone,
             "a good header is refused");
  auto refused = [&](int word, uint64_t flip, model::StoredCause expected, const std::string& name,
                     uint64_t size = 0, uint64_t bad_word = ~0ull) {
    std::vector<uint64_t> words = good.words;
    words[size_t(word)] ^= flip;
    const auto seen = model::check_stored_header(words, registers, {0x1000, size ? size : good.bytes(), 40});
    test.check(seen.cause == expected, "header with " + name + " gives cause " + std::to_string(int(seen.cause)));
    const uint64_t bad = bad_word != ~0ull ? bad_word : uint64_t(word);
    test.check_eq(seen.word, bad, "bad word of a header with " + name);
  };
  refused(0, 1, model::StoredCause::kIdentifier, "a wrong identifier");
  refused(0, 1ull << 33, model::StoredCause::kVersion, "version 3");
  refused(0, 1, model::StoredCause::kWindow, "a window past the top", (1ull << 40) - 0x1000 + 8, 0);
  refused(0, 1ull << 50, model::StoredCause::kFormat, "a reserved bit of word 0");
  refused(14, 1, model::StoredCause::kFormat, "a bit in word 14");
  refused(1, uint64_t(4 ^ 3) << 24, model::StoredCause::kFormat, "I of 3");
  refused(1, uint64_t(1 ^ 5) << 28, model::StoredCause::kFormat, "E of 5");
  refused(1, 1ull << 32, model::StoredCause::kSettings, "SINGLE_PULSE set");
  refused(3, 1ull << 7, model::StoredCause::kSettings, "a static mask bit");
  refused(1, 0, model::StoredCause::kSize, "an image one word over IMAGE_SIZE", good.bytes() - 8);
  refused(1, 0x4ull << 28, model::StoredCause::kFormat, "E of 5 in an image over IMAGE_SIZE", 128);
  refused(4, 1, model::StoredCause::kSize, "a shared mask bit in an image over IMAGE_SIZE", 128, 1);
  refused(2, 1, model::StoredCause::kSettings, "capture enable 0x1FFFE");
  refused(9, 1ull << 40, model::StoredCause::kSettings, "window entry 9 changed");

  // The specification's worked example
  const std::vector<uint64_t> example = {
      0x00000001574B5350ull, 0x0000000214030001ull, 0x0001FFFF0001FFFFull, 0, 0, 0x000000000003021Dull, 0, 0, 0, 0,
      0, 0, 0, 0, 0, 0, 0x0E10000000000000ull, 0xA004A003A002A001ull, 0xB004B003B002B001ull,
      0x5A24000201150001ull, 0xA104A103A102A101ull, 0xB104B103B102B101ull, 0x56C10003000F0002ull, 0, 0,
      0x0123456789ABCDEFull, 0x00000000596097C8ull};
  Config reset_registers;
  reset_registers.pe_force_capture = true;
  reset_registers.windows[0] = 0x0003021D;
  test.check(model::check_stored_header(example, reset_registers, {0, 216, 40}).cause == model::StoredCause::kNone,
             "the worked example's header is refused");
  test.check(model::check_stored_header(example, reset_registers, {0, 208, 40}).cause == model::StoredCause::kSize,
             "the worked example fits in 208 bytes");
  const model::StoredHeader header = model::decode_stored_header(example);
  test.check_eq(header.stride(), 3u, "worked example stride");
  test.check_eq(header.image_bytes(), 216u, "worked example size");
  test.check_eq(model::stored_image_crc(example, 26), 0x596097C8u, "worked example CRC-32");
  for (uint64_t pattern = 0; pattern <= 2; ++pattern)
    test.check(model::read_stored_record(example, header, pattern).valid(pattern),
               "worked example record " + std::to_string(pattern) + " fails its check");
  test.check_eq(model::read_stored_record(example, header, 1).entries().at(0), 0x00020115u, "record 1 entry");
  test.check_eq(model::read_stored_record(example, header, 1).init.at(3), 0xA104u, "record 1 init word 3");
  test.check_eq(model::read_stored_record(example, header, 0).shift.at(0), 0xB001u, "record 0 shift word 0");
  const model::StoredPrediction run = model::StoredModel(reset_registers, env::uniform_setup(4), example).run();
  test.check(run.crc_ok && run.bad_record < 0 && run.golden_cluster == 0x89ABCDEFu && run.golden_shared == 0x01234567u,
             "the worked example's trailer");

  // This test's own image builder against the worked example
  StoredImage built = make_stored_image(header, 1);
  for (uint32_t word = 0; word < 4; ++word) {
    built.set_channel(built.record_index(0, built.init_offset(word)), uint16_t(0xA001 + word));
    built.set_channel(built.record_index(1, built.init_offset(word)), uint16_t(0xA101 + word));
    built.set_channel(built.record_index(0, built.shift_offset(word)), uint16_t(0xB001 + word));
    built.set_channel(built.record_index(1, built.shift_offset(word)), uint16_t(0xB101 + word));
  }
  built.set_entry(1, 0, 0x00020115);
  built.set_entry(2, 0, 0x0003000F);
  built.set_goldens(0x89ABCDEF, 0x01234567);
  built.seal();
  test.check(built.words == example, "the image builder differs from the worked example");

  // The same images from the model's image writer
  for (int index = 0; index < 8; ++index) {
    Config config;
    config.patterns = 1 + uint32_t(random() % 20);
    config.shift_length = 1 + uint32_t(random() % 256);
    config.single_pulse = random() % 2;
    config.static_mask_shared = random();
    config.windows[random() % 16] = uint32_t(random()) & 0xFFFFFF;
    const uint32_t init = 4 + uint32_t(random() % 12), entries = uint32_t(random() % 5);
    StoredImage mine = make_stored_image(stored_header(config, init, entries), random());
    for (uint64_t pattern = 0; pattern <= config.patterns; ++pattern)
      for (uint32_t entry = 0; entry < entries; ++entry) mine.set_entry(pattern, entry, uint32_t(random()));
    mine.set_goldens(uint32_t(random()), uint32_t(random()));
    mine.seal();
    std::vector<model::RecordWords> records;
    for (uint64_t pattern = 0; pattern <= config.patterns; ++pattern) {
      const model::StoredRecord record = model::read_stored_record(mine.words, mine.header, pattern);
      records.push_back({record.mask, pattern < config.patterns ? record.init : std::vector<uint16_t>{},
                         pattern < config.patterns ? record.shift : std::vector<uint16_t>{}});
    }
    const model::Image theirs(model::ImageHeader::from_config(config, init, entries), records,
                              uint32_t(mine.words[mine.trailer()]), uint32_t(mine.words[mine.trailer()] >> 32));
    test.check(theirs.words() == mine.words, "image " + std::to_string(index) + " differs from the image writer's");
  }
}
