// =============================================================================
// tb_util.h : random numbers, bit fields and formatting
// =============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdarg>
#include <string>
#include <vector>
#include <array>

// =============================================================================
// Random numbers
// =============================================================================

// splitmix64, so every stream is fixed by its seed alone
class Rng {
public:
  explicit Rng(uint64_t seed = 1) : state_(seed) {}

  void seed(uint64_t seed) { state_ = seed; }

  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }

  // uniform in [low, high]
  uint64_t range(uint64_t low, uint64_t high) {
    if (high <= low) return low;
    return low + next() % (high - low + 1);
  }

  bool chance(double probability) {
    if (probability <= 0.0) return false;
    if (probability >= 1.0) return true;
    return (next() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }

private:
  uint64_t state_;
};

// =============================================================================
// Rows
// =============================================================================

using RowBytes = std::array<uint8_t, 64>;

inline uint64_t row_field(const RowBytes& row, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= uint64_t((row[bit / 8] >> (bit % 8)) & 1) << i;
  }
  return value;
}

std::string row_text(const RowBytes& row);

// =============================================================================
// Bit fields of Verilator signals
// =============================================================================

// Packed ports wider than 64 bits arrive as arrays of 32-bit words, narrower
// ones as plain integers. These helpers read and write either kind.
template <typename T>
inline uint64_t get_bits(const T& value, unsigned lsb, unsigned width) {
  uint64_t v = uint64_t(value) >> lsb;
  return width >= 64 ? v : (v & ((1ull << width) - 1));
}

template <typename W>
inline uint64_t get_wide_bits(const W& words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename T>
inline void set_bits(T& value, unsigned lsb, unsigned width, uint64_t field) {
  uint64_t mask = (width >= 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  value = T((uint64_t(value) & ~mask) | ((field << lsb) & mask));
}

// =============================================================================
// Hashes of the specification: row index, key tag and sample class
// =============================================================================

uint32_t spec_row_index(uint64_t line, unsigned ns, unsigned size);
uint32_t spec_key_tag(uint64_t line, unsigned ns);
bool     spec_sampled_class(uint64_t line);

// =============================================================================
// Formatting
// =============================================================================

std::string strf(const char* format, ...) __attribute__((format(printf, 1, 2)));
