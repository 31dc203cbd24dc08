// Transaction-level model of a stored-pattern session

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "bits256.h"
#include "env.h"
#include "wkl_model.h"

namespace wkl::model {

constexpr uint32_t kStoredIdentifier = 0x574B5350u;
constexpr uint32_t kStoredVersion = 1;
constexpr int kStoredHeaderWords = 16;
constexpr int kStoredMaxEntries = 4;
constexpr uint32_t kErrorSignature = 1u << 0;
constexpr uint32_t kErrorAbort = 1u << 3;
constexpr uint32_t kErrorImage = 1u << 5;

// Header fields in field units (N, L, not minus one)
struct StoredHeader {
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

  // Memory words per record, R
  uint32_t stride() const;
  // Memory word of record p, and of trailer word 0
  uint64_t record_word(uint64_t pattern) const;
  uint64_t trailer_word() const;
  uint64_t image_bytes() const;
  // Channel words of a record before its padding: number, mask words, check, init, shift
  uint32_t record_channel_words() const;
};

// Header decoded from memory words 0 to 15, without any check
StoredHeader decode_stored_header(const std::vector<uint64_t>& image);

// Image error causes, as IMAGE_STATUS.CAUSE reads them. The header checks come in the
// order in which the first failing one is reported.
enum class StoredCause : uint8_t {
  kNone = 0,
  kWindow = 1,
  kIdentifier = 2,
  kVersion = 3,
  kFormat = 4,
  kSize = 5,
  kSettings = 6,
  kSlverr = 7,
  kDecerr = 8,
  kNumber = 9,
  kCheck = 10,
  kCrc = 11,
  kBusReset = 12,
};

// Window that software grants the image
struct StoredWindow {
  uint64_t base = 0;
  uint64_t size = 0xFFFFFFF8ull;
  int address_width = 40;
};

// The first failing check of the window and the header against the locked registers,
// and the memory word that the bad address names (relative to the base)
struct StoredHeaderVerdict {
  StoredCause cause = StoredCause::kNone;
  uint64_t word = 0;
};
StoredHeaderVerdict check_stored_header(const std::vector<uint64_t>& image, const Config& registers,
                                        const StoredWindow& window);

// Channel word i of the image stream
uint16_t stored_channel_word(const std::vector<uint64_t>& image, uint64_t index);

// CRC-16/CCITT of words, each taken most significant bit first
uint16_t stored_check_word(const std::vector<uint16_t>& words);

// zlib's CRC-32 of memory words 0 to count - 1, byte 0 of each first
uint32_t stored_image_crc(const std::vector<uint64_t>& image, uint64_t count);

// One record as the block reads it
struct StoredRecord {
  uint16_t number = 0;
  std::vector<uint16_t> mask;
  uint16_t check = 0;
  std::vector<uint16_t> init;
  std::vector<uint16_t> shift;

  // Pattern number and check word both right for record p
  bool valid(uint64_t pattern) const;
  // Mask-stream entries (bits 23 to 0 as a window entry)
  std::vector<uint32_t> entries() const;
};

StoredRecord read_stored_record(const std::vector<uint64_t>& image, const StoredHeader& header,
                                uint64_t pattern);

struct StoredPrediction {
  StoredHeader header;
  StoredCause header_check = StoredCause::kNone;
  // Memory word of the first image error, as IMAGE_BAD_ADDR shows it less the base
  uint64_t bad_word = 0;
  // First record (0 to N) whose pattern number or check word is wrong, -1 if none, and
  // which of the two (kNumber when both)
  int64_t bad_record = -1;
  StoredCause record_cause = StoredCause::kNone;
  bool crc_ok = true;
  uint32_t crc_stored = 0;
  uint32_t crc_computed = 0;
  uint32_t golden_cluster = 0;
  uint32_t golden_shared = 0;
  // The response path as an LBIST session leaves it. For a bad record the run ends
  // before the pass that uses it, with result aborted, and errors holds IMAGE and ABORT.
  Session session;
  // Channel words the session takes, and shift periods that need one
  uint64_t words_taken = 0;
  uint64_t word_periods = 0;
};

class StoredModel {
 public:
  // registers gives COMPARE_ENABLE, CHECK_CFG and the response settings that the header
  // must match
  StoredModel(const Config& registers, const env::ChainSetup& setup, const std::vector<uint64_t>& image,
              const StoredWindow& window = {});

  // Faults of the setup act on the captures of this pattern and later
  void set_fault_start(int pattern) { fault_start_ = pattern; }

  // An abort after which the first `cycles` shift pulses of this pass still fall. The
  // session ends aborted there, with the abort class, unless a bad record ends it first.
  void set_abort(int pass, int cycles) {
    abort_pass_ = pass;
    abort_cycles_ = cycles;
  }

  StoredPrediction run() const;

  // LBIST configuration that the session runs with: N, L and the response settings from
  // the header, compare and golden enables from the registers, goldens from the trailer
  Config session_config(const StoredHeader& header) const;

  // Stimulus of pattern p (pass p), or zeros for pass N
  void stimulus(const StoredHeader& header, int pass, std::array<Bits256, kClusterChains>& cluster,
                std::array<Bits256, kSharedChains>& shared) const;

 private:
  Config registers_;
  env::ChainSetup setup_;
  std::vector<uint64_t> image_;
  StoredWindow window_;
  int fault_start_ = 0;
  int abort_pass_ = -1;
  int abort_cycles_ = 0;
};

}  // namespace wkl::model
