#ifndef DMSC_TB_TESTS_H
#define DMSC_TB_TESTS_H

#include <functional>
#include <map>
#include <string>

#include "environment.h"

namespace tb {

using TestFunction = std::function<bool(Environment&)>;

std::map<std::string, TestFunction>& Tests();

struct TestRegistration {
  TestRegistration(const char* name, TestFunction function) { Tests()[name] = function; }
};

#define TB_TEST(name)                                              \
  static bool Test_##name(::tb::Environment& env);                 \
  static ::tb::TestRegistration registration_##name(#name, Test_##name); \
  static bool Test_##name(::tb::Environment& env)

// SHARED STEPS
uint64_t InitBound(const BuildConfig& config);
bool BringUp(Environment& env);
int Request(Environment& env, int host, uint32_t op, uint64_t la);
bool WaitDone(Environment& env, int host, int rid, uint64_t limit = 20000);
// Runs until the request is sent and checks that it left in the cycle after the first request credit.
bool ExpectSentOnFirstCredit(Environment& env, int host, int rid);
bool Do(Environment& env, int host, uint32_t op, uint64_t la, uint64_t limit = 20000);
bool StoreRandom(Environment& env, int host, uint64_t la);
bool Expect(bool condition, const char* format, ...) __attribute__((format(printf, 2, 3)));
uint64_t FreshLine(Environment& env);
bool RunCaseFile(Environment& env, const std::string& path);

// A numeric plusargument such as +run_scale=4, or the fallback when it is absent.
uint64_t NumberArgument(const Environment& env, const char* name, uint64_t fallback);

}  // namespace tb

#endif
