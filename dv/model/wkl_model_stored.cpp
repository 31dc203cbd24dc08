// Transaction-level model of a stored-pattern session
//
// We read the image as the block does, word by word from the memory words, and feed
// the LBIST model with the stimulus of each record through the decompressor and the
// record's mask-stream entries on top of the static masks and windows. The response path
// is the LBIST one, so skipped periods, which change only the timing, do not appear.

#include "wkl_model_stored.h"

#include <algorithm>

#include "wkl_model_comp.h"

namespace wkl::model {

namespace {

uint64_t word_at(const std::vector<uint64_t>& image, uint64_t index) {
  return index < image.size() ? image[index] : 0;
}

uint64_t field(uint64_t word, int low, int width) {
  return (word >> low) & (width == 64 ? ~0ull : ((1ull << width) - 1));
}

}  // namespace

uint32_t StoredHeader::stride() const {
  return (2 + 2 * mask_entries + init_cycles + shift_length + 3) / 4;
}

uint64_t StoredHeader::record_word(uint64_t pattern) const {
  return kStoredHeaderWords + pattern * stride();
}

uint64_t StoredHeader::trailer_word() const { return record_word(uint64_t(patterns) + 1); }

uint64_t StoredHeader::image_bytes() const { return 8 * (trailer_word() + 2); }

uint32_t StoredHeader::record_channel_words() const {
  return 2 + 2 * mask_entries + init_cycles + shift_length;
}

StoredHeader decode_stored_header(const std::vector<uint64_t>& image) {
  StoredHeader header;
  const uint64_t w1 = word_at(image, 1);
  const uint64_t w2 = word_at(image, 2);
  header.patterns = uint32_t(field(w1, 0, 16)) + 1;
  header.shift_length = uint32_t(field(w1, 16, 8)) + 1;
  header.init_cycles = uint32_t(field(w1, 24, 4));
  header.mask_entries = uint32_t(field(w1, 28, 3));
  header.single_pulse = field(w1, 32, 1);
  header.pe_force_capture = field(w1, 33, 1);
  header.capture_enable = uint32_t(field(w2, 0, 17));
  header.macro_bound = uint32_t(field(w2, 32, 17));
  header.static_mask_cluster = field(word_at(image, 3), 0, 60);
  header.static_mask_shared = word_at(image, 4);
  for (int entry = 0; entry < kWindows; ++entry) {
    header.windows[entry] = uint32_t(field(word_at(image, 5 + entry / 2), 32 * (entry % 2), 24));
  }
  return header;
}

StoredHeaderVerdict check_stored_header(const std::vector<uint64_t>& image, const Config& registers,
                                        const StoredWindow& window) {
  const uint64_t w0 = word_at(image, 0);
  const uint64_t w1 = word_at(image, 1);
  const uint64_t w2 = word_at(image, 2);
  const unsigned __int128 top = (unsigned __int128)1 << window.address_width;
  if ((unsigned __int128)window.base + window.size > top) return {StoredCause::kWindow, 0};
  if (field(w0, 0, 32) != kStoredIdentifier) return {StoredCause::kIdentifier, 0};
  if (field(w0, 32, 16) != kStoredVersion) return {StoredCause::kVersion, 0};

  // Reserved bits, window entry bits 31 to 24 included, and the ranges of I and E
  const StoredHeader header = decode_stored_header(image);
  std::array<bool, kStoredHeaderWords> format{};
  format[0] = field(w0, 48, 16) != 0;
  format[1] = field(w1, 31, 1) || field(w1, 34, 30) || header.init_cycles < 4 || header.init_cycles > 15 ||
              header.mask_entries > kStoredMaxEntries;
  format[2] = field(w2, 17, 15) || field(w2, 49, 15);
  format[3] = field(word_at(image, 3), 60, 4) != 0;
  for (int word = 5; word <= 12; ++word) {
    const uint64_t value = word_at(image, word);
    format[word] = field(value, 24, 8) || field(value, 56, 8);
  }
  for (int word = 13; word < kStoredHeaderWords; ++word) format[word] = word_at(image, word) != 0;
  for (int word = 0; word < kStoredHeaderWords; ++word) {
    if (format[word]) return {StoredCause::kFormat, uint64_t(word)};
  }

  if (header.image_bytes() > window.size) return {StoredCause::kSize, 1};

  std::array<bool, kStoredHeaderWords> differs{};
  differs[1] = header.single_pulse != registers.single_pulse || header.pe_force_capture != registers.pe_force_capture;
  differs[2] = header.capture_enable != (registers.capture_enable & 0x1FFFF) ||
               header.macro_bound != (registers.macro_bound & 0x1FFFF);
  differs[3] = header.static_mask_cluster != (registers.static_mask_cluster & ((1ull << 60) - 1));
  differs[4] = header.static_mask_shared != registers.static_mask_shared;
  for (int entry = 0; entry < kWindows; ++entry) {
    if (header.windows[entry] != (registers.windows[entry] & 0xFFFFFFu)) differs[5 + entry / 2] = true;
  }
  for (int word = 0; word < kStoredHeaderWords; ++word) {
    if (differs[word]) return {StoredCause::kSettings, uint64_t(word)};
  }
  return {};
}

uint16_t stored_channel_word(const std::vector<uint64_t>& image, uint64_t index) {
  return uint16_t(word_at(image, index / 4) >> (16 * (index % 4)));
}

uint16_t stored_check_word(const std::vector<uint16_t>& words) {
  uint16_t crc = 0xFFFF;
  for (uint16_t word : words) {
    for (int bit = 15; bit >= 0; --bit) {
      const bool feedback = ((crc >> 15) ^ (word >> bit)) & 1;
      crc = uint16_t(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

uint32_t stored_image_crc(const std::vector<uint64_t>& image, uint64_t count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint64_t index = 0; index < count; ++index) {
    const uint64_t word = word_at(image, index);
    for (int byte = 0; byte < 8; ++byte) {
      crc ^= uint32_t((word >> (8 * byte)) & 0xFF);
      for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ ((crc & 1) ? 0xEDB88320u : 0u);
    }
  }
  return crc ^ 0xFFFFFFFFu;
}

bool StoredRecord::valid(uint64_t pattern) const {
  std::vector<uint16_t> covered{number};
  covered.insert(covered.end(), mask.begin(), mask.end());
  return number == uint16_t(pattern) && check == stored_check_word(covered);
}

std::vector<uint32_t> StoredRecord::entries() const {
  std::vector<uint32_t> result;
  for (size_t entry = 0; entry + 1 < mask.size(); entry += 2) {
    result.push_back((uint32_t(mask[entry]) | (uint32_t(mask[entry + 1]) << 16)) & 0xFFFFFFu);
  }
  return result;
}

StoredRecord read_stored_record(const std::vector<uint64_t>& image, const StoredHeader& header,
                                uint64_t pattern) {
  StoredRecord record;
  uint64_t index = header.record_word(pattern) * 4;
  auto next = [&]() { return stored_channel_word(image, index++); };
  record.number = next();
  for (uint32_t word = 0; word < 2 * header.mask_entries; ++word) record.mask.push_back(next());
  record.check = next();
  for (uint32_t word = 0; word < header.init_cycles; ++word) record.init.push_back(next());
  for (uint32_t word = 0; word < header.shift_length; ++word) record.shift.push_back(next());
  return record;
}

StoredModel::StoredModel(const Config& registers, const env::ChainSetup& setup,
                         const std::vector<uint64_t>& image, const StoredWindow& window)
    : registers_(registers), setup_(setup), image_(image), window_(window) {}

Config StoredModel::session_config(const StoredHeader& header) const {
  Config config = registers_;
  config.patterns = header.patterns;
  config.shift_length = header.shift_length;
  config.single_pulse = header.single_pulse;
  config.pe_force_capture = header.pe_force_capture;
  config.capture_enable = header.capture_enable;
  config.macro_bound = header.macro_bound;
  config.static_mask_cluster = header.static_mask_cluster;
  config.static_mask_shared = header.static_mask_shared;
  config.windows = header.windows;
  config.low_toggle = 0;
  config.reseed_interval = 0;
  const uint64_t trailer = word_at(image_, header.trailer_word());
  config.golden_cluster = uint32_t(trailer);
  config.golden_shared = uint32_t(trailer >> 32);
  return config;
}

void StoredModel::stimulus(const StoredHeader& header, int pass, std::array<Bits256, kClusterChains>& cluster,
                           std::array<Bits256, kSharedChains>& shared) const {
  for (auto& chain : cluster) chain = Bits256();
  for (auto& chain : shared) chain = Bits256();
  if (uint32_t(pass) >= header.patterns) return;
  const StoredRecord record = read_stored_record(image_, header, uint64_t(pass));
  uint64_t state = 0;
  for (uint16_t word : record.init) state = CompModel::advance(state, word);
  for (size_t cycle = 0; cycle < record.shift.size(); ++cycle) {
    const uint64_t cluster_bits = CompModel::cluster_outputs(state);
    const uint64_t shared_bits = CompModel::shared_outputs(state);
    for (int chain = 0; chain < kClusterChains; ++chain) cluster[chain].set(int(cycle), (cluster_bits >> chain) & 1);
    for (int chain = 0; chain < kSharedChains; ++chain) shared[chain].set(int(cycle), (shared_bits >> chain) & 1);
    state = CompModel::advance(state, record.shift[cycle]);
  }
}

StoredPrediction StoredModel::run() const {
  StoredPrediction prediction;
  const StoredHeaderVerdict verdict = check_stored_header(image_, registers_, window_);
  prediction.header_check = verdict.cause;
  prediction.bad_word = verdict.word;
  prediction.header = decode_stored_header(image_);
  if (prediction.header_check != StoredCause::kNone) {
    prediction.session.result = kResultAborted;
    prediction.session.errors = kErrorImage | kErrorAbort;
    return prediction;
  }
  const StoredHeader& header = prediction.header;
  const uint64_t patterns = header.patterns;

  for (uint64_t record = 0; record <= patterns && prediction.bad_record < 0; ++record) {
    const StoredRecord read = read_stored_record(image_, header, record);
    if (read.valid(record)) continue;
    prediction.bad_record = int64_t(record);
    prediction.record_cause = read.number != uint16_t(record) ? StoredCause::kNumber : StoredCause::kCheck;
    prediction.bad_word = header.record_word(record);
    if (prediction.record_cause == StoredCause::kCheck) prediction.bad_word += (2 * header.mask_entries + 1) / 4;
  }

  const uint64_t trailer = header.trailer_word();
  prediction.golden_cluster = uint32_t(word_at(image_, trailer));
  prediction.golden_shared = uint32_t(word_at(image_, trailer) >> 32);
  prediction.crc_stored = uint32_t(word_at(image_, trailer + 1));
  prediction.crc_computed = stored_image_crc(image_, trailer + 1);
  prediction.crc_ok = prediction.crc_stored == prediction.crc_computed;

  const uint64_t entries = header.mask_entries;
  prediction.words_taken = 2 * entries * (patterns + 1) + (header.init_cycles + header.shift_length) * patterns;
  prediction.word_periods = prediction.words_taken;

  const Config config = session_config(header);
  Model model(config, setup_);
  model.set_fault_start(fault_start_);
  PassSource source;
  source.stimulus = [&](int pass, std::array<Bits256, kClusterChains>& cluster,
                        std::array<Bits256, kSharedChains>& shared) { stimulus(header, pass, cluster, shared); };
  source.masks = [&](int pass, PassMasks& masks) {
    const Bits256 all = Bits256::ones(int(header.shift_length));
    for (uint32_t entry : read_stored_record(image_, header, uint64_t(pass)).entries()) {
      if (!(entry & 1)) continue;
      const int shared = (entry >> 1) & 1;
      const int chain = (entry >> 2) & 0x3F;
      if (!shared && chain >= kClusterChains) continue;
      masks[shared][chain] |= Bits256::range((entry >> 8) & 0xFF, (entry >> 16) & 0xFF) & all;
    }
  };
  model.set_source(source);
  const bool aborted = abort_pass_ >= 0 && (prediction.bad_record < 0 || abort_pass_ < prediction.bad_record);
  if (aborted) {
    model.set_stop(abort_pass_, abort_cycles_);
  } else if (prediction.bad_record >= 0) {
    model.set_stop_pass(int(prediction.bad_record));
  }
  prediction.session = model.run();

  Session& session = prediction.session;
  if (aborted) {
    session.result = kResultAborted;
    session.errors = kErrorAbort;
  } else if (prediction.bad_record >= 0) {
    session.errors = kErrorImage | kErrorAbort;
  } else if (!prediction.crc_ok) {
    // The goldens can't be trusted, so only the cross-cluster results count, and the
    // session fails on the image class alone
    prediction.bad_word = trailer + 1;
    session.golden_failed = 0;
    session.shared_mismatch = false;
    session.failed_clusters = session.compare_failed | session.vote_failed;
    session.result = kResultFail;
    session.errors = (session.failed_clusters ? kErrorSignature : 0u) | kErrorImage;
  }
  return prediction;
}

}  // namespace wkl::model
