#include <cinttypes>
#include <cstdarg>
#include <unordered_set>

#include "tests.h"

namespace tb {

std::map<std::string, TestFunction>& Tests() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

uint64_t InitBound(const BuildConfig& config) {
  int sets = config.cache_sets > config.dir_sets ? config.cache_sets : config.dir_sets;
  return static_cast<uint64_t>(sets) * 2 + 2000;
}

bool BringUp(Environment& env) {
  env.ResetBlock(8);
  return env.WaitForCredits(InitBound(env.config));
}

int Request(Environment& env, int host, uint32_t op, uint64_t la) {
  int rid = env.Host(host).Issue(op, la);
  if (rid < 0) TB_ERROR("test could not issue %s line %" PRIx64 " on host %d", ReqOpName(op), la, host);
  return rid;
}

bool WaitDone(Environment& env, int host, int rid, uint64_t limit) {
  if (rid < 0) return false;
  HostModel& model = env.Host(host);
  return env.RunUntil([&model, rid]() { return !model.Active(rid); }, limit, "request completion");
}

bool ExpectSentOnFirstCredit(Environment& env, int host, int rid) {
  if (rid < 0) return false;
  HostModel& model = env.Host(host);
  uint64_t first_credit = 0;
  bool ok = env.RunUntil(
      [&]() {
        if (model.SendCycle(rid) == 0 && model.IngressCredits(0) > 0) first_credit = env.Cycle() - 1;
        return model.SendCycle(rid) != 0;
      },
      InitBound(env.config) + 100, "first request after reset");
  return ok && Expect(first_credit != 0 && model.SendCycle(rid) == first_credit + 1,
                      "request sent in cycle %" PRIu64 ", first request credit in cycle %" PRIu64, model.SendCycle(rid),
                      first_credit);
}

bool Do(Environment& env, int host, uint32_t op, uint64_t la, uint64_t limit) {
  return WaitDone(env, host, Request(env, host, op, la), limit);
}

bool StoreRandom(Environment& env, int host, uint64_t la) {
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  if (env.Host(host).Store(la, bytes)) return true;
  TB_ERROR("host %d could not store to line %" PRIx64 " in state %s", host, la,
           LineStateName(env.Host(host).State(la)));
  return false;
}

bool Expect(bool condition, const char* format, ...) {
  if (condition) return true;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  TB_ERROR("%s", text);
  return false;
}

uint64_t FreshLine(Environment& env) {
  static std::unordered_set<uint64_t> used;
  for (;;) {
    uint64_t la = (env.random.Next() & 0x3ffffffull) | 0x4000000ull;
    if (used.insert(la).second) return la;
  }
}

}  // namespace tb
