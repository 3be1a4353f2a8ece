#include <algorithm>
#include <cinttypes>
#include <set>
#include <utility>
#include <vector>

#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

constexpr uint32_t kBroadcastSnoops = 0x110;
constexpr uint32_t kBackInvalidations = 0x118;
constexpr uint32_t kSnoops = 0x120;

// SNOOPS SEEN BY EVERY HOST
struct SnoopRecord {
  uint64_t cycle;
  int host;
  uint32_t op;
  uint64_t la;
};

class SnoopTrace {
 public:
  void Attach(Environment& env) {
    for (int host = 0; host < env.Hosts(); ++host) {
      env.Host(host).on_snoop = [this, &env](int index, const SnpMsg& msg) {
        records_.push_back({env.Cycle(), index, msg.op, msg.la});
      };
    }
  }
  void Detach(Environment& env) {
    for (int host = 0; host < env.Hosts(); ++host) env.Host(host).on_snoop = nullptr;
  }
  size_t Mark() const { return records_.size(); }
  std::vector<SnoopRecord> Since(size_t mark) const {
    return std::vector<SnoopRecord>(records_.begin() + static_cast<long>(mark), records_.end());
  }

 private:
  std::vector<SnoopRecord> records_;
};

size_t CountSnoops(const std::vector<SnoopRecord>& records, int host, uint32_t op, uint64_t la) {
  size_t count = 0;
  for (const SnoopRecord& record : records) count += record.host == host && record.op == op && record.la == la;
  return count;
}

uint64_t FirstSnoopCycle(const std::vector<SnoopRecord>& records, int host, uint64_t la) {
  for (const SnoopRecord& record : records) {
    if (record.host == host && record.la == la) return record.cycle;
  }
  return 0;
}

// EVENT COUNTERS
struct Counts {
  uint64_t broadcast = 0;
  uint64_t back_invalidations = 0;
  uint64_t snoops = 0;
};

bool ReadCounts(Environment& env, Counts* counts) {
  // Counters follow their events by three cycles.
  env.Run(6);
  return env.ReadCounter(kBroadcastSnoops, &counts->broadcast) &&
         env.ReadCounter(kBackInvalidations, &counts->back_invalidations) && env.ReadCounter(kSnoops, &counts->snoops);
}

// DIRECTORY SETS
// Lines of one slice whose directory set is the same, from a set no earlier caller used.
std::vector<uint64_t> DirectorySetLines(Environment& env, int count) {
  static std::set<std::pair<int, uint64_t>> used;
  for (;;) {
    uint64_t anchor = FreshLine(env);
    int slice = env.SliceOf(anchor);
    if (!used.insert({slice, env.DirectorySet(anchor)}).second) continue;
    std::vector<uint64_t> lines = {anchor};
    for (uint64_t la : env.SameDirectorySet(anchor, count - 1)) lines.push_back(la);
    return lines;
  }
}

bool WaitAll(Environment& env, const std::vector<std::pair<int, int>>& requests, uint64_t limit = 20000) {
  bool ok = true;
  for (const auto& request : requests) ok = WaitDone(env, request.first, request.second, limit) && ok;
  return ok;
}

int WriteFull(Environment& env, int host, uint64_t la) {
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  int rid = env.Host(host).IssueWrite(la, bytes, ~uint64_t{0});
  if (rid < 0) TB_ERROR("host %d could not issue WriteNoSnoop of line %" PRIx64, host, la);
  return rid;
}

// DIRECTORY EVICTION AGAINST WRITEBACK
struct RaceTally {
  int crossed = 0;          // SnpInv reached a host whose WriteBack was already issued
  int crossed_late = 0;     // the same, with the snoop answered late
  int snoop_first = 0;      // SnpInv answered from UD before the WriteBack was issued
  int writeback_first = 0;  // every WriteBack granted while the evicting read was in flight
  int trials = 0;
};

bool RaceTrial(Environment& env, SnoopTrace& trace, int offset, int snoop_delay, RaceTally* tally) {
  const int hosts = env.Hosts();
  const int reader = hosts - 1;
  const int owners = hosts - 1;
  std::vector<uint64_t> lines = DirectorySetLines(env, env.config.dir_ways + 1);
  uint64_t incoming = lines.back();
  lines.pop_back();

  // Every way of the directory set exclusive and dirty
  std::vector<int> owner(lines.size());
  std::vector<std::pair<int, int>> setup;
  for (size_t i = 0; i < lines.size(); ++i) {
    owner[i] = static_cast<int>(i) % owners;
    setup.push_back({owner[i], Request(env, owner[i], dmsc::kReadOwn, lines[i])});
  }
  bool ok = WaitAll(env, setup);
  for (size_t i = 0; i < lines.size() && ok; ++i) ok = StoreRandom(env, owner[i], lines[i]);
  ok = ok && env.Quiesce(5000);
  if (!ok) return false;

  std::vector<uint64_t> snoop_data(static_cast<size_t>(hosts));
  std::vector<uint64_t> cancels(static_cast<size_t>(hosts));
  for (int host = 0; host < owners; ++host) {
    HostSettings& settings = env.Host(host).settings;
    settings.snoop_delay_min = settings.snoop_delay_max = snoop_delay;
    settings.snoop_data_delay_max = 40;
    snoop_data[host] = env.Host(host).stats.snoop_data;
    cancels[host] = env.Host(host).stats.cancels;
  }
  Counts before;
  ok = ReadCounts(env, &before);
  size_t mark = trace.Mark();

  // The evicting read and the WriteBacks of every way, apart by the offset
  std::vector<int> writeback(lines.size(), -1);
  auto issue_writebacks = [&]() {
    for (size_t i = 0; i < lines.size(); ++i) {
      HostModel& model = env.Host(owner[i]);
      if (model.CanIssue(dmsc::kWriteBack, lines[i])) writeback[i] = model.Issue(dmsc::kWriteBack, lines[i]);
    }
  };
  int read = -1;
  if (offset >= 0) {
    read = Request(env, reader, dmsc::kReadShared, incoming);
    env.Run(static_cast<uint64_t>(offset));
    issue_writebacks();
  } else {
    issue_writebacks();
    env.Run(static_cast<uint64_t>(-offset));
    read = Request(env, reader, dmsc::kReadShared, incoming);
  }
  uint64_t read_sent = 0;
  ok = ok && env.RunUntil([&]() { return env.Host(reader).SendCycle(read) != 0 || !env.Host(reader).Active(read); },
                          5000, "evicting read sent");
  read_sent = env.Host(reader).SendCycle(read);
  uint64_t last_grant = 0;
  std::vector<uint64_t> grant_cycle(lines.size(), 0);
  ok = ok && env.RunUntil(
                 [&]() {
                   for (size_t i = 0; i < lines.size(); ++i) {
                     if (writeback[i] >= 0 && grant_cycle[i] == 0) {
                       grant_cycle[i] = env.Host(owner[i]).ResponseCycle(writeback[i]);
                     }
                   }
                   return env.AllIdle();
                 },
                 20000, "race trial completion");
  ok = ok && env.Quiesce(5000);
  Counts after;
  ok = ok && ReadCounts(env, &after);
  if (!ok) return false;
  std::vector<SnoopRecord> snoops = trace.Since(mark);

  // Outcome of each way
  int snooped_lines = 0;
  int granted = 0;
  for (size_t i = 0; i < lines.size(); ++i) {
    uint64_t snooped = FirstSnoopCycle(snoops, owner[i], lines[i]);
    bool issued = writeback[i] >= 0;
    ok = Expect(CountSnoops(snoops, owner[i], dmsc::kSnpData, lines[i]) == 0,
                "line %" PRIx64 ": the eviction sent SnpData, expected SnpInv", lines[i]) && ok;
    if (snooped != 0) ++snooped_lines;
    if (snooped != 0 && issued) {
      ++tally->crossed;
      if (snoop_delay > 0) ++tally->crossed_late;
    } else if (snooped != 0) {
      ++tally->snoop_first;
    } else if (issued) {
      ++granted;
      last_grant = std::max(last_grant, grant_cycle[i]);
    }
  }
  if (snooped_lines == 0 && granted == static_cast<int>(lines.size()) && read_sent != 0 && read_sent < last_grant) {
    ++tally->writeback_first;
  }
  ++tally->trials;

  // Each dirty line left its owner exactly once, by snoop data or by a granted WriteBack
  for (int host = 0; host < owners; ++host) {
    int owned = 0;
    int issued = 0;
    for (size_t i = 0; i < lines.size(); ++i) {
      if (owner[i] != host) continue;
      ++owned;
      issued += writeback[i] >= 0;
    }
    uint64_t data = env.Host(host).stats.snoop_data - snoop_data[host];
    uint64_t cancelled = env.Host(host).stats.cancels - cancels[host];
    ok = Expect(data + (static_cast<uint64_t>(issued) - cancelled) == static_cast<uint64_t>(owned),
                "host %d: %d dirty lines left as %" PRIu64 " snoop data and %" PRIu64 " granted WriteBacks", host,
                owned, data, static_cast<uint64_t>(issued) - cancelled) &&
         ok;
  }
  ok = Expect(after.back_invalidations - before.back_invalidations == snoops.size(),
              "BACK_INVALIDATIONS grew by %" PRIu64 " for %zu eviction snoops (offset %d, snoop delay %d)",
              after.back_invalidations - before.back_invalidations, snoops.size(), offset, snoop_delay) &&
       ok;
  ok = Expect(snooped_lines <= 1, "%d lines were back-invalidated for one eviction", snooped_lines) && ok;

  // The next reader sees every written line
  for (int host = 0; host < owners; ++host) {
    HostSettings& settings = env.Host(host).settings;
    settings.snoop_delay_min = settings.snoop_delay_max = 0;
    settings.snoop_data_delay_max = 0;
  }
  for (size_t i = 0; i < lines.size() && ok; ++i) ok = Do(env, reader, dmsc::kReadOnce, lines[i]);
  ok = ok && Do(env, reader, dmsc::kCleanEvict, incoming);
  return ok && env.Quiesce(5000);
}

}  // namespace

TB_TEST(dir_evict_writeback_race) {
  if (!BringUp(env)) return false;
  SnoopTrace trace;
  trace.Attach(env);
  RaceTally tally;
  static const int kOffsets[] = {-40, -12, -4, 0, 3, 10, 25};
  static const int kSnoopDelays[] = {0, 150};
  bool ok = true;
  for (int snoop_delay : kSnoopDelays) {
    for (int offset : kOffsets) {
      if (!ok) break;
      ok = RaceTrial(env, trace, offset, snoop_delay, &tally);
    }
  }
  trace.Detach(env);
  TB_INFO("race trials %d: crossed %d (late %d), snoop first %d, writeback first %d", tally.trials, tally.crossed,
          tally.crossed_late, tally.snoop_first, tally.writeback_first);
  ok = ok && Expect(tally.crossed_late > 0, "no late back-invalidation crossed a WriteBack");
  ok = ok && Expect(tally.writeback_first > 0, "no WriteBack was ordered ahead of a racing eviction");
  return ok && env.Quiesce(5000);
}

// BROADCAST, SILENT DROPS AND THE RETURN TO POINTER MODE
namespace {

// Reads by hosts 0 to POINTERS, so every named host is live when the probe runs.
bool MakeBroadcast(Environment& env, const std::vector<uint64_t>& lines) {
  bool ok = true;
  for (int host = 0; host <= env.config.pointers && ok; ++host) {
    std::vector<std::pair<int, int>> reads;
    for (uint64_t la : lines) reads.push_back({host, Request(env, host, dmsc::kReadShared, la)});
    ok = WaitAll(env, reads);
  }
  return ok && env.Quiesce(5000);
}

void DropEverywhere(Environment& env, uint64_t la) {
  for (int host = 0; host < env.Hosts(); ++host) env.Host(host).Drop(la);
}

std::vector<int> Holders(Environment& env, uint64_t la) {
  std::vector<int> holders;
  for (int host = 0; host < env.Hosts(); ++host) {
    if (env.Host(host).State(la) != LineState::kI) holders.push_back(host);
  }
  return holders;
}

// An invalidation of the line after a round of at most POINTERS sharers must snoop only them.
bool PointerRound(Environment& env, SnoopTrace& trace, uint64_t la, const std::vector<int>& round, int writer,
                  const char* after) {
  Counts before;
  bool ok = ReadCounts(env, &before);
  size_t mark = trace.Mark();
  for (int host : round) {
    if (env.Host(host).State(la) == LineState::kI) ok = ok && Do(env, host, dmsc::kReadShared, la);
  }
  ok = ok && env.Quiesce(5000);
  std::vector<int> holders = Holders(env, la);
  ok = ok && Expect(static_cast<int>(holders.size()) <= env.config.pointers, "%zu holders after a round of %zu",
                    holders.size(), round.size());
  ok = ok && WaitDone(env, writer, WriteFull(env, writer, la)) && env.Quiesce(5000);
  Counts now;
  ok = ok && ReadCounts(env, &now);
  if (!ok) return false;
  std::vector<SnoopRecord> snoops = trace.Since(mark);
  ok = Expect(now.broadcast == before.broadcast,
              "line %" PRIx64 " after %s: %" PRIu64 " broadcast snoops in a round of %zu sharers", la, after,
              now.broadcast - before.broadcast, round.size());
  ok = Expect(now.snoops - before.snoops == snoops.size(),
              "SNOOPS grew by %" PRIu64 " while the hosts saw %zu snoops", now.snoops - before.snoops, snoops.size()) &&
       ok;
  for (int host : holders) {
    ok = Expect(CountSnoops(snoops, host, dmsc::kSnpInv, la) == 1, "sharer %d got %zu SnpInv from the WriteNoSnoop",
                host, CountSnoops(snoops, host, dmsc::kSnpInv, la)) &&
         ok;
  }
  for (const SnoopRecord& snoop : snoops) {
    bool sharer = std::find(round.begin(), round.end(), snoop.host) != round.end();
    ok = Expect(sharer && snoop.la == la, "host %d outside the round was snooped on line %" PRIx64 " after %s",
                snoop.host, snoop.la, after) &&
         ok;
    if (!ok) break;
  }
  return ok;
}

}  // namespace

TB_TEST(broadcast_then_silent_drop) {
  if (!BringUp(env)) return false;
  if (!Expect(!env.config.FullMap(), "broadcast_then_silent_drop needs fewer pointers than hosts")) return false;
  const int hosts = env.Hosts();
  const int pointers = env.config.pointers;
  for (int host = 0; host < hosts; ++host) env.Host(host).settings.snoop_data_keep = 1.0;
  SnoopTrace trace;
  trace.Attach(env);

  // Broadcast, every sharer drops silently, then a ReadOwn empties the line
  uint64_t la = FreshLine(env);
  bool ok = MakeBroadcast(env, {la});
  DropEverywhere(env, la);
  int owner = (pointers + 1) % hosts;
  Counts before;
  ok = ok && ReadCounts(env, &before);
  size_t mark = trace.Mark();
  ok = ok && Do(env, owner, dmsc::kReadOwn, la) && env.Quiesce(5000);
  Counts now;
  ok = ok && ReadCounts(env, &now);
  if (!ok) return false;
  std::vector<SnoopRecord> snoops = trace.Since(mark);
  ok = Expect(now.broadcast - before.broadcast >= static_cast<uint64_t>(hosts - 1),
              "ReadOwn of a broadcast line sent %" PRIu64 " broadcast snoops, expected one to every other host",
              now.broadcast - before.broadcast);
  for (int host = 0; host < hosts; ++host) {
    if (host == owner) continue;
    ok = Expect(CountSnoops(snoops, host, dmsc::kSnpInv, la) == 1, "host %d got %zu SnpInv from the broadcast ReadOwn",
                host, CountSnoops(snoops, host, dmsc::kSnpInv, la)) &&
         ok;
  }

  // A round within the pointer count, owner included, snoops no host outside it
  ok = ok && StoreRandom(env, owner, la);
  std::vector<int> round = {owner};
  for (int k = 1; static_cast<int>(round.size()) < pointers; ++k) round.push_back((owner + k) % hosts);
  int writer = (owner + pointers) % hosts;
  ok = ok && PointerRound(env, trace, la, round, writer, "a broadcast ReadOwn");
  ok = ok && Do(env, owner, dmsc::kReadOnce, la);

  // Every way of a directory set in broadcast, every sharer drops, then an eviction
  std::vector<uint64_t> set = DirectorySetLines(env, env.config.dir_ways + 1);
  uint64_t incoming = set.back();
  set.pop_back();
  ok = ok && MakeBroadcast(env, set);
  for (uint64_t line : set) DropEverywhere(env, line);
  ok = ok && ReadCounts(env, &before);
  mark = trace.Mark();
  ok = ok && Do(env, 0, dmsc::kReadShared, incoming) && env.Quiesce(5000);
  ok = ok && ReadCounts(env, &now);
  if (!ok) return false;
  snoops = trace.Since(mark);
  uint64_t victim = 0;
  int victims = 0;
  for (uint64_t line : set) {
    size_t count = 0;
    for (int host = 0; host < hosts; ++host) count += CountSnoops(snoops, host, dmsc::kSnpInv, line);
    if (count == 0) continue;
    ++victims;
    victim = line;
    ok = Expect(count == static_cast<size_t>(hosts), "eviction of broadcast line %" PRIx64 " sent %zu SnpInv for %d hosts",
                line, count, hosts) &&
         ok;
  }
  ok = Expect(victims == 1, "%d lines of the full set were back-invalidated, expected one", victims) && ok;
  ok = Expect(now.back_invalidations - before.back_invalidations == static_cast<uint64_t>(hosts),
              "BACK_INVALIDATIONS grew by %" PRIu64 " for a broadcast eviction with %d hosts",
              now.back_invalidations - before.back_invalidations, hosts) &&
       ok;
  ok = Expect(now.broadcast - before.broadcast == static_cast<uint64_t>(hosts),
              "BROADCAST_SNOOPS grew by %" PRIu64 " for a broadcast eviction with %d hosts",
              now.broadcast - before.broadcast, hosts) &&
       ok;
  if (!ok) return false;

  // The victim line comes back in pointer mode into the way that the incoming line frees
  ok = Do(env, 0, dmsc::kCleanEvict, incoming) && env.Quiesce(5000);
  round.clear();
  for (int host = 0; host < pointers; ++host) round.push_back(host);
  ok = ok && PointerRound(env, trace, victim, round, pointers, "a broadcast eviction");
  ok = ok && Do(env, 0, dmsc::kReadOnce, victim);
  trace.Detach(env);
  return ok && env.Quiesce(5000);
}

// EVERY REQUEST TRACKER BUSY WHILE WRITEBACKS ARRIVE
TB_TEST(trackers_full_writebacks) {
  if (!BringUp(env)) return false;
  const int hosts = env.Hosts();
  const int slices = env.config.slices;
  const int request_trackers = env.config.trackers - env.config.evict_trackers - env.config.maint_trackers;
  const int pool = request_trackers * slices;

  // Dirty lines for WriteBacks, and dirty lines for another host to take by snoop
  const int per_host = 3;
  std::vector<std::vector<uint64_t>> written(static_cast<size_t>(hosts));
  std::vector<std::vector<uint64_t>> stolen(static_cast<size_t>(hosts));
  std::vector<std::pair<int, int>> setup;
  for (int host = 0; host < hosts; ++host) {
    for (int i = 0; i < per_host; ++i) {
      written[host].push_back(FreshLine(env));
      stolen[host].push_back(FreshLine(env));
      setup.push_back({host, Request(env, host, dmsc::kReadOwn, written[host].back())});
      setup.push_back({host, Request(env, host, dmsc::kReadOwn, stolen[host].back())});
    }
  }
  bool ok = WaitAll(env, setup);
  for (int host = 0; host < hosts && ok; ++host) {
    for (int i = 0; i < per_host && ok; ++i) {
      ok = StoreRandom(env, host, written[host][i]) && StoreRandom(env, host, stolen[host][i]);
    }
  }
  ok = ok && env.Quiesce(5000);
  if (!ok) return false;

  // Slow memory, and more misses per slice than it has request trackers
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).settings.latency = 1500;
    env.Port(port).settings.jitter = 300;
  }
  // A memory port has at most AXI_READS reads outstanding, so no port is given more
  // misses than that. Otherwise the port, not the trackers, would bound the reads in flight.
  std::vector<std::vector<uint64_t>> misses(static_cast<size_t>(slices));
  std::vector<int> port_load(static_cast<size_t>(env.Ports()));
  int total = 0;
  if (!Expect(slices * (request_trackers + 8) <= env.Ports() * env.config.axi_reads,
              "%d misses do not fit in the memory ports' %d reads", slices * (request_trackers + 8),
              env.Ports() * env.config.axi_reads)) {
    return false;
  }
  while (total < slices * (request_trackers + 8)) {
    uint64_t la = FreshLine(env);
    auto& list = misses[static_cast<size_t>(env.SliceOf(la))];
    int& load = port_load[static_cast<size_t>(env.PortOf(la))];
    if (static_cast<int>(list.size()) >= request_trackers + 8 || load >= env.config.axi_reads) continue;
    list.push_back(la);
    ++load;
    ++total;
  }
  int next_host = 0;
  for (int round = 0; round < request_trackers + 8; ++round) {
    for (int slice = 0; slice < slices; ++slice) {
      uint64_t la = misses[slice][round];
      Request(env, next_host, round % 3 == 2 ? dmsc::kReadOnce : dmsc::kReadShared, la);
      next_host = (next_host + 1) % hosts;
    }
  }

  // WriteBacks and snoop data keep coming while the pool is full
  uint64_t writebacks = 0;
  uint64_t steals = 0;
  size_t peak_reads = 0;
  std::vector<size_t> port_peaks(static_cast<size_t>(env.Ports()));
  int peak_accepted = 0;
  std::vector<uint64_t> cancels(static_cast<size_t>(hosts));
  for (int host = 0; host < hosts; ++host) cancels[host] = env.Host(host).stats.cancels;
  Random random(env.options.seed + 41);
  env.before_cycle = [&]() {
    size_t reads = 0;
    for (int port = 0; port < env.Ports(); ++port) {
      size_t port_reads = env.Port(port).ReadsInFlight();
      port_peaks[port] = std::max(port_peaks[port], port_reads);
      reads += port_reads;
    }
    peak_reads = std::max(peak_reads, reads);
    int accepted = 0;
    for (int host = 0; host < hosts; ++host) accepted += env.Host(host).Outstanding() - env.Host(host).Unsent();
    peak_accepted = std::max(peak_accepted, accepted);
    if (!random.Chance(0.1)) return;
    int host = static_cast<int>(random.Below(static_cast<uint64_t>(hosts)));
    HostModel& model = env.Host(host);
    uint64_t la = written[host][random.Below(per_host)];
    if (model.CanIssue(dmsc::kWriteBack, la)) {
      model.Issue(dmsc::kWriteBack, la);
      ++writebacks;
    } else if (model.CanIssue(dmsc::kReadOwn, la) && !model.WritebackPending(la)) {
      model.Issue(dmsc::kReadOwn, la);
    } else if (model.State(la) == LineState::kUC && !model.Busy(la)) {
      uint8_t bytes[64];
      random.Fill(bytes, 64);
      model.Store(la, bytes);
    }
    int thief = (host + 1) % hosts;
    uint64_t target = stolen[host][random.Below(per_host)];
    HostModel& other = env.Host(thief);
    if (env.Host(host).State(target) == LineState::kUD && other.CanIssue(dmsc::kReadOwn, target)) {
      other.Issue(dmsc::kReadOwn, target);
      ++steals;
    }
  };
  ok = env.RunUntil(
      [&]() {
        int unsent = 0;
        for (int host = 0; host < hosts; ++host) unsent += env.Host(host).Unsent();
        return unsent == 0 && writebacks > static_cast<uint64_t>(hosts);
      },
      40000, "every miss accepted");
  env.Run(3000);
  env.before_cycle = nullptr;
  ok = env.Quiesce(40000) && ok;
  uint64_t cancelled = 0;
  for (int host = 0; host < hosts; ++host) cancelled += env.Host(host).stats.cancels - cancels[host];
  TB_INFO("request trackers %d, peak accepted %d, peak memory reads %zu, WriteBacks %" PRIu64
          " (cancelled %" PRIu64 "), snoop steals %" PRIu64,
          pool, peak_accepted, peak_reads, writebacks, cancelled, steals);
  std::string peaks;
  for (int port = 0; port < env.Ports(); ++port) {
    peaks += " " + std::to_string(port_peaks[port]) + "/" + std::to_string(port_load[port]);
  }
  TB_INFO("peak memory reads per port, of the misses sent to it:%s", peaks.c_str());
  ok = ok && Expect(peak_reads >= static_cast<size_t>(pool),
                    "at most %zu memory reads in flight, fewer than the %d request trackers", peak_reads, pool);
  ok = ok && Expect(writebacks > static_cast<uint64_t>(hosts) && steals > 0, "too little writeback traffic");
  for (int port = 0; port < env.Ports(); ++port) {
    ok = ok && Expect(port_peaks[port] <= static_cast<size_t>(env.config.axi_reads),
                      "memory port %d had %zu reads outstanding, more than AXI_READS", port, port_peaks[port]);
  }

  // Every written line reads back
  for (int port = 0; port < env.Ports(); ++port) env.Port(port).settings = MemorySettings();
  int reader = 0;
  for (int host = 0; host < hosts && ok; ++host) {
    for (int i = 0; i < per_host && ok; ++i) {
      for (uint64_t la : {written[host][i], stolen[host][i]}) {
        for (int tries = 0; tries < hosts && !env.Host(reader).CanIssue(dmsc::kReadOnce, la); ++tries) {
          reader = (reader + 1) % hosts;
        }
        ok = ok && Do(env, reader, dmsc::kReadOnce, la);
      }
    }
  }
  return ok && env.Quiesce(5000);
}

// FIRST REQUEST AFTER RESET
namespace {

// Queues one request per host before credits return and checks that each goes out in the
// cycle after that host's first request credit.
bool FirstRequests(Environment& env, const std::vector<uint64_t>& lines, const char* when) {
  const int hosts = env.Hosts();
  static const uint32_t kOps[] = {dmsc::kReadShared, dmsc::kReadOwn, dmsc::kReadOnce, dmsc::kWriteNoSnoop};
  std::vector<int> rids(static_cast<size_t>(hosts), -1);
  std::vector<uint64_t> first_credit(static_cast<size_t>(hosts), 0);
  for (int host = 0; host < hosts; ++host) {
    env.Host(host).settings.send_stall = 0;
    uint64_t la = lines[static_cast<size_t>(host) % lines.size()];
    uint32_t op = kOps[host % 4];
    if (!env.Host(host).CanIssue(op, la)) op = dmsc::kReadOnce;
    rids[host] = Request(env, host, op, la);
  }
  bool ok = Expect(env.Host(0).IngressCredits(0) == 0, "host 0 holds request credits right after reset");
  env.before_cycle = [&]() {
    for (int host = 0; host < hosts; ++host) {
      if (first_credit[host] == 0 && env.Host(host).IngressCredits(0) > 0) first_credit[host] = env.Cycle();
    }
  };
  for (int host = 0; host < hosts; ++host) ok = WaitDone(env, host, rids[host], InitBound(env.config) + 5000) && ok;
  env.before_cycle = nullptr;
  for (int host = 0; host < hosts && ok; ++host) {
    uint64_t sent = env.Host(host).SendCycle(rids[host]);
    ok = Expect(first_credit[host] != 0 && sent == first_credit[host],
                "%s: host %d sent its first request at cycle %" PRIu64 ", the first cycle allowed is %" PRIu64, when,
                host, sent, first_credit[host]);
  }
  return ok && env.WaitForCredits(InitBound(env.config));
}

}  // namespace

TB_TEST(first_cycle_after_reset) {
  env.options.check_reset_outputs = true;
  env.ResetBlock(8);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 4; ++i) lines.push_back(FreshLine(env));
  bool ok = FirstRequests(env, lines, "after the first reset");
  for (uint64_t la : lines) ok = ok && Do(env, 0, dmsc::kReadOnce, la);
  ok = ok && env.Quiesce(5000);
  if (!ok) return false;

  // Traffic, then a second reset in the middle of it
  Random chooser(env.options.seed * 13 + 5);
  env.SetBackpressure(chooser);
  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, 48, 1);
  settings.issue_rate = 0.2;
  RandomTraffic traffic(env, settings, env.options.seed);
  traffic.Install();
  env.Run(1500 + chooser.Below(500));
  env.before_cycle = nullptr;
  env.ResetBlock(4 + static_cast<int>(chooser.Below(4)));
  ok = FirstRequests(env, settings.pool, "after a reset in mid-traffic");
  traffic.Install();
  env.Run(1500);
  env.before_cycle = nullptr;
  ok = ok && env.Quiesce(60000);
  for (size_t i = 0; i < settings.pool.size() && ok; i += 3) {
    int host = static_cast<int>(i) % env.Hosts();
    if (!env.Host(host).CanIssue(dmsc::kReadOnce, settings.pool[i])) host = (host + 1) % env.Hosts();
    ok = Do(env, host, dmsc::kReadOnce, settings.pool[i]);
  }
  return ok && env.Quiesce(5000);
}

}  // namespace tb
