#include <algorithm>
#include <cinttypes>
#include <memory>
#include <string>

#include "class_model.h"
#include "prefetch_steps.h"
#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

constexpr int kStreamer = 0;
constexpr uint32_t kErrorCorrected = 1;
constexpr uint32_t kErrorTagAddress = 4;
constexpr uint32_t kErrorState = 5;
constexpr uint32_t kErrorMemoryRead = 8;

struct ErrorCounts {
  uint32_t corrected = 0;
  uint32_t uncorrected = 0;
  uint32_t other = 0;
};

bool ReadErrors(Environment& env, ErrorCounts* counts) {
  return ReadErrorCounts(env, &counts->corrected, &counts->uncorrected, &counts->other);
}

bool ClearErrorLog(Environment& env) {
  bool ok = env.ApbWrite(DMSC_ERR_CONTROL, 1) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);
  env.Run(4);
  return ok;
}

bool ExpectErrorCounts(const ErrorCounts& seen, const ErrorCounts& expected, const std::string& step) {
  return Expect(
      seen.corrected == expected.corrected && seen.uncorrected == expected.uncorrected && seen.other == expected.other,
      "%s: error counts corrected %u, uncorrected %u, other %u, expected %u, %u, %u", step.c_str(), seen.corrected,
      seen.uncorrected, seen.other, expected.corrected, expected.uncorrected, expected.other);
}

// One logged error since the last clear, of this type and line. A slice's record carries the
// line of the pass that found the error, not that of the failing entry.
bool ExpectOneRecord(Environment& env, uint32_t type, uint64_t la, const std::string& step, ErrorRecord* record) {
  ErrorRecord last;
  bool ok = ReadErrorRecord(env, true, record) && ReadErrorRecord(env, false, &last);
  ok = ok && Expect(record->Type() == type && record->address == la,
                    "%s: first error record type %u line %" PRIx64 ", expected type %u line %" PRIx64, step.c_str(),
                    record->Type(), record->address, type, la);
  return ok && Expect(last.info == record->info && last.address == record->address,
                      "%s: last record (type %u line %" PRIx64 ") differs from the first", step.c_str(), last.Type(),
                      last.address);
}

// A line of la's cache set whose tag differs from la's above its two lowest bits, so that
// no flip of those bits makes its entry read as la.
uint64_t FlipSafeNeighbour(Environment& env, uint64_t la) {
  const uint32_t slices = static_cast<uint32_t>(env.config.slices);
  const uint32_t sets = static_cast<uint32_t>(env.config.cache_sets);
  std::vector<uint64_t> lines = env.SameCacheSet(la, 16);
  for (uint64_t line : lines) {
    if (((dmsc::TagOf(line, slices, sets) ^ dmsc::TagOf(la, slices, sets)) & ~uint64_t{3}) != 0) return line;
  }
  TB_ERROR("no line of the cache set of %" PRIx64 " has a tag apart from it", la);
  return lines.front();
}

int StreamerClass(Environment& env) { return env.scoreboard.classes.ClassOf(kStreamer); }

bool RestoreMask(Environment& env, int cls) { return SetClassMask(env, cls, env.scoreboard.classes.AllWays()); }

// A read of each line of a sequential stream, one at a time, from first to last.
bool ReadStream(Environment& env, int host, uint64_t first, uint64_t last) {
  bool ok = true;
  for (uint64_t la = first; la <= last && ok; ++la) ok = Do(env, host, dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

// CLASS LIMITS
// An empty mask leaves no way to allocate, so the prefetch is dropped at P3 without a read.
bool EmptyMask(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch of a class with an empty mask";
  uint64_t la = StreamTarget(env);
  bool ok = SetClassMask(env, StreamerClass(env), 0) && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ok = ok && Expect(bench.axi.Reads(la) == 0, "%s: line read from memory", step) && bench.ExpectState(la, 0, step);
  return RestoreMask(env, StreamerClass(env)) && ok;
}

// With one way allowed, a second prefetch of the set replaces the first PREFETCHED line in
// that way, which counts unused and is not written back. Another class's line in the set stays.
bool OneWayMask(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetches through a one-way mask";
  const int cls = StreamerClass(env);
  const int only_way = env.config.cache_ways - 1;
  const int other = 1;
  uint64_t first = StreamTarget(env);
  uint64_t second = TargetBeside(env, first, env.config.cache_sets);
  uint64_t kept = env.SameCacheSet(second, 2).back();
  const int other_class = env.scoreboard.classes.ClassOf(other);
  bool ok = SetClassMask(env, other_class, env.scoreboard.classes.AllWays() & ~(1u << only_way)) &&
            Do(env, other, dmsc::kReadOnce, kept) && RestoreMask(env, other_class) &&
            SetClassMask(env, cls, 1u << only_way);
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, first);
  ok = ok && bench.End(std::string(step) + ", first", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  ok = ok && Expect(bench.faults.CacheWay(first) == only_way, "%s: first line in way %d, the mask allows %d", step,
                    bench.faults.CacheWay(first), only_way);
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, second);
  ok = ok && bench.End(std::string(step) + ", second", Counts({{kPfIssued, 1}, {kPfFilled, 1}, {kPfUnused, 1}}));
  ok = ok && bench.ExpectState(first, 0, step) && bench.ExpectState(second, dmsc::kCachePrefetched, step);
  ok = ok && Expect(bench.faults.CacheWay(second) == only_way && bench.faults.CacheWay(kept) >= 0,
                    "%s: second line in way %d, other class's line in way %d", step, bench.faults.CacheWay(second),
                    bench.faults.CacheWay(kept));
  ok = ok && Expect(bench.axi.Writes(first) == 0, "%s: unused PREFETCHED victim written to memory", step);
  return RestoreMask(env, cls) && ok;
}

// The class's only way waits on a slow demand fill, so the prefetch of another line of the
// set finds every allowed way pending and is dropped at P3.
bool AllWaysPending(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch with every allowed way pending";
  const int cls = StreamerClass(env);
  uint64_t la = StreamTarget(env);
  uint64_t filling = env.SameCacheSet(la, 1).front();
  bool ok = SetClassMask(env, cls, 1) && bench.Begin();
  int latency = SetMemoryLatency(env, 600);
  int read = Request(env, kStreamer, dmsc::kReadOnce, filling);
  env.Run(30);
  ok = ok && TrainAndWait(env, kStreamer, la) && WaitDone(env, kStreamer, read, 5000);
  SetMemoryLatency(env, latency);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ok = ok && Expect(bench.axi.Reads(la) == 0, "%s: line read from memory", step);
  return RestoreMask(env, cls) && ok;
}

// A throttled class trains but offers nothing, so its head ages out at the port.
bool ThrottledClass(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch of a throttled class";
  const int cls = StreamerClass(env);
  uint64_t la = StreamTarget(env);
  bool ok = env.ApbWrite(BandwidthAddress(cls), BandwidthWord(true, 1, 0));
  ok = ok && Do(env, kStreamer, dmsc::kReadOnce, FreshLine(env));
  env.Run(8);
  ok = ok && bench.Begin();
  int third = Train(env, kStreamer, la);
  env.Run(200);
  ok = ok && env.ApbWrite(BandwidthAddress(cls), BandwidthWord(false, kRateOne, 64));
  ok = ok && WaitDone(env, kStreamer, third, 5000);
  return ok && bench.End(step, Counts({{kPfDropPort, 1}}));
}

// ERROR LOG
// Memory holds the line with poison. The fill installs nothing, counts an outcome drop and
// logs nothing, and a demand read gets the poison.
bool StoredPoison(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch of stored poison";
  uint64_t la = StreamTarget(env);
  LineValue value = env.store.Read(la);
  env.store.Write(la, value.bytes, ~uint64_t{0}, 0xff);
  env.scoreboard.model.WriteMasked(la, value.bytes, ~uint64_t{0}, 0xff);
  ErrorCounts errors;
  bool ok = ClearErrorLog(env) && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ok = ok && bench.ExpectState(la, 0, step) && ReadErrors(env, &errors) && ExpectErrorCounts(errors, {}, step);
  return ok && Do(env, 1, dmsc::kReadShared, la) && env.Quiesce(2000);
}

// A WriteBack around the cache fails while the prefetch's read waits for it. The fill is
// poisoned and installs nothing, and the next prefetch finds the line in the failed-write
// table. Only the write error is logged.
bool FailedWrite(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch behind a failing write";
  const int writer = 1;
  const int writer_class = env.scoreboard.classes.ClassOf(writer);
  uint64_t la = StreamTarget(env);
  MemoryPort& port = env.Port(env.PortOf(la));
  port.write_errors[la] = dmsc::kAxiSlvErr;
  port.on_write_error = [&env, la](uint64_t line, uint32_t) {
    if (line == la) env.scoreboard.model.PoisonAll(la);
  };
  bool ok = SetClassMask(env, writer_class, 0) && Do(env, writer, dmsc::kReadOwn, la) && StoreRandom(env, writer, la);
  ok = ok && ClearErrorLog(env) && bench.Begin();
  int latency = SetMemoryLatency(env, 300);
  ok = ok && Do(env, writer, dmsc::kWriteBack, la, 5000);

  // The WriteBack's tracker stays ordered until its data has arrived and its pass has run
  env.Run(40);
  ok = ok && TrainAndWait(env, kStreamer, la);
  SetMemoryLatency(env, latency);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ok = ok && bench.ExpectState(la, 0, step);

  const char* again = "prefetch of a line in the failed-write table";
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(again, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ErrorCounts errors;
  ErrorRecord record;
  ok = ok && ReadErrors(env, &errors) && ExpectErrorCounts(errors, {0, 0, 1}, again);
  ok = ok && ExpectOneRecord(env, 9, la, again, &record);
  port.write_errors.erase(la);
  port.on_write_error = nullptr;
  ok = ok && Do(env, 2, dmsc::kReadOnce, la) && env.Quiesce(2000);
  return RestoreMask(env, writer_class) && ok;
}

// An rresp error on the prefetch's own read is logged once by the memory port, as type 8
// with the prefetch flag, and a demand read afterwards gets good data.
bool ReadError(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch read with an rresp error";
  uint64_t la = StreamTarget(env);
  MemoryPort& port = env.Port(env.PortOf(la));
  int injected = 0;
  port.inject_read_error = [&injected, la](uint64_t line) {
    if (line != la || injected++ > 0) return dmsc::kAxiOkay;
    return dmsc::kAxiSlvErr;
  };
  bool ok = ClearErrorLog(env) && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  port.inject_read_error = nullptr;
  ErrorCounts errors;
  ErrorRecord record;
  ok = ok && Expect(injected == 1, "%s: %d memory reads of the line, expected the prefetch's alone", step, injected);
  ok = ok && bench.ExpectState(la, 0, step) && ReadErrors(env, &errors) && ExpectErrorCounts(errors, {0, 0, 1}, step);
  ok = ok && ExpectOneRecord(env, kErrorMemoryRead, la, step, &record);
  ok = ok && Expect((record.info & DMSC_ERR_INFO_PREFETCH) != 0, "%s: record 0x%08x lacks the prefetch flag", step,
                    record.info);
  return ok && Do(env, 1, dmsc::kReadShared, la) && env.Quiesce(2000);
}

// ECC
// A line of the prefetch's set with a flipped tag or state, or the prefetched line's own
// directory entry with a double-bit state. The prefetch is dropped at P3 in each case and
// writes only what a demand first pass would for the same error.
bool TagErrorInSet(PrefetchBench& bench, tag_field field, bool double_bit, uint32_t type) {
  Environment& env = bench.env;
  std::string step = std::string("prefetch meeting a ") + (double_bit ? "double" : "single") + "-bit " +
                     (field == tag_field::address ? "address tag" : "tag state") + " in its set";
  uint64_t la = StreamTarget(env);
  uint64_t neighbour = FlipSafeNeighbour(env, la);
  bool ok = Do(env, 1, dmsc::kReadOnce, neighbour) && Settle(env) && ClearErrorLog(env);
  ok = ok && Expect(bench.faults.flip_tag(neighbour, field, 0, double_bit ? 1 : -1), "%s: flip failed", step.c_str());
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ErrorCounts errors;
  ErrorRecord record;
  ErrorCounts expected;
  (type == kErrorCorrected ? expected.corrected : expected.uncorrected) = 1;
  ok = ok && ReadErrors(env, &errors) && ExpectErrorCounts(errors, expected, step);
  ok = ok && ExpectOneRecord(env, type, la, step, &record);
  ok = ok && Expect(bench.axi.Reads(la) == 0, "%s: line read from memory", step.c_str());
  return ok && Do(env, 2, dmsc::kReadOnce, neighbour) && env.Quiesce(2000);
}

bool DirectoryStateError(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "prefetch meeting a double-bit directory state";
  const int sharer = 1;
  const int sharer_class = env.scoreboard.classes.ClassOf(sharer);
  uint64_t la = StreamTarget(env);
  bool ok = SetClassMask(env, sharer_class, 0) && Do(env, sharer, dmsc::kReadShared, la) && Settle(env);
  ok = ok && RestoreMask(env, sharer_class) && ClearErrorLog(env);
  ok = ok && Expect(bench.faults.flip_directory(la, dir_field::payload, 0, 1), "%s: flip failed", step);
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step, Counts({{kPfIssued, 1}, {kPfDropOutcome, 1}}));
  ErrorCounts errors;
  ok = ok && ReadErrors(env, &errors) && ExpectErrorCounts(errors, {}, step);

  // The next request recovers the entry and logs it
  const char* next = "read after a prefetch left a lost directory state";
  ErrorRecord record;
  ok = ok && Do(env, 2, dmsc::kReadShared, la) && Settle(env);
  ok = ok && ReadErrors(env, &errors) && ExpectErrorCounts(errors, {0, 1, 0}, next);
  return ok && ExpectOneRecord(env, kErrorState, la, next, &record);
}

// The uncorrectable tag state of a PREFETCHED line is written back and the line lost,
// which the identity counts apart.
bool LostPrefetchedState(PrefetchBench& bench) {
  Environment& env = bench.env;
  const char* step = "PREFETCHED line with a double-bit tag state";
  uint64_t la = StreamTarget(env);
  uint64_t neighbour = TargetBeside(env, la, env.config.cache_sets);
  bool ok = bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(std::string(step) + " (fill)", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  ok = ok && ClearErrorLog(env) && Expect(bench.faults.flip_tag(la, tag_field::state, 0, 1), "%s: flip failed", step);
  ++bench.lost_tags;
  ok = ok && bench.Begin() && Do(env, 1, dmsc::kReadOnce, neighbour);
  ok = ok && bench.End(step, Counts({}));
  ErrorRecord record;
  ok = ok && ExpectOneRecord(env, kErrorState, neighbour, step, &record);
  return ok && Do(env, 2, dmsc::kReadOnce, la) && env.Quiesce(2000);
}

// COUNTERS
// Each request kind meets a PREFETCHED line, with or without a corrected tag error in
// another way of the set, and the line counts useful exactly once.
bool KindOnPrefetched(PrefetchBench& bench, uint32_t op, uint64_t write_mask, bool tag_error) {
  Environment& env = bench.env;
  std::string step = std::string(ReqOpName(op)) +
                     (op == dmsc::kWriteNoSnoop && write_mask != ~uint64_t{0} ? " partial" : "") +
                     " on a PREFETCHED line" + (tag_error ? " with a corrected tag beside it" : "");
  const int requester = 1;
  uint64_t la = StreamTarget(env);
  uint64_t neighbour = FlipSafeNeighbour(env, la);
  bool ok = Do(env, 2, dmsc::kReadOnce, neighbour);

  // A CleanEvict needs a copy, which a class with no ways leaves in the directory only
  const int requester_class = env.scoreboard.classes.ClassOf(requester);
  if (op == dmsc::kCleanEvict) {
    ok = ok && SetClassMask(env, requester_class, 0) && Do(env, requester, dmsc::kReadShared, la) &&
         RestoreMask(env, requester_class);
  }
  ok = ok && bench.Begin() && TrainAndWait(env, kStreamer, la);
  ok = ok && bench.End(step + " (fill)", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));
  ok = ok && ClearErrorLog(env);
  if (tag_error) ok = ok && Expect(bench.faults.flip_tag(neighbour, tag_field::address, 0), "flip failed");

  ok = ok && bench.Begin();
  int state = dmsc::kCacheClean;
  uint64_t useful = 1;
  if (op == dmsc::kWriteNoSnoop) {
    uint8_t bytes[64];
    env.random.Fill(bytes, 64);
    ok = ok && WaitDone(env, requester, env.Host(requester).IssueWrite(la, bytes, write_mask));
    state = dmsc::kCacheDirty;
  } else {
    ok = ok && Do(env, requester, op, la);
    if (op == dmsc::kCleanEvict) state = dmsc::kCachePrefetched, useful = 0;
  }
  ok = ok && bench.End(step, Counts({{kPfUseful, useful}}));
  ok = ok && bench.ExpectState(la, state, step);
  ErrorCounts errors;
  ErrorCounts expected;
  expected.corrected = tag_error ? 1 : 0;
  ok = ok && ReadErrors(env, &errors) && ExpectErrorCounts(errors, expected, step);

  // The next hit counts nothing, unless a CleanEvict left the line PREFETCHED
  ok = ok && bench.Begin() && Do(env, 3, dmsc::kReadOnce, la) &&
       bench.End(step + ", next hit", Counts({{kPfUseful, 1 - useful}}));
  if (env.Host(requester).State(la) == LineState::kSC || env.Host(requester).State(la) == LineState::kUC) {
    ok = ok && Expect(env.Host(requester).Drop(la), "drop failed");
  }
  return ok;
}

}  // namespace

// TRACKER BUDGET
// Streams far ahead into slow memory fill every slice's prefetch tracker budget, and the
// rest are dropped at acceptance while a demand miss still completes.
TB_TEST(prefetch_budget) {
  std::vector<int> hosts;
  for (int host = 0; host < env.config.hosts; ++host) hosts.push_back(host);
  if (!PrefetchBringUp(env, hosts)) return false;
  PrefetchBench bench(env);
  uint32_t param3 = 0;
  bool ok = env.ApbRead(kParam3Address, &param3);
  int budget = static_cast<int>((param3 & DMSC_PARAM3_PF_TRACKERS_MASK) >> DMSC_PARAM3_PF_TRACKERS_SHIFT);
  int streams = static_cast<int>((param3 & DMSC_PARAM3_PF_STREAMS_MASK) >> DMSC_PARAM3_PF_STREAMS_SHIFT);
  ok = ok && Expect(budget == DMSC_CFG_PREFETCH_TRACKERS && streams == DMSC_CFG_PREFETCH_STREAMS,
                    "PARAM3 0x%08x gives %d streams and %d prefetch trackers, the build has %d and %d", param3, streams,
                    budget, DMSC_CFG_PREFETCH_STREAMS, DMSC_CFG_PREFETCH_TRACKERS);
  ok = ok && SetPrefetchConfig(env, 0, 4, 32);

  const int slow = 1500;
  int latency = SetMemoryLatency(env, slow);
  ok = ok && bench.Begin();
  // Two streams per slice ask for far more lines than the budgets hold, and their own
  // reads leave most demand trackers free.
  const int streamers = std::min(env.Hosts(), 2 * env.config.slices);
  std::vector<uint64_t> bases;
  for (int host = 0; host < streamers; ++host) bases.push_back(StreamTarget(env) - 32);
  for (int step = 0; step < 6; ++step) {
    for (int host = 0; host < streamers; ++host) Request(env, host, dmsc::kReadOnce, bases[host] + step);
    env.Run(4);
  }
  env.Run(200);
  uint64_t demand = FreshLine(env);
  int rid = Request(env, kStreamer, dmsc::kReadOnce, demand);
  ok = ok && WaitDone(env, kStreamer, rid, 3 * slow);
  uint64_t demand_latency = CompletionLatency(env, kStreamer, demand);
  ok = ok && Settle(env, 40000);
  SetMemoryLatency(env, latency);
  PrefetchCounts moved;
  ok = ok && bench.Moved(&moved) && bench.Identities("tracker budget");
  ok = ok && Expect(moved[kPfDropSlice] > 0, "no prefetch was dropped for the tracker budget (%s)",
                    DescribeCounts(moved).c_str());
  ok = ok && Expect(demand_latency <= static_cast<uint64_t>(slow) + 100,
                    "demand miss beside full prefetch budgets took %" PRIu64 " cycles, memory latency %d",
                    demand_latency, slow);
  return ok && env.Quiesce(5000);
}

// MASKS AND THROTTLE
TB_TEST(prefetch_masks) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  bool ok = EmptyMask(bench) && OneWayMask(bench) && AllWaysPending(bench) && ThrottledClass(bench);
  return ok && env.Quiesce(5000);
}

// ERRORS ON PREFETCH READS
TB_TEST(prefetch_poison) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  bool ok = StoredPoison(bench) && FailedWrite(bench) && ReadError(bench);
  return ok && env.Quiesce(5000);
}

// FAILED-WRITE TABLE OVERFLOW
// One more write of a slice fails than its failed-write table holds. A stream through that
// slice and another then finds the table overflowed at every prefetch of the first slice's
// lines, so none of them reads memory, while demand reads that the slice serves from memory
// return every word poisoned. The other slice prefetches as usual.
TB_TEST(prefetch_failed_overflow) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  const int slice = 0;
  const int writer = 1 % env.Hosts();
  const size_t failures = static_cast<size_t>(env.config.failed_table) + 1;

  // Full-line writes around the cache, each answered SLVERR
  std::vector<uint64_t> failing;
  while (failing.size() < failures) {
    uint64_t la = FreshLine(env);
    if (env.SliceOf(la) == slice) failing.push_back(la);
  }
  size_t failed = 0;
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).on_write_error = [&](uint64_t la, uint32_t) {
      if (std::find(failing.begin(), failing.end(), la) == failing.end()) return;
      ++failed;
      env.scoreboard.model.PoisonAll(la);
    };
  }
  bool ok = true;
  for (size_t i = 0; i < failing.size() && ok; ++i) {
    uint8_t bytes[64];
    env.random.Fill(bytes, 64);
    env.Port(env.PortOf(failing[i])).write_errors[failing[i]] = dmsc::kAxiSlvErr;
    ok = WaitDone(env, writer, env.Host(writer).IssueWrite(failing[i], bytes, ~uint64_t{0}));
  }
  ok = ok && env.RunUntil([&]() { return failed == failures; }, 5000, "write errors of the failing writes");
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).on_write_error = nullptr;
    env.Port(port).write_errors.clear();
  }
  ok = ok && Settle(env);
  if (!ok) return false;

  // A stride-1 stream, one read at a time. Each confirmed read asks for the next line, which
  // must not be read from memory before its own demand read if it lies in the failing slice.
  const char* step = "stream beside an overflowed failed-write table";
  const uint64_t first = StreamTarget(env);
  const int reads = 8;
  const uint64_t last = first + reads - 1;
  PrefetchCounts expected;
  int early_reads = 0;
  ok = bench.Begin();
  for (uint64_t la = first; la <= last + 1 && ok; ++la) {
    bool candidate = la >= first + 3;
    if (candidate) {
      ++expected[kPfIssued];
      if (env.SliceOf(la) == slice) {
        ++expected[kPfDropOutcome];
      } else {
        ++expected[kPfFilled];
        if (la <= last) ++expected[kPfUseful];
      }
    }
    if (env.SliceOf(la) == slice) {
      early_reads += bench.axi.Reads(la);
      Expect(bench.axi.Reads(la) == 0,
             "%s: %d memory reads of line %" PRIx64 " in slice %d before any demand read of it, expected none "
             "once the slice's failed-write table overflowed (%zu writes failed, table of %d)",
             step, bench.axi.Reads(la), la, slice, failures, env.config.failed_table);
      env.scoreboard.model.PoisonAll(la);
    }
    if (la > last) break;
    ok = Do(env, kStreamer, dmsc::kReadOnce, la) && env.Quiesce(5000);
    env.Run(100);
  }
  ok = ok && bench.End(step, expected);
  return Expect(early_reads == 0, "%s: %d prefetch reads of slice %d lines", step, early_reads, slice) && ok &&
         env.Quiesce(5000);
}

TB_TEST(prefetch_ecc) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  bool ok = TagErrorInSet(bench, tag_field::address, false, kErrorCorrected);
  ok = ok && TagErrorInSet(bench, tag_field::state, false, kErrorCorrected);
  ok = ok && TagErrorInSet(bench, tag_field::address, true, kErrorTagAddress);
  ok = ok && TagErrorInSet(bench, tag_field::state, true, kErrorState);
  ok = ok && DirectoryStateError(bench);
  return ok && env.Quiesce(5000);
}

// USEFUL COUNT PER REQUEST KIND
TB_TEST(prefetch_counters) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  bool ok = true;
  for (bool tag_error : {false, true}) {
    for (uint32_t op : {dmsc::kReadShared, dmsc::kReadOwn, dmsc::kReadOnce, dmsc::kCleanEvict}) {
      ok = ok && KindOnPrefetched(bench, op, 0, tag_error);
    }
    ok = ok && KindOnPrefetched(bench, dmsc::kWriteNoSnoop, ~uint64_t{0}, tag_error);
    ok = ok && KindOnPrefetched(bench, dmsc::kWriteNoSnoop, 0x0000ffff0000ffffull, tag_error);
  }
  ok = ok && LostPrefetchedState(bench);
  return ok && env.Quiesce(5000);
}

namespace {

// Sequential ReadOnce streams of the given hosts, each with a few reads outstanding, and
// random traffic of the others on a pool of lines.
class MixedTraffic {
 public:
  MixedTraffic(Environment& env, const std::vector<int>& streamers, uint64_t seed)
      : env_(env), streamers_(streamers), chooser_(seed) {
    TrafficSettings settings;
    settings.pool = MakePool(env, chooser_, 64, 2);
    settings.issue_rate = 0.1;
    for (int host = 0; host < env.Hosts(); ++host) {
      if (std::find(streamers.begin(), streamers.end(), host) == streamers.end()) settings.hosts.push_back(host);
    }
    traffic_ = std::make_unique<RandomTraffic>(env, settings, seed + 1);
    for (size_t i = 0; i < streamers.size(); ++i) next_.push_back(StreamTarget(env) - 32);
  }

  void Install() {
    env_.before_cycle = [this]() { Tick(); };
  }

  void Tick() {
    if (!traffic_->settings.hosts.empty()) traffic_->Tick();
    for (size_t i = 0; i < streamers_.size(); ++i) {
      HostModel& host = env_.Host(streamers_[i]);
      if (host.Departed() || host.Outstanding() >= 4 || !host.CanIssue(dmsc::kReadOnce, next_[i])) continue;
      host.Issue(dmsc::kReadOnce, next_[i]);
      ++next_[i];
    }
  }

 private:
  Environment& env_;
  std::vector<int> streamers_;
  Random chooser_;
  std::unique_ptr<RandomTraffic> traffic_;
  std::vector<uint64_t> next_;
};

// Counters that only prefetches entering the ports and slices move.
bool SameIssueCounts(const PrefetchCounts& before, const PrefetchCounts& after, const char* step) {
  bool same = true;
  for (int counter : {kPfIssued, kPfDropPort, kPfDropRouter, kPfDropSlice, kPfDropOrder, kPfDropOutcome, kPfFilled}) {
    same = same && before[counter] == after[counter];
  }
  return Expect(same, "%s: prefetch counters moved from %s to %s", step, DescribeCounts(before).c_str(),
                DescribeCounts(after).c_str());
}

std::vector<int> AllHosts(const Environment& env) {
  std::vector<int> hosts;
  for (int host = 0; host < env.config.hosts; ++host) hosts.push_back(host);
  return hosts;
}

bool EnableAllHosts(Environment& env) {
  uint32_t low = env.config.hosts >= 32 ? 0xffffffffu : (1u << env.config.hosts) - 1;
  uint32_t high =
      env.config.hosts > 32 ? (env.config.hosts >= 64 ? 0xffffffffu : (1u << (env.config.hosts - 32)) - 1) : 0;
  return env.ApbWrite(DMSC_HOST_ENABLE_LO, low) && (env.config.hosts <= 32 || env.ApbWrite(DMSC_HOST_ENABLE_HI, high));
}

}  // namespace

// ENABLE AND CONFIGURATION UNDER TRAFFIC
// A stream read one line at a time gives exact candidates. Degree 4 then 1 asks for lines
// 3 to 8 over reads 0 to 4. Distance 2 then asks nothing at reads 5 and 6 (ahead 3 and 2)
// and one line at reads 7 and 8. A region write clears the entry, so reads 9 and 10 train
// again and read 11 asks for line 12.
TB_TEST(prefetch_enable_change) {
  env.watchdog_bound = 30000;
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  uint64_t base = StreamTarget(env) - 32;
  bool ok = SetPrefetchConfig(env, 0, 4, 16) && bench.Begin() && ReadStream(env, kStreamer, base, base + 2);
  ok = ok && SetPrefetchShape(env, 1, 16) && ReadStream(env, kStreamer, base + 3, base + 4);
  ok = ok && bench.End("degree 4 then 1", Counts({{kPfIssued, 6}, {kPfFilled, 6}, {kPfUseful, 2}}));
  for (uint64_t la = base + 5; la <= base + 8; ++la)
    ok = ok && bench.ExpectState(la, dmsc::kCachePrefetched, "degree change");

  ok = ok && bench.Begin() && SetPrefetchShape(env, 1, 2) && ReadStream(env, kStreamer, base + 5, base + 6);
  ok = ok && bench.End("distance 2, ahead 3 and 2", Counts({{kPfUseful, 2}}));
  ok = ok && bench.Begin() && ReadStream(env, kStreamer, base + 7, base + 8);
  ok = ok && bench.End("distance 2, ahead 1", Counts({{kPfIssued, 2}, {kPfFilled, 2}, {kPfUseful, 2}}));

  ok = ok && bench.Begin() && SetPrefetchConfig(env, 0, 1, 2) && ReadStream(env, kStreamer, base + 9, base + 10);
  ok = ok && bench.End("after a region write", Counts({{kPfUseful, 2}}));
  ok = ok && bench.Begin() && ReadStream(env, kStreamer, base + 11, base + 11);
  ok = ok && bench.End("stream confirmed again", Counts({{kPfIssued, 1}, {kPfFilled, 1}}));

  // Enables, degree, distance and region change at random under mixed traffic
  Random chooser(env.options.seed * 13 + 5);
  std::vector<int> streamers = {0, 1 % env.Hosts()};
  MixedTraffic traffic(env, streamers, env.options.seed + 61);
  traffic.Install();
  for (int change = 0; change < 16 && ok; ++change) {
    env.Run(150 + chooser.Below(150));
    std::vector<int> enabled;
    for (int host = 0; host < env.Hosts(); ++host) {
      if (chooser.Chance(0.5)) enabled.push_back(host);
    }
    ok = SetPrefetchEnable(env, enabled);
    if (ok && chooser.Chance(0.3)) {
      ok = SetPrefetchShape(env, chooser.Range(1, 4), chooser.Range(1, 32));
    } else if (ok && chooser.Chance(0.2)) {
      ok = SetPrefetchConfig(env, chooser.Range(0, 3), chooser.Range(1, 4), chooser.Range(1, 32));
    }
  }

  // With every bit clear nothing more enters a port, once the last prefetches have left
  ok = ok && SetPrefetchEnable(env, {});
  env.Run(200);
  PrefetchCounts before;
  PrefetchCounts after;
  ok = ok && ReadPrefetchCounts(env, &before);
  env.Run(1000);
  ok = ok && ReadPrefetchCounts(env, &after) && SameIssueCounts(before, after, "traffic with every enable clear");
  env.before_cycle = nullptr;
  ok = ok && Settle(env, 60000) && ReadPrefetchCounts(env, &after);
  ok = ok && CheckIdentities(bench.faults, after, 0, "enables changed under traffic");
  return ok && env.Quiesce(5000);
}

// Host 0 streams with prefetching while the other hosts keep every slice's demand
// queue busy with hits, so its prefetches age out at the port and in the router. Its
// removal must end, and nothing of it enters the router afterwards.
TB_TEST(prefetch_removal_saturated) {
  env.watchdog_bound = 60000;
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  PrefetchBench bench(env);
  MaintenanceDriver maint(env);
  HostModel& gone = env.Host(kStreamer);
  for (int host = 1; host < env.Hosts(); ++host) {
    for (int channel = 0; channel < 3; ++channel) env.Host(host).settings.egress_credits[channel] = 32;
  }

  // Cached lines for the other hosts to hit, in as many slices as they can keep busy at one
  // request per host and cycle, which is every slice but on the sixteen-slice build
  const int busy_slices = std::min(env.config.slices, env.Hosts() - 1);
  std::vector<uint64_t> hot;
  std::vector<int> per_slice(env.config.slices, 0);
  while (static_cast<int>(hot.size()) < 16 * busy_slices) {
    uint64_t la = FreshLine(env);
    int slice = env.SliceOf(la);
    if (slice >= busy_slices || per_slice[slice] >= 16) continue;
    hot.push_back(la);
    ++per_slice[slice];
  }
  bool ok = SetPrefetchConfig(env, 0, 4, 32);
  for (size_t i = 0; i < hot.size() && ok; ++i) {
    ok = Request(env, 1 + static_cast<int>(i % static_cast<size_t>(env.Hosts() - 1)), dmsc::kReadOnce, hot[i]) >= 0;
  }
  ok = ok && Settle(env) && bench.Begin();

  uint64_t next = StreamTarget(env) - 32;
  bool streaming = true;
  Random chooser(env.options.seed * 17 + 3);
  env.before_cycle = [&]() {
    for (int host = 1; host < env.Hosts(); ++host) {
      HostModel& model = env.Host(host);
      for (int tries = 0; tries < 4 && model.Outstanding() < 24; ++tries) {
        uint64_t la = hot[chooser.Below(hot.size())];
        if (model.CanIssue(dmsc::kReadOnce, la)) model.Issue(dmsc::kReadOnce, la);
      }
    }
    if (streaming && gone.Outstanding() < 8 && gone.CanIssue(dmsc::kReadOnce, next))
      gone.Issue(dmsc::kReadOnce, next++);
  };
  env.Run(1500);

  // Removal while the load goes on
  streaming = false;
  env.Run(40);
  Departure departure = gone.Depart();
  ApplyDeparture(env, kStreamer, departure);
  ok = ok && maint.Start(DMSC_MAINT_OP_REMOVE_HOST, kStreamer);
  gone.Fence(maint.FenceCycle());
  uint64_t start = maint.start_cycle;
  ok = ok && maint.WaitDone(8 * static_cast<uint64_t>(env.config.dir_sets) + 40000, "removal of a streaming host");
  Report::Get().Metric("prefetch_removal_saturated_" + env.config.name, static_cast<double>(maint.done_cycle - start),
                       "cycles");
  PrefetchCounts removed;
  PrefetchCounts later;
  ok = ok && ReadPrefetchCounts(env, &removed);
  env.Run(500);
  ok = ok && ReadPrefetchCounts(env, &later);
  env.before_cycle = nullptr;

  ok = ok && Expect(removed[kPfIssued] == later[kPfIssued] && removed[kPfDropPort] == later[kPfDropPort],
                    "the removed host's port moved its prefetch counters after the removal: %s, then %s",
                    DescribeCounts(removed).c_str(), DescribeCounts(later).c_str());
  PrefetchCounts moved;
  ok = ok && bench.Moved(&moved) && bench.Identities("removal of a streaming host");
  ok = ok &&
       Expect(moved[kPfDropPort] > 0 && moved[kPfDropRouter] > 0,
              "saturated slices aged no prefetch out at the port or the router: %s", DescribeCounts(moved).c_str());

  // The host comes back
  ok = ok && EnableAllHosts(env);
  gone.Rejoin(env.Cycle());
  ok = ok && env.RunUntil([&gone]() { return gone.InitialCreditsReceived(); }, 200, "credits of the rejoined host");
  ok = ok && Do(env, kStreamer, dmsc::kReadOnce, FreshLine(env), 2000);
  return ok && env.Quiesce(5000);
}

// A reset in mid-traffic with prefetching on returns the enables, the configuration and
// the counters to their reset values, and the block then runs as without prefetching.
TB_TEST(prefetch_reset) {
  env.watchdog_bound = 30000;
  env.options.check_reset_outputs = true;
  if (!PrefetchBringUp(env, AllHosts(env))) return false;
  Random chooser(env.options.seed * 19 + 7);
  bool ok = SetPrefetchConfig(env, 1, 3, 24);
  std::vector<int> streamers = {0, 1 % env.Hosts()};
  MixedTraffic traffic(env, streamers, env.options.seed + 71);
  traffic.Install();
  env.Run(1500 + chooser.Below(500));
  PrefetchCounts running;
  ok = ok && ReadPrefetchCounts(env, &running);
  ok = ok && Expect(running[kPfIssued] > 0, "no prefetch issued before the reset");
  env.before_cycle = nullptr;
  env.ResetBlock(4 + static_cast<int>(chooser.Below(4)));
  ok = ok && env.WaitForCredits(InitBound(env.config));

  uint32_t low = 1;
  uint32_t high = 1;
  uint32_t config = 0;
  ok = ok && env.ApbRead(DMSC_PREFETCH_ENABLE_LO, &low) && env.ApbRead(DMSC_PREFETCH_ENABLE_HI, &high) &&
       env.ApbRead(DMSC_PREFETCH_CONFIG, &config);
  ok = ok && Expect(low == 0 && high == 0 && config == DMSC_PF_CONFIG_RESET,
                    "after reset PREFETCH_ENABLE reads 0x%08x 0x%08x and PREFETCH_CONFIG 0x%08x", low, high, config);
  FaultInjector faults(env.config);
  PrefetchCounts zero;
  PrefetchCounts counts;
  ok = ok && ReadPrefetchCounts(env, &counts) && ExpectCounts(counts, zero, "after reset");
  ok = ok && Expect(faults.CountCacheState(dmsc::kCachePrefetched) == 0, "PREFETCHED lines left after reset");

  // Streams with every enable clear move no prefetch counter
  MixedTraffic after(env, streamers, env.options.seed + 73);
  after.Install();
  env.Run(1500);
  env.before_cycle = nullptr;
  ok = ok && Settle(env, 60000) && ReadPrefetchCounts(env, &counts) && ExpectCounts(counts, zero, "reset values");

  // And prefetching works again once enabled
  uint64_t la = StreamTarget(env);
  ok = ok && SetPrefetchConfig(env, 0, 1, 1) && SetPrefetchEnable(env, {kStreamer}) && TrainAndWait(env, kStreamer, la);
  ok = ok && Settle(env) && ReadPrefetchCounts(env, &counts);
  ok = ok && ExpectCounts(counts, Counts({{kPfIssued, 1}, {kPfFilled, 1}}), "first prefetch after the reset");
  return ok && env.Quiesce(5000);
}

// The host's class is written at every offset from the third training read, and
// the prefetch is charged one line to the class its offer took, which must move from the
// new class to the old one exactly once as the write moves later. A throttle pulse of the
// old class then lands at every offset and must not lose or double the charge.
TB_TEST(prefetch_class_change) {
  if (!PrefetchBringUp(env, {kStreamer})) return false;
  ClassModel& model = env.scoreboard.classes;
  FaultInjector faults(env.config);
  const int old_class = model.ClassOf(kStreamer);
  const int new_class = model.ClassOf(2);
  const int warmer = 1;
  const int pulser = 3;
  const int pulser_class = model.ClassOf(pulser);
  bool ok = Expect(old_class != new_class, "hosts 0 and 2 share class %d", old_class) &&
            SetHostClassTo(env, pulser, old_class);

  int switches = 0;
  bool charged_old = false;
  for (int pulse = 0; pulse < 2 && ok; ++pulse) {
    for (int offset = -4; offset <= 16 && ok; ++offset) {
      std::string step = std::string(pulse ? "class write and throttle pulse" : "class write") + " at offset " +
                         std::to_string(offset);
      uint64_t la = StreamTarget(env);
      ok = SetHostClassTo(env, kStreamer, old_class);
      for (uint64_t line = la - 3; line < la && ok; ++line) ok = Do(env, warmer, dmsc::kReadOnce, line);
      ok = ok && Settle(env);
      uint64_t old_before = 0;
      uint64_t new_before = 0;
      ok = ok && env.ReadCounter(ClassLinesAddress(old_class), &old_before) &&
           env.ReadCounter(ClassLinesAddress(new_class), &new_before);

      // The write's access phase is the cycle before ApbWrite returns
      if (pulse) ok = ok && env.ApbWrite(BandwidthAddress(old_class), BandwidthWord(true, kRateOne, 0));
      if (offset < 0) {
        ok = ok && SetHostClassTo(env, kStreamer, new_class);
        env.Run(static_cast<uint64_t>(-offset));
      }
      int third = Train(env, kStreamer, la);
      ok = ok && env.RunUntil([&env, third]() { return env.Host(kStreamer).SendCycle(third) != 0; }, 2000,
                              "third training read sent");
      if (offset >= 0) {
        env.Run(static_cast<uint64_t>(offset));
        if (pulse) Request(env, pulser, dmsc::kReadOnce, FreshLine(env));
        ok = ok && SetHostClassTo(env, kStreamer, new_class);
      }
      ok = ok && WaitDone(env, kStreamer, third) && Settle(env);
      if (pulse) ok = ok && env.ApbWrite(BandwidthAddress(old_class), BandwidthWord(false, kRateOne, 64));

      uint64_t old_after = 0;
      uint64_t new_after = 0;
      ok = ok && env.ReadCounter(ClassLinesAddress(old_class), &old_after) &&
           env.ReadCounter(ClassLinesAddress(new_class), &new_after);
      uint64_t pulsed = pulse && offset >= 0 ? 1 : 0;
      uint64_t to_old = old_after - old_before - pulsed;
      uint64_t to_new = new_after - new_before;
      PrefetchCounts counts;
      ok = ok && ReadPrefetchCounts(env, &counts) && CheckIdentities(faults, counts, 0, step.c_str());
      ok = ok && Expect(to_old + to_new == 1,
                        "%s: prefetch charged %" PRIu64 " lines to the old class and %" PRIu64
                        " to the new one, expected one line",
                        step.c_str(), to_old, to_new);
      if (pulse == 0 && to_old == 1 && !charged_old) {
        charged_old = true;
        ++switches;
        Report::Get().Metric("prefetch_class_switch_offset_" + env.config.name, offset, "cycles");
      }
      if (pulse == 0) {
        ok = ok && Expect(!(charged_old && to_new == 1),
                          "%s: charged to the new class after a later offset took the"
                          " old one",
                          step.c_str());
      }
    }
  }
  ok = ok && Expect(switches == 1, "no class write offset left the prefetch with the old class");
  return ok && SetHostClassTo(env, kStreamer, old_class) && SetHostClassTo(env, pulser, pulser_class) &&
         env.Quiesce(5000);
}

}  // namespace tb
