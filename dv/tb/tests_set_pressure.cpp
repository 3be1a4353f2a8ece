#include <algorithm>
#include <cinttypes>
#include <functional>
#include <vector>

#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

constexpr int kSetLines = 24;
constexpr uint64_t kStallLimit = 10000;  // cycles without a completion, many memory latencies

uint64_t Issued(HostModel& host) {
  uint64_t issued = 0;
  for (uint64_t count : host.stats.issued) issued += count;
  return issued;
}

// Lines of one cache set and one directory set of the slice, with the set indices
// checked against each other.
bool SetLines(Environment& env, int slice, std::vector<uint64_t>* lines) {
  uint64_t anchor = FreshLine(env);
  while (env.SliceOf(anchor) != slice) ++anchor;
  *lines = {anchor};
  for (uint64_t la : env.SameCacheSet(anchor, kSetLines - 1)) lines->push_back(la);
  bool ok = Expect(static_cast<int>(lines->size()) == kSetLines, "found %zu lines of one set, expected %d",
                   lines->size(), kSetLines);
  for (uint64_t la : *lines) {
    ok = ok && Expect(env.SliceOf(la) == slice && env.CacheSet(la) == env.CacheSet(anchor) &&
                          env.DirectorySet(la) == env.DirectorySet(anchor),
                      "line %" PRIx64 " is in slice %d cache set %" PRIu64 " directory set %" PRIu64
                      ", expected slice %d sets %" PRIu64 " and %" PRIu64,
                      la, env.SliceOf(la), env.CacheSet(la), env.DirectorySet(la), slice, env.CacheSet(anchor),
                      env.DirectorySet(anchor));
  }
  if (ok) {
    TB_INFO("%d lines of slice %d, cache set %" PRIu64 ", directory set %" PRIu64 ", from line %" PRIx64, kSetLines,
            slice, env.CacheSet(anchor), env.DirectorySet(anchor), anchor);
  }
  return ok;
}

// Traffic of the listed hosts until each has issued its budget and every request has
// completed. The run fails when no request completes for kStallLimit cycles.
using Sender = std::function<void(const std::vector<int>& hosts)>;

bool RunBudget(Environment& env, const Sender& send, const std::vector<int>& hosts, uint64_t budget,
               const char* phase) {
  std::vector<uint64_t> start;
  for (int host : hosts) start.push_back(Issued(env.Host(host)));
  std::vector<int> sending;
  env.before_cycle = [&]() {
    sending.clear();
    for (size_t i = 0; i < hosts.size(); ++i) {
      if (Issued(env.Host(hosts[i])) - start[i] < budget) sending.push_back(hosts[i]);
    }
    if (!sending.empty()) send(sending);
  };
  const uint64_t completed_before = env.scoreboard.completed;
  const uint64_t reads_before = env.scoreboard.reads_checked;
  uint64_t completed = completed_before;
  uint64_t progress = env.Cycle();
  uint64_t began = env.Cycle();
  bool ok = true;
  for (;;) {
    if (Report::Get().Stopped()) {
      ok = false;
      break;
    }
    bool spent = sending.empty() && env.Cycle() > began;
    if (spent && env.AllIdle()) break;
    env.Step();
    if (env.scoreboard.completed != completed) {
      completed = env.scoreboard.completed;
      progress = env.Cycle();
      continue;
    }
    if (env.Cycle() - progress < kStallLimit) continue;
    int outstanding = 0;
    for (int host : hosts) outstanding += env.Host(host).Outstanding();
    TB_ERROR("%s: no request completed for %" PRIu64 " cycles since cycle %" PRIu64 ", %d requests outstanding, %" PRIu64
             " completed since cycle %" PRIu64 " (expected every accepted request to complete)",
             phase, kStallLimit, progress, outstanding, env.scoreboard.completed - completed_before, began);
    for (int host : hosts) TB_INFO("%s", env.Host(host).Describe().c_str());
    ok = false;
    break;
  }
  env.before_cycle = nullptr;
  TB_INFO("%s: %" PRIu64 " cycles, %" PRIu64 " requests completed, %" PRIu64 " reads checked", phase,
          env.Cycle() - began, env.scoreboard.completed - completed_before, env.scoreboard.reads_checked - reads_before);
  return ok;
}

Sender RandomSender(RandomTraffic& traffic) {
  return [&traffic](const std::vector<int>& hosts) {
    traffic.settings.hosts = hosts;
    traffic.Tick();
  };
}

// Each host sweeps the lines in turn and sends a read of the next line that it has no
// request of and may still read, so that a line carries a request of every host that can
// send one.
class LineSweep {
 public:
  LineSweep(Environment& env, const std::vector<uint64_t>& lines, int outstanding, uint64_t seed)
      : env_(env), lines_(lines), outstanding_(outstanding), next_(static_cast<size_t>(env.Hosts()), 0),
        random_(seed) {}

  void Send(const std::vector<int>& hosts) {
    static const uint32_t kReads[] = {dmsc::kReadShared, dmsc::kReadOwn, dmsc::kReadOnce};
    for (int host : hosts) {
      HostModel& model = env_.Host(host);
      if (model.Outstanding() >= outstanding_) continue;
      size_t& next = next_[static_cast<size_t>(host)];
      for (size_t tries = 0; tries < lines_.size(); ++tries) {
        uint64_t la = lines_[next];
        next = (next + 1) % lines_.size();
        if (model.HasActive(la)) continue;
        uint32_t first = static_cast<uint32_t>(random_.Below(3));
        int rid = -1;
        for (uint32_t k = 0; k < 3 && rid < 0; ++k) {
          uint32_t op = kReads[(first + k) % 3];
          if (model.CanIssue(op, la)) rid = model.Issue(op, la);
        }
        if (rid >= 0) break;
      }
    }
  }

 private:
  Environment& env_;
  std::vector<uint64_t> lines_;
  int outstanding_;
  std::vector<size_t> next_;
  Random random_;
};

}  // namespace

// A FULL DIRECTORY SET UNDER LOAD
// Two hosts keep up to 24 reads each outstanding on 24 lines of one cache set and one
// directory set of slice 0, one per line wherever they may send one, with 200 cycles of
// memory latency. They keep every line they get and answer snoops at once, so every directory
// way is held by an active request most of the time and a new line's directory eviction has
// to wait behind the chain of the way it chose. Every
// request must complete, and the reference model checks every read. A second phase has four
// hosts keep 8 requests each of every kind, with stores and evictions, on the same lines, in
// rounds of their own traffic seed.
TB_TEST(busy_set_deadlock) {
  env.watchdog_bound = 60000;
  if (!BringUp(env)) return false;
  const uint64_t scale = NumberArgument(env, "+run_scale=", 1);
  std::vector<uint64_t> lines;
  if (!SetLines(env, 0, &lines)) return false;

  // Reads only, every line kept
  env.SetUnloaded();
  for (int port = 0; port < env.Ports(); ++port) env.Port(port).settings.latency = 200;
  LineSweep sweep(env, lines, kSetLines, env.options.seed * 7 + 3);
  const std::vector<int> pair = {0, 1 % env.Hosts()};
  bool passed = RunBudget(
      env, [&sweep](const std::vector<int>& hosts) { sweep.Send(hosts); }, pair, 400 * scale,
      "two hosts reading one set");

  // Every kind from every host, in rounds of their own traffic seed. A stalled first phase
  // leaves the block wedged, so a reset comes first.
  bool ok = passed ? env.Quiesce(20000) : BringUp(env);
  std::vector<int> everyone;
  for (int host = 0; host < std::min(4, env.Hosts()); ++host) everyone.push_back(host);
  env.SetUnloaded();
  for (int port = 0; port < env.Ports(); ++port) env.Port(port).settings.latency = 200;
  for (int round = 0; round < 3 && ok; ++round) {
    TrafficSettings mixed;
    mixed.pool = lines;
    mixed.issue_rate = 1.0;
    mixed.max_outstanding = 8;
    RandomTraffic round_traffic(env, mixed, env.options.seed * 131 + static_cast<uint64_t>(round));
    char phase[64];
    std::snprintf(phase, sizeof phase, "every kind on one set, round %d", round);
    ok = RunBudget(env, RandomSender(round_traffic), everyone, 120 * scale, phase);
  }
  passed = passed && ok;
  return passed && env.Quiesce(20000) && Expect(env.scoreboard.reads_checked > 500, "too few reads checked");
}

}  // namespace tb
