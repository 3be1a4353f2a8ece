#ifndef DMSC_TB_FAULT_ACCESS_H
#define DMSC_TB_FAULT_ACCESS_H

#include <cstdint>

#if __has_include("fault_inject.h")
#include "fault_inject.h"
#define DMSC_TB_HAS_FAULTS 1
#else
#define DMSC_TB_HAS_FAULTS 0
#endif

namespace tb {

// Bit flips in the RAM simulation models. A negative second bit flips one bit only.
// Each returns false when the line has no entry, or when the harness has no injection.
enum class TagPart { kAddress, kState };
enum class DirectoryPart { kTag, kState };

inline bool FaultsBuilt() { return DMSC_TB_HAS_FAULTS != 0; }

#if DMSC_TB_HAS_FAULTS
inline bool FlipData(uint64_t la, int word, int bit_a, int bit_b) { return flip_data(la, word, bit_a, bit_b); }
inline bool FlipTag(uint64_t la, TagPart part, int bit_a, int bit_b) {
  return flip_tag(la, part == TagPart::kAddress ? kTagAddress : kTagState, bit_a, bit_b);
}
inline bool FlipDirectory(uint64_t la, DirectoryPart part, int bit_a, int bit_b) {
  return flip_directory(la, part == DirectoryPart::kTag ? kDirectoryTag : kDirectoryState, bit_a, bit_b);
}
#else
inline bool FlipData(uint64_t, int, int, int) { return false; }
inline bool FlipTag(uint64_t, TagPart, int, int) { return false; }
inline bool FlipDirectory(uint64_t, DirectoryPart, int, int) { return false; }
#endif

}  // namespace tb

#endif
