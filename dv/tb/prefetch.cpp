#include "prefetch.h"

#include <algorithm>
#include <cinttypes>

#include "../../sw/dmsc_regs.h"
#include "dmsc_defs.h"
#include "tests.h"

namespace tb {

// REGISTERS
bool PrefetchEnable(Environment& env, uint64_t host_mask) {
  return env.ApbWrite(DMSC_PREFETCH_ENABLE_LO, static_cast<uint32_t>(host_mask)) &&
         env.ApbWrite(DMSC_PREFETCH_ENABLE_HI, static_cast<uint32_t>(host_mask >> 32));
}

bool PrefetchConfig(Environment& env, int region, int degree, int distance) {
  uint32_t value = ((static_cast<uint32_t>(region) << DMSC_PF_CONFIG_REGION_SHIFT) & DMSC_PF_CONFIG_REGION_MASK) |
                   ((static_cast<uint32_t>(degree) << DMSC_PF_CONFIG_DEGREE_SHIFT) & DMSC_PF_CONFIG_DEGREE_MASK) |
                   ((static_cast<uint32_t>(distance) << DMSC_PF_CONFIG_DISTANCE_SHIFT) & DMSC_PF_CONFIG_DISTANCE_MASK);
  return env.ApbWrite(DMSC_PREFETCH_CONFIG, value);
}

bool ApplyPrefetch(Environment& env, const PrefetchSettings& settings) {
  return PrefetchConfig(env, settings.region, settings.degree, settings.distance) &&
         PrefetchEnable(env, settings.host_mask);
}

bool ReadPrefetchCounters(Environment& env, PrefetchCounters* counters) {
  uint64_t* fields[DMSC_PF_COUNTERS] = {&counters->issued,       &counters->drop_port,  &counters->drop_router,
                                        &counters->drop_slice,   &counters->drop_order, &counters->drop_outcome,
                                        &counters->filled,       &counters->useful,     &counters->unused};
  for (uint32_t index = 0; index < DMSC_PF_COUNTERS; ++index) {
    if (!env.ReadCounter(DMSC_PF_COUNTER_LO(index), fields[index])) return false;
  }
  return true;
}

bool DrainPrefetches(Environment& env, uint64_t limit) {
  if (!PrefetchEnable(env, 0)) return false;
  env.Run(2 * dmsc::kPrefetchAge + 8);
  auto idle = [&env]() {
    for (int port = 0; port < env.Ports(); ++port) {
      if (!env.Port(port).Idle()) return false;
    }
    return env.AllIdle();
  };

  // A miss can still be on its way to its port, and a fill's last pass and the counters'
  // pipeline take a few cycles more, so the block must stay idle for 64 cycles.
  uint64_t start = env.Cycle();
  for (;;) {
    if (!env.RunUntil(idle, limit, "prefetches to drain")) return false;
    env.Run(64);
    if (idle()) return true;
    if (env.Cycle() - start > limit) return Expect(false, "memory traffic went on after the prefetches drained");
  }
}

bool CheckPrefetchIdentities(Environment& env, const PrefetchCounters& c, int64_t candidates) {
  TB_INFO("prefetch: issued %" PRIu64 ", dropped at port %" PRIu64 ", router %" PRIu64 ", slice %" PRIu64
          ", order %" PRIu64 ", outcome %" PRIu64 ", filled %" PRIu64 ", useful %" PRIu64 ", unused %" PRIu64,
          c.issued, c.drop_port, c.drop_router, c.drop_slice, c.drop_order, c.drop_outcome, c.filled, c.useful,
          c.unused);
  uint64_t ended = c.drop_router + c.drop_slice + c.drop_order + c.drop_outcome + c.filled;
  bool ok = Expect(c.issued == ended,
                   "PF_ISSUED %" PRIu64 " differs from the %" PRIu64 " dropped by routers and slices and filled",
                   c.issued, ended);
  if (candidates >= 0) {
    ok = Expect(static_cast<uint64_t>(candidates) == c.issued + c.drop_port,
                "the detectors asked for %" PRId64 " lines, but PF_ISSUED + PF_DROP_PORT is %" PRIu64, candidates,
                c.issued + c.drop_port) &&
         ok;
  }

  // What was filled and neither hit nor evicted is still cached, or lost to a tag error.
  uint64_t capacity = static_cast<uint64_t>(env.config.slices) * static_cast<uint64_t>(env.config.cache_sets) *
                      static_cast<uint64_t>(env.config.cache_ways);
  ok = Expect(c.useful + c.unused <= c.filled,
              "PF_USEFUL %" PRIu64 " + PF_UNUSED %" PRIu64 " is more than PF_FILLED %" PRIu64, c.useful, c.unused,
              c.filled) &&
       ok;
  return Expect(c.filled - std::min(c.filled, c.useful + c.unused) <= capacity,
                "PF_FILLED %" PRIu64 " leaves more lines PREFETCHED than the cache holds", c.filled) &&
         ok;
}

PrefetchSettings DrawPrefetch(const Environment& env, Random& random) {
  PrefetchSettings settings;
  uint64_t all = env.config.hosts >= 64 ? ~uint64_t{0} : (uint64_t{1} << env.config.hosts) - 1;
  do {
    settings.host_mask = random.Chance(0.4) ? all : random.Next() & all;
  } while (settings.host_mask == 0);
  settings.region = random.Range(0, dmsc::kPrefetchRegionMax);
  settings.degree = random.Range(1, dmsc::kPrefetchDegreeMax);
  settings.distance = random.Chance(0.3) ? random.Range(1, 4) : random.Range(1, dmsc::kPrefetchDistanceMax);
  return settings;
}

// RANDOM SUITE
RandomPrefetch::RandomPrefetch(Environment& env, uint64_t cycles)
    : env_(env), random_(env.options.seed * 29 + 5), on_((env.options.seed & 1) != 0) {
  int changes = static_cast<int>(random_.Below(3));
  for (int i = 0; i < changes; ++i) change_cycles_.push_back(env.Cycle() + random_.Below(cycles + 1));
}

bool RandomPrefetch::Start() {
  if (!on_) return true;
  PrefetchSettings settings = DrawPrefetch(env_, random_);
  TB_INFO("prefetch on for hosts %" PRIx64 ", region %d, degree %d, distance %d", settings.host_mask,
          settings.region, settings.degree, settings.distance);
  return ApplyPrefetch(env_, settings);
}

void RandomPrefetch::Tick() {
  if (!on_) return;
  for (uint64_t& cycle : change_cycles_) {
    if (cycle != env_.Cycle()) continue;
    PrefetchSettings settings = DrawPrefetch(env_, random_);
    TB_INFO("prefetch changed to hosts %" PRIx64 ", region %d, degree %d, distance %d", settings.host_mask,
            settings.region, settings.degree, settings.distance);
    uint32_t config = static_cast<uint32_t>(settings.region) << DMSC_PF_CONFIG_REGION_SHIFT |
                      static_cast<uint32_t>(settings.degree) << DMSC_PF_CONFIG_DEGREE_SHIFT |
                      static_cast<uint32_t>(settings.distance) << DMSC_PF_CONFIG_DISTANCE_SHIFT;

    // A write of the degree and distance alone leaves the streams as they are.
    writes_.push_back(env_.apb.Write(DMSC_PREFETCH_CONFIG, config, random_.Chance(0.3) ? 0x6 : 0xf));
    writes_.push_back(env_.apb.Write(DMSC_PREFETCH_ENABLE_LO, static_cast<uint32_t>(settings.host_mask)));
    writes_.push_back(env_.apb.Write(DMSC_PREFETCH_ENABLE_HI, static_cast<uint32_t>(settings.host_mask >> 32)));
  }
}

bool RandomPrefetch::Finish() {
  if (!on_) return true;
  bool ok = true;
  for (ApbResult* result : writes_) {
    ok = Expect(result->done && !result->error, "a prefetch register write under traffic failed") && ok;
  }
  PrefetchCounters counters;
  ok = ok && DrainPrefetches(env_) && ReadPrefetchCounters(env_, &counters);
  return ok && CheckPrefetchIdentities(env_, counters);
}

}  // namespace tb
