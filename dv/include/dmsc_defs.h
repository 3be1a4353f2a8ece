#ifndef DMSC_DEFS_H
#define DMSC_DEFS_H

#include <cstdint>

namespace dmsc {

// ADDRESSES
constexpr int kAddrWidth = 48;
constexpr int kOffsetWidth = 6;
constexpr int kLineAddrWidth = 42;
constexpr int kLineBytes = 64;

// IDENTIFIERS
constexpr int kHostIdWidth = 6;
constexpr int kRidWidth = 8;
constexpr int kSliceIdWidth = 4;
constexpr int kTrackerIdWidth = 8;
constexpr int kHomeIdWidth = 12;
constexpr int kHomeTrackerLsb = 0;
constexpr int kHomeSliceLsb = 8;

// DATA
constexpr int kBeatWidth = 256;
constexpr int kBeatMaskWidth = 32;
constexpr int kBeatWords = 4;
constexpr int kLineWidth = 512;
constexpr int kLineWords = 8;

// REQUEST CHANNEL, HOST TO HOME
enum ReqOp : uint32_t {
  kReadShared = 0,
  kReadOwn = 1,
  kReadOnce = 2,
  kWriteNoSnoop = 3,
  kWriteBack = 4,
  kCleanEvict = 5,
  kPrefetch = 6,  // internal to the block, illegal from a host
};
constexpr int kReqOpLsb = 0;
constexpr int kReqOpWidth = 3;
constexpr int kReqRidLsb = 3;
constexpr int kReqLineAddrLsb = 11;
constexpr int kReqWidth = 53;

// SNOOP CHANNEL, HOME TO HOST
enum SnpOp : uint32_t {
  kSnpInv = 0,
  kSnpData = 1,
};
constexpr int kSnpOpLsb = 0;
constexpr int kSnpHomeLsb = 1;
constexpr int kSnpLineAddrLsb = 13;
constexpr int kSnpWidth = 55;

// RESPONSE CHANNEL, HOST TO HOME
enum RspInOp : uint32_t {
  kCompAck = 0,
  kSnpResp = 1,
};
constexpr int kRspInOpLsb = 0;
constexpr int kRspInOpWidth = 2;
constexpr int kRspInHomeLsb = 2;
constexpr int kRspInStateBit = 14;
constexpr int kRspInDataBit = 15;
constexpr int kRspInWidth = 16;

// RESPONSE CHANNEL, HOME TO HOST
enum RspOutOp : uint32_t {
  kWriteGrant = 0,
  kWbCancel = 1,
  kComp = 2,
  kError = 3,
};
constexpr int kRspOutOpLsb = 0;
constexpr int kRspOutOpWidth = 2;
constexpr int kRspOutRidLsb = 2;
constexpr int kRspOutHomeLsb = 10;
constexpr int kRspOutWidth = 22;

// DATA CHANNEL, HOST TO HOME
enum DataKind : uint32_t {
  kKindWrite = 0,
  kKindSnoop = 1,
};
constexpr int kDatInHomeLsb = 0;
constexpr int kDatInBeatBit = 12;
constexpr int kDatInKindBit = 13;
constexpr int kDatInPoisonLsb = 14;
constexpr int kDatInMaskLsb = 18;
constexpr int kDatInDataLsb = 50;
constexpr int kDatInWidth = 306;

// DATA CHANNEL, HOME TO HOST
enum Grant : uint32_t {
  kGrantI = 0,
  kGrantSC = 1,
  kGrantUC = 2,
};
constexpr int kDatOutRidLsb = 0;
constexpr int kDatOutHomeLsb = 8;
constexpr int kDatOutBeatBit = 20;
constexpr int kDatOutStateLsb = 21;
constexpr int kDatOutPoisonLsb = 23;
constexpr int kDatOutDataLsb = 27;
constexpr int kDatOutWidth = 283;

// DIRECTORY ENTRY STATES
enum DirState : uint32_t {
  kDirI = 0,
  kDirShared = 1,
  kDirBroadcast = 2,
  kDirExclusive = 3,
};

// CACHE LINE STATES
enum CacheLineState : uint32_t {
  kCacheInvalid = 0,
  kCacheClean = 1,
  kCacheDirty = 2,
  kCachePrefetched = 3,
};

// PREFETCH
// The region is 64 lines shifted left by its code. Strides are in lines.
constexpr int kPrefetchRegionMax = 9;
constexpr int kPrefetchRegionLinesLog2 = 6;
constexpr int kPrefetchDegreeMax = 4;
constexpr int kPrefetchDistanceMax = 32;
constexpr int kPrefetchStrideMax = 63;
constexpr int kPrefetchQueue = 4;
constexpr int kPrefetchAge = 16;  // cycles at the port head, in the router register and at P0

// AXI
constexpr int kAxiIdWidth = 8;
constexpr int kAxiDataWidth = 512;
constexpr uint32_t kAxiOkay = 0;
constexpr uint32_t kAxiExOkay = 1;
constexpr uint32_t kAxiSlvErr = 2;
constexpr uint32_t kAxiDecErr = 3;

// HASHES
// A power-of-two slice count takes the XOR of the line address in groups of log2(slices)
// bits. Any other count takes the XOR of its bytes modulo the count.
inline int SliceBits(uint32_t slices) {
  int bits = 0;
  while ((1u << bits) < slices) ++bits;
  return bits;
}
inline uint32_t SliceOf(uint64_t line_addr, uint32_t slices) {
  if (slices <= 1) return 0;
  int width = (slices & (slices - 1)) == 0 ? SliceBits(slices) : 8;
  uint64_t fold = 0;
  for (int lsb = 0; lsb < kLineAddrWidth; lsb += width) fold ^= (line_addr >> lsb) & ((1ull << width) - 1);
  return static_cast<uint32_t>(fold % slices);
}

// Within a slice the set index sits just above the slice bits. The tag holds the bits above
// the set, followed by the slice bits when the slice count is not a power of two. With a
// power-of-two count the hash implies the slice bits, and the tag leaves them out.
inline int TagSliceBits(uint32_t slices) {
  return (slices & (slices - 1)) == 0 ? 0 : SliceBits(slices);
}
inline int TagBits(uint32_t slices, uint32_t sets) {
  return kLineAddrWidth - SliceBits(slices) - SliceBits(sets) + TagSliceBits(slices);
}
inline uint64_t SetOf(uint64_t line_addr, uint32_t slices, uint32_t sets) {
  return (line_addr >> SliceBits(slices)) % sets;
}
inline uint64_t TagOf(uint64_t line_addr, uint32_t slices, uint32_t sets) {
  int low = SliceBits(slices);
  int kept = TagSliceBits(slices);
  int set_bits = SliceBits(sets);
  return ((line_addr >> (low + set_bits)) << kept) | (line_addr & ((1ull << kept) - 1));
}

// The memory port scales a 16-bit fold with its bytes swapped by the port count.
inline uint32_t FoldLine(uint64_t line_addr) {
  return static_cast<uint32_t>((line_addr & 0xffff) ^ ((line_addr >> 16) & 0xffff) ^
                               ((line_addr >> 32) & 0x3ff));
}
inline uint32_t FoldPort(uint64_t line_addr) {
  uint32_t fold = FoldLine(line_addr);
  return ((fold & 0xff) << 8) | ((fold >> 8) & 0xff);
}
inline uint32_t PortOf(uint64_t line_addr, uint32_t ports) {
  return (FoldPort(line_addr) * ports) >> 16;
}

}  // namespace dmsc

#endif
