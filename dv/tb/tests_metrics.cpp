#include <algorithm>
#include <cinttypes>
#include <set>
#include <unordered_set>

#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

constexpr uint32_t kBroadcastSnoops = 0x110;

uint64_t Latency(Environment& env, int host, int rid) {
  return env.Host(host).ResponseCycle(rid) - env.Host(host).SendCycle(rid);
}

// Streams ReadShared from every host; a share of them go to lines never read before.
struct Stream {
  std::vector<uint64_t> hot;
  uint64_t next_cold = 0;
  uint64_t cold_span = 0;  // cold lines drawn uniformly from this many lines above next_cold
  double cold_share = 0.1;
  bool clean_evict = false;
  int outstanding = 24;
  uint32_t op = dmsc::kReadShared;
};

void StreamTick(Environment& env, Stream& stream, Random& random) {
  for (int index = 0; index < env.Hosts(); ++index) {
    HostModel& host = env.Host(index);

    // Drop what arrived, as a host streaming reads does
    for (uint64_t la : host.HeldLines()) {
      if (host.Busy(la)) continue;
      if (stream.clean_evict) {
        host.Issue(dmsc::kCleanEvict, la);
      } else {
        host.Drop(la);
      }
    }
    for (int tries = 0; tries < 2 && host.Outstanding() < stream.outstanding; ++tries) {
      bool cold = random.Chance(stream.cold_share) || stream.hot.empty();
      uint64_t la = !cold ? stream.hot[random.Below(stream.hot.size())]
                    : stream.cold_span ? stream.next_cold + random.Below(stream.cold_span)
                                       : stream.next_cold++;
      if (host.CanIssue(stream.op, la)) host.Issue(stream.op, la);
    }
  }
}

void SetHighThroughput(Environment& env) {
  env.SetUnloaded();
  for (int host = 0; host < env.Hosts(); ++host) {
    for (int channel = 0; channel < 3; ++channel) env.Host(host).settings.egress_credits[channel] = 32;
  }
}

// Warms lines into the cache with ReadOnce, which leaves no directory entry.
bool Warm(Environment& env, const std::vector<uint64_t>& lines) {
  size_t next = 0;
  bool ok = env.RunUntil(
      [&]() {
        for (int index = 0; index < env.Hosts() && next < lines.size(); ++index) {
          HostModel& host = env.Host(index);
          if (host.Outstanding() < 16) host.Issue(dmsc::kReadOnce, lines[next++]);
        }
        return next >= lines.size();
      },
      400000, "cache warm-up");
  return ok && env.Quiesce(20000);
}

double MeasureStream(Environment& env, Stream& stream, uint64_t warmup, uint64_t window) {
  Random random(env.options.seed + 99);
  env.before_cycle = [&]() { StreamTick(env, stream, random); };
  env.Run(warmup);
  uint64_t start_beats = env.scoreboard.read_beats;
  env.Run(window);
  uint64_t beats = env.scoreboard.read_beats - start_beats;
  env.before_cycle = nullptr;
  env.Quiesce(40000);
  return 100.0 * static_cast<double>(beats) / static_cast<double>(window * static_cast<uint64_t>(env.Hosts()));
}

}  // namespace

TB_TEST(hit_latency) {
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  uint64_t worst = 0;
  bool ok = true;
  for (int i = 0; i < 8 && ok; ++i) {
    uint64_t la = FreshLine(env);
    ok = Do(env, 0, dmsc::kReadOnce, la) && env.Quiesce(1000);
    env.Run(20);
    int reader = 1 + i % (env.config.hosts - 1);
    int rid = Request(env, reader, i % 2 ? dmsc::kReadShared : dmsc::kReadOnce, la);
    ok = ok && WaitDone(env, reader, rid) && env.Quiesce(1000);
    if (ok) worst = std::max(worst, Latency(env, reader, rid));
    env.Run(20);
  }
  Report::Get().Metric("read_hit_latency_" + env.config.name, static_cast<double>(worst), "cycles");
  return ok && Expect(worst <= 16, "read hit latency %" PRIu64 " cycles, the target is 16 or fewer", worst);
}

TB_TEST(ownership_contention) {
  env.scoreboard.keep_completions = true;
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  for (int host = 0; host < env.Hosts(); ++host) {
    env.Host(host).on_complete = [&env](int index, uint32_t rid) {
      HostModel& model = env.Host(index);
      (void)rid;
      for (uint64_t la : model.HeldLines()) {
        if (model.State(la) == LineState::kUC) {
          uint8_t bytes[64];
          env.random.Fill(bytes, 64);
          model.Store(la, bytes);
        }
      }
    };
  }

  // Every host asks for one cached line in the same cycle
  uint64_t la = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadOnce, la) && env.Quiesce(2000);
  env.scoreboard.completions.clear();
  for (int host = 0; host < env.Hosts(); ++host) env.Host(host).Issue(dmsc::kReadOwn, la);
  uint64_t bound = static_cast<uint64_t>(env.Hosts()) * 40;
  ok = ok && env.Quiesce(bound * 4);
  uint64_t worst = 0;
  for (const Completion& completion : env.scoreboard.completions) {
    if (completion.la == la) worst = std::max(worst, completion.done_cycle - completion.send_cycle);
  }
  Report::Get().Metric("ownership_all_hosts_worst_" + env.config.name, static_cast<double>(worst), "cycles");
  ok = Expect(worst <= bound, "all-host ReadOwn worst completion %" PRIu64 " cycles, bound %" PRIu64, worst,
              bound) && ok;

  // Two hosts, the first request missing the cache
  uint64_t cold = FreshLine(env);
  env.scoreboard.completions.clear();
  env.Host(0).Issue(dmsc::kReadOwn, cold);
  env.Host(1).Issue(dmsc::kReadOwn, cold);
  ok = env.Quiesce(2000) && ok;
  uint64_t pair_worst = 0;
  for (const Completion& completion : env.scoreboard.completions) {
    if (completion.la == cold) pair_worst = std::max(pair_worst, completion.done_cycle - completion.send_cycle);
  }
  Report::Get().Metric("ownership_two_hosts_miss_" + env.config.name, static_cast<double>(pair_worst), "cycles");
  ok = Expect(pair_worst <= 80, "two-host ReadOwn with a miss took %" PRIu64 " cycles, bound 80", pair_worst) && ok;
  for (int host = 0; host < env.Hosts(); ++host) env.Host(host).on_complete = nullptr;
  return ok;
}

TB_TEST(bandwidth) {
  if (!BringUp(env)) return false;
  SetHighThroughput(env);
  Random random(env.options.seed + 17);
  Stream stream;
  // Uniform random lines, so every slice and port sees its share
  std::set<uint64_t> hot;
  while (hot.size() < 4096) hot.insert(0x1000000 + random.Below(uint64_t{1} << 26));
  stream.hot.assign(hot.begin(), hot.end());
  stream.next_cold = 0x10000000;
  stream.cold_span = uint64_t{1} << 26;
  bool ok = Warm(env, stream.hot);
  double silent = MeasureStream(env, stream, 1500, 4000);
  Report::Get().Metric("bandwidth_silent_drop", silent, "percent");
  stream.clean_evict = true;
  double evicting = MeasureStream(env, stream, 1500, 4000);
  Report::Get().Metric("bandwidth_clean_evict", evicting, "percent");
  return ok && Expect(silent >= 70.0, "bandwidth %.1f%% of host-port capacity, the target is 70%%", silent);
}

// A long run of consecutive lines, all cached, read by every host in turn. Each slice must take
// its share of the run, or the slices take it one after another.
TB_TEST(sequential_read) {
  if (!BringUp(env)) return false;
  SetHighThroughput(env);
  constexpr uint64_t kFirstLine = 0x4000000;
  constexpr uint64_t kLines = 32768;
  constexpr uint64_t kWarmup = 500;
  constexpr uint64_t kWindow = 3000;
  std::vector<uint64_t> lines;
  for (uint64_t offset = 0; offset < kLines; ++offset) lines.push_back(kFirstLine + offset);
  bool ok = Warm(env, lines);
  Stream stream;
  stream.cold_share = 1.0;
  stream.next_cold = kFirstLine;
  uint64_t reads_before = 0;
  for (int port = 0; port < env.Ports(); ++port) reads_before += env.Port(port).stats.reads;
  double percent = MeasureStream(env, stream, kWarmup, kWindow);
  uint64_t misses = 0;
  for (int port = 0; port < env.Ports(); ++port) misses += env.Port(port).stats.reads;
  misses -= reads_before;
  uint64_t read = stream.next_cold - kFirstLine;
  Report::Get().Metric("sequential_read_" + env.config.name, percent, "percent");
  ok = Expect(read < kLines, "the stream ran past its %" PRIu64 " warmed lines", kLines) && ok;
  ok = Expect(misses == 0, "%" PRIu64 " reads of the warmed run missed the cache", misses) && ok;
  return ok && Expect(percent >= 70.0, "sequential reads took %.1f%% of host-port bandwidth, the target is 70%%",
                      percent);
}

TB_TEST(dr13_miss_bandwidth) {
  if (!BringUp(env)) return false;
  SetHighThroughput(env);
  Stream stream;
  stream.cold_share = 1.0;
  stream.next_cold = 0x2000000;
  stream.cold_span = uint64_t{1} << 26;
  stream.op = dmsc::kReadOnce;
  uint64_t reads_before = 0;
  for (int port = 0; port < env.Ports(); ++port) reads_before += env.Port(port).stats.reads;
  uint64_t start = env.Cycle();
  double percent = MeasureStream(env, stream, 500, 3000);
  uint64_t reads = 0;
  for (int port = 0; port < env.Ports(); ++port) reads += env.Port(port).stats.reads;
  double cycles = static_cast<double>(env.Cycle() - start);
  Report::Get().Metric("miss_bandwidth_host_" + env.config.name, percent, "percent");
  Report::Get().Metric("miss_reads_per_port_cycle_" + env.config.name,
                       static_cast<double>(reads - reads_before) / (cycles * env.Ports()), "lines");
  return env.AllIdle();
}

TB_TEST(zero_broadcast) {
  if (!BringUp(env)) return false;
  if (!Expect(!env.config.FullMap(), "zero_broadcast needs a build with fewer pointers than hosts")) return false;
  Random random(env.options.seed + 23);

  // Each line has a fixed group of readers. A group has POINTERS hosts, and at least two
  // so that an owner's line can move to a reader.
  const int pointers = env.config.pointers;
  const int group_size = std::max(pointers, 2);
  std::vector<uint64_t> lines;
  std::vector<std::vector<int>> readers;
  for (int i = 0; i < 48; ++i) {
    lines.push_back(FreshLine(env));
    std::vector<int> group;
    int first = static_cast<int>(random.Below(static_cast<uint64_t>(env.Hosts())));
    for (int k = 0; k < group_size; ++k) group.push_back((first + k * 5) % env.Hosts());
    std::sort(group.begin(), group.end());
    group.erase(std::unique(group.begin(), group.end()), group.end());
    readers.push_back(group);
  }

  // One ReadShared or ReadOwn per line at a time. A ReadShared goes out only while the
  // holders stay within the pointer count, or when the only holder owns the line.
  uint64_t migrations = 0;
  env.before_cycle = [&]() {
    if (!random.Chance(0.5)) return;
    size_t line = random.Below(lines.size());
    uint64_t la = lines[line];
    int host = readers[line][random.Below(readers[line].size())];
    HostModel& model = env.Host(host);
    LineState state = model.State(la);
    if (state != LineState::kI && !model.Busy(la)) {
      if (state == LineState::kUC && random.Chance(0.5)) {
        uint8_t bytes[64];
        random.Fill(bytes, 64);
        model.Store(la, bytes);
      } else if (state == LineState::kUD) {
        model.Issue(dmsc::kWriteBack, la);
      } else {
        model.Drop(la);
      }
      return;
    }
    if (model.Outstanding() >= 8 || state != LineState::kI) return;
    int holders = 0;
    bool owned = false;
    for (int other = 0; other < env.Hosts(); ++other) {
      if (env.Host(other).Busy(la)) return;
      LineState held = env.Host(other).State(la);
      if (held == LineState::kI && !env.Host(other).WritebackPending(la)) continue;
      ++holders;
      owned = owned || held == LineState::kUC || held == LineState::kUD;
    }
    if (random.Chance(0.2)) {
      model.Issue(dmsc::kReadOwn, la);
    } else if (owned && holders == 1) {
      model.Issue(dmsc::kReadShared, la);
      ++migrations;
    } else if (!owned && holders < pointers) {
      model.Issue(dmsc::kReadShared, la);
    }
  };
  env.Run(6000);
  env.before_cycle = nullptr;
  bool ok = env.Quiesce(20000);
  uint64_t broadcasts = 0;
  ok = ok && env.ReadCounter(kBroadcastSnoops, &broadcasts);
  Report::Get().Metric("broadcast_snoops_" + env.config.name, static_cast<double>(broadcasts), "snoops");
  TB_INFO("owner-to-reader migrations %" PRIu64, migrations);
  ok = ok && Expect(migrations >= 20, "only %" PRIu64 " owner-to-reader migrations", migrations);
  return ok && Expect(broadcasts == 0, "%" PRIu64 " broadcast snoops with no line over the pointer count", broadcasts);
}

TB_TEST(broadcast_counter) {
  if (!BringUp(env)) return false;
  if (!Expect(!env.config.FullMap(), "broadcast_counter needs a build with fewer pointers than hosts")) return false;

  // POINTERS + 1 live sharers force broadcast, then an invalidation snoops every host
  uint64_t la = FreshLine(env);
  bool ok = true;
  for (int host = 0; host <= env.config.pointers && ok; ++host) ok = Do(env, host, dmsc::kReadShared, la);
  int owner = env.config.pointers + 1 < env.Hosts() ? env.config.pointers + 1 : 0;
  ok = ok && Do(env, owner, dmsc::kReadOwn, la);
  for (int host = 0; host <= env.config.pointers && ok; ++host) {
    if (host != owner) ok = Expect(env.Host(host).State(la) == LineState::kI, "sharer %d survived ReadOwn", host);
  }
  uint64_t broadcasts = 0;
  ok = ok && env.Quiesce(5000) && env.ReadCounter(kBroadcastSnoops, &broadcasts);
  return ok && Expect(broadcasts > 0, "broadcast invalidation was not counted");
}

}  // namespace tb
