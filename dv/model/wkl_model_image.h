// Memory images of stored-pattern sessions: writer, checks and corruption helpers

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "wkl_model.h"
#include "wkl_model_comp.h"

namespace wkl::model {

constexpr uint32_t kImageIdentifier = 0x574B5350;
constexpr uint32_t kImageVersion = 1;
constexpr int kImageHeaderWords = 16;
constexpr int kImageTrailerWords = 2;
constexpr int kChannelWordsPerMemoryWord = 4;
constexpr int kImageMaxPatterns = 65536;
constexpr int kImageMinInit = 4;
constexpr int kImageMaxInit = 15;
constexpr int kImageMaxEntries = 4;

// Header fields in their own units (N and L, not minus one). Every field is written
// masked to its width, so an out-of-range value lands as the block would read it.
struct ImageHeader {
  uint32_t patterns = 1;
  uint32_t shift_length = 1;
  uint32_t init_cycles = 4;
  uint32_t mask_entries = 0;
  bool single_pulse = false;
  bool pe_force_capture = false;
  uint32_t capture_enable = 0x1FFFF;
  uint32_t macro_bound = 0x1FFFF;
  uint64_t static_mask_cluster = 0;
  uint64_t static_mask_shared = 0;
  std::array<uint32_t, kWindows> windows{};

  // Response settings taken from a register configuration
  static ImageHeader from_config(const Config& config, uint32_t init_cycles, uint32_t mask_entries);
  std::array<uint64_t, kImageHeaderWords> encode() const;
};

// Channel words of one record, in frame order
struct RecordWords {
  std::vector<uint16_t> mask;
  std::vector<uint16_t> init;
  std::vector<uint16_t> shift;
};

// Where each field of an image sits. Channel word indices count from the image base,
// channel word i being bits 16(i mod 4) + 15 to 16(i mod 4) of memory word i / 4.
struct ImageLayout {
  int patterns = 1;
  int shift_length = 1;
  int init_cycles = 4;
  int mask_entries = 0;

  explicit ImageLayout(const ImageHeader& header);
  // Record stride R in memory words
  int stride() const;
  // Memory word where record p begins, p = 0 to N (N is the mask-only record)
  uint64_t record_word(int pattern) const;
  uint64_t trailer_word() const;
  uint64_t memory_words() const;
  uint64_t bytes() const { return 8 * memory_words(); }
  // Channel word indices inside record p
  uint64_t number_index(int pattern) const;
  uint64_t mask_index(int pattern, int word) const;
  uint64_t check_index(int pattern) const;
  uint64_t init_index(int pattern, int word) const;
  uint64_t shift_index(int pattern, int word) const;
};

// CRC-16/CCITT over 16-bit words taken most significant bit first (polynomial 0x1021,
// initial value 0xFFFF, no reflection, no final XOR)
uint16_t crc16_words(const std::vector<uint16_t>& words);
// zlib's CRC-32 over the bytes of 64-bit words, byte 0 (bits 7:0) of each word first
uint32_t crc32_words(const std::vector<uint64_t>& words, size_t first, size_t count, uint32_t crc = 0);
uint32_t crc32_bytes(const uint8_t* bytes, size_t count, uint32_t crc = 0);

class Image {
 public:
  // Writes the header, records 0 to N (records[N] holds the mask words of the final
  // unload, and its init and shift words are written as 0), the trailer with both
  // goldens and the CRC-32. A record vector shorter than its field is padded with 0.
  Image(const ImageHeader& header, const std::vector<RecordWords>& records, uint32_t golden_cluster,
        uint32_t golden_shared);

  const ImageHeader& header() const { return header_; }
  const ImageLayout& layout() const { return layout_; }
  const std::vector<uint64_t>& words() const { return words_; }
  uint64_t bytes() const { return layout_.bytes(); }

  uint16_t channel_word(uint64_t index) const;
  void set_channel_word(uint64_t index, uint16_t value);

  // Check word and CRC as the image holds them, and as they should be
  uint16_t stored_check(int pattern) const;
  uint16_t expected_check(int pattern) const;
  uint32_t stored_crc() const;
  uint32_t expected_crc() const;
  uint32_t golden_cluster() const;
  uint32_t golden_shared() const;

  // Corruption. Each changes exactly what it names and nothing else, so the check words
  // and the CRC no longer match unless resealed.
  void flip_bit(uint64_t word, int bit);
  void set_bits(uint64_t word, int lsb, int width, uint64_t value);
  // Recomputes record p's check word, or the CRC-32, over the present contents
  void reseal_check(int pattern);
  void reseal_crc();

  // Channel words the block takes in session order: for passes 0 to N - 1 the mask, init
  // and shift words of the record, and for pass N its mask words
  std::vector<uint16_t> session_words() const;
  // The same as one vector per pass
  std::vector<RecordWords> record_words() const;

 private:
  ImageHeader header_;
  ImageLayout layout_;
  std::vector<uint64_t> words_;
};

// Records of a compressed session's channel words, as CompModel::run takes them
// (words[m] for period m), so that a stored session can be predicted by that model
std::vector<RecordWords> records_from_periods(const CompConfig& config, const std::vector<uint16_t>& words);

// The inverse: channel words of every period of the compressed frame with the given
// capture periods, 0 where a period takes none, words[0] the start word
std::vector<uint16_t> periods_from_records(const CompConfig& config, const std::vector<RecordWords>& records);

}  // namespace wkl::model
