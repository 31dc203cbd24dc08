// The image writer of stored-pattern sessions against the specification's example

#include <random>

#include "test_registry.h"
#include "wkl_model_image.h"

using namespace wkl;
using namespace wkl::model;

namespace {

// Header, records and trailer read back field by field from the memory words, by the
// specification's bit positions
void check_fields(TestContext& test, const Image& image, const std::vector<RecordWords>& records,
                  const std::string& what) {
  const ImageHeader& header = image.header();
  const auto& words = image.words();
  const int entries = int(header.mask_entries);
  const int init = int(header.init_cycles);
  const int length = int(header.shift_length);
  const int patterns = int(header.patterns);
  const int stride = (2 + 2 * entries + init + length + 3) / 4;
  test.check_eq(image.layout().stride(), stride, what + ": stride");
  test.check_eq(words.size(), size_t(16 + (patterns + 1) * stride + 2), what + ": memory words");
  test.check_eq(image.bytes(), uint64_t(8) * words.size(), what + ": bytes");

  test.check_eq(words[0], 0x0000'0001'574B'5350ull, what + ": header word 0");
  test.check_eq(words[1] & 0xFFFF, uint64_t(patterns - 1), what + ": N - 1");
  test.check_eq((words[1] >> 16) & 0xFF, uint64_t(length - 1), what + ": L - 1");
  test.check_eq((words[1] >> 24) & 0xF, uint64_t(init), what + ": I");
  test.check_eq((words[1] >> 28) & 0x7, uint64_t(entries), what + ": E");
  test.check_eq((words[1] >> 32) & 1, uint64_t(header.single_pulse), what + ": SINGLE_PULSE");
  test.check_eq((words[1] >> 33) & 1, uint64_t(header.pe_force_capture), what + ": PE_FORCE_CAPTURE");
  test.check_eq(words[1] >> 34, uint64_t(0), what + ": word 1 reserved");
  test.check_eq(words[2], uint64_t(header.capture_enable) | uint64_t(header.macro_bound) << 32, what + ": word 2");
  test.check_eq(words[3], header.static_mask_cluster, what + ": word 3");
  test.check_eq(words[4], header.static_mask_shared, what + ": word 4");
  for (int entry = 0; entry < 16; ++entry)
    test.check_eq(uint32_t(words[5 + entry / 2] >> (32 * (entry % 2))), header.windows[entry],
                  what + ": WINDOW" + std::to_string(entry));
  for (int word = 13; word < 16; ++word) test.check_eq(words[word], uint64_t(0), what + ": header word 13 to 15");

  auto channel = [&](uint64_t index) { return uint16_t(words[index / 4] >> (16 * (index % 4))); };
  for (int pattern = 0; pattern <= patterns; ++pattern) {
    const std::string where = what + " record " + std::to_string(pattern);
    const uint64_t first = 4 * (16 + uint64_t(pattern) * uint64_t(stride));
    std::vector<uint16_t> covered;
    uint64_t index = first;
    test.check_eq(channel(index), uint16_t(pattern), where + ": pattern number");
    covered.push_back(channel(index++));
    for (int word = 0; word < 2 * entries; ++word) {
      test.check_eq(channel(index), records[pattern].mask[word], where + ": mask word");
      covered.push_back(channel(index++));
    }
    test.check_eq(channel(index++), crc16_words(covered), where + ": check word");
    for (int word = 0; word < init; ++word)
      test.check_eq(channel(index++), pattern < patterns ? records[pattern].init[word] : uint16_t(0),
                    where + ": init word");
    for (int word = 0; word < length; ++word)
      test.check_eq(channel(index++), pattern < patterns ? records[pattern].shift[word] : uint16_t(0),
                    where + ": shift word");
    for (; index < first + 4 * uint64_t(stride); ++index)
      test.check_eq(channel(index), uint16_t(0), where + ": padding");
  }

  const uint64_t trailer = 16 + uint64_t(patterns + 1) * uint64_t(stride);
  test.check_eq(words[trailer + 1] >> 32, uint64_t(0), what + ": trailer reserved");
  test.check_eq(uint32_t(words[trailer + 1]), crc32_words(words, 0, trailer + 1), what + ": CRC-32");
}

std::vector<RecordWords> random_records(std::mt19937_64& random, const ImageHeader& header) {
  std::vector<RecordWords> records(header.patterns + 1);
  for (uint32_t pattern = 0; pattern <= header.patterns; ++pattern) {
    for (uint32_t word = 0; word < 2 * header.mask_entries; ++word) records[pattern].mask.push_back(uint16_t(random()));
    if (pattern == header.patterns) continue;
    for (uint32_t word = 0; word < header.init_cycles; ++word) records[pattern].init.push_back(uint16_t(random()));
    for (uint32_t word = 0; word < header.shift_length; ++word) records[pattern].shift.push_back(uint16_t(random()));
  }
  return records;
}

}  // namespace

WKL_TEST(image_model_example) {
  // The specification's worked example: N 2, L 4, I 4, E 1, WINDOW0 0x0003021D, the
  // other settings at their reset values
  {
    ImageHeader header;
    header.patterns = 2;
    header.shift_length = 4;
    header.init_cycles = 4;
    header.mask_entries = 1;
    header.pe_force_capture = true;
    header.windows[0] = 0x0003021D;
    std::vector<RecordWords> records(3);
    records[0].mask = {0x0000, 0x0000};
    records[1].mask = {0x0115, 0x0002};
    records[2].mask = {0x000F, 0x0003};
    for (int pattern = 0; pattern < 2; ++pattern) {
      for (int word = 0; word < 4; ++word) {
        records[pattern].init.push_back(uint16_t(0xA001 + 0x100 * pattern + word));
        records[pattern].shift.push_back(uint16_t(0xB001 + 0x100 * pattern + word));
      }
    }
    const Image image(header, records, 0x89ABCDEF, 0x01234567);
    const std::vector<uint64_t> expected{
        0x00000001574B5350, 0x0000000214030001, 0x0001FFFF0001FFFF, 0, 0, 0x000000000003021D, 0, 0, 0, 0, 0, 0, 0,
        0, 0, 0, 0x0E10000000000000, 0xA004A003A002A001, 0xB004B003B002B001, 0x5A24000201150001,
        0xA104A103A102A101, 0xB104B103B102B101, 0x56C10003000F0002, 0, 0, 0x0123456789ABCDEF,
        0x00000000596097C8};
    test.check_eq(image.layout().stride(), 3, "example: stride");
    test.check_eq(image.bytes(), uint64_t(216), "example: bytes");
    test.check_eq(image.words().size(), expected.size(), "example: words");
    for (size_t word = 0; word < expected.size(); ++word)
      test.check_eq(image.words()[word], expected[word], "example: word " + std::to_string(word));
    check_fields(test, image, records, "example");

    ImageHeader longer = header;
    longer.shift_length = 5;
    test.check_eq(ImageLayout(longer).stride(), 4, "example with L 5: stride");
  }

  // Catalogue check values of both CRCs. The CRC-16 runs over 16-bit words most
  // significant bit first, which is "12345678" taken byte by byte.
  test.check_eq(crc16_words({0x3132, 0x3334, 0x3536, 0x3738}), uint16_t(0xA12B), "CRC-16 of 12345678");
  const uint8_t digits[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  test.check_eq(crc32_bytes(digits, 9), 0xCBF43926u, "CRC-32 of 123456789");
  test.check_eq(crc32_bytes(digits + 4, 5, crc32_bytes(digits, 4)), 0xCBF43926u, "CRC-32 in two parts");

  // Random images at the field limits, read back by bit position
  std::mt19937_64 random(test.seed() * 0x9E3779B97F4A7C15ULL + 25);
  const std::vector<std::array<uint32_t, 4>> shapes{
      {1, 1, 4, 0}, {2, 4, 4, 1}, {3, 256, 15, 4}, {5, 17, 7, 3}, {64, 29, 5, 2}, {2, 255, 4, 4}};
  for (const auto& shape : shapes) {
    ImageHeader header;
    header.patterns = shape[0];
    header.shift_length = shape[1];
    header.init_cycles = shape[2];
    header.mask_entries = shape[3];
    header.single_pulse = random() & 1;
    header.pe_force_capture = random() & 1;
    header.capture_enable = uint32_t(random()) & 0x1FFFF;
    header.macro_bound = uint32_t(random()) & 0x1FFFF;
    header.static_mask_cluster = random() & ((1ull << 60) - 1);
    header.static_mask_shared = random();
    for (auto& entry : header.windows) entry = uint32_t(random());
    const auto records = random_records(random, header);
    const Image image(header, records, uint32_t(random()), uint32_t(random()));
    const std::string what = "N " + std::to_string(shape[0]) + " L " + std::to_string(shape[1]);
    check_fields(test, image, records, what);
    test.check_eq(image.stored_crc(), image.expected_crc(), what + ": stored CRC");

    // The session takes the records in frame order
    std::vector<uint16_t> expected;
    for (uint32_t pattern = 0; pattern <= header.patterns; ++pattern) {
      const RecordWords& record = records[pattern];
      expected.insert(expected.end(), record.mask.begin(), record.mask.end());
      expected.insert(expected.end(), record.init.begin(), record.init.end());
      expected.insert(expected.end(), record.shift.begin(), record.shift.end());
    }
    test.check(image.session_words() == expected, what + ": session word order");

    // Each corruption breaks exactly its own check
    Image mask_bit = image;
    if (header.mask_entries > 0) {
      const int pattern = int(header.patterns) / 2;
      const uint64_t index = image.layout().mask_index(pattern, 1);
      mask_bit.set_channel_word(index, uint16_t(mask_bit.channel_word(index) ^ 0x0100));
      test.check(mask_bit.stored_check(pattern) != mask_bit.expected_check(pattern),
                 what + ": a flipped mask bit keeps its record's check word");
      test.check(mask_bit.stored_crc() != mask_bit.expected_crc(), what + ": a flipped mask bit keeps the CRC");
      mask_bit.reseal_check(pattern);
      mask_bit.reseal_crc();
      test.check_eq(mask_bit.stored_crc(), mask_bit.expected_crc(), what + ": resealed CRC");
    }
    Image golden = image;
    golden.flip_bit(image.layout().trailer_word(), 31);
    test.check(golden.stored_crc() != golden.expected_crc(), what + ": a flipped golden bit keeps the CRC");
    test.check_eq(golden.golden_cluster(), image.golden_cluster() ^ 0x80000000u, what + ": flipped golden");
  }

  // Records from a compressed session's periods and back
  CompConfig config;
  config.base.patterns = 3;
  config.base.shift_length = 9;
  config.mask_entries = 2;
  config.init_cycles = 5;
  std::vector<uint16_t> periods(comp_schedule(config).size() + 1);
  for (auto& word : periods) word = uint16_t(random());
  periods[0] = kStartWord;
  const auto records = records_from_periods(config, periods);
  test.check_eq(records.size(), size_t(4), "records of a compressed session");
  test.check(records[3].mask.size() == 4 && records[3].init.empty() && records[3].shift.empty(),
             "the last record holds mask words only");
  std::vector<uint16_t> masked = periods;
  const auto schedule = comp_schedule(config);
  for (size_t index = 0; index < schedule.size(); ++index)
    if (!schedule[index].takes_word) masked[index + 1] = 0;
  test.check(periods_from_records(config, records) == masked, "periods from records");
}
