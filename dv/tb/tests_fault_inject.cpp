#include <cinttypes>

#include "fault_inject.h"
#include "tests.h"

namespace tb {
namespace {

constexpr uint32_t kErrLastInfo = 0x070;
constexpr uint32_t kErrLastAddrLo = 0x074;
constexpr uint32_t kErrCountCorrected = 0x080;
constexpr uint32_t kErrCountUncorrected = 0x084;

struct LogState {
  uint32_t type = 0;
  uint32_t address = 0;
  uint32_t corrected = 0;
  uint32_t uncorrected = 0;
};

bool ReadLog(Environment& env, LogState* state) {
  uint32_t info = 0;
  env.Run(8);
  bool ok = env.ApbRead(kErrLastInfo, &info) && env.ApbRead(kErrLastAddrLo, &state->address) &&
            env.ApbRead(kErrCountCorrected, &state->corrected) &&
            env.ApbRead(kErrCountUncorrected, &state->uncorrected);
  state->type = info & 0xf;
  return ok;
}

bool ExpectLogged(Environment& env, const LogState& before, uint32_t type, uint64_t la, bool corrected) {
  LogState after;
  if (!ReadLog(env, &after)) return false;
  bool ok = Expect(after.type == type && after.address == static_cast<uint32_t>(la),
                   "last error type %u at 0x%08x, expected type %u at 0x%08x", after.type, after.address, type,
                   static_cast<uint32_t>(la));
  uint32_t grown = corrected ? after.corrected - before.corrected : after.uncorrected - before.uncorrected;
  return Expect(grown == 1, "error count grew by %u, expected 1", grown) && ok;
}

}  // namespace

// Flips in the data array through the RAM models: a single-bit error in a clean line is
// corrected, a double-bit error in a clean line is served again from memory, and one in a
// dirty line returns the word poisoned.
TB_TEST(fault_inject_smoke) {
  if (!BringUp(env)) return false;
  FaultInjector faults(env.config);
  int other = 1 % env.config.hosts;
  LogState before;

  uint64_t clean = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadShared, clean) && env.Quiesce(2000) && ReadLog(env, &before);
  ok = ok && Expect(!faults.flip_data(FreshLine(env), 0, 3), "flip in an uncached line reported done");
  ok = ok && Expect(faults.flip_data(clean, 0, 5), "clean line %" PRIx64 " not found in the cache", clean);
  ok = ok && Do(env, other, dmsc::kReadShared, clean) && ExpectLogged(env, before, 3, clean, true);

  ok = ok && ReadLog(env, &before);
  ok = ok && Expect(faults.flip_data(clean, 6, 10, 40), "clean line %" PRIx64 " not found again", clean);
  ok = ok && Do(env, 0, dmsc::kReadOnce, clean) && ExpectLogged(env, before, 6, clean, false);

  uint64_t dirty = FreshLine(env);
  ok = ok && Do(env, 0, dmsc::kReadOwn, dirty) && StoreRandom(env, 0, dirty) && Do(env, 0, dmsc::kWriteBack, dirty);
  ok = ok && env.Quiesce(2000) && ReadLog(env, &before);
  ok = ok && Expect(faults.flip_data(dirty, 3, 0, 63), "dirty line %" PRIx64 " not found in the cache", dirty);
  if (ok) {
    LineValue poisoned = env.scoreboard.model.Value(dirty);
    poisoned.poison |= 1u << 3;
    env.scoreboard.model.Store(dirty, poisoned);
  }
  ok = ok && Do(env, other, dmsc::kReadShared, dirty) && ExpectLogged(env, before, 7, dirty, false);
  ok = ok && Do(env, 0, dmsc::kReadOnce, dirty);

  // Tag and directory entries of a line that a host holds
  uint64_t shared = FreshLine(env);
  ok = ok && Do(env, 0, dmsc::kReadShared, shared) && env.Quiesce(2000) && ReadLog(env, &before);
  ok = ok && Expect(faults.flip_tag(shared, tag_field::state, 1), "tag of %" PRIx64 " not found", shared);
  ok = ok && Do(env, other, dmsc::kReadShared, shared) && ExpectLogged(env, before, 1, shared, true);
  ok = ok && ReadLog(env, &before);
  ok = ok && Expect(faults.flip_directory(shared, dir_field::payload, 2), "entry of %" PRIx64 " not found", shared);
  ok = ok && Do(env, other, dmsc::kReadOnce, shared) && ExpectLogged(env, before, 2, shared, true);
  return ok && env.Quiesce(5000);
}

}  // namespace tb
