#include <algorithm>
#include <cinttypes>

#include "maintenance.h"
#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

int HostAt(const Environment& env, int index) { return index % env.config.hosts; }

// Lines of each maintenance test sit apart from FreshLine's region.
uint64_t RangeBase(Environment& env) { return 0x10000000ull + ((env.random.Next() & 0xfffff) << 8); }

int WriteLine(Environment& env, int host, uint64_t la, uint64_t mask) {
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  int rid = env.Host(host).IssueWrite(la, bytes, mask);
  if (rid < 0) TB_ERROR("host %d could not issue WriteNoSnoop of line %" PRIx64, host, la);
  return rid;
}

// One line in each state a range command meets.
struct RangeLines {
  std::vector<uint64_t> all;
  std::vector<uint64_t> cached;
  uint64_t dirty_in_host = 0;
  uint64_t dirty_in_cache = 0;
  std::vector<uint64_t> outside;
};

bool PrepareRange(Environment& env, uint64_t base, RangeLines* lines) {
  int a = HostAt(env, 0);
  int b = HostAt(env, 1);
  uint64_t partial_mask = 0x00ff00ff0000ffffull;
  lines->dirty_in_host = base + 1;
  lines->dirty_in_cache = base + 3;
  bool ok = Do(env, a, dmsc::kReadOwn, base + 1) && StoreRandom(env, a, base + 1);
  ok = ok && Do(env, b, dmsc::kReadOwn, base + 2);
  ok = ok && Do(env, a, dmsc::kReadOwn, base + 3) && StoreRandom(env, a, base + 3) && Do(env, a, dmsc::kWriteBack, base + 3);
  ok = ok && Do(env, a, dmsc::kReadShared, base + 4) && Do(env, b, dmsc::kReadShared, base + 4);
  ok = ok && Do(env, a, dmsc::kReadShared, base + 5) && WaitDone(env, b, WriteLine(env, b, base + 5, partial_mask));
  ok = ok && WaitDone(env, a, WriteLine(env, a, base + 6, partial_mask));
  ok = ok && Do(env, a, dmsc::kReadOwn, base + 7) && StoreRandom(env, a, base + 7) && Do(env, b, dmsc::kReadShared, base + 7);
  ok = ok && Do(env, b, dmsc::kReadOnce, base + 8);
  lines->all = {base, base + 1, base + 2, base + 3, base + 4, base + 5, base + 6, base + 7, base + 8, base + 47};
  lines->cached = {base + 1, base + 2, base + 3, base + 4, base + 5, base + 7, base + 8};

  // Dirty copies on both sides of the range
  lines->outside = {base - 1, base + 48};
  for (uint64_t la : lines->outside) ok = ok && Do(env, a, dmsc::kReadOwn, la) && StoreRandom(env, a, la);
  return ok && env.Quiesce(5000);
}

bool MemoryMatchesModel(Environment& env, const std::vector<uint64_t>& lines, const char* when) {
  bool ok = true;
  for (uint64_t la : lines) {
    LineValue memory = env.store.Read(la);
    const LineValue& model = env.scoreboard.model.Value(la);
    ok = Expect(SameLine(memory, model), "%s: memory holds line %" PRIx64 " as %s, the last write is %s", when, la,
                DescribeLine(memory).c_str(), DescribeLine(model).c_str()) && ok;
  }
  return ok;
}

bool NoUniqueCopy(Environment& env, const std::vector<uint64_t>& lines, bool any_copy, const char* when) {
  bool ok = true;
  for (int host = 0; host < env.Hosts(); ++host) {
    for (uint64_t la : lines) {
      LineState state = env.Host(host).State(la);
      bool bad = any_copy ? state != LineState::kI : state == LineState::kUC || state == LineState::kUD;
      ok = Expect(!bad, "%s: host %d still holds line %" PRIx64 " in %s", when, host, la, LineStateName(state)) && ok;
    }
  }
  return ok;
}

bool CheckEnd(Environment& env, MaintenanceDriver& maint, bool write_error, const char* what) {
  uint32_t irq = 0;
  uint32_t status = 0;
  bool ok = env.ApbRead(DMSC_IRQ_STATUS, &irq) && env.ApbRead(DMSC_STATUS, &status);
  ok = ok && Expect(((maint.last_status & DMSC_MAINT_STATUS_WRITE_ERROR) != 0) == write_error,
                    "%s: MAINT_STATUS 0x%x, write error expected %d", what, maint.last_status, write_error);
  ok = ok && Expect((maint.last_status & ~7u) == 0, "%s: MAINT_STATUS reserved bits set, 0x%x", what, maint.last_status);
  ok = ok && Expect((irq & DMSC_IRQ_MAINT_DONE) != 0, "%s: IRQ_STATUS 0x%x lacks maintenance done", what, irq);
  ok = ok && Expect((status & DMSC_STATUS_MAINT_BUSY) == 0, "%s: STATUS 0x%x still busy", what, status);
  return ok && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_MAINT_DONE);
}

bool ExpectBusy(Environment& env, const char* what) {
  uint32_t status = 0;
  return env.ApbRead(DMSC_MAINT_STATUS, &status) &&
         Expect((status & DMSC_MAINT_STATUS_BUSY) && !(status & DMSC_MAINT_STATUS_DONE),
                "%s: MAINT_STATUS 0x%x right after the command, expected busy", what, status);
}

}  // namespace

// FLUSH RANGE
TB_TEST(flush_range) {
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  AxiLog axi;
  axi.Attach(env);
  uint64_t base = RangeBase(env);
  LineRange range{base, base + 47};
  RangeLines lines;
  bool ok = PrepareRange(env, base, &lines);

  // Flush with nothing else running
  ok = ok && maint.Command(DMSC_MAINT_OP_FLUSH_RANGE, range) && ExpectBusy(env, "flush");
  ok = ok && maint.WaitDone(WalkLimit(env), "flush range") && CheckEnd(env, maint, false, "flush");
  ok = ok && MemoryMatchesModel(env, lines.all, "after flush");
  ok = ok && NoUniqueCopy(env, lines.all, false, "after flush");
  for (uint64_t la : lines.outside) {
    ok = ok && Expect(env.Host(0).State(la) == LineState::kUD, "flush took line %" PRIx64 " outside its range from its owner", la);
  }

  // Flushed lines stay cached and clean: a second flush writes nothing and reads hit.
  axi.Clear();
  ok = ok && maint.Run(DMSC_MAINT_OP_FLUSH_RANGE, range, WalkLimit(env), "second flush");
  for (uint64_t la : lines.all) {
    ok = ok && Expect(axi.Writes(la) == 0, "second flush wrote clean line %" PRIx64 " again", la);
  }
  for (uint64_t la : lines.cached) {
    ok = ok && Do(env, HostAt(env, 2), dmsc::kReadOnce, la) &&
         Expect(axi.Reads(la) == 0, "line %" PRIx64 " left the cache on a flush", la);
  }

  // A directory eviction's dirty data still on its way when the flush starts
  int owner = HostAt(env, 0);
  int reader = HostAt(env, 1);
  // Offset 26 shares a directory set with no line above, even with 32 sets
  uint64_t anchor = base + 26;
  std::vector<uint64_t> set_lines = {anchor};
  for (uint64_t la : SameDirectorySet(env, anchor, env.config.dir_ways)) set_lines.push_back(la);
  LineRange set_range{anchor, set_lines.back()};
  for (size_t i = 0; i + 1 < set_lines.size() && ok; ++i) {
    ok = Do(env, owner, dmsc::kReadOwn, set_lines[i]) && StoreRandom(env, owner, set_lines[i]);
  }
  ok = ok && env.Quiesce(5000) && maint.SetRange(set_range);
  env.Host(owner).settings.snoop_delay_min = env.Host(owner).settings.snoop_delay_max = 600;
  bool evicting = false;
  env.Host(owner).on_snoop = [&](int, const SnpMsg& msg) {
    if (msg.op == dmsc::kSnpInv && set_range.Contains(msg.la)) evicting = true;
  };
  int read = Request(env, reader, dmsc::kReadShared, set_lines.back());
  ok = ok && env.RunUntil([&]() { return evicting; }, 5000, "back-invalidation of a full directory set");
  env.Host(owner).on_snoop = nullptr;
  ok = ok && maint.Start(DMSC_MAINT_OP_FLUSH_RANGE) && maint.WaitDone(WalkLimit(env) + 600 * set_lines.size(), "flush behind an eviction");
  ok = ok && MemoryMatchesModel(env, set_lines, "flush started while eviction data was on its way");
  ok = ok && WaitDone(env, reader, read) && CheckEnd(env, maint, false, "flush behind an eviction");
  env.Host(owner).settings.snoop_delay_min = env.Host(owner).settings.snoop_delay_max = 0;
  ok = ok && NoUniqueCopy(env, set_lines, false, "after the flush behind an eviction");

  // A memory write error during the flush shows in MAINT_STATUS and the log
  uint64_t failing = base + 0x20;
  MemoryPort& port = env.Port(env.PortOf(failing));
  port.write_errors[failing] = dmsc::kAxiSlvErr;
  port.on_write_error = [&](uint64_t la, uint32_t) {
    if (la == failing) env.scoreboard.model.PoisonAll(failing);
  };
  ok = ok && Do(env, owner, dmsc::kReadOwn, failing) && StoreRandom(env, owner, failing);
  ok = ok && Do(env, owner, dmsc::kWriteBack, failing) && env.Quiesce(5000);
  ok = ok && maint.Run(DMSC_MAINT_OP_FLUSH_RANGE, {failing, failing + 1}, WalkLimit(env), "flush with a write error");
  ok = ok && CheckEnd(env, maint, true, "flush with a write error");
  ErrorRecord record;
  ok = ok && ReadErrorRecord(env, false, &record);
  ok = ok && Expect(record.Type() == DMSC_ERR_MEMORY_WRITE && record.address == failing,
                    "last error record type %u line %" PRIx64 ", expected a memory write error at %" PRIx64,
                    record.Type(), record.address, failing);
  ok = ok && Do(env, reader, dmsc::kReadOnce, failing);
  port.on_write_error = nullptr;
  port.write_errors.clear();

  // The next command starts with the error bit clear, and a release ends at once
  ok = ok && maint.Run(DMSC_MAINT_OP_RELEASE_FAILED, range, 100, "release failed writes");
  ok = ok && CheckEnd(env, maint, false, "release failed writes");
  ok = ok && Expect(maint.done_cycle <= maint.start_cycle + 4, "release ended %" PRIu64 " cycles after its command",
                    maint.done_cycle - maint.start_cycle);
  axi.Detach(env);
  return ok && env.Quiesce(20000);
}

// INVALIDATE RANGE
TB_TEST(invalidate_range) {
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  AxiLog axi;
  axi.Attach(env);
  uint64_t base = RangeBase(env);
  LineRange range{base, base + 47};
  RangeLines lines;
  bool ok = PrepareRange(env, base, &lines);

  // Exact outcome with no other request
  ok = ok && env.ApbWrite(DMSC_COUNTER_CONTROL, DMSC_COUNTER_CONTROL_CLEAR);
  ok = ok && maint.Command(DMSC_MAINT_OP_INVALIDATE_RANGE, range) && ExpectBusy(env, "invalidate");
  ok = ok && maint.WaitDone(WalkLimit(env), "invalidate range") && CheckEnd(env, maint, false, "invalidate");
  ok = ok && NoUniqueCopy(env, lines.all, true, "after invalidate");
  ok = ok && MemoryMatchesModel(env, lines.all, "after invalidate");
  for (uint64_t la : lines.outside) {
    ok = ok && Expect(env.Host(0).State(la) == LineState::kUD, "invalidate took line %" PRIx64 " outside its range", la);
  }
  env.Run(4);
  uint64_t hits = 0;
  uint64_t misses = 0;
  uint64_t evictions = 0;
  ok = ok && env.ReadCounter(DMSC_HITS_LO, &hits) && env.ReadCounter(DMSC_MISSES_LO, &misses) &&
       env.ReadCounter(DMSC_EVICTIONS_LO, &evictions);
  ok = ok && Expect(hits == 0 && misses == 0, "invalidate counted %" PRIu64 " hits and %" PRIu64 " misses", hits, misses);
  ok = ok && Expect(evictions == lines.cached.size(), "EVICTIONS %" PRIu64 " after invalidating %zu cached lines",
                    evictions, lines.cached.size());

  // Every line of the range now misses
  axi.Clear();
  for (uint64_t la : lines.all) {
    ok = ok && Do(env, HostAt(env, 2), dmsc::kReadOnce, la) &&
         Expect(axi.Reads(la) == 1, "read of line %" PRIx64 " after invalidate made %d memory reads", la, axi.Reads(la));
  }
  axi.Detach(env);
  if (!(ok && env.Quiesce(5000))) return false;

  // Heavy traffic into full directory sets. Every slice walks its DIR_SETS directory sets
  // and then its CACHE_SETS cache sets in parallel with the others, one scan pass per set.
  // We allow four cycles per pass for the pipeline share left to maintenance under load.
  // Each line of the range then needs one action, taken MAINT_TRACKERS at a time, and each
  // action waits for the line's chain: at most one blocking request per host plus its own
  // snoop (40 cycles at most here) and memory write (60 + 120 cycles plus load), so 400
  // cycles. Between the walks the engine waits for the trackers busy at that point, each
  // a request bounded by the watchdog of this test.
  Random chooser(env.options.seed * 13 + 5);
  env.SetBackpressure(chooser);
  env.scoreboard.keep_completions = true;
  std::vector<uint64_t> pool;
  uint64_t traffic_base = RangeBase(env) + 0x100;
  for (int group = 0; group < 3; ++group) {
    uint64_t anchor = traffic_base + static_cast<uint64_t>(group) * 3;
    pool.push_back(anchor);
    for (uint64_t la : SameDirectorySet(env, anchor, 2 * env.config.dir_ways)) pool.push_back(la);
  }
  std::sort(pool.begin(), pool.end());
  LineRange busy_range{pool.front(), pool.back()};
  TrafficSettings settings;
  settings.pool = pool;
  settings.issue_rate = 0.4;
  settings.store_rate = 0.2;
  settings.max_outstanding = 8;
  RandomTraffic traffic(env, settings, env.options.seed + 17);
  env.watchdog_bound = 30000;
  uint64_t per_line = 400;
  uint64_t actions = (pool.size() + env.config.maint_trackers - 1) / env.config.maint_trackers;
  uint64_t bound = 4 * static_cast<uint64_t>(env.config.dir_sets + env.config.cache_sets) + actions * per_line +
                   env.watchdog_bound;
  ValueHistory history;
  history.Attach(env);
  traffic.Install();
  env.Run(3000);
  ok = ok && maint.SetRange(busy_range);
  history.Open(env, pool);
  ok = ok && maint.Start(DMSC_MAINT_OP_INVALIDATE_RANGE) && maint.WaitDone(bound, "invalidate range under traffic");
  uint64_t elapsed = maint.done_cycle - maint.start_cycle;
  TB_INFO("invalidate under traffic took %" PRIu64 " cycles against a bound of %" PRIu64, elapsed, bound);
  ok = ok && Expect(elapsed <= bound, "invalidate under traffic took %" PRIu64 " cycles, bound %" PRIu64, elapsed, bound);

  // A copy left behind must have been granted after the command
  for (int host = 0; host < env.Hosts() && ok; ++host) {
    for (uint64_t la : env.Host(host).HeldLines()) {
      if (!busy_range.Contains(la) || env.Host(host).Busy(la)) continue;
      uint64_t granted = LastGrant(env, host, la);
      ok = Expect(granted > maint.start_cycle, "host %d kept line %" PRIx64 " granted at %" PRIu64
                  " across an invalidate written at %" PRIu64, host, la, granted, maint.start_cycle) && ok;
    }
  }
  std::string seen;
  for (uint64_t la : pool) {
    ok = ok && Expect(history.MemoryHoldsOne(env, la, &seen), "memory after invalidate under traffic, line %" PRIx64 ": %s",
                      la, seen.c_str());
  }
  env.before_cycle = nullptr;
  history.Detach(env);
  ok = ok && env.Quiesce(60000);
  std::vector<int> everyone;
  for (int host = 0; host < env.Hosts(); ++host) everyone.push_back(host);
  for (size_t i = 0; i < pool.size() && ok; ++i) ok = ReadOnceBy(env, everyone, i, pool[i]);
  return ok && env.Quiesce(20000);
}

// MAINTENANCE IN THE RANDOM SUITE
TB_TEST(random_maint) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  Random chooser(env.options.seed * 7 + 3);
  env.SetBackpressure(chooser);
  env.scoreboard.keep_completions = true;
  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, 96, 2);
  settings.issue_rate = 0.15;
  RandomTraffic traffic(env, settings, env.options.seed);
  MaintenanceDriver maint(env);
  ValueHistory history;
  history.Attach(env);
  traffic.Install();
  const std::vector<uint64_t>& pool = settings.pool;
  uint64_t rounds = env.config.hosts >= 16 ? 4 : 8;
  bool ok = true;
  static const uint32_t kOps[] = {DMSC_MAINT_OP_FLUSH_RANGE, DMSC_MAINT_OP_INVALIDATE_RANGE,
                                  DMSC_MAINT_OP_DIRECTORY_SCRUB, DMSC_MAINT_OP_RELEASE_FAILED};
  static const char* const kNames[] = {"flush", "invalidate", "scrub", "release"};
  for (uint64_t round = 0; round < rounds && ok; ++round) {
    env.Run(800 + chooser.Below(800));
    int pick = round < 2 ? static_cast<int>(round) : static_cast<int>(chooser.Below(4));
    size_t first = chooser.Below(pool.size());
    size_t last = std::min(pool.size() - 1, first + chooser.Below(pool.size() / 2));
    LineRange range{pool[first], pool[last]};
    std::vector<uint64_t> covered(pool.begin() + static_cast<long>(first), pool.begin() + static_cast<long>(last) + 1);
    ok = maint.SetRange(range);
    history.Open(env, covered);
    for (uint64_t la : covered) env.scoreboard.model.Order(la, -1, dmsc::kReadOnce, kNames[pick], env.Cycle());
    ok = ok && maint.Start(kOps[pick]) && maint.WaitDone(WalkLimit(env), kNames[pick]);
    ok = ok && Expect(!(maint.last_status & DMSC_MAINT_STATUS_WRITE_ERROR), "%s reported a write error", kNames[pick]);
    if (!ok || pick > 1) continue;

    // Memory holds each line's value at the operation or later, and no copy
    // older than the command survives it.
    std::string seen;
    for (uint64_t la : covered) {
      ok = Expect(history.MemoryHoldsOne(env, la, &seen), "%s of %zu lines, line %" PRIx64 ": %s", kNames[pick],
                  covered.size(), la, seen.c_str()) && ok;
    }
    for (int host = 0; host < env.Hosts(); ++host) {
      for (uint64_t la : env.Host(host).HeldLines()) {
        LineState state = env.Host(host).State(la);
        bool checked = pick == 1 || state == LineState::kUC || state == LineState::kUD;
        if (!range.Contains(la) || !checked || env.Host(host).Busy(la)) continue;
        uint64_t granted = LastGrant(env, host, la);
        ok = Expect(granted > maint.start_cycle, "host %d holds line %" PRIx64 " in %s, granted at %" PRIu64
                    " before the %s written at %" PRIu64, host, la, LineStateName(state), granted, kNames[pick],
                    maint.start_cycle) && ok;
      }
    }
  }
  env.before_cycle = nullptr;
  history.Detach(env);
  uint32_t corrected = 0;
  uint32_t uncorrected = 0;
  uint32_t other = 0;
  ok = ok && env.Quiesce(60000);
  std::vector<int> everyone;
  for (int host = 0; host < env.Hosts(); ++host) everyone.push_back(host);
  for (size_t i = 0; i < pool.size() && ok; ++i) ok = ReadOnceBy(env, everyone, i, pool[i]);
  ok = ok && ReadErrorCounts(env, &corrected, &uncorrected, &other);
  ok = ok && Expect(corrected == 0 && uncorrected == 0 && other == 0,
                    "errors logged without a fault: corrected %u uncorrected %u other %u", corrected, uncorrected, other);
  TB_INFO("reads checked %" PRIu64 ", requests completed %" PRIu64, env.scoreboard.reads_checked,
          env.scoreboard.completed);
  return ok && env.Quiesce(20000) && Expect(env.scoreboard.reads_checked > 100, "too few reads checked");
}

// REFUSED COMMANDS
// A command written while another is busy, and an opcode of 0, 6 or 7, change nothing and
// are each logged and counted as a protocol error of the register interface.
TB_TEST(maint_refused) {
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  uint64_t base = RangeBase(env);
  LineRange range{base, base + 47};
  RangeLines lines;
  bool ok = PrepareRange(env, base, &lines);
  ok = ok && env.ApbWrite(DMSC_ERR_CONTROL, DMSC_ERR_CONTROL_CLEAR) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);

  // An invalidate written while a flush is busy
  ok = ok && maint.Command(DMSC_MAINT_OP_FLUSH_RANGE, range) && ExpectBusy(env, "flush");
  ok = ok && maint.Start(DMSC_MAINT_OP_INVALIDATE_RANGE);
  ok = ok && maint.WaitDone(WalkLimit(env), "flush with a refused invalidate") &&
       CheckEnd(env, maint, false, "flush with a refused invalidate");
  ok = ok && MemoryMatchesModel(env, lines.all, "after flush");
  ok = ok && NoUniqueCopy(env, lines.all, false, "after flush");

  // Opcodes that name no command, with the engine idle
  const uint32_t kUnused[] = {0, 6, 7};
  for (uint32_t op : kUnused) {
    uint32_t status = 0;
    ok = ok && maint.Start(op) && maint.Status(&status) &&
         Expect(status == DMSC_MAINT_STATUS_DONE, "MAINT_STATUS 0x%x after opcode %u, expected only done", status, op);
  }

  // One register interface record per refusal
  uint32_t irq = 0;
  uint32_t corrected = 0;
  uint32_t uncorrected = 0;
  uint32_t other = 0;
  ok = ok && ReadErrorCounts(env, &corrected, &uncorrected, &other) &&
       Expect(corrected == 0 && uncorrected == 0 && other == 4,
              "error counts %u corrected, %u uncorrected, %u other, expected 4 other", corrected, uncorrected, other);
  for (bool first : {true, false}) {
    ErrorRecord record;
    ok = ok && ReadErrorRecord(env, first, &record) &&
         Expect(record.Type() == 10 && record.Source() == 0 && record.Set() == 0xFFFF && record.Way() == 0 &&
                    record.address == 0 && record.syndrome == 0,
                "%s record info 0x%08x address %" PRIx64 " syndrome 0x%x, expected the register interface",
                first ? "first" : "last", record.info, record.address, record.syndrome);
  }
  ok = ok && env.ApbRead(DMSC_IRQ_STATUS, &irq) &&
       Expect((irq & DMSC_IRQ_PROTOCOL) != 0 && (irq & (DMSC_IRQ_CORRECTED | DMSC_IRQ_UNCORRECTABLE | DMSC_IRQ_FATAL |
                                                        DMSC_IRQ_MEMORY | DMSC_IRQ_LOG_OVERFLOW)) == 0,
              "IRQ_STATUS 0x%x, expected the protocol error alone", irq);
  ok = ok && env.ApbWrite(DMSC_ERR_CONTROL, DMSC_ERR_CONTROL_CLEAR) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);

  // The engine still takes a command
  ok = ok && maint.Run(DMSC_MAINT_OP_INVALIDATE_RANGE, range, WalkLimit(env), "invalidate after the refusals") &&
       CheckEnd(env, maint, false, "invalidate after the refusals");
  ok = ok && MemoryMatchesModel(env, lines.all, "after invalidate");
  ok = ok && NoUniqueCopy(env, lines.all, true, "after invalidate");
  return ok && env.Quiesce(5000);
}

// RESET DURING A WALK
TB_TEST(maint_reset) {
  env.options.check_reset_outputs = true;
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  Random chooser(env.options.seed * 5 + 9);
  uint64_t base = RangeBase(env);
  RangeLines lines;
  bool ok = PrepareRange(env, base, &lines);

  // Reset part way through the directory walk of an invalidate over every line
  LineRange everything{0, (uint64_t{1} << dmsc::kLineAddrWidth) - 1};
  ok = ok && maint.Command(DMSC_MAINT_OP_INVALIDATE_RANGE, everything) && ExpectBusy(env, "invalidate before reset");
  env.Run(chooser.Below(static_cast<uint64_t>(env.config.dir_sets)));
  ApbResult* first_read = nullptr;
  env.after_reset = [&]() { first_read = env.apb.Read(DMSC_MAINT_STATUS); };
  env.ResetBlock(3 + static_cast<int>(chooser.Below(4)));
  env.after_reset = nullptr;

  // The request goes out in the cycle after the first request credit pulse
  HostModel& host = env.Host(0);
  host.settings = HostSettings();
  int rid = Request(env, 0, dmsc::kReadOwn, lines.dirty_in_host);
  ok = ok && ExpectSentOnFirstCredit(env, 0, rid);
  ok = ok && env.RunUntil([&]() { return first_read->done; }, 100, "MAINT_STATUS read after reset");
  ok = ok && Expect(first_read->data == 0 && !first_read->error, "MAINT_STATUS read 0x%08x in the first cycle after reset",
                    first_read->data);
  ok = ok && WaitDone(env, 0, rid, InitBound(env.config) + 5000) && env.WaitForCredits(InitBound(env.config));
  uint32_t status = 0;
  ok = ok && env.ApbRead(DMSC_STATUS, &status) &&
       Expect((status & DMSC_STATUS_MAINT_BUSY) == 0, "STATUS 0x%x shows maintenance busy after reset", status);

  // The engine takes a new command and finishes it
  ok = ok && StoreRandom(env, 0, lines.dirty_in_host) && env.Quiesce(5000);
  ok = ok && maint.Run(DMSC_MAINT_OP_FLUSH_RANGE, {base, base + 47}, WalkLimit(env), "flush after reset");
  ok = ok && CheckEnd(env, maint, false, "flush after reset");
  ok = ok && MemoryMatchesModel(env, lines.all, "flush after reset");
  for (uint64_t la : lines.all) ok = ok && Do(env, HostAt(env, 1), dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

}  // namespace tb
