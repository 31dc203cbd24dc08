// 256-bit vector used for chain contents and per-cycle streams

#pragma once

#include <bitset>
#include <cstdint>

namespace wkl::model {

struct Bits256 {
  uint64_t word[4] = {0, 0, 0, 0};

  static Bits256 ones(int count) {
    Bits256 result;
    for (int q = 0; q < 4; ++q) {
      int low = q * 64;
      if (count >= low + 64) {
        result.word[q] = ~0ULL;
      } else if (count > low) {
        result.word[q] = (1ULL << (count - low)) - 1;
      }
    }
    return result;
  }

  // Bits first..last inclusive, empty when last < first
  static Bits256 range(int first, int last) {
    if (last < first) return Bits256();
    Bits256 upper = ones(last + 1);
    Bits256 lower = ones(first);
    return upper & ~lower;
  }

  bool get(int index) const { return (word[index >> 6] >> (index & 63)) & 1; }

  void set(int index, bool value) {
    uint64_t bit = 1ULL << (index & 63);
    if (value) {
      word[index >> 6] |= bit;
    } else {
      word[index >> 6] &= ~bit;
    }
  }

  bool any() const { return (word[0] | word[1] | word[2] | word[3]) != 0; }

  // Lowest set bit, or -1
  int first_set() const {
    for (int q = 0; q < 4; ++q) {
      if (word[q]) return q * 64 + __builtin_ctzll(word[q]);
    }
    return -1;
  }

  Bits256 operator&(const Bits256& other) const {
    Bits256 result;
    for (int q = 0; q < 4; ++q) result.word[q] = word[q] & other.word[q];
    return result;
  }
  Bits256 operator|(const Bits256& other) const {
    Bits256 result;
    for (int q = 0; q < 4; ++q) result.word[q] = word[q] | other.word[q];
    return result;
  }
  Bits256 operator^(const Bits256& other) const {
    Bits256 result;
    for (int q = 0; q < 4; ++q) result.word[q] = word[q] ^ other.word[q];
    return result;
  }
  Bits256 operator~() const {
    Bits256 result;
    for (int q = 0; q < 4; ++q) result.word[q] = ~word[q];
    return result;
  }
  Bits256& operator^=(const Bits256& other) {
    for (int q = 0; q < 4; ++q) word[q] ^= other.word[q];
    return *this;
  }
  Bits256& operator|=(const Bits256& other) {
    for (int q = 0; q < 4; ++q) word[q] |= other.word[q];
    return *this;
  }
  bool operator==(const Bits256& other) const {
    for (int q = 0; q < 4; ++q) {
      if (word[q] != other.word[q]) return false;
    }
    return true;
  }
  bool operator!=(const Bits256& other) const { return !(*this == other); }

  Bits256 shifted_up(int count) const {
    Bits256 result;
    if (count >= 256) return result;
    int words = count >> 6;
    int bits = count & 63;
    for (int q = 3; q >= words; --q) {
      uint64_t value = word[q - words] << bits;
      if (bits && q - words - 1 >= 0) value |= word[q - words - 1] >> (64 - bits);
      result.word[q] = value;
    }
    return result;
  }

  Bits256 shifted_down(int count) const {
    Bits256 result;
    if (count >= 256) return result;
    int words = count >> 6;
    int bits = count & 63;
    for (int q = 0; q + words < 4; ++q) {
      uint64_t value = word[q + words] >> bits;
      if (bits && q + words + 1 < 4) value |= word[q + words + 1] << (64 - bits);
      result.word[q] = value;
    }
    return result;
  }

  std::bitset<256> to_bitset() const {
    std::bitset<256> result;
    for (int q = 3; q >= 0; --q) {
      result <<= 64;
      result |= std::bitset<256>(word[q]);
    }
    return result;
  }

  static Bits256 from_bitset(const std::bitset<256>& bits) {
    static const std::bitset<256> low_word(~0ULL);
    Bits256 result;
    for (int q = 0; q < 4; ++q) {
      result.word[q] = ((bits >> (64 * q)) & low_word).to_ullong();
    }
    return result;
  }
};

}  // namespace wkl::model
