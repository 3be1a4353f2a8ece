#include <algorithm>
#include <cinttypes>
#include <cstring>
#include <vector>

#include "directory_view.h"
#include "fault_inject.h"
#include "maintenance.h"
#include "tests.h"

namespace tb {
namespace {

constexpr int kForever = 1000000000;

bool Contains(const std::vector<uint64_t>& lines, uint64_t la) {
  return std::find(lines.begin(), lines.end(), la) != lines.end();
}

bool Remove(Environment& env, MaintenanceDriver& maint, int host) {
  bool ok = maint.Start(DMSC_MAINT_OP_REMOVE_HOST, host);
  env.Host(host).Fence(maint.FenceCycle());
  ok = ok && maint.WaitDone(8 * static_cast<uint64_t>(env.config.dir_sets) + 40000, "host removal");
  return ok && Expect(!(maint.last_status & DMSC_MAINT_STATUS_WRITE_ERROR), "removal reported a write error");
}

bool Rejoin(Environment& env, int host) {
  bool ok = env.ApbWrite(host < 32 ? DMSC_HOST_ENABLE_LO : DMSC_HOST_ENABLE_HI, 0xffffffffu);
  env.Host(host).Rejoin(env.Cycle());
  env.Host(host).settings = HostSettings();
  return ok && env.RunUntil([&env, host]() { return env.Host(host).CreditsFull(); }, 200,
                            "initial credits of the re-enabled host");
}

bool NoErrorsLogged(Environment& env) {
  uint32_t counts[3] = {0, 0, 0};
  return ReadErrorCounts(env, &counts[0], &counts[1], &counts[2]) &&
         Expect(counts[0] + counts[1] + counts[2] == 0, "removal logged errors: %u %u %u", counts[0], counts[1],
                counts[2]);
}

std::vector<int> Others(const Environment& env, int removed) {
  std::vector<int> others;
  for (int host = 0; host < env.Hosts(); ++host) {
    if (host != removed) others.push_back(host);
  }
  return others;
}

uint64_t WordOf(const LineValue& value, int word) {
  uint64_t bits = 0;
  std::memcpy(&bits, value.bytes + 8 * word, 8);
  return bits;
}

// Every word poisoned and zero, as a read of a line whose data never arrived must return
bool ExpectPoisonedZero(const LineValue& seen, const char* what) {
  int word = 0;
  while (word < 8 && WordOf(seen, word) == 0) ++word;
  if (word == 8) {
    return Expect(seen.poison == 0xff, "%s: poison %02x, expected ff with every word zero", what, seen.poison);
  }
  return Expect(false, "%s: poison %02x, word %d holds %016" PRIx64 ", expected poison ff with every word zero", what,
                seen.poison, word, WordOf(seen, word));
}

}  // namespace

// CompAck OWED BY A REMOVED HOST
// A ReadOwn whose CompAck the removed host still owes counts as exclusive ownership: the
// line is poisoned and its entry goes to I, whether the host wrote the line or not and
// whether its data came from another owner, the cache or memory. A request chained behind
// it reads the poison. A ReadShared owing its CompAck completes and leaves the line as it was.
TB_TEST(removal_owed_compack) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  const int removed = 1;
  std::vector<int> others = Others(env, removed);
  const int a = others[0];
  const int b = others[others.size() > 1 ? 1 : 0];
  HostModel& gone = env.Host(removed);
  const uint64_t from_owner = FreshLine(env);   // dirty at another host, written after the data
  const uint64_t from_memory = FreshLine(env);  // a miss, not written
  const uint64_t chained = FreshLine(env);      // written, another host's read waits behind it
  const uint64_t from_cache = FreshLine(env);   // clean in the cache, not written
  const uint64_t shared = FreshLine(env);       // ReadShared owing its CompAck
  const std::vector<uint64_t> owed = {from_owner, from_memory, chained, from_cache};

  bool ok = Do(env, a, dmsc::kReadOwn, from_owner) && StoreRandom(env, a, from_owner);
  ok = ok && Do(env, a, dmsc::kReadOnce, from_cache) && Do(env, a, dmsc::kReadShared, shared);
  if (!(ok && env.Quiesce(5000))) return false;

  // The host takes every line and never acknowledges
  gone.settings.ack_delay_min = gone.settings.ack_delay_max = kForever;
  for (uint64_t la : owed) Request(env, removed, dmsc::kReadOwn, la);
  Request(env, removed, dmsc::kReadShared, shared);
  ok = env.RunUntil(
      [&]() {
        for (uint64_t la : owed) {
          if (gone.State(la) != LineState::kUC) return false;
        }
        return gone.State(shared) == LineState::kSC;
      },
      5000, "data of the unacknowledged requests");
  ok = ok && StoreRandom(env, removed, from_owner) && StoreRandom(env, removed, chained);
  int waiting = Request(env, b, dmsc::kReadShared, chained);
  env.Run(100);
  ok = ok && Expect(env.Host(b).Active(waiting) && env.Host(b).ResponseCycle(waiting) == 0,
                    "ReadShared chained behind an unacknowledged ReadOwn was answered before the removal");
  if (!ok) return false;

  // The removal table: every line with a ReadOwn owing its CompAck is poisoned, whatever
  // the host model made of it.
  Departure departure = gone.Depart();
  ApplyDeparture(env, removed, departure);
  for (uint64_t la : owed) {
    if (env.scoreboard.model.Value(la).poison == 0xff) continue;
    env.scoreboard.model.PoisonAll(la);
    env.scoreboard.model.Order(la, removed, dmsc::kReadOwn, "ReadOwn owing CompAck at removal", departure.cycle);
  }

  ok = Remove(env, maint, removed) && WaitDone(env, b, waiting, 30000) && env.Quiesce(30000) && NoErrorsLogged(env);
  if (!ok) return false;

  // No entry names the removed host. The unacknowledged owners' entries are I, except for
  // the chained reader's own.
  for (uint64_t la : owed) {
    uint64_t expected = la == chained ? uint64_t{1} << b : 0;
    ok = Expect(Directory().named(la) == expected, "line %" PRIx64 " entry names hosts 0x%" PRIx64
                ", expected 0x%" PRIx64 " (%s)", la, Directory().named(la), expected,
                Directory().Describe(la).c_str()) &&
         ok;
  }
  ok = Expect(!((Directory().named(shared) >> removed) & 1), "entry of line %" PRIx64 " still names the removed host",
              shared) &&
       ok;

  // Other hosts read the poison, and the shared line its last write
  env.Host(b).Drop(chained);
  for (size_t i = 0; i < owed.size() && ok; ++i) {
    ok = ReadOnceBy(env, others, i, owed[i]) &&
         Expect(env.scoreboard.model.Value(owed[i]).poison == 0xff, "line %" PRIx64 " not poisoned in the model",
                owed[i]);
  }
  ok = ok && ReadOnceBy(env, others, 0, shared);

  // Back in service, the host writes a poisoned line whole and reads it clean
  ok = ok && Rejoin(env, removed) && Do(env, removed, dmsc::kReadOwn, from_owner) &&
       StoreRandom(env, removed, from_owner) && Do(env, removed, dmsc::kWriteBack, from_owner);
  ok = ok && ReadOnceBy(env, others, 1, from_owner) && Do(env, removed, dmsc::kReadShared, from_memory);
  return ok && env.Quiesce(20000);
}

// DEFERRED EVICTION OF A REMOVED OWNER
// The removed host is the named owner of every line of one directory set, having dropped
// each silently in UC, and holds every way with a ReadShared whose CompAck it owes. A read
// of another line of the set then finds every way recorded, so its eviction waits in the
// chain of the way it chose and reads the owner from the entry in its own pass. The host is
// removed while the eviction waits, or just after the read arrives. The owned lines must read
// poisoned, the new line its memory value, and every request must complete.
TB_TEST(removal_deferred_eviction) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  const int removed = 1;
  std::vector<int> others = Others(env, removed);
  const int a = others[0];
  HostModel& gone = env.Host(removed);
  bool ok = true;

  for (int round = 0; round < 2 && ok; ++round) {
    const bool remove_first = round == 1;
    std::vector<uint64_t> lines = env.SameDirectorySet(FreshLine(env), env.config.dir_ways + 1);
    const uint64_t evicting = lines.back();
    lines.pop_back();

    // Named owner of every way, holding none of them
    for (uint64_t la : lines) {
      ok = ok && Do(env, removed, dmsc::kReadOwn, la) && Expect(gone.Drop(la), "could not drop line %" PRIx64, la);
    }
    if (!(ok && env.Quiesce(5000))) return false;

    // Every way recorded by a ReadShared of the owner that is never acknowledged
    gone.settings.ack_delay_min = gone.settings.ack_delay_max = kForever;
    for (uint64_t la : lines) Request(env, removed, dmsc::kReadShared, la);
    ok = env.RunUntil(
        [&]() {
          for (uint64_t la : lines) {
            if (gone.State(la) != LineState::kSC) return false;
          }
          return true;
        },
        5000, "data of the owner's ReadShareds");
    if (!ok) return false;

    int read = -1;
    if (!remove_first) {
      read = Request(env, a, dmsc::kReadShared, evicting);
      env.Run(200);
      ok = Expect(env.Host(a).Active(read) && env.Host(a).ResponseCycle(read) == 0,
                  "read of a full directory set with every way recorded was answered at once");
    }
    Departure departure = gone.Depart();
    for (uint64_t la : lines) {
      ok = ok && Expect(Contains(departure.owned, la), "host model does not count line %" PRIx64 " as owned", la);
    }
    ApplyDeparture(env, removed, departure);
    ok = ok && maint.Start(DMSC_MAINT_OP_REMOVE_HOST, removed);
    gone.Fence(maint.FenceCycle());
    if (remove_first) read = Request(env, a, dmsc::kReadShared, evicting);
    ok = ok && maint.WaitDone(8 * static_cast<uint64_t>(env.config.dir_sets) + 40000, "host removal");
    ok = ok && WaitDone(env, a, read, 30000) && env.Quiesce(30000) && NoErrorsLogged(env);
    if (!ok) return false;

    for (uint64_t la : lines) {
      ok = Expect(!((Directory().named(la) >> removed) & 1), "entry of line %" PRIx64 " still names the removed host",
                  la) &&
           ok;
    }
    ok = Expect((Directory().named(evicting) >> a) & 1, "entry of line %" PRIx64 " does not name its reader %d",
                evicting, a) &&
         ok;
    for (size_t i = 0; i < lines.size() && ok; ++i) {
      ok = ReadOnceBy(env, others, i, lines[i]) &&
           Expect(env.scoreboard.model.Value(lines[i]).poison == 0xff, "line %" PRIx64 " not poisoned in the model",
                  lines[i]);
    }
    ok = ok && Rejoin(env, removed) && Do(env, removed, dmsc::kReadShared, evicting);
  }
  return ok && env.Quiesce(20000);
}

// REMOVED REQUESTER ON A LOST DIRECTORY STATE
// A ReadShared of the removed host waits behind another host's ReadOwn of the same line
// until after the fence, while the line's entry takes a double-bit error in its state. Its
// first pass must treat the entry as lost once: SnpInv to every enabled host, the owner's
// dirty data kept, one type-5 record, and the entry left in I since the removed requester
// is not named. The request then completes, and so does the removal.
TB_TEST(removal_lost_entry) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  FaultInjector faults(env.config);
  const int removed = 1;
  std::vector<int> others = Others(env, removed);
  const int owner = others[0];
  const int reader = others[others.size() > 1 ? 1 : 0];
  const int ack_hold = 2000;  // cycles the owner holds its CompAck, well past the fence
  HostModel& gone = env.Host(removed);
  const uint64_t line = FreshLine(env);

  // The owner's ReadOwn stays open while the removed host's ReadShared joins behind it
  env.Host(owner).settings.ack_delay_min = env.Host(owner).settings.ack_delay_max = ack_hold;
  int own = Request(env, owner, dmsc::kReadOwn, line);
  bool ok = env.RunUntil([&]() { return env.Host(owner).State(line) == LineState::kUC; }, 5000,
                         "data of the owner's ReadOwn");
  env.Host(owner).settings = HostSettings();
  ok = ok && StoreRandom(env, owner, line);
  int waiting = Request(env, removed, dmsc::kReadShared, line);
  env.Run(100);
  ok = ok && Expect(gone.Active(waiting) && gone.ResponseCycle(waiting) == 0 && env.Host(owner).Active(own),
                    "ReadShared of the removed host was answered before its predecessor ended");

  // Both bits of the state code, with the line's trackers idle
  const int way = faults.DirWay(line);
  ok = ok && env.ApbWrite(DMSC_ERR_CONTROL, DMSC_ERR_CONTROL_CLEAR) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);
  ok = ok && Expect(faults.flip_directory(line, dir_field::payload, 0, 1), "line %" PRIx64 " has no entry", line);
  if (!ok) return false;

  std::vector<int> snooped(static_cast<size_t>(env.Hosts()), 0);
  for (int host = 0; host < env.Hosts(); ++host) {
    env.Host(host).on_snoop = [&snooped, line](int index, const SnpMsg& msg) {
      if (msg.la == line && msg.op == dmsc::kSnpInv) ++snooped[static_cast<size_t>(index)];
    };
  }
  Departure departure = gone.Depart();
  ApplyDeparture(env, removed, departure);
  ok = maint.Start(DMSC_MAINT_OP_REMOVE_HOST, removed);
  gone.Fence(maint.FenceCycle());
  const uint64_t bound = ack_hold + 8 * static_cast<uint64_t>(env.config.dir_sets) + 40000;
  bool done = ok && maint.WaitDone(bound, "host removal");

  // The count and the record are read whether or not the removal ended
  uint32_t counts[3] = {0, 0, 0};
  ErrorRecord record;
  ok = ReadErrorCounts(env, &counts[0], &counts[1], &counts[2]) && ReadErrorRecord(env, false, &record) && ok;
  ok = Expect(counts[1] == 1 && counts[0] == 0,
              "lost state counted %u uncorrected and %u corrected, expected one uncorrected", counts[1], counts[0]) &&
       ok;
  ok = Expect(record.Type() == DMSC_ERR_STATE_UNCORRECTABLE && record.address == line &&
                  record.Set() == static_cast<uint32_t>(env.DirectorySet(line)) && static_cast<int>(record.Way()) == way,
              "last record type %u line %" PRIx64 " set %u way %u, expected type 5 line %" PRIx64 " set %" PRIu64
              " way %d",
              record.Type(), record.address, record.Set(), record.Way(), line, env.DirectorySet(line), way) &&
       ok;
  for (int host = 0; host < env.Hosts(); ++host) {
    env.Host(host).on_snoop = nullptr;
    if (host == removed) continue;
    ok = Expect(snooped[static_cast<size_t>(host)] == 1, "host %d got %d SnpInv for the lost entry", host,
                snooped[static_cast<size_t>(host)]) &&
         ok;
  }
  if (!(done && ok && WaitDone(env, owner, own, 1000) && env.Quiesce(30000))) return false;

  // The entry names nobody, and the owner's data is read back unpoisoned
  ok = Expect(Directory().named(line) == 0, "line %" PRIx64 " entry names hosts 0x%" PRIx64 " (%s)", line,
              Directory().named(line), Directory().Describe(line).c_str());
  ok = ok && Expect(env.scoreboard.model.Value(line).poison == 0, "line %" PRIx64 " poisoned in the model", line);
  ok = ok && ReadOnceBy(env, others, 1, line) && Do(env, reader, dmsc::kReadShared, line);
  ok = ok && Rejoin(env, removed) && Do(env, removed, dmsc::kReadOwn, line);
  return ok && env.Quiesce(20000);
}

// POISON OF DIRTY DATA THAT NEVER ARRIVED
// Another host's ReadShared snoops the dirty owner, which either never answers or answers
// that data follows and never sends it. Removing the owner poisons the line, and the read
// completes with every word poisoned and zero and counts in POISONED_READS. A ReadOnce after
// it finds the same.
TB_TEST(removal_poison_zero) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  const int removed = std::min(3, env.Hosts() - 1);
  std::vector<int> others = Others(env, removed);
  const int reader = others[0];
  const int checker = others[others.size() > 1 ? 1 : 0];
  HostModel& gone = env.Host(removed);
  bool passed = true;

  // Both variants run even when the first one reads the wrong line
  for (int variant = 0; variant < 2; ++variant) {
    const bool answered = variant == 1;
    const char* how = answered ? "SnpResp with data follows, no data" : "no SnpResp";
    const uint64_t line = FreshLine(env);
    bool ok = Do(env, removed, dmsc::kReadOwn, line) && StoreRandom(env, removed, line) && env.Quiesce(5000);
    uint64_t before = 0;
    ok = ok && env.ReadCounter(DMSC_POISONED_READS_LO, &before);
    if (!ok) return false;

    // The owner stops before the snoop arrives
    if (answered) {
      gone.settings.snoop_data_delay_min = gone.settings.snoop_data_delay_max = kForever;
    } else {
      gone.settings.snoop_delay_min = gone.settings.snoop_delay_max = kForever;
    }
    bool snooped = false;
    gone.on_snoop = [&](int, const SnpMsg& msg) { snooped = snooped || (msg.la == line && msg.op == dmsc::kSnpData); };
    LineValue seen{};
    int reads_seen = 0;
    auto watch = [&](int, uint32_t, uint64_t la, const LineValue& received) {
      if (la != line) return;
      seen = received;
      ++reads_seen;
    };
    env.Host(reader).on_read = watch;
    env.Host(checker).on_read = watch;
    int read = Request(env, reader, dmsc::kReadShared, line);
    ok = env.RunUntil([&]() { return snooped; }, 5000, "SnpData to the dirty owner");
    gone.on_snoop = nullptr;
    env.Run(200);
    ok = ok && Expect(env.Host(reader).ResponseCycle(read) == 0,
                      "%s: ReadShared of line %" PRIx64 " answered while its snoop owed the dirty data", how, line);
    Departure departure = gone.Depart();
    ok = ok && Expect(Contains(departure.owned, line), "host model does not count line %" PRIx64 " as owned", line);
    ApplyDeparture(env, removed, departure);
    ok = ok && Remove(env, maint, removed) && WaitDone(env, reader, read, 30000) && env.Quiesce(30000);
    if (!ok) return false;

    // The read, its count, and a later read of the stored line
    char what[160];
    std::snprintf(what, sizeof what, "%s: ReadShared of line %" PRIx64 " by host %d after removing host %d", how, line,
                  reader, removed);
    env.Run(8);
    uint64_t after = 0;
    ok = Expect(reads_seen == 1, "%s completed with %d reads seen", what, reads_seen) && ExpectPoisonedZero(seen, what);
    ok = env.ReadCounter(DMSC_POISONED_READS_LO, &after) &&
         Expect(after == before + 1, "%s: POISONED_READS moved from %" PRIu64 " to %" PRIu64 ", expected one higher",
                what, before, after) &&
         ok;
    std::snprintf(what, sizeof what, "%s: ReadOnce of line %" PRIx64 " by host %d after the poisoned read", how, line,
                  checker);
    ok = Do(env, checker, dmsc::kReadOnce, line) && ExpectPoisonedZero(seen, what) && ok;
    env.Run(8);
    ok = env.ReadCounter(DMSC_POISONED_READS_LO, &after) &&
         Expect(after == before + 2, "%s: POISONED_READS moved from %" PRIu64 " to %" PRIu64 ", expected two higher",
                what, before, after) &&
         ok;
    env.Host(reader).on_read = nullptr;
    env.Host(checker).on_read = nullptr;
    if (!(Rejoin(env, removed) && NoErrorsLogged(env))) return false;
    passed = passed && ok;
  }
  return passed && env.Quiesce(20000);
}

}  // namespace tb
