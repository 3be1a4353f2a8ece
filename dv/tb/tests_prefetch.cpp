#include <algorithm>
#include <cinttypes>
#include <unordered_set>

#include "prefetch.h"
#include "random_faults.h"
#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

// Strided reads, one host a stream. Read-only streams use lines that nothing writes, and
// shared streams walk lines of the random traffic's pool, which other hosts own and write.
class StreamReads {
 public:
  StreamReads(Environment& env, Random& random) : env_(env), random_(random) {}

  void Add(bool read_only, int length) {
    static const int kStrides[] = {1, 1, 1, 2, -1, 3, 5, -2, 7};
    Stream stream;
    stream.host = static_cast<int>(random_.Below(static_cast<uint64_t>(env_.Hosts())));
    stream.stride = kStrides[random_.Below(sizeof kStrides / sizeof kStrides[0])];
    stream.read_only = read_only;
    uint64_t base = 0x200000000ull + ((random_.Next() & 0xffffffull) << 10);
    for (int i = 0; i < length; ++i) {
      uint64_t la = base + static_cast<uint64_t>(static_cast<int64_t>(i) * stream.stride + 8 * length);
      if (!taken_.insert(la).second) continue;
      stream.lines.push_back(la);
      (read_only ? read_only_lines : shared_lines).push_back(la);
      if (read_only) read_only_set.insert(la);
    }
    streams_.push_back(stream);
  }

  void Tick() {
    for (Stream& stream : streams_) {
      if (stream.lines.empty() || !random_.Chance(0.3)) continue;
      HostModel& host = env_.Host(stream.host);
      if (host.Outstanding() >= 12) continue;
      uint64_t la = stream.lines[stream.position];
      uint32_t op = dmsc::kReadOnce;
      if (host.State(la) == LineState::kI && !host.Busy(la)) {
        op = stream.read_only || random_.Chance(0.7) ? dmsc::kReadShared : dmsc::kReadOwn;
        if (random_.Chance(0.3)) op = dmsc::kReadOnce;
      }
      if (op == dmsc::kReadOnce && host.HasOutstandingRead(la)) continue;
      if (!host.CanIssue(op, la) || host.Issue(op, la) < 0) continue;
      stream.position = (stream.position + 1) % stream.lines.size();
    }
  }

  std::vector<uint64_t> read_only_lines;
  std::vector<uint64_t> shared_lines;
  std::unordered_set<uint64_t> read_only_set;

 private:
  struct Stream {
    int host = 0;
    int stride = 1;
    bool read_only = true;
    size_t position = 0;
    std::vector<uint64_t> lines;
  };

  Environment& env_;
  Random& random_;
  std::vector<Stream> streams_;
  std::unordered_set<uint64_t> taken_;
};

uint64_t AllHosts(const Environment& env) {
  return env.config.hosts >= 64 ? ~uint64_t{0} : (uint64_t{1} << env.config.hosts) - 1;
}

// Every line read once more, up to eight reads outstanding at each host
bool ReadEach(Environment& env, const std::vector<uint64_t>& lines) {
  size_t next = 0;
  bool ok = env.RunUntil(
      [&]() {
        while (next < lines.size()) {
          int first = static_cast<int>(next % static_cast<size_t>(env.Hosts()));
          int chosen = -1;
          for (int k = 0; k < env.Hosts() && chosen < 0; ++k) {
            int index = (first + k) % env.Hosts();
            if (env.Host(index).CanIssue(dmsc::kReadOnce, lines[next])) chosen = index;
          }
          if (chosen < 0 || env.Host(chosen).Outstanding() >= 8) break;
          env.Host(chosen).Issue(dmsc::kReadOnce, lines[next++]);
        }
        return next == lines.size();
      },
      60000, "the final reads to issue");
  return ok && env.Quiesce(20000);
}

}  // namespace

// Random traffic beside strided streams, with prefetching on for every host under drawn
// settings, memory read errors injected into prefetch reads of read-only lines, permanent
// read errors on other read-only lines, bit flips in the slice RAMs and lost directory
// entries of read-only lines.
TB_TEST(random_prefetch) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  if (!Expect(env.config.prefetch_streams > 0, "the build has no stride detector")) return false;
  Random chooser(env.options.seed * 13 + 7);
  env.SetBackpressure(chooser);

  // Streams and the random pool. A prefetch enters a slice only in a cycle with no demand
  // request queued for it, so the load is held to what two hosts a slice would offer.
  StreamReads streams(env, chooser);
  int stream_count = std::min({2 * env.Hosts(), 12, 4 * env.config.slices});
  for (int i = 0; i < stream_count; ++i) streams.Add(i % 3 != 2, 24 + static_cast<int>(chooser.Below(40)));
  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, 64, 2);
  settings.pool.insert(settings.pool.end(), streams.shared_lines.begin(), streams.shared_lines.end());
  settings.issue_rate = 0.12 * std::min(1.0, 2.0 * env.config.slices / env.Hosts());
  settings.clean_evict_share = 0.6;
  RandomTraffic traffic(env, settings, env.options.seed);

  // Read errors. A read of a read-only line that no host has asked for is a prefetch's read,
  // and only such reads take an injected error, because only a read that takes over the
  // prefetch may see it.
  QuietLines quiet;
  for (int i = 0; i < 6; ++i) {
    uint64_t la = FreshLine(env);
    quiet.lines.push_back(la);
    if (i % 2 == 0) {
      quiet.failing.insert(la);
      env.Port(env.PortOf(la)).read_errors[la] = dmsc::kAxiSlvErr;
    }
  }
  quiet.Poison(env);
  double error_share = static_cast<double>(NumberArgument(env, "+read_error_percent=", 30)) / 100.0;
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).inject_read_error = [&env, &streams, &chooser, error_share](uint64_t la) {
      if (!streams.read_only_set.count(la)) return dmsc::kAxiOkay;
      for (int host = 0; host < env.Hosts(); ++host) {
        if (env.Host(host).HasActive(la)) return dmsc::kAxiOkay;
      }
      if (!chooser.Chance(error_share)) return dmsc::kAxiOkay;
      return chooser.Chance(0.5) ? dmsc::kAxiSlvErr : dmsc::kAxiDecErr;
    };
  }

  // Bit flips, double-bit ones only in clean data that memory also holds. Every other
  // read-only line is kept from single flips, so that a double flip of its directory entry
  // never meets one in the same code word.
  QuietLines clean;
  clean.lines = quiet.lines;
  clean.lines.insert(clean.lines.end(), streams.read_only_lines.begin(), streams.read_only_lines.end());
  std::vector<uint64_t> flip_pool = settings.pool;
  std::vector<uint64_t> lost_pool;
  for (size_t i = 0; i < streams.read_only_lines.size(); ++i) {
    (i % 2 == 0 ? flip_pool : lost_pool).push_back(streams.read_only_lines[i]);
  }
  Injector injector(env, chooser);
  FaultInjector faults(env.config);
  std::unordered_set<uint64_t> lost;
  uint64_t lost_entries = 0;
  auto lose_entry = [&]() {
    if (lost_pool.empty() || !chooser.Chance(0.001)) return;
    uint64_t la = lost_pool[chooser.Below(lost_pool.size())];
    int bit = static_cast<int>(chooser.Below(static_cast<uint64_t>(std::max(faults.DirPayloadBits() - 1, 1))));
    if (lost.insert(la).second && faults.flip_directory(la, dir_field::payload, bit, bit + 1)) ++lost_entries;
  };

  StrideModel detectors(env.config);
  // Reads sent while an injected read of their line is out. Each must take the prefetch
  // over if it reaches P2 before the fill, so some of them should be served by that read.
  uint64_t late_reads = 0;
  env.on_request = [&](int host, const ReqMsg& msg) {
    detectors.Train(host, msg.op, msg.la);
    if (msg.op <= dmsc::kReadOnce && env.scoreboard.injected_reads.InFlight(msg.la)) ++late_reads;
  };

  // Segments, each under settings of its own applied in a gap in the traffic
  uint64_t length = 8000;
  if (env.config.hosts >= 16) length /= 2;
  if (env.config.hosts >= 64) length /= 2;
  length *= NumberArgument(env, "+run_scale=", 1);
  int segments = 2 + static_cast<int>(chooser.Below(2));
  bool ok = true;
  for (int segment = 0; segment < segments && ok; ++segment) {
    PrefetchSettings drawn = DrawPrefetch(env, chooser);
    drawn.host_mask = AllHosts(env);
    TB_INFO("prefetch segment %d: region %d, degree %d, distance %d", segment, drawn.region, drawn.degree,
            drawn.distance);
    ok = ApplyPrefetch(env, drawn);
    detectors.Apply(drawn);
    env.before_cycle = [&]() {
      traffic.Tick();
      streams.Tick();
      quiet.Tick(env, chooser);
      injector.Tick(flip_pool, clean);
      lose_entry();
    };
    env.Run(length / static_cast<uint64_t>(segments));
    env.before_cycle = nullptr;
    ok = ok && env.Quiesce(60000);
  }

  // Every line read once more, then the counters of a drained block
  std::vector<uint64_t> all = settings.pool;
  all.insert(all.end(), streams.read_only_lines.begin(), streams.read_only_lines.end());
  all.insert(all.end(), quiet.lines.begin(), quiet.lines.end());
  ok = ok && ReadEach(env, all);
  for (int port = 0; port < env.Ports(); ++port) env.Port(port).inject_read_error = nullptr;
  ok = ok && DrainPrefetches(env);
  env.on_request = nullptr;
  PrefetchCounters counters;
  ok = ok && ReadPrefetchCounters(env, &counters);
  ok = ok && CheckPrefetchIdentities(env, counters, static_cast<int64_t>(detectors.Candidates()));

  TB_INFO("random_prefetch: %d segments, %" PRIu64 " reads checked, %" PRIu64 " candidates, %zu reads injected with "
          "an error, %" PRIu64 " host reads sent while one of them was out, %" PRIu64 " host reads served by them, %" PRIu64
          " bit flips, %" PRIu64 " directory entries lost",
          segments, env.scoreboard.reads_checked, detectors.Candidates(), env.scoreboard.injected_reads.Count(),
          late_reads, env.scoreboard.injected_reads.served, injector.injected, lost_entries);
  ok = ok && Expect(env.scoreboard.reads_checked > 100, "too few reads checked");
  ok = ok && Expect(counters.issued > 0, "no prefetch was issued");
  return ok && Expect(env.scoreboard.injected_reads.Count() > 0, "no read error was injected into a prefetch's read");
}

}  // namespace tb
