#include "prefetch_steps.h"

#include <cinttypes>
#include <string>
#include <unordered_set>

#include "class_model.h"
#include "tests.h"

namespace tb {

// COUNTERS
PrefetchCounts operator-(const PrefetchCounts& after, const PrefetchCounts& before) {
  PrefetchCounts difference;
  for (int counter = 0; counter < kPfCounterCount; ++counter) {
    difference[counter] = (after[counter] - before[counter]) & 0xffffffffffffull;
  }
  return difference;
}

PrefetchCounts Counts(std::initializer_list<std::pair<PrefetchCounter, uint64_t>> values) {
  PrefetchCounts counts;
  for (const auto& value : values) counts[value.first] += value.second;
  return counts;
}

const char* PrefetchCounterName(int counter) {
  static const char* const names[kPfCounterCount] = {"PF_ISSUED",     "PF_DROP_PORT",  "PF_DROP_ROUTER",
                                                     "PF_DROP_SLICE", "PF_DROP_ORDER", "PF_DROP_OUTCOME",
                                                     "PF_FILLED",     "PF_USEFUL",     "PF_UNUSED"};
  return counter >= 0 && counter < kPfCounterCount ? names[counter] : "?";
}

std::string DescribeCounts(const PrefetchCounts& counts) {
  std::string text;
  for (int counter = 0; counter < kPfCounterCount; ++counter) {
    if (!text.empty()) text += ' ';
    text += std::string(PrefetchCounterName(counter) + 3) + "=" + std::to_string(counts[counter]);
  }
  return text;
}

bool ReadPrefetchCounts(Environment& env, PrefetchCounts* counts) {
  PrefetchCounters read;
  if (!ReadPrefetchCounters(env, &read)) return false;
  const uint64_t fields[kPfCounterCount] = {read.issued,     read.drop_port,  read.drop_router,
                                            read.drop_slice, read.drop_order, read.drop_outcome,
                                            read.filled,     read.useful,     read.unused};
  for (int counter = 0; counter < kPfCounterCount; ++counter) counts->value[counter] = fields[counter];
  return true;
}

bool ExpectCounts(const PrefetchCounts& seen, const PrefetchCounts& expected, const char* step) {
  bool same = true;
  for (int counter = 0; counter < kPfCounterCount; ++counter) same = same && seen[counter] == expected[counter];
  TB_INFO("%s: %s", step, DescribeCounts(seen).c_str());
  return Expect(same, "%s: prefetch counters moved by %s, expected %s", step, DescribeCounts(seen).c_str(),
                DescribeCounts(expected).c_str());
}

bool CheckIdentities(FaultInjector& faults, const PrefetchCounts& counts, uint64_t lost_tags, const char* step) {
  uint64_t prefetched = faults.CountCacheState(dmsc::kCachePrefetched);
  uint64_t ended = counts.Drops() + counts[kPfFilled];
  uint64_t kept = counts[kPfUseful] + counts[kPfUnused] + prefetched + lost_tags;
  TB_INFO("%s: %" PRIu64 " lines PREFETCHED in the cache", step, prefetched);
  bool ok =
      Expect(counts[kPfIssued] == ended,
             "%s: PF_ISSUED %" PRIu64 " differs from the router, slice, order and outcome drops and fills, %" PRIu64,
             step, counts[kPfIssued], ended);
  return Expect(counts[kPfFilled] == kept,
                "%s: PF_FILLED %" PRIu64 " differs from useful %" PRIu64 " + unused %" PRIu64 " + %" PRIu64
                " PREFETCHED lines + %" PRIu64 " lost tags",
                step, counts[kPfFilled], counts[kPfUseful], counts[kPfUnused], prefetched, lost_tags) &&
         ok;
}

// REGISTERS
bool SetPrefetchConfig(Environment& env, int region, int degree, int distance) {
  uint32_t word = (static_cast<uint32_t>(region) << DMSC_PF_CONFIG_REGION_SHIFT) |
                  (static_cast<uint32_t>(degree) << DMSC_PF_CONFIG_DEGREE_SHIFT) |
                  (static_cast<uint32_t>(distance) << DMSC_PF_CONFIG_DISTANCE_SHIFT);
  uint32_t stored = 0;
  return PrefetchConfig(env, region, degree, distance) && env.ApbRead(DMSC_PREFETCH_CONFIG, &stored) &&
         Expect(stored == word, "PREFETCH_CONFIG reads 0x%08x after a write of 0x%08x", stored, word);
}

bool SetPrefetchShape(Environment& env, int degree, int distance) {
  uint32_t stored = 0;
  bool ok = env.ApbRead(DMSC_PREFETCH_CONFIG, &stored);
  uint32_t word = (stored & DMSC_PF_CONFIG_REGION_MASK) |
                  (static_cast<uint32_t>(degree) << DMSC_PF_CONFIG_DEGREE_SHIFT) |
                  (static_cast<uint32_t>(distance) << DMSC_PF_CONFIG_DISTANCE_SHIFT);
  ok = ok && env.ApbWrite(DMSC_PREFETCH_CONFIG, word, 0x6) && env.ApbRead(DMSC_PREFETCH_CONFIG, &stored);
  return ok &&
         Expect(stored == word, "PREFETCH_CONFIG reads 0x%08x after a write of 0x%08x to lanes 1 and 2", stored, word);
}

bool SetPrefetchEnable(Environment& env, const std::vector<int>& hosts) {
  uint64_t mask = 0;
  for (int host : hosts) mask |= uint64_t{1} << host;
  return PrefetchEnable(env, mask);
}

bool SetHostClassTo(Environment& env, int host, int cls) {
  uint32_t shift = 4u * static_cast<uint32_t>(host % 8);
  uint32_t word = env.scoreboard.classes.Read(HostClassAddress(host / 8));
  word = (word & ~(0xfu << shift)) | (static_cast<uint32_t>(cls) & 0xf) << shift;
  return env.ApbWrite(HostClassAddress(host / 8), word);
}

bool SetClassMask(Environment& env, int cls, uint32_t mask) { return env.ApbWrite(WayMaskAddress(cls), mask); }

bool ClearEventCounters(Environment& env) {
  bool ok = env.ApbWrite(kCounterControlAddress, DMSC_COUNTER_CONTROL_CLEAR);
  env.Run(8);
  return ok;
}

bool PrefetchBringUp(Environment& env, const std::vector<int>& hosts) {
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  env.scoreboard.keep_completions = true;
  return SetPrefetchConfig(env, 0, 1, 1) && SetPrefetchEnable(env, hosts);
}

// STREAMS
namespace {

constexpr uint64_t kRegionLines = 64;
constexpr uint64_t kTargetOffset = 32;

std::unordered_set<uint64_t>& UsedRegions() {
  static std::unordered_set<uint64_t> regions;
  return regions;
}

}  // namespace

uint64_t StreamTarget(Environment& env) {
  for (;;) {
    uint64_t region = FreshLine(env) & ~(kRegionLines - 1);
    if (UsedRegions().insert(region).second) return region + kTargetOffset;
  }
}

uint64_t TargetBeside(Environment& env, uint64_t la, int sets, bool last_read_elsewhere) {
  for (uint64_t candidate : env.SameSet(la, sets, 64)) {
    uint64_t region = candidate & ~(kRegionLines - 1);
    uint64_t offset = candidate & (kRegionLines - 1);
    bool apart = true;
    for (uint64_t below = candidate - 3; below < candidate; ++below) {
      apart =
          apart &&
          !(env.SliceOf(below) == env.SliceOf(candidate) &&
            (env.CacheSet(below) == env.CacheSet(candidate) || env.DirectorySet(below) == env.DirectorySet(candidate)));
    }
    if (last_read_elsewhere && env.SliceOf(candidate - 1) == env.SliceOf(la)) continue;
    if (offset >= 3 && offset + 8 < kRegionLines && apart && env.SliceOf(candidate) == env.SliceOf(la) &&
        UsedRegions().insert(region).second) {
      return candidate;
    }
  }
  TB_ERROR("no line beside %" PRIx64 " leaves room for a stream", la);
  return la;
}

int Train(Environment& env, int host, uint64_t la, uint32_t op) {
  Request(env, host, op, la - 3);
  Request(env, host, op, la - 2);
  return Request(env, host, op, la - 1);
}

bool TrainAndWait(Environment& env, int host, uint64_t la, uint32_t op) {
  return WaitDone(env, host, Train(env, host, la, op)) && env.Quiesce(5000);
}

bool Settle(Environment& env, uint64_t limit) {
  auto ports_idle = [&env]() {
    for (int port = 0; port < env.Ports(); ++port) {
      if (!env.Port(port).Idle()) return false;
    }
    return true;
  };
  bool ok = env.Quiesce(limit) && env.RunUntil(ports_idle, limit, "memory ports idle");
  env.Run(64);
  return ok;
}

int SetMemoryLatency(Environment& env, int latency) {
  int old = env.Port(0).settings.latency;
  for (int port = 0; port < env.Ports(); ++port) env.Port(port).settings.latency = latency;
  return old;
}

void SetSnoopDelay(Environment& env, int host, int delay) {
  env.Host(host).settings.snoop_delay_min = delay;
  env.Host(host).settings.snoop_delay_max = delay;
}

void LineSnoops::Attach(Environment& env) {
  for (int host = 0; host < env.Hosts(); ++host) {
    env.Host(host).on_snoop = [this](int index, const SnpMsg& msg) { seen_.push_back({index, msg.la}); };
  }
}

void LineSnoops::Detach(Environment& env) {
  for (int host = 0; host < env.Hosts(); ++host) env.Host(host).on_snoop = nullptr;
}

int LineSnoops::Snoops(uint64_t la) const {
  int count = 0;
  for (const auto& snoop : seen_) count += snoop.second == la ? 1 : 0;
  return count;
}

PrefetchBench::PrefetchBench(Environment& env) : env(env), faults(env.config) { axi.Attach(env); }

PrefetchBench::~PrefetchBench() { axi.Detach(env); }

bool PrefetchBench::Moved(PrefetchCounts* moved) {
  PrefetchCounts now;
  bool ok = Settle(env) && ReadPrefetchCounts(env, &now);
  *moved = now - mark_;
  total_ = now;
  return ok;
}

bool PrefetchBench::End(const std::string& step, const PrefetchCounts& expected) {
  PrefetchCounts moved;
  bool ok = Moved(&moved) && ExpectCounts(moved, expected, step.c_str());
  return Identities(step) && ok;
}

bool PrefetchBench::ExpectState(uint64_t la, int state, const std::string& step) {
  int seen = faults.CacheState(la);
  return Expect(seen == state, "%s: line %" PRIx64 " in cache state %d, expected %d", step.c_str(), la, seen, state);
}

bool PrefetchBench::ExpectReads(uint64_t la, int reads, const std::string& step) {
  return Expect(axi.Reads(la) == reads, "%s: %d memory reads of line %" PRIx64 ", expected %d", step.c_str(),
                axi.Reads(la), la, reads);
}

bool PrefetchBench::WaitPrefetchOrdered(int host, int third) {
  HostModel& model = env.Host(host);
  bool ok = env.RunUntil([&model, third]() { return model.SendCycle(third) != 0 || !model.Active(third); }, 2000,
                         "third training read sent");
  env.Run(40);
  return ok;
}

uint64_t CompletionLatency(const Environment& env, int host, uint64_t la) {
  uint64_t latency = 0;
  for (const Completion& completion : env.scoreboard.completions) {
    if (completion.host == host && completion.la == la) latency = completion.done_cycle - completion.send_cycle;
  }
  return latency;
}

}  // namespace tb
