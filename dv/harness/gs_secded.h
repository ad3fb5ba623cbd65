#pragma once

#include <cstdint>

namespace gs {

// Hsiao SEC-DED code of the interface specification. Data column i is the
// i-th 7-bit value of odd weight at least three, weight three first, then
// weight five, then seven, each in increasing numeric order.
inline uint8_t secded_column(unsigned data_bit) {
  unsigned index = 0;
  for (int weight = 3; weight <= 7; weight += 2)
    for (unsigned value = 1; value < 128; value++)
      if (__builtin_popcount(value) == weight && index++ == data_bit) return static_cast<uint8_t>(value);
  return 0;
}

inline uint8_t secded_check(uint64_t data, unsigned data_bits) {
  uint8_t check = 0;
  for (unsigned bit = 0; bit < data_bits; bit++)
    if ((data >> bit) & 1u) check ^= secded_column(bit);
  return check;
}

// 39-bit codeword {check[6:0], data[31:0]}
inline uint64_t secded_encode32(uint32_t data) {
  return (static_cast<uint64_t>(secded_check(data, 32)) << 32) | data;
}

}  // namespace gs
