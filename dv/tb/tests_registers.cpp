#include <cinttypes>

#include "tests.h"

namespace tb {
namespace {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kParam0 = 0x008;
constexpr uint32_t kParam1 = 0x00c;
constexpr uint32_t kParam2 = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kParam3 = 0x018;
constexpr uint32_t kHostEnableLow = 0x020;
constexpr uint32_t kHostEnableHigh = 0x024;
constexpr uint32_t kHits = 0x100;
constexpr uint32_t kMisses = 0x108;
constexpr uint32_t kCounterControl = 0x140;

uint32_t Log2(int value) {
  uint32_t bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

bool ReadExpect(Environment& env, uint32_t address, uint32_t expected, const char* name) {
  uint32_t value = 0;
  return env.ApbRead(address, &value) && Expect(value == expected, "%s reads 0x%08x, expected 0x%08x", name, value, expected);
}

}  // namespace

TB_TEST(registers) {
  if (!BringUp(env)) return false;
  const BuildConfig& config = env.config;
  uint32_t param0 = static_cast<uint32_t>(config.hosts | config.pointers << 8 | config.slices << 16 | config.mem_ports << 24);
  uint32_t param1 = static_cast<uint32_t>(config.cache_ways | config.dir_ways << 8) | Log2(config.cache_sets) << 16 |
                    Log2(config.dir_sets) << 24;
  uint32_t param2 = static_cast<uint32_t>(config.trackers | config.evict_trackers << 16 | config.maint_trackers << 24);
  uint64_t enabled = config.hosts >= 64 ? ~uint64_t{0} : (uint64_t{1} << config.hosts) - 1;
  bool ok = ReadExpect(env, kId, 0x444D5343, "ID");
  ok = ReadExpect(env, kVersion, 0x00010200, "VERSION") && ok;
  ok = ReadExpect(env, kParam0, param0, "PARAM0") && ok;
  ok = ReadExpect(env, kParam1, param1, "PARAM1") && ok;
  ok = ReadExpect(env, kParam2, param2, "PARAM2") && ok;
  uint32_t param3 = static_cast<uint32_t>(DMSC_CFG_CLASSES | DMSC_CFG_PREFETCH_STREAMS << 8 | DMSC_CFG_PREFETCH_TRACKERS << 16);
  ok = ReadExpect(env, kParam3, param3, "PARAM3") && ok;
  ok = ReadExpect(env, kStatus, 1, "STATUS after initialization") && ok;
  ok = ReadExpect(env, kHostEnableLow, static_cast<uint32_t>(enabled), "HOST_ENABLE_LO") && ok;
  ok = ReadExpect(env, kHostEnableHigh, static_cast<uint32_t>(enabled >> 32), "HOST_ENABLE_HI") && ok;

  // Unmapped and misaligned addresses answer with pslverr and zero
  for (uint32_t address : {0x01cu, 0x002u, 0xffcu}) {
    ApbResult* result = env.apb.Read(address);
    ok = env.RunUntil([result]() { return result->done; }, 100, "APB read") && ok;
    ok = Expect(result->error && result->data == 0, "read of 0x%03x: pslverr %d data 0x%08x", address, result->error,
                result->data) && ok;
  }

  // A miss then a hit move the counters, and a clear empties them
  uint64_t hits = 0;
  uint64_t misses = 0;
  uint64_t la = FreshLine(env);
  ok = Do(env, 0, dmsc::kReadOnce, la) && Do(env, 1, dmsc::kReadOnce, la) && env.Quiesce(1000) && ok;
  env.Run(4);
  ok = env.ReadCounter(kHits, &hits) && env.ReadCounter(kMisses, &misses) && ok;
  ok = Expect(hits == 1 && misses == 1, "HITS %" PRIu64 " MISSES %" PRIu64 " after one miss and one hit", hits, misses) && ok;
  ok = env.ApbWrite(kCounterControl, 1) && ok;
  env.Run(4);
  ok = env.ReadCounter(kMisses, &misses) && Expect(misses == 0, "MISSES %" PRIu64 " after a clear", misses) && ok;
  return ok;
}

}  // namespace tb
