#ifndef DMSC_TB_SECDED_H
#define DMSC_TB_SECDED_H

#include <bitset>
#include <cstdint>

namespace tb {

// SECDED syndromes as the specification defines them. A code over k data bits has r Hamming
// bits, the least with 2^r >= k + r + 1, and a parity bit. Check bit j has the column 1 << j,
// and data bit i the i-th column of odd weight 3 or more, by weight and then by value.
inline int CheckWidth(int data_bits) {
  int hamming = 1;
  while ((1 << hamming) < data_bits + hamming + 1) ++hamming;
  return hamming + 1;
}

inline uint32_t DataColumn(int check_bits, int data_bit) {
  int rank = 0;
  for (int weight = 3; weight <= check_bits; weight += 2) {
    for (uint32_t value = 1; value < (1u << check_bits); ++value) {
      if (static_cast<int>(std::bitset<32>(value).count()) != weight) continue;
      if (rank++ == data_bit) return value;
    }
  }
  return 0;
}

// Check bits of a data word of up to 64 bits plus one more bit above them.
inline uint32_t CheckOf(int data_bits, uint64_t low, bool top) {
  const int check_bits = CheckWidth(data_bits);
  uint32_t check = 0;
  for (int bit = 0; bit < data_bits; ++bit) {
    bool set = bit < 64 ? ((low >> bit) & 1) != 0 : top;
    if (set) check ^= DataColumn(check_bits, bit);
  }
  return check;
}

}  // namespace tb

#endif
