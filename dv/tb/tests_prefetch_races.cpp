#include <algorithm>
#include <cinttypes>
#include <string>

#include "class_model.h"
#include "prefetch_steps.h"
#include "tests.h"

namespace tb {
namespace {

constexpr int kSlowMemory = 300;
constexpr uint64_t kOwnershipBound = 80;
constexpr int kStreamer = 0;
constexpr uint64_t kWriteSettle = 40;

std::string Named(const char* what, uint32_t op) { return std::string(what) + " " + ReqOpName(op); }

int WriteLine(Environment& env, int host, uint64_t la, uint64_t mask) {
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  int rid = env.Host(host).IssueWrite(la, bytes, mask);
  if (rid < 0) TB_ERROR("host %d could not issue WriteNoSnoop of line %" PRIx64, host, la);
  return rid;
}

// A held copy is dropped silently, as a host may do.
bool Release(Environment& env, int host, uint64_t la) {
  return env.Host(host).State(la) == LineState::kI ||
         Expect(env.Host(host).Drop(la), "host %d could not drop line %" PRIx64, host, la);
}

const uint32_t kReads[] = {dmsc::kReadShared, dmsc::kReadOwn, dmsc::kReadOnce};

// READS
// A read that reaches P2 while the prefetch waits for its fill takes the prefetch over.
bool ReadTakesOver(PrefetchBench& bench, uint32_t op) {
  Environment& env = bench.env;
  std::string step = Named("read taking over an outstanding prefetch:", op);
  uint64_t la = StreamTarget(env);
  int latency = SetMemoryLatency(env, kSlowMemory);
  bool ok = bench.Begin() && bench.WaitPrefetchOrdered(kStreamer, Train(env, kStreamer, la));
  ok = ok && Do(env, 1, op, la, 5000);
  SetMemoryLatency(env, latency);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfFilled, 1}, {kPfUseful, 1}}));
  ok = ok && bench.ExpectReads(la, 1, step);
  int state = bench.faults.CacheState(la);
  ok = ok && Expect(state == dmsc::kCacheClean || state == dmsc::kCacheDirty,
                    "%s: line %" PRIx64 " in cache state %d after the takeover", step.c_str(), la, state);
  return ok && Release(env, 1, la);
}

// A read after the fill hits the PREFETCHED line, counts it useful and leaves it CLEAN.
bool ReadHitsFilled(PrefetchBench& bench, uint32_t op) {
  Environment& env = bench.env;
  std::string step = Named("read of a filled prefetch:", op);
  uint64_t la = StreamTarget(env);
  bool ok = bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step + " (fill)", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  ok = ok && bench.ExpectState(la, dmsc::kCachePrefetched, step + " (fill)");
  ok = ok && bench.Begin() && Do(env, 1, op, la) && Do(env, 2, dmsc::kReadOnce, la);
  ok = ok && bench.End(step, Counts({{kPfUseful, 1}}));
  ok = ok && bench.ExpectReads(la, 1, step) && bench.ExpectState(la, dmsc::kCacheClean, step);
  return ok && Release(env, 1, la);
}

// A read ordered first keeps its line until its fill, so the prefetch is dropped at P2.
bool ReadOrderedFirst(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch behind an outstanding read";
  uint64_t la = StreamTarget(env);
  int latency = SetMemoryLatency(env, kSlowMemory);
  bool ok = bench.Begin();
  int read = Request(env, 1, dmsc::kReadOnce, la);
  env.Run(10);
  ok = ok && TrainAndWait(env, kStreamer, la) && WaitDone(env, 1, read);
  SetMemoryLatency(env, latency);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOrder, 1}}));
  return ok && bench.ExpectReads(la, 1, step) && bench.ExpectState(la, dmsc::kCacheClean, step);
}

// Two hosts ask for one line. The second prefetch meets the first one ordered, or the
// filled line at P3.
bool TwoPrefetches(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "two prefetches of one line";
  uint64_t la = StreamTarget(env);
  int latency = SetMemoryLatency(env, kSlowMemory);
  bool ok = bench.Begin();
  int first = Train(env, kStreamer, la);
  int second = Train(env, 1, la);
  ok = ok && WaitDone(env, kStreamer, first) && WaitDone(env, 1, second);
  SetMemoryLatency(env, latency);
  ok = ok && bench.End(step, Counts({{kPfIssued, 2}, {kPfDropOrder, 1}, {kPfFilled, 1}}));
  ok = ok && bench.ExpectReads(la, 1, step) && bench.ExpectState(la, dmsc::kCachePrefetched, step);

  const char* again = "prefetch of a line already PREFETCHED";
  ok = ok && bench.Begin() && TrainAndWait(env, 1, la);
  ok = ok && bench.End(again, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  return ok && bench.ExpectReads(la, 1, again) && bench.ExpectState(la, dmsc::kCachePrefetched, again);
}

// WRITES AND OWNERS
// An owner's exclusive entry drops the prefetch at P3, and the owner is never snooped.
bool OwnedLine(PrefetchBench& bench, bool dirty) {
  Environment& env = bench.env;
  std::string step = dirty ? "prefetch of a line owned dirty" : "prefetch after a completed ReadOwn";
  uint64_t la = StreamTarget(env);
  LineSnoops snoops;
  bool ok = Do(env, 1, dmsc::kReadOwn, la) && (!dirty || StoreRandom(env, 1, la));
  snoops.Attach(env);
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  snoops.Detach(env);
  ok = ok && Expect(snoops.Snoops(la) == 0, "%s: the owner was snooped", step.c_str());
  ok = ok && Expect(env.Host(1).State(la) == (dirty ? LineState::kUD : LineState::kUC), "%s: owner lost the line",
                    step.c_str());
  ok = ok && bench.ExpectReads(la, 1, step);

  // The dirty data still reaches the next reader through the snoop
  return ok && Do(env, 2, dmsc::kReadShared, la) && env.Quiesce(2000);
}

// A read that snoops a slow dirty owner keeps its tracker ordered, so the prefetch is
// dropped at P2 and the reader gets the owner's data.
bool SnoopedOwner(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch behind a read snooping a dirty owner";
  uint64_t la = StreamTarget(env);
  bool ok = Do(env, 1, dmsc::kReadOwn, la) && StoreRandom(env, 1, la);
  SetSnoopDelay(env, 1, 200);
  ok = ok && bench.Begin();
  int read = Request(env, 2, dmsc::kReadShared, la);
  env.Run(20);
  ok = ok && TrainAndWait(env, kStreamer, la) && WaitDone(env, 2, read);
  SetSnoopDelay(env, 1, 0);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOrder, 1}}));
  return ok && bench.ExpectReads(la, 1, step);
}

// A granted WriteBack is ordered until its data arrives, and the line then hits, so the
// prefetch is dropped at P2 or at P3 wherever it meets the WriteBack. Negative offsets
// send the WriteBack first.
bool WriteBackRace(PrefetchBench& bench) {
  Environment& env = bench.env;
  bool ok = true;
  for (int offset = -6; offset <= 12 && ok; offset += 2) {
    std::string step = "WriteBack " + std::to_string(offset) + " cycles after the training";
    uint64_t la = StreamTarget(env);
    ok = Do(env, 1, dmsc::kReadOwn, la) && StoreRandom(env, 1, la) && bench.Begin();
    int write_back = -1;
    if (offset < 0) {
      write_back = Request(env, 1, dmsc::kWriteBack, la);
      env.Run(static_cast<uint64_t>(-offset));
    }
    int third = Train(env, kStreamer, la);
    if (offset >= 0) {
      env.Run(static_cast<uint64_t>(offset));
      write_back = Request(env, 1, dmsc::kWriteBack, la);
    }
    ok = ok && WaitDone(env, kStreamer, third) && WaitDone(env, 1, write_back);
    PrefetchCounts moved;
    ok = ok && bench.Moved(&moved) && bench.Identities(step);
    ok =
        ok && Expect(moved[kPfIssued] == 1 && moved[kPfFilled] == 0 && moved[kPfDropOrder] + moved[kPfDropOutcome] == 1,
                     "%s: %s, expected one prefetch dropped at P2 or P3", step.c_str(), DescribeCounts(moved).c_str());
    ok = ok && bench.ExpectReads(la, 1, step) && Do(env, 2, dmsc::kReadOnce, la);
  }
  return ok;
}

// A write of a class with no ways goes around the cache, and the prefetch's read waits
// for its write response, so the PREFETCHED line holds the written data.
bool WrittenAround(PrefetchBench& bench, bool write_back) {
  Environment& env = bench.env;
  std::string step =
      write_back ? "prefetch behind a WriteBack around the cache" : "prefetch behind a WriteNoSnoop around the cache";
  const int writer = 1;
  const int writer_class = env.scoreboard.classes.ClassOf(writer);
  uint64_t la = StreamTarget(env);
  bool ok = SetClassMask(env, writer_class, 0);
  int latency = SetMemoryLatency(env, kSlowMemory);
  if (write_back) {
    ok = ok && Do(env, writer, dmsc::kReadOwn, la, 5000) && StoreRandom(env, writer, la);
    ok = ok && bench.Begin() && Do(env, writer, dmsc::kWriteBack, la, 5000);
  } else {
    ok = ok && bench.Begin() && WaitDone(env, writer, WriteLine(env, writer, la, 0x0f0f0f0f00ff00ffull), 5000);
  }
  // The write's tracker stays ordered on the line until its data has arrived and its pass
  // has run, so the training waits for that, well inside the write's memory latency.
  env.Run(kWriteSettle);
  ok = ok && TrainAndWait(env, kStreamer, la);
  SetMemoryLatency(env, latency);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  ok = ok && Expect(bench.axi.Writes(la) == 1, "%s: %d memory writes of the line", step.c_str(), bench.axi.Writes(la));
  ok = ok && bench.ExpectState(la, dmsc::kCachePrefetched, step);

  // The reader is checked against the written value
  ok = ok && bench.Begin() && Do(env, 2, dmsc::kReadOnce, la) && bench.End(step + ", read", Counts({{kPfUseful, 1}}));
  return SetClassMask(env, writer_class, env.scoreboard.classes.AllWays()) && ok;
}

// WriteNoSnoop on a filled PREFETCHED line, and one that arrives while the fill is out
// and chains behind the prefetch. Both hit the PREFETCHED line and leave it DIRTY.
bool WriteNoSnoopHit(PrefetchBench& bench, uint64_t mask, bool in_flight) {
  Environment& env = bench.env;
  std::string step = std::string("WriteNoSnoop ") +
                     (in_flight ? "behind an outstanding prefetch" : "of a filled prefetch") +
                     (mask == ~uint64_t{0} ? ", whole line" : ", partial");
  uint64_t la = StreamTarget(env);
  bool ok = bench.Begin();
  if (in_flight) {
    int latency = SetMemoryLatency(env, kSlowMemory);
    ok = ok && bench.WaitPrefetchOrdered(kStreamer, Train(env, kStreamer, la)) &&
         WaitDone(env, 1, WriteLine(env, 1, la, mask), 5000);
    SetMemoryLatency(env, latency);
    ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfFilled, 1}, {kPfUseful, 1}}));
  } else {
    ok =
        ok && TrainAndWait(env, kStreamer, la) && bench.End(step + " (fill)", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
    ok = ok && bench.Begin() && WaitDone(env, 1, WriteLine(env, 1, la, mask)) &&
         bench.End(step, Counts({{kPfUseful, 1}}));
  }
  ok = ok && bench.ExpectReads(la, 1, step) && bench.ExpectState(la, dmsc::kCacheDirty, step);
  return ok && Do(env, 2, dmsc::kReadOnce, la);
}

// A WriteNoSnoop miss ordered ahead of the prefetch. Wherever the prefetch meets it, the
// line it leaves must hold the written bytes.
bool WriteNoSnoopFirst(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch behind a WriteNoSnoop miss";
  uint64_t la = StreamTarget(env);
  int latency = SetMemoryLatency(env, kSlowMemory);
  bool ok = bench.Begin();
  int write = WriteLine(env, 1, la, 0x00ff00ff00ff00ffull);
  env.Run(10);
  ok = ok && TrainAndWait(env, kStreamer, la) && WaitDone(env, 1, write, 5000);
  SetMemoryLatency(env, latency);
  PrefetchCounts moved;
  ok = ok && bench.Moved(&moved) && bench.Identities(step);
  ok = ok && Expect(moved[kPfIssued] == 1 && moved[kPfUseful] == 0, "%s: %s, expected one prefetch and no use", step,
                    DescribeCounts(moved).c_str());
  return ok && Do(env, 2, dmsc::kReadOnce, la);
}

// A CleanEvict by a sharer runs as usual and leaves the line PREFETCHED. The sharer's
// class has no ways, so its copy leaves a directory entry and no cache line.
bool CleanEvictBehind(PrefetchBench& bench, bool in_flight) {
  Environment& env = bench.env;
  std::string step = in_flight ? "CleanEvict behind an outstanding prefetch" : "CleanEvict of a filled prefetch";
  const int sharer = 1;
  const int sharer_class = env.scoreboard.classes.ClassOf(sharer);
  uint64_t la = StreamTarget(env);
  bool ok = SetClassMask(env, sharer_class, 0) && Do(env, sharer, dmsc::kReadShared, la);
  ok = ok && bench.ExpectState(la, 0, step + ", sharer's read");
  ok = ok && bench.Begin();
  if (in_flight) {
    int latency = SetMemoryLatency(env, kSlowMemory);
    ok = ok && bench.WaitPrefetchOrdered(kStreamer, Train(env, kStreamer, la)) &&
         Do(env, sharer, dmsc::kCleanEvict, la, 5000);
    SetMemoryLatency(env, latency);
  } else {
    ok = ok && TrainAndWait(env, kStreamer, la) && Settle(env) && Do(env, sharer, dmsc::kCleanEvict, la);
  }
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  ok = ok && bench.ExpectReads(la, 2, step) && bench.ExpectState(la, dmsc::kCachePrefetched, step);
  return SetClassMask(env, sharer_class, env.scoreboard.classes.AllWays()) && ok;
}

}  // namespace

// REQUEST KINDS AGAINST A PREFETCH
TB_TEST(prefetch_race_reads) {
  if (!PrefetchBringUp(env, {kStreamer, 1})) return false;
  PrefetchBench bench(env);
  bool ok = true;
  for (uint32_t op : kReads) ok = ok && ReadTakesOver(bench, op);
  for (uint32_t op : kReads) ok = ok && ReadHitsFilled(bench, op);
  ok = ok && ReadOrderedFirst(bench) && TwoPrefetches(bench);
  return ok && env.Quiesce(5000);
}

TB_TEST(prefetch_race_writes) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  bool ok = OwnedLine(bench, false) && OwnedLine(bench, true) && SnoopedOwner(bench) && WriteBackRace(bench);
  ok = ok && WrittenAround(bench, true) && WrittenAround(bench, false);
  for (bool in_flight : {false, true}) {
    ok = ok && WriteNoSnoopHit(bench, ~uint64_t{0}, in_flight) &&
         WriteNoSnoopHit(bench, 0xffff0000ffff0000ull, in_flight);
  }
  ok = ok && WriteNoSnoopFirst(bench) && CleanEvictBehind(bench, false) && CleanEvictBehind(bench, true);
  return ok && env.Quiesce(5000);
}

namespace {

// MAINTENANCE
// A directory eviction whose back-invalidation waits on a slow owner is ordered on its
// line, so a prefetch of the victim is dropped at P2.
bool DirectoryEviction(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch of a line under directory eviction";
  const int owner = 1;
  std::vector<uint64_t> set = env.SameDirectorySet(StreamTarget(env), env.config.dir_ways + 1);
  uint64_t evicting = set.back();
  set.pop_back();
  bool ok = true;
  for (uint64_t la : set) ok = ok && Do(env, owner, dmsc::kReadOwn, la);
  ok = ok && env.Quiesce(2000);

  uint64_t victim = 0;
  bool snooped = false;
  env.Host(owner).on_snoop = [&](int, const SnpMsg& msg) {
    if (!snooped && msg.op == dmsc::kSnpInv) victim = msg.la, snooped = true;
  };
  SetSnoopDelay(env, owner, 300);
  ok = ok && bench.Begin();
  int read = Request(env, 2, dmsc::kReadShared, evicting);
  ok = ok && env.RunUntil([&snooped]() { return snooped; }, 2000, "back-invalidation of an owned line");
  env.Host(owner).on_snoop = nullptr;
  ok = ok && TrainAndWait(env, kStreamer, victim) && WaitDone(env, 2, read);
  SetSnoopDelay(env, owner, 0);
  return ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOrder, 1}}));
}

// Flush range and scrub leave a PREFETCHED line as it is, and a prefetch that runs
// during either command may fill or not, but writes nothing to memory.
bool CommandOverPrefetch(PrefetchBench& bench, uint32_t op) {
  Environment& env = bench.env;
  std::string step = op == DMSC_MAINT_OP_FLUSH_RANGE ? "flush range" : "directory scrub";
  MaintenanceDriver maint(env);
  uint64_t filled = StreamTarget(env);
  uint64_t streamed = StreamTarget(env);
  bool ok = bench.Begin() && TrainAndWait(env, kStreamer, filled);
  ok = ok && bench.End(step + " (fill)", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));

  ok = ok && bench.Begin() && maint.Command(op, {filled - 40, filled + 40});
  ok = ok && TrainAndWait(env, kStreamer, streamed) && maint.WaitDone(WalkLimit(env), step.c_str());
  ok = ok && bench.ExpectState(filled, dmsc::kCachePrefetched, step);
  PrefetchCounts moved;
  ok = ok && bench.Moved(&moved) && bench.Identities(step);
  ok = ok && Expect(moved[kPfIssued] == 1 && moved[kPfUseful] == 0 && moved[kPfUnused] == 0,
                    "%s: %s, expected one prefetch issued and no line used or dropped", step.c_str(),
                    DescribeCounts(moved).c_str());
  ok = ok && Expect(bench.axi.Writes(filled) + bench.axi.Writes(streamed) == 0,
                    "%s: a prefetched line was written back", step.c_str());
  return ok && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_MAINT_DONE);
}

// REVIEW CASES
void StoreOnOwnership(Environment& env, bool on) {
  for (int host = 0; host < env.Hosts(); ++host) {
    if (!on) {
      env.Host(host).on_complete = nullptr;
      continue;
    }
    env.Host(host).on_complete = [&env](int index, uint32_t) {
      HostModel& model = env.Host(index);
      for (uint64_t la : model.HeldLines()) {
        if (model.State(la) == LineState::kUC) StoreRandom(env, index, la);
      }
    };
  }
}

// Both ReadOwns of la from hosts 0 and 1, with the worst completion checked against the
// two-host bound and a single memory read of the line.
bool OwnershipPair(PrefetchBench& bench, uint64_t la, const std::string& step, uint64_t* worst) {
  Environment& env = bench.env;
  env.scoreboard.completions.clear();
  Request(env, 0, dmsc::kReadOwn, la);
  Request(env, 1, dmsc::kReadOwn, la);
  bool ok = env.Quiesce(4000);
  uint64_t pair = std::max(CompletionLatency(env, 0, la), CompletionLatency(env, 1, la));
  *worst = std::max(*worst, pair);
  ok = Expect(pair <= kOwnershipBound, "%s: two-host ReadOwn took %" PRIu64 " cycles, bound %" PRIu64, step.c_str(),
              pair, kOwnershipBound) &&
       ok;
  PrefetchCounts moved;
  ok = ok && bench.Moved(&moved) && bench.Identities(step);
  return ok && bench.ExpectReads(la, 1, step);
}

}  // namespace

TB_TEST(prefetch_race_maintenance) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  bool ok = DirectoryEviction(bench);
  ok = ok && CommandOverPrefetch(bench, DMSC_MAINT_OP_FLUSH_RANGE);
  ok = ok && CommandOverPrefetch(bench, DMSC_MAINT_OP_DIRECTORY_SCRUB);
  return ok && env.Quiesce(5000);
}

// Invalidate range with a stream beside the range. Reads just below the range ask for its
// first lines while the command is busy, and the lines prefetched before the command are
// dropped by its cache walk, so no line of the range is cached when it ends.
TB_TEST(prefetch_invalidate_range) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  MaintenanceDriver maint(env);
  bool ok = SetPrefetchConfig(env, 0, 4, 16);
  for (int round = 0; round < 2 && ok; ++round) {
    std::string step = round == 0 ? "invalidate range, stream during the command"
                                  : "invalidate range started behind the stream's last read";
    uint64_t base = StreamTarget(env) & ~uint64_t{0x3ff};
    LineRange range{base + 0x103, base + 0x1ff};

    // Four PREFETCHED lines inside the range before the command
    ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, base + 0x143);
    ok = ok && bench.End(step + " (fill)", Counts({{kPfIssued, 4}, {kPfFilled, 4}}));
    for (uint64_t la = base + 0x143; la <= base + 0x146; ++la) {
      ok = ok && bench.ExpectState(la, dmsc::kCachePrefetched, step + " (fill)");
    }

    ok = ok && bench.Begin() && maint.SetRange(range);
    if (round == 0) {
      ok = ok && maint.Start(DMSC_MAINT_OP_INVALIDATE_RANGE) && TrainAndWait(env, kStreamer, base + 0x103);
    } else {
      int third = Train(env, kStreamer, base + 0x103);
      ok = ok && env.RunUntil([&env, third]() { return env.Host(kStreamer).SendCycle(third) != 0; }, 2000,
                              "third training read sent");
      env.Run(6);
      ok = ok && maint.Start(DMSC_MAINT_OP_INVALIDATE_RANGE) && WaitDone(env, kStreamer, third);
    }
    ok = ok && maint.WaitDone(WalkLimit(env), step.c_str());
    ok = ok &&
         Expect((maint.last_status & DMSC_MAINT_STATUS_WRITE_ERROR) == 0, "%s: write error reported", step.c_str());

    PrefetchCounts moved;
    ok = ok && bench.Moved(&moved) && bench.Identities(step);
    for (uint64_t la = range.first; la <= range.last && ok; ++la) {
      int state = bench.faults.CacheState(la);
      ok = Expect(state == 0, "%s: line %" PRIx64 " of the range is cached in state %d", step.c_str(), la, state);
    }

    // Each of the four new prefetches ages out at P0 while the walk keeps P0 busy, is killed
    // by a walk operation or dropped at P3, or fills and is then dropped by the walk
    ok = ok && Expect(moved[kPfIssued] == 4 &&
                          moved[kPfDropSlice] + moved[kPfDropOrder] + moved[kPfDropOutcome] + moved[kPfFilled] == 4 &&
                          moved[kPfUnused] == 4 + moved[kPfFilled] && moved[kPfUseful] == 0,
                      "%s: %s, expected 4 issued, each dropped at P0, P2 or P3 or filled, and every filled line unused",
                      step.c_str(), DescribeCounts(moved).c_str());
    if (round == 0) {
      ok = ok && Expect(moved[kPfFilled] == 0, "%s: %" PRIu64 " of the prefetches issued during the command filled",
                        step.c_str(), moved[kPfFilled]);
    }
    ok = ok && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_MAINT_DONE);
  }
  return ok && env.Quiesce(5000);
}

// Hosts 0 and 1 ask to own the line that host 0's third read just asked for, at
// every gap from 0 to 20 cycles after that read.
TB_TEST(prefetch_ownership_chain) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  StoreOnOwnership(env, true);
  uint64_t worst = 0;
  bool ok = true;
  for (int gap = 0; gap <= 20 && ok; ++gap) {
    uint64_t la = StreamTarget(env);
    std::string step = "ownership chain, gap " + std::to_string(gap);
    int third = Train(env, kStreamer, la, dmsc::kReadShared);
    ok = env.RunUntil([&env, third]() { return env.Host(kStreamer).SendCycle(third) != 0; }, 2000,
                      "third training read sent");
    env.Run(static_cast<uint64_t>(gap));
    ok = ok && bench.Begin() && OwnershipPair(bench, la, step, &worst);
  }
  StoreOnOwnership(env, false);
  Report::Get().Metric("prefetch_ownership_chain_worst_" + env.config.name, static_cast<double>(worst), "cycles");
  return ok && env.Quiesce(5000);
}

// The prefetch is of a line in the directory set of the owned line, timed first
// against the first ReadOwn's pass and then against the second one's successor pass. The
// first two training reads go ahead, and the third, which asks for the line, comes from a
// host outside the pair and goes to another slice, so that only the prefetch meets the
// ReadOwns.
TB_TEST(prefetch_ownership_conflict) {
  const int trainer = 2;
  if (!PrefetchBringUp(env, {trainer})) return false;
  PrefetchBench bench(env);
  StoreOnOwnership(env, true);
  uint64_t worst = 0;
  bool ok = true;
  auto prepare = [&env](uint64_t* la, uint64_t* beside) {
    *la = StreamTarget(env);
    *beside = TargetBeside(env, *la, env.config.dir_sets, true);
    return Do(env, trainer, dmsc::kReadOnce, *beside - 3) && Do(env, trainer, dmsc::kReadOnce, *beside - 2) &&
           env.Quiesce(2000);
  };
  for (int gap = 0; gap <= 20 && ok; ++gap) {
    uint64_t la = 0;
    uint64_t beside = 0;
    std::string step = "ownership conflict, gap " + std::to_string(gap);
    ok = prepare(&la, &beside);
    int third = Request(env, trainer, dmsc::kReadOnce, beside - 1);
    ok = ok && env.RunUntil([&env, third]() { return env.Host(trainer).SendCycle(third) != 0; }, 2000,
                            "third training read sent");
    env.Run(static_cast<uint64_t>(gap));
    ok = ok && bench.Begin() && OwnershipPair(bench, la, step, &worst);
  }
  for (int lead = 0; lead <= 60 && ok; lead += 2) {
    uint64_t la = 0;
    uint64_t beside = 0;
    std::string step = "ownership conflict at the successor pass, training " + std::to_string(lead) + " cycles later";
    ok = prepare(&la, &beside) && bench.Begin();
    env.scoreboard.completions.clear();
    Request(env, 0, dmsc::kReadOwn, la);
    Request(env, 1, dmsc::kReadOwn, la);
    env.Run(static_cast<uint64_t>(lead));
    Request(env, trainer, dmsc::kReadOnce, beside - 1);
    ok = ok && env.Quiesce(4000);
    uint64_t pair = std::max(CompletionLatency(env, 0, la), CompletionLatency(env, 1, la));
    worst = std::max(worst, pair);
    ok = Expect(pair <= kOwnershipBound, "%s: two-host ReadOwn took %" PRIu64 " cycles, bound %" PRIu64, step.c_str(),
                pair, kOwnershipBound) &&
         ok;
    PrefetchCounts moved;
    ok = ok && bench.Moved(&moved) && bench.Identities(step) && bench.ExpectReads(la, 1, step);
  }
  StoreOnOwnership(env, false);
  Report::Get().Metric("prefetch_ownership_conflict_worst_" + env.config.name, static_cast<double>(worst), "cycles");
  return ok && env.Quiesce(5000);
}

// Line X has a shared entry and no cache copy, and its prefetch waits for memory.
// A hit on Y needs a directory way in X's full set and must not wait for X's fill.
TB_TEST(prefetch_directory_victim) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  LineSnoops snoops;
  const int sharer = 1;
  const int filler = 2;
  const int reader = 3;
  const int sharer_class = env.scoreboard.classes.ClassOf(sharer);
  uint64_t la = StreamTarget(env);
  std::vector<uint64_t> set = env.SameDirectorySet(la, env.config.dir_ways);
  uint64_t hit = set.back();
  set.pop_back();

  // The set's other ways are shared by one host, and Y is cached with no entry. The sharers'
  // classes have no ways, so that on builds whose cache and directory sets coincide the
  // prefetch's fill does not evict Y.
  const int filler_class = env.scoreboard.classes.ClassOf(filler);
  bool ok = Do(env, reader, dmsc::kReadOnce, hit) && SetClassMask(env, filler_class, 0);
  for (uint64_t line : set) ok = ok && Do(env, filler, dmsc::kReadShared, line);
  ok = ok && SetClassMask(env, sharer_class, 0) && Do(env, sharer, dmsc::kReadShared, la);
  ok = ok && SetClassMask(env, sharer_class, env.scoreboard.classes.AllWays()) &&
       SetClassMask(env, filler_class, env.scoreboard.classes.AllWays()) && env.Quiesce(2000);
  ok = ok && bench.ExpectState(la, 0, "shared line without a cache copy");

  // The memory latency stands well above a hit with a back-invalidation, so a read that
  // waited for the prefetch's fill shows at once.
  const int slow = 400;
  const uint64_t bound = 100;
  int latency = SetMemoryLatency(env, slow);
  snoops.Attach(env);
  ok = ok && bench.Begin() && bench.WaitPrefetchOrdered(kStreamer, Train(env, kStreamer, la));
  ok = ok && Expect(bench.faults.CacheWay(hit) >= 0, "line %" PRIx64 " to be hit is not cached", hit);
  ok = ok && Do(env, reader, dmsc::kReadShared, hit, 5000);
  uint64_t read_latency = CompletionLatency(env, reader, hit);
  ok = ok && Settle(env);
  SetMemoryLatency(env, latency);
  snoops.Detach(env);
  Report::Get().Metric("prefetch_directory_victim_read_" + env.config.name, static_cast<double>(read_latency),
                       "cycles");
  ok = ok && Expect(read_latency <= bound,
                    "read of the hit line took %" PRIu64
                    " cycles with a memory latency of %d,"
                    " bound %" PRIu64,
                    read_latency, slow, bound);
  ok = ok && Expect(snoops.Snoops(la) == 0 && env.Host(sharer).State(la) == LineState::kSC,
                    "the prefetched line's entry was evicted (%d snoops, sharer in %s)", snoops.Snoops(la),
                    LineStateName(env.Host(sharer).State(la)));
  ok = ok && bench.End("directory victim beside a prefetch", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  return ok && env.Quiesce(5000);
}

}  // namespace tb
