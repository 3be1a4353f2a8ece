#include <cinttypes>
#include <deque>
#include <string>
#include <vector>

#include "maintenance.h"
#include "tests.h"

namespace tb {
namespace {

// Writes the command and reads MAINT_STATUS back to back from the next transfer on, or from one
// idle cycle later when offset is set, until two reads after the first that shows done. Every
// read must show busy or done, and the reads after the end done with the expected write error.
bool StatusWhileRunning(Environment& env, uint32_t op, bool offset, bool write_error, uint64_t limit,
                        const char* what) {
  ApbResult* command = env.apb.Write(DMSC_MAINT_CMD, DMSC_MAINT_CMD_WORD(op, 0));
  std::deque<std::pair<uint64_t, ApbResult*>> reads;
  if (offset) {
    if (!env.RunUntil([command]() { return command->done; }, 100, "maintenance command write")) return false;
    env.Step();
  }
  const uint64_t start = env.Cycle();
  bool good = true;
  int after_end = -1;
  uint32_t previous = 0;
  uint64_t count = 0;
  while (after_end < 2) {
    // Two reads queued keep the bus busy in every cycle
    while (reads.size() < 2) reads.push_back({0, env.apb.Read(DMSC_MAINT_STATUS)});
    if (!env.RunUntil([&]() { return reads.front().second->done; }, 100, "MAINT_STATUS read")) return false;
    uint32_t status = reads.front().second->data;
    reads.pop_front();
    ++count;
    bool busy = (status & DMSC_MAINT_STATUS_BUSY) != 0;
    bool done = (status & DMSC_MAINT_STATUS_DONE) != 0;
    good = Expect(!command->error, "%s: command write returned pslverr", what) && good;
    good = Expect(busy || done,
                  "%s: MAINT_STATUS read %" PRIu64 " of a back-to-back run, access phase in cycle %" PRIu64
                  ", returned 0x%x after 0x%x, expected busy or done",
                  what, count, env.Cycle() - 1, status, previous) &&
           good;
    good = Expect(!(busy && done), "%s: MAINT_STATUS 0x%x shows busy and done together", what, status) && good;
    if (!busy && done) {
      good = Expect(((status & DMSC_MAINT_STATUS_WRITE_ERROR) != 0) == write_error && (status & ~7u) == 0,
                    "%s: MAINT_STATUS 0x%x at the end, expected done%s", what, status,
                    write_error ? " with write error" : " without write error") &&
             good;
      ++after_end;
    }
    good = Expect(after_end < 0 || !busy, "%s: MAINT_STATUS 0x%x busy again after done", what, status) && good;
    if (!Expect(env.Cycle() - start < limit, "%s did not end within %" PRIu64 " cycles", what, limit)) return false;
    previous = status;
  }
  return env.RunUntil([&env]() { return env.apb.Idle(); }, 100, "APB reads") && good;
}

}  // namespace

// MAINT_STATUS AT THE END OF A COMMAND
// Each command that ends within a walk, with MAINT_STATUS read back to back from the command
// on, and again with the reads one cycle later so that every cycle near the end is sampled.
// Every read shows busy or done, never neither, and done carries the write error bit when a
// write failed.
TB_TEST(maint_status_end) {
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);
  const uint64_t walk = 8 * static_cast<uint64_t>(env.config.cache_sets + env.config.dir_sets) + 40000;
  const uint64_t base = 0x10000000ull + ((env.random.Next() & 0xfffff) << 8);
  const LineRange range{base, base + 15};
  bool ok = true;
  bool status_ok = true;

  // A dirty line and a clean line in the flushed range
  ok = ok && Do(env, 1, dmsc::kReadShared, base + 2) && env.Quiesce(5000);
  ok = ok && maint.SetRange(range);
  for (bool offset : {false, true}) {
    if (!ok) break;
    const char* phase = offset ? " (reads one cycle later)" : "";
    std::string name = std::string("flush range") + phase;
    LineState state = env.Host(0).State(base + 1);
    if (state != LineState::kUC && state != LineState::kUD) ok = Do(env, 0, dmsc::kReadOwn, base + 1);
    ok = ok && StoreRandom(env, 0, base + 1) && env.Quiesce(5000);
    status_ok =
        ok && StatusWhileRunning(env, DMSC_MAINT_OP_FLUSH_RANGE, offset, false, walk, name.c_str()) && status_ok;
    name = std::string("directory scrub") + phase;
    status_ok = ok && StatusWhileRunning(env, DMSC_MAINT_OP_DIRECTORY_SCRUB, offset, false, walk, name.c_str()) &&
                status_ok;
    name = std::string("release failed writes") + phase;
    status_ok = ok && StatusWhileRunning(env, DMSC_MAINT_OP_RELEASE_FAILED, offset, false, 200, name.c_str()) &&
                status_ok;
  }

  // A flush whose write fails ends done with the write error, once for each read phase
  for (bool offset : {false, true}) {
    if (!ok) break;
    std::string name = std::string("flush with a write error") + (offset ? " (reads one cycle later)" : "");
    const uint64_t failing = base + (offset ? 6 : 5);
    MemoryPort& port = env.Port(env.PortOf(failing));
    port.write_errors[failing] = dmsc::kAxiSlvErr;
    port.on_write_error = [&env, failing](uint64_t la, uint32_t) {
      if (la == failing) env.scoreboard.model.PoisonAll(failing);
    };
    ok = Do(env, 0, dmsc::kReadOwn, failing) && StoreRandom(env, 0, failing) &&
         Do(env, 0, dmsc::kWriteBack, failing) && env.Quiesce(5000);
    status_ok =
        ok && StatusWhileRunning(env, DMSC_MAINT_OP_FLUSH_RANGE, offset, true, walk, name.c_str()) && status_ok;
    ok = ok && Do(env, 1, dmsc::kReadOnce, failing);
    port.on_write_error = nullptr;
    port.write_errors.clear();
    ok = ok && maint.Run(DMSC_MAINT_OP_RELEASE_FAILED, range, 200, "release after the write error");
  }
  ok = ok && status_ok;
  return ok && env.Quiesce(5000);
}

}  // namespace tb
