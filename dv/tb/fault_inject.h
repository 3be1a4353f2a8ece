#ifndef DMSC_TB_FAULT_INJECT_H
#define DMSC_TB_FAULT_INJECT_H

#include <cstdint>
#include <string>

#include "config.h"

namespace tb {

// Bit flips in the simulation models of the slice RAMs, through their DPI exports. Each call flips bit_a
// and, when bit_b is not negative, bit_b of one stored code word of the line, in its own
// slice, and returns false when the line has no such entry there (or a bit is out of range).
//
// Bits count from the low end of the stored code word, data bits first, then check bits:
//  - flip_data: word 0 to 7 of a cached line, 64 data bits, the poison bit (64), then 8
//    check bits (65 to 72).
//  - flip_tag: the address tag (line address bits above the cache set) then its check bits,
//    or the 2-bit line state then its check bits.
//  - flip_directory: the address tag (line address bits above the directory set) then its
//    check bits, or the payload ({pointers, 2-bit state}) then its check bits.
//
// The flip lands in the array between clock edges. A pass that read the row before the flip
// writes the row back without it, so inject while the line's set is idle.
enum class tag_field { address, state };
enum class dir_field { address, payload };

class FaultInjector {
 public:
  explicit FaultInjector(const BuildConfig& config);

  bool flip_data(uint64_t la, int word, int bit_a, int bit_b = -1);
  bool flip_tag(uint64_t la, tag_field field, int bit_a, int bit_b = -1);
  bool flip_directory(uint64_t la, dir_field field, int bit_a, int bit_b = -1);

  // Cache way that holds the line, or -1.
  int CacheWay(uint64_t la);
  // Directory way that holds the line's live entry, or -1.
  int DirWay(uint64_t la);
  // Stored 2-bit state of the line's cache way (dmsc::CacheLineState), or 0 when it is not cached.
  int CacheState(uint64_t la);
  // Ways of every slice whose stored state is the given one.
  uint64_t CountCacheState(int state);
  // Width of a field's code word, data and check bits.
  int TagFieldWidth(tag_field field) const;
  int DirFieldWidth(dir_field field) const;
  // Data bits of the address codes.
  int TagAddressBits() const { return cache_.tag_bits; }
  int DirAddressBits() const { return dir_.tag_bits; }
  int DirPayloadBits() const { return dir_.payload_bits; }

  // Stored code word of one data word of a cached line: 64 data bits, the poison bit and the
  // check bits. False when the line is not cached.
  bool ReadDataWord(uint64_t la, int word, uint64_t* data, bool* poison, uint32_t* check);

 private:
  struct Layout {
    int set_bits;
    int tag_bits;
    int tag_check;
    int payload_bits;
    int payload_check;
    int entry_bits;
  };

  std::string SlicePath(uint64_t la) const;
  int SetIndex(uint64_t la, int sets) const;
  uint64_t Tag(uint64_t la, int sets) const;
  bool FindEntry(const std::string& ram_path, int row, const Layout& layout, int ways, int state_lsb,
                 uint64_t tag, int* way);
  bool Flip(const std::string& ram_path, int row, int offset, int bit_a, int bit_b, int width);
  std::string DataRam(uint64_t la, int way, int* row) const;

  BuildConfig config_;
  Layout cache_;
  Layout dir_;
  int data_banks_;
};

}  // namespace tb

#endif
