#ifndef DMSC_TB_MESSAGES_H
#define DMSC_TB_MESSAGES_H

#include <cstdint>
#include <cstring>

#include "dmsc_defs.h"
#include "signals.h"

namespace tb {

const char* ReqOpName(uint32_t op);
const char* SnpOpName(uint32_t op);
const char* RspOutOpName(uint32_t op);
bool ParseReqOp(const char* text, uint32_t* op);

// MESSAGES
struct ReqMsg {
  uint32_t op = 0;
  uint32_t rid = 0;
  uint64_t la = 0;
};

struct SnpMsg {
  uint32_t op = 0;
  uint32_t home = 0;
  uint64_t la = 0;
};

struct RspInMsg {
  uint32_t op = 0;
  uint32_t home = 0;
  bool shared = false;
  bool data = false;
};

struct RspOutMsg {
  uint32_t op = 0;
  uint32_t rid = 0;
  uint32_t home = 0;
};

struct DatInMsg {
  uint32_t home = 0;
  uint32_t beat = 0;
  uint32_t kind = 0;
  uint32_t poison = 0;
  uint32_t mask = 0;
  uint8_t data[32] = {};
};

struct DatOutMsg {
  uint32_t rid = 0;
  uint32_t home = 0;
  uint32_t beat = 0;
  uint32_t state = 0;
  uint32_t poison = 0;
  uint8_t data[32] = {};
};

// ENCODE, HOST TO HOME
template <typename T>
void Encode(T& signal, int host, const ReqMsg& msg) {
  int base = host * dmsc::kReqWidth;
  SetBits(signal, base + dmsc::kReqOpLsb, dmsc::kReqOpWidth, msg.op);
  SetBits(signal, base + dmsc::kReqRidLsb, dmsc::kRidWidth, msg.rid);
  SetBits(signal, base + dmsc::kReqLineAddrLsb, dmsc::kLineAddrWidth, msg.la);
}

template <typename T>
void Encode(T& signal, int host, const RspInMsg& msg) {
  int base = host * dmsc::kRspInWidth;
  SetBits(signal, base + dmsc::kRspInOpLsb, dmsc::kRspInOpWidth, msg.op);
  SetBits(signal, base + dmsc::kRspInHomeLsb, dmsc::kHomeIdWidth, msg.home);
  SetBits(signal, base + dmsc::kRspInStateBit, 1, msg.shared);
  SetBits(signal, base + dmsc::kRspInDataBit, 1, msg.data);
}

template <typename T>
void Encode(T& signal, int host, const DatInMsg& msg) {
  int base = host * dmsc::kDatInWidth;
  SetBits(signal, base + dmsc::kDatInHomeLsb, dmsc::kHomeIdWidth, msg.home);
  SetBits(signal, base + dmsc::kDatInBeatBit, 1, msg.beat);
  SetBits(signal, base + dmsc::kDatInKindBit, 1, msg.kind);
  SetBits(signal, base + dmsc::kDatInPoisonLsb, dmsc::kBeatWords, msg.poison);
  SetBits(signal, base + dmsc::kDatInMaskLsb, dmsc::kBeatMaskWidth, msg.mask);
  SetBytes(signal, base + dmsc::kDatInDataLsb, 32, msg.data);
}

// DECODE, HOME TO HOST
template <typename T>
SnpMsg DecodeSnp(const T& signal, int host) {
  int base = host * dmsc::kSnpWidth;
  SnpMsg msg;
  msg.op = static_cast<uint32_t>(GetBits(signal, base + dmsc::kSnpOpLsb, 1));
  msg.home = static_cast<uint32_t>(GetBits(signal, base + dmsc::kSnpHomeLsb, dmsc::kHomeIdWidth));
  msg.la = GetBits(signal, base + dmsc::kSnpLineAddrLsb, dmsc::kLineAddrWidth);
  return msg;
}

template <typename T>
RspOutMsg DecodeRsp(const T& signal, int host) {
  int base = host * dmsc::kRspOutWidth;
  RspOutMsg msg;
  msg.op = static_cast<uint32_t>(GetBits(signal, base + dmsc::kRspOutOpLsb, dmsc::kRspOutOpWidth));
  msg.rid = static_cast<uint32_t>(GetBits(signal, base + dmsc::kRspOutRidLsb, dmsc::kRidWidth));
  msg.home = static_cast<uint32_t>(GetBits(signal, base + dmsc::kRspOutHomeLsb, dmsc::kHomeIdWidth));
  return msg;
}

template <typename T>
DatOutMsg DecodeDat(const T& signal, int host) {
  int base = host * dmsc::kDatOutWidth;
  DatOutMsg msg;
  msg.rid = static_cast<uint32_t>(GetBits(signal, base + dmsc::kDatOutRidLsb, dmsc::kRidWidth));
  msg.home = static_cast<uint32_t>(GetBits(signal, base + dmsc::kDatOutHomeLsb, dmsc::kHomeIdWidth));
  msg.beat = static_cast<uint32_t>(GetBits(signal, base + dmsc::kDatOutBeatBit, 1));
  msg.state = static_cast<uint32_t>(GetBits(signal, base + dmsc::kDatOutStateLsb, 2));
  msg.poison = static_cast<uint32_t>(GetBits(signal, base + dmsc::kDatOutPoisonLsb, dmsc::kBeatWords));
  GetBytes(signal, base + dmsc::kDatOutDataLsb, 32, msg.data);
  return msg;
}

}  // namespace tb

#endif
