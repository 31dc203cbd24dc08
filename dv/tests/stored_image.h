// Images for the stored-pattern tests, built from channel words

#pragma once

#include <cstdint>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "wkl_model.h"
#include "wkl_model_stored.h"

namespace wkl::tests {

using model::StoredHeader;

// Header fields of a session configuration, with I and E given
inline StoredHeader stored_header(const model::Config& config, uint32_t init, uint32_t entries) {
  StoredHeader header;
  header.patterns = config.patterns;
  header.shift_length = config.shift_length;
  header.init_cycles = init;
  header.mask_entries = entries;
  header.single_pulse = config.single_pulse;
  header.pe_force_capture = config.pe_force_capture;
  header.capture_enable = config.capture_enable & 0x1FFFF;
  header.macro_bound = config.macro_bound & 0x1FFFF;
  header.static_mask_cluster = config.static_mask_cluster & ((1ull << 60) - 1);
  header.static_mask_shared = config.static_mask_shared;
  for (int entry = 0; entry < model::kWindows; ++entry) header.windows[entry] = config.windows[entry] & 0xFFFFFFu;
  return header;
}

// Memory words 0 to 15
inline std::vector<uint64_t> encode_stored_header(const StoredHeader& header) {
  std::vector<uint64_t> words(model::kStoredHeaderWords, 0);
  words[0] = uint64_t(model::kStoredIdentifier) | (uint64_t(model::kStoredVersion) << 32);
  words[1] = uint64_t((header.patterns - 1) & 0xFFFF) | (uint64_t((header.shift_length - 1) & 0xFF) << 16) |
             (uint64_t(header.init_cycles & 0xF) << 24) | (uint64_t(header.mask_entries & 0x7) << 28) |
             (header.single_pulse ? 1ull << 32 : 0) | (header.pe_force_capture ? 1ull << 33 : 0);
  words[2] = uint64_t(header.capture_enable & 0x1FFFF) | (uint64_t(header.macro_bound & 0x1FFFF) << 32);
  words[3] = header.static_mask_cluster & ((1ull << 60) - 1);
  words[4] = header.static_mask_shared;
  for (int entry = 0; entry < model::kWindows; ++entry) {
    words[5 + entry / 2] |= uint64_t(header.windows[entry] & 0xFFFFFFu) << (32 * (entry % 2));
  }
  return words;
}

// A whole image, kept consistent by seal()
struct StoredImage {
  StoredHeader header;
  std::vector<uint64_t> words;

  uint64_t record_index(uint64_t pattern, uint32_t offset) const { return header.record_word(pattern) * 4 + offset; }

  uint16_t channel(uint64_t index) const { return model::stored_channel_word(words, index); }

  void set_channel(uint64_t index, uint16_t value) {
    uint64_t& word = words.at(index / 4);
    const int low = int(16 * (index % 4));
    word = (word & ~(0xFFFFull << low)) | (uint64_t(value) << low);
  }

  // Word offsets within a record
  uint32_t mask_offset(uint32_t word) const { return 1 + word; }
  uint32_t check_offset() const { return 1 + 2 * header.mask_entries; }
  uint32_t init_offset(uint32_t word) const { return 2 + 2 * header.mask_entries + word; }
  uint32_t shift_offset(uint32_t cycle) const { return 2 + 2 * header.mask_entries + header.init_cycles + cycle; }

  // Mask-stream entry e of record p, which masks the unload of pass p
  void set_entry(uint64_t pattern, uint32_t entry, uint32_t value) {
    if (entry >= header.mask_entries) throw std::runtime_error("mask entry " + std::to_string(entry) + " out of E");
    set_channel(record_index(pattern, mask_offset(2 * entry)), uint16_t(value));
    set_channel(record_index(pattern, mask_offset(2 * entry + 1)), uint16_t(value >> 16));
  }

  uint64_t trailer() const { return header.trailer_word(); }

  void set_goldens(uint32_t cluster, uint32_t shared) { words.at(trailer()) = uint64_t(cluster) | (uint64_t(shared) << 32); }

  // Recomputes every pattern number, check word and the CRC
  void seal() {
    for (uint64_t pattern = 0; pattern <= header.patterns; ++pattern) {
      set_channel(record_index(pattern, 0), uint16_t(pattern));
      std::vector<uint16_t> covered{uint16_t(pattern)};
      for (uint32_t word = 0; word < 2 * header.mask_entries; ++word)
        covered.push_back(channel(record_index(pattern, mask_offset(word))));
      set_channel(record_index(pattern, check_offset()), model::stored_check_word(covered));
    }
    seal_crc();
  }

  void seal_crc() { words.at(trailer() + 1) = model::stored_image_crc(words, trailer() + 1); }

  uint64_t bytes() const { return header.image_bytes(); }
};

// Random init and shift words, mask words 0, goldens 0, sealed. The mask-only record's
// init and shift words are 0.
inline StoredImage make_stored_image(const StoredHeader& header, uint64_t seed) {
  std::mt19937_64 random(seed * 0xD1B54A32D192ED03ULL + 5);
  StoredImage image;
  image.header = header;
  image.words = encode_stored_header(header);
  image.words.resize(header.trailer_word() + 2, 0);
  for (uint64_t pattern = 0; pattern < header.patterns; ++pattern) {
    for (uint32_t word = 0; word < header.init_cycles; ++word)
      image.set_channel(image.record_index(pattern, image.init_offset(word)), uint16_t(random()));
    for (uint32_t cycle = 0; cycle < header.shift_length; ++cycle)
      image.set_channel(image.record_index(pattern, image.shift_offset(cycle)), uint16_t(random()));
  }
  image.seal();
  return image;
}

// Mask window entry image
inline uint32_t stored_window(bool shared, int chain, int first, int last) {
  return 1u | (shared ? 2u : 0u) | (uint32_t(chain & 0x3F) << 2) | (uint32_t(first & 0xFF) << 8) |
         (uint32_t(last & 0xFF) << 16);
}

}  // namespace wkl::tests
