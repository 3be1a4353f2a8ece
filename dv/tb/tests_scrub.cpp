#include <cinttypes>

#include "fault_inject.h"
#include "maintenance.h"
#include "tests.h"

namespace tb {
namespace {

// Payload bits 0 and 1 hold the entry's state, the pointers sit above them.
constexpr int kPointerBit = 4;

// The entry's way is read before the flip, since a flipped tag no longer finds it.
bool Flip(FaultInjector& faults, uint64_t la, dir_field field, int bit_a, int bit_b, int* way) {
  *way = faults.DirWay(la);
  return Expect(faults.flip_directory(la, field, bit_a, bit_b), "line %" PRIx64 " has no directory entry to flip", la);
}

struct ScrubCheck {
  uint32_t corrected = 0;
  uint32_t uncorrected = 0;
  uint32_t other = 0;
  uint32_t irq = 0;
  ErrorRecord last;
};

bool ReadScrubState(Environment& env, ScrubCheck* check) {
  env.Run(4);
  return ReadErrorCounts(env, &check->corrected, &check->uncorrected, &check->other) &&
         env.ApbRead(DMSC_IRQ_STATUS, &check->irq) && ReadErrorRecord(env, false, &check->last);
}

bool ClearLog(Environment& env) {
  return env.ApbWrite(DMSC_ERR_CONTROL, DMSC_ERR_CONTROL_CLEAR) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);
}

// A directory error record names the entry by its directory set and way.
bool ExpectRecord(Environment& env, const ErrorRecord& record, uint32_t type, uint64_t la, int way, const char* what) {
  uint32_t set = static_cast<uint32_t>(env.DirectorySet(la));
  return Expect(record.Type() == type && record.Source() == static_cast<uint32_t>(env.SliceOf(la)) &&
                    record.Set() == set && static_cast<int>(record.Way()) == way,
                "%s: last record type %u slice %u set %u way %u, expected type %u slice %d set %u way %d", what,
                record.Type(), record.Source(), record.Set(), record.Way(), type, env.SliceOf(la), set, way);
}

}  // namespace

// DIRECTORY SCRUB
TB_TEST(scrub) {
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  FaultInjector faults(env.config);
  int a = 0;
  int b = 1 % env.config.hosts;
  uint64_t base = 0x30000000ull + ((env.random.Next() & 0xfffff) << 8);
  LineRange everything{0, (uint64_t{1} << dmsc::kLineAddrWidth) - 1};
  uint64_t walk = 8 * static_cast<uint64_t>(env.config.dir_sets) + 20000;
  ScrubCheck check;
  bool records = true;  // error records are checked apart, so that the sequence goes on past a wrong one
  int way = -1;

  // Single-bit errors in the payload and in the tag are corrected and written back
  uint64_t state_line = base + 1;
  uint64_t tag_line = base + 2;
  bool ok = Do(env, a, dmsc::kReadShared, state_line) && Do(env, a, dmsc::kReadShared, tag_line) && env.Quiesce(2000);
  ok = ok && ClearLog(env) && Flip(faults, state_line, dir_field::payload, kPointerBit, -1, &way);
  ok = ok && maint.Run(DMSC_MAINT_OP_DIRECTORY_SCRUB, everything, walk, "scrub") && ReadScrubState(env, &check);
  ok = ok && Expect(check.corrected == 1 && check.uncorrected == 0, "scrub counted %u corrected and %u uncorrected",
                    check.corrected, check.uncorrected);
  records = ExpectRecord(env, check.last, DMSC_ERR_DIR_CORRECTED, state_line, way, "state bit") && records;
  ok = ok && Expect((check.irq & (DMSC_IRQ_CORRECTED | DMSC_IRQ_MAINT_DONE)) == (DMSC_IRQ_CORRECTED | DMSC_IRQ_MAINT_DONE),
                    "IRQ_STATUS 0x%x after a corrected scrub", check.irq);
  ok = ok && Flip(faults, tag_line, dir_field::address, 3, -1, &way);
  ok = ok && maint.Run(DMSC_MAINT_OP_DIRECTORY_SCRUB, everything, walk, "scrub") && ReadScrubState(env, &check);
  ok = ok && Expect(check.corrected == 2, "second scrub counted %u corrected in all", check.corrected);
  records = ExpectRecord(env, check.last, DMSC_ERR_DIR_CORRECTED, tag_line, way, "tag bit") && records;

  // The corrected entries were written back: nothing more to find, and the pointers still work
  ok = ok && maint.Run(DMSC_MAINT_OP_DIRECTORY_SCRUB, everything, walk, "scrub") && ReadScrubState(env, &check);
  ok = ok && Expect(check.corrected == 2, "a third scrub found %u corrected, the entries were not written back",
                    check.corrected - 2);
  ok = ok && Do(env, b, dmsc::kReadOwn, state_line) && Do(env, b, dmsc::kReadOwn, tag_line);
  ok = ok && Expect(env.Host(a).State(state_line) == LineState::kI && env.Host(a).State(tag_line) == LineState::kI,
                    "the sharer named by a corrected entry was not snooped");

  // Double-bit state error: every enabled host is snooped and the dirty data is kept
  uint64_t lost_state = base + 3;
  std::vector<int> snooped(static_cast<size_t>(env.Hosts()), 0);
  for (int host = 0; host < env.Hosts(); ++host) {
    env.Host(host).on_snoop = [&](int index, const SnpMsg& msg) {
      if (msg.la == lost_state && msg.op == dmsc::kSnpInv) ++snooped[static_cast<size_t>(index)];
    };
  }
  ok = ok && Do(env, a, dmsc::kReadOwn, lost_state) && StoreRandom(env, a, lost_state) && ClearLog(env);
  ok = ok && Flip(faults, lost_state, dir_field::payload, 0, 1, &way);
  ok = ok && maint.Run(DMSC_MAINT_OP_DIRECTORY_SCRUB, everything, walk, "scrub") && ReadScrubState(env, &check);
  for (int host = 0; host < env.Hosts(); ++host) {
    env.Host(host).on_snoop = nullptr;
    ok = ok && Expect(snooped[static_cast<size_t>(host)] == 1, "host %d got %d SnpInv for a lost directory state", host,
                      snooped[static_cast<size_t>(host)]);
  }
  ok = ok && Expect(check.uncorrected == 1, "scrub counted %u uncorrected", check.uncorrected);
  records = ExpectRecord(env, check.last, DMSC_ERR_STATE_UNCORRECTABLE, lost_state, way, "state double bit") && records;
  records = Expect(check.last.address == lost_state, "state double bit logged at line %" PRIx64, check.last.address) &&
            records;
  ok = ok && Expect((check.irq & DMSC_IRQ_UNCORRECTABLE) != 0, "IRQ_STATUS 0x%x lacks uncorrectable", check.irq);
  ok = ok && Do(env, b, dmsc::kReadOnce, lost_state);

  // Double-bit tag error: the entry is dropped without a snoop and the error is fatal, so the
  // host's copy is named nowhere from the scrub's write on. The host lets its clean copy go
  // before the scrub, which the home cannot see, so that the directory invariant holds.
  uint64_t lost_tag = base + 4;
  ok = ok && Do(env, a, dmsc::kReadShared, lost_tag) && ClearLog(env);
  ok = ok && Expect(env.Host(a).Drop(lost_tag), "host %d holds no clean copy of line %" PRIx64, a, lost_tag);
  ok = ok && Flip(faults, lost_tag, dir_field::address, 1, 5, &way);
  ok = ok && maint.Run(DMSC_MAINT_OP_DIRECTORY_SCRUB, everything, walk, "scrub") && ReadScrubState(env, &check);
  ok = ok && Expect(check.uncorrected == 1, "scrub counted %u uncorrected for a tag double bit", check.uncorrected);
  records = ExpectRecord(env, check.last, DMSC_ERR_TAG_ADDRESS_FATAL, lost_tag, way, "tag double bit") && records;
  ok = ok && Expect((check.irq & DMSC_IRQ_FATAL) != 0, "IRQ_STATUS 0x%x lacks fatal", check.irq);

  // The background scrub finds an error within one interval and one walk, and shows
  // neither busy nor done. Each set is read once, with four cycles a set allowed.
  uint64_t background = base + 5;
  ok = ok && Do(env, a, dmsc::kReadShared, background) && ClearLog(env);
  ok = ok && Flip(faults, background, dir_field::payload, 0, -1, &way);
  ok = ok && env.ApbWrite(DMSC_SCRUB_INTERVAL, 1);
  uint64_t bound = DMSC_SCRUB_INTERVAL_UNIT + 4 * static_cast<uint64_t>(env.config.dir_sets) + 200;
  uint64_t start = env.Cycle();
  bool busy_seen = false;
  while (ok && check.corrected == 0 && env.Cycle() - start < bound) {
    uint32_t status = 0;
    ok = env.ApbRead(DMSC_MAINT_STATUS, &status) && env.ApbRead(DMSC_ERR_COUNT_CORRECTED, &check.corrected);
    busy_seen = busy_seen || (status & DMSC_MAINT_STATUS_BUSY);
  }
  ok = ok && Expect(check.corrected == 1, "background scrub found no error within %" PRIu64 " cycles", bound);
  ok = ok && Expect(!busy_seen, "background scrub showed busy in MAINT_STATUS");
  ok = ok && ReadScrubState(env, &check) && Expect(!(check.irq & DMSC_IRQ_MAINT_DONE), "background scrub set done");
  records = ExpectRecord(env, check.last, DMSC_ERR_DIR_CORRECTED, background, way, "background scrub") && records;
  ok = ok && env.ApbWrite(DMSC_SCRUB_INTERVAL, 0);
  return ok && records && env.Quiesce(5000);
}

}  // namespace tb
