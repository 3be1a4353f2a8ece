#ifndef DMSC_TB_SIGNALS_H
#define DMSC_TB_SIGNALS_H

#include <cstddef>
#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace tb {

// INTEGRAL PORTS
template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type GetBits(const T& signal, int lsb,
                                                                            int width) {
  uint64_t value = static_cast<uint64_t>(signal) >> lsb;
  return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type SetBits(T& signal, int lsb, int width,
                                                                  uint64_t value) {
  uint64_t mask = width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  uint64_t current = static_cast<uint64_t>(signal);
  current = (current & ~(mask << lsb)) | ((value & mask) << lsb);
  signal = static_cast<T>(current);
}

// WIDE PORTS
template <std::size_t N>
uint64_t GetBits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    int position = lsb + bit;
    int word = position >> 5;
    int offset = position & 31;
    int take = 32 - offset;
    if (take > width - bit) take = width - bit;
    uint64_t chunk = (static_cast<uint64_t>(signal[word]) >> offset) & ((uint64_t{1} << take) - 1);
    value |= chunk << bit;
    bit += take;
  }
  return value;
}

template <std::size_t N>
void SetBits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width;) {
    int position = lsb + bit;
    int word = position >> 5;
    int offset = position & 31;
    int take = 32 - offset;
    if (take > width - bit) take = width - bit;
    uint32_t mask = static_cast<uint32_t>(((uint64_t{1} << take) - 1) << offset);
    uint32_t chunk = static_cast<uint32_t>(((value >> bit) & ((uint64_t{1} << take) - 1)) << offset);
    signal[word] = (signal[word] & ~mask) | chunk;
    bit += take;
  }
}

// BYTE RUNS
template <typename T>
void GetBytes(const T& signal, int lsb, int count, uint8_t* bytes) {
  for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(GetBits(signal, lsb + 8 * i, 8));
}

template <typename T>
void SetBytes(T& signal, int lsb, int count, const uint8_t* bytes) {
  for (int i = 0; i < count; ++i) SetBits(signal, lsb + 8 * i, 8, bytes[i]);
}

template <typename T>
bool GetBit(const T& signal, int index) {
  return GetBits(signal, index, 1) != 0;
}

template <typename T>
void SetBit(T& signal, int index, bool value) {
  SetBits(signal, index, 1, value ? 1 : 0);
}

}  // namespace tb

#endif
