// Memory images of stored-pattern sessions

#include "wkl_model_image.h"

#include <stdexcept>

namespace wkl::model {

namespace {

uint64_t field(uint64_t value, int lsb, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  return (value & mask) << lsb;
}

}  // namespace

// Header
ImageHeader ImageHeader::from_config(const Config& config, uint32_t init_cycles, uint32_t mask_entries) {
  ImageHeader header;
  header.patterns = config.patterns;
  header.shift_length = config.shift_length;
  header.init_cycles = init_cycles;
  header.mask_entries = mask_entries;
  header.single_pulse = config.single_pulse;
  header.pe_force_capture = config.pe_force_capture;
  header.capture_enable = config.capture_enable;
  header.macro_bound = config.macro_bound;
  header.static_mask_cluster = config.static_mask_cluster;
  header.static_mask_shared = config.static_mask_shared;
  header.windows = config.windows;
  return header;
}

std::array<uint64_t, kImageHeaderWords> ImageHeader::encode() const {
  std::array<uint64_t, kImageHeaderWords> words{};
  words[0] = field(kImageIdentifier, 0, 32) | field(kImageVersion, 32, 16);
  words[1] = field(patterns - 1, 0, 16) | field(shift_length - 1, 16, 8) | field(init_cycles, 24, 4) |
             field(mask_entries, 28, 3) | field(single_pulse, 32, 1) | field(pe_force_capture, 33, 1);
  words[2] = field(capture_enable, 0, 17) | field(macro_bound, 32, 17);
  words[3] = field(static_mask_cluster, 0, 60);
  words[4] = static_mask_shared;
  for (int entry = 0; entry < kWindows; ++entry) words[5 + entry / 2] |= field(windows[entry], 32 * (entry % 2), 32);
  return words;
}

// Layout
ImageLayout::ImageLayout(const ImageHeader& header)
    : patterns(int(header.patterns)),
      shift_length(int(header.shift_length)),
      init_cycles(int(header.init_cycles)),
      mask_entries(int(header.mask_entries)) {
  if (patterns < 1 || patterns > kImageMaxPatterns || shift_length < 1 || shift_length > 256 ||
      init_cycles < 0 || init_cycles > kImageMaxInit || mask_entries < 0 || mask_entries > 7)
    throw std::invalid_argument("image header field outside what its width can hold");
}

int ImageLayout::stride() const {
  const int channel_words = 2 + 2 * mask_entries + init_cycles + shift_length;
  return (channel_words + kChannelWordsPerMemoryWord - 1) / kChannelWordsPerMemoryWord;
}

uint64_t ImageLayout::record_word(int pattern) const {
  return uint64_t(kImageHeaderWords) + uint64_t(pattern) * uint64_t(stride());
}

uint64_t ImageLayout::trailer_word() const { return record_word(patterns + 1); }

uint64_t ImageLayout::memory_words() const { return trailer_word() + kImageTrailerWords; }

uint64_t ImageLayout::number_index(int pattern) const { return kChannelWordsPerMemoryWord * record_word(pattern); }

uint64_t ImageLayout::mask_index(int pattern, int word) const { return number_index(pattern) + 1 + uint64_t(word); }

uint64_t ImageLayout::check_index(int pattern) const {
  return number_index(pattern) + 1 + 2 * uint64_t(mask_entries);
}

uint64_t ImageLayout::init_index(int pattern, int word) const { return check_index(pattern) + 1 + uint64_t(word); }

uint64_t ImageLayout::shift_index(int pattern, int word) const {
  return check_index(pattern) + 1 + uint64_t(init_cycles) + uint64_t(word);
}

// Check words
uint16_t crc16_words(const std::vector<uint16_t>& words) {
  uint16_t crc = 0xFFFF;
  for (uint16_t word : words) {
    for (int bit = 15; bit >= 0; --bit) {
      const bool feedback = ((crc >> 15) & 1) ^ ((word >> bit) & 1);
      crc = uint16_t(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

uint32_t crc32_bytes(const uint8_t* bytes, size_t count, uint32_t crc) {
  crc = ~crc;
  for (size_t index = 0; index < count; ++index) {
    crc ^= bytes[index];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

uint32_t crc32_words(const std::vector<uint64_t>& words, size_t first, size_t count, uint32_t crc) {
  for (size_t index = first; index < first + count; ++index) {
    uint8_t bytes[8];
    for (int byte = 0; byte < 8; ++byte) bytes[byte] = uint8_t(words.at(index) >> (8 * byte));
    crc = crc32_bytes(bytes, 8, crc);
  }
  return crc;
}

// Image
Image::Image(const ImageHeader& header, const std::vector<RecordWords>& records, uint32_t golden_cluster,
             uint32_t golden_shared)
    : header_(header), layout_(header) {
  const int patterns = layout_.patterns;
  if (int(records.size()) != patterns + 1) throw std::invalid_argument("an image needs N + 1 records");
  words_.assign(layout_.memory_words(), 0);
  const auto encoded = header.encode();
  for (int word = 0; word < kImageHeaderWords; ++word) words_[word] = encoded[word];

  auto word_or_zero = [](const std::vector<uint16_t>& list, int index) -> uint16_t {
    return size_t(index) < list.size() ? list[index] : 0;
  };
  for (int pattern = 0; pattern <= patterns; ++pattern) {
    const RecordWords& record = records[pattern];
    set_channel_word(layout_.number_index(pattern), uint16_t(pattern));
    for (int word = 0; word < 2 * layout_.mask_entries; ++word)
      set_channel_word(layout_.mask_index(pattern, word), word_or_zero(record.mask, word));
    if (pattern < patterns) {
      for (int word = 0; word < layout_.init_cycles; ++word)
        set_channel_word(layout_.init_index(pattern, word), word_or_zero(record.init, word));
      for (int word = 0; word < layout_.shift_length; ++word)
        set_channel_word(layout_.shift_index(pattern, word), word_or_zero(record.shift, word));
    }
    reseal_check(pattern);
  }

  const uint64_t trailer = layout_.trailer_word();
  words_[trailer] = uint64_t(golden_cluster) | (uint64_t(golden_shared) << 32);
  reseal_crc();
}

uint16_t Image::channel_word(uint64_t index) const {
  return uint16_t(words_.at(index / kChannelWordsPerMemoryWord) >> (16 * (index % kChannelWordsPerMemoryWord)));
}

void Image::set_channel_word(uint64_t index, uint16_t value) {
  set_bits(index / kChannelWordsPerMemoryWord, int(16 * (index % kChannelWordsPerMemoryWord)), 16, value);
}

uint16_t Image::stored_check(int pattern) const { return channel_word(layout_.check_index(pattern)); }

uint16_t Image::expected_check(int pattern) const {
  std::vector<uint16_t> covered{channel_word(layout_.number_index(pattern))};
  for (int word = 0; word < 2 * layout_.mask_entries; ++word)
    covered.push_back(channel_word(layout_.mask_index(pattern, word)));
  return crc16_words(covered);
}

uint32_t Image::stored_crc() const { return uint32_t(words_[layout_.trailer_word() + 1]); }

uint32_t Image::expected_crc() const { return crc32_words(words_, 0, size_t(layout_.trailer_word()) + 1); }

uint32_t Image::golden_cluster() const { return uint32_t(words_[layout_.trailer_word()]); }

uint32_t Image::golden_shared() const { return uint32_t(words_[layout_.trailer_word()] >> 32); }

void Image::flip_bit(uint64_t word, int bit) { words_.at(word) ^= 1ull << bit; }

void Image::set_bits(uint64_t word, int lsb, int width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1) << lsb;
  uint64_t& target = words_.at(word);
  target = (target & ~mask) | ((value << lsb) & mask);
}

void Image::reseal_check(int pattern) { set_channel_word(layout_.check_index(pattern), expected_check(pattern)); }

void Image::reseal_crc() { words_[layout_.trailer_word() + 1] = expected_crc(); }

std::vector<RecordWords> Image::record_words() const {
  std::vector<RecordWords> records(size_t(layout_.patterns) + 1);
  for (int pattern = 0; pattern <= layout_.patterns; ++pattern) {
    RecordWords& record = records[pattern];
    for (int word = 0; word < 2 * layout_.mask_entries; ++word)
      record.mask.push_back(channel_word(layout_.mask_index(pattern, word)));
    if (pattern == layout_.patterns) continue;
    for (int word = 0; word < layout_.init_cycles; ++word)
      record.init.push_back(channel_word(layout_.init_index(pattern, word)));
    for (int word = 0; word < layout_.shift_length; ++word)
      record.shift.push_back(channel_word(layout_.shift_index(pattern, word)));
  }
  return records;
}

std::vector<uint16_t> Image::session_words() const {
  std::vector<uint16_t> stream;
  for (const RecordWords& record : record_words()) {
    stream.insert(stream.end(), record.mask.begin(), record.mask.end());
    stream.insert(stream.end(), record.init.begin(), record.init.end());
    stream.insert(stream.end(), record.shift.begin(), record.shift.end());
  }
  return stream;
}

// Compressed frames
std::vector<RecordWords> records_from_periods(const CompConfig& config, const std::vector<uint16_t>& words) {
  const auto periods = comp_schedule(config);
  std::vector<RecordWords> records(size_t(config.base.patterns) + 1);
  for (size_t index = 0; index < periods.size(); ++index) {
    const Period& period = periods[index];
    if (!period.takes_word) continue;
    const uint16_t word = index + 1 < words.size() ? words[index + 1] : 0;
    RecordWords& record = records[size_t(period.pass)];
    if (period.kind == PeriodKind::kMask) record.mask.push_back(word);
    if (period.kind == PeriodKind::kInit) record.init.push_back(word);
    if (period.kind == PeriodKind::kShift) record.shift.push_back(word);
  }
  return records;
}

std::vector<uint16_t> periods_from_records(const CompConfig& config, const std::vector<RecordWords>& records) {
  const auto periods = comp_schedule(config);
  std::vector<uint16_t> words(periods.size() + 1, 0);
  words[0] = kStartWord;
  for (size_t index = 0; index < periods.size(); ++index) {
    const Period& period = periods[index];
    if (!period.takes_word || size_t(period.pass) >= records.size()) continue;
    const RecordWords& record = records[size_t(period.pass)];
    const std::vector<uint16_t>& list = period.kind == PeriodKind::kMask   ? record.mask
                                        : period.kind == PeriodKind::kInit ? record.init
                                                                           : record.shift;
    if (size_t(period.index) < list.size()) words[index + 1] = list[size_t(period.index)];
  }
  return words;
}

}  // namespace wkl::model
