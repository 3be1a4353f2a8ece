#include "messages.h"

namespace tb {

namespace {
const char* const kReqNames[] = {"ReadShared", "ReadOwn",    "ReadOnce", "WriteNoSnoop",
                                 "WriteBack",  "CleanEvict", "Illegal6", "Illegal7"};
}

const char* ReqOpName(uint32_t op) { return kReqNames[op & 7]; }

const char* SnpOpName(uint32_t op) { return op == dmsc::kSnpInv ? "SnpInv" : "SnpData"; }

const char* RspOutOpName(uint32_t op) {
  static const char* const kNames[] = {"WriteGrant", "WbCancel", "Comp", "Error"};
  return kNames[op & 3];
}

bool ParseReqOp(const char* text, uint32_t* op) {
  for (uint32_t i = 0; i < 6; ++i) {
    if (std::strcmp(text, kReqNames[i]) == 0) {
      *op = i;
      return true;
    }
  }
  return false;
}

}  // namespace tb
