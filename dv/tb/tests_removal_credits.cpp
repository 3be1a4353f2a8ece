#include <cinttypes>
#include <vector>

#include "maintenance.h"
#include "tests.h"

namespace tb {

// EGRESS CREDITS AFTER A HOST IS ENABLED AGAIN
// The highest host returns the most egress credits a host may hold on each channel and is
// removed with every one of them held by the home. The fence sets the port's egress credits to
// zero. After HOST_ENABLE is set again the host returns a single credit per channel, ten cycles
// later, and traffic to it resumes: snoops, responses and read data. No assertion may fire, and
// the port sends the host no message beyond the credits it returned, which the host model
// checks on every message.
TB_TEST(removal_reenable_credits) {
  const int removed = env.Hosts() - 1;
  const int other = 0;
  HostModel& gone = env.Host(removed);
  for (int channel = 0; channel < 3; ++channel) gone.settings.egress_credits[channel] = env.config.egress_credit_max;
  if (!BringUp(env)) return false;
  MaintenanceDriver maint(env);

  // The host takes lines and gives back every credit its messages used
  const uint64_t read_line = FreshLine(env);
  const uint64_t shared_line = FreshLine(env);
  bool ok = Do(env, removed, dmsc::kReadShared, read_line) && Do(env, removed, dmsc::kReadOwn, shared_line);
  ok = ok && Do(env, other, dmsc::kReadShared, shared_line) && env.Quiesce(5000);
  env.Run(20);
  if (!ok) return false;

  // Removal with the host idle
  Departure departure = gone.Depart();
  ApplyDeparture(env, removed, departure);
  ok = maint.Start(DMSC_MAINT_OP_REMOVE_HOST, removed);
  gone.Fence(maint.FenceCycle());
  ok = ok && maint.WaitDone(8 * static_cast<uint64_t>(env.config.dir_sets) + 40000, "host removal");
  ok = ok && Expect(!(maint.last_status & DMSC_MAINT_STATUS_WRITE_ERROR), "removal reported a write error");
  if (!ok) return false;

  // Enabled again, the host returns one credit per channel ten cycles after the bit is set
  ok = env.ApbWrite(removed < 32 ? DMSC_HOST_ENABLE_LO : DMSC_HOST_ENABLE_HI, 0xffffffffu);
  const uint64_t enabled = env.Cycle();
  gone.Reset();
  gone.settings = HostSettings();
  for (int channel = 0; channel < 3; ++channel) gone.settings.egress_credits[channel] = 1;
  gone.Start(enabled, 10);
  TB_INFO("HOST_ENABLE bit %d set at the end of cycle %" PRIu64 " after the removal; the host returns one credit "
          "per channel in cycle %" PRIu64 " after having returned %d per channel before it",
          removed, enabled - 1, enabled + 10, env.config.egress_credit_max);
  ok = ok && env.RunUntil([&gone]() { return gone.CreditsFull(); }, 200,
                          "initial ingress credits of the re-enabled host");

  // Traffic to the host within one credit per channel: read data, completions and grants, and
  // snoops from another host's requests
  const uint64_t snoops_before = gone.stats.snoops;
  const uint64_t beats_before = gone.stats.read_beats;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 6; ++i) lines.push_back(FreshLine(env));
  for (uint64_t la : lines) ok = ok && Do(env, removed, dmsc::kReadShared, la);
  ok = ok && Do(env, removed, dmsc::kReadOwn, lines[0]) && StoreRandom(env, removed, lines[0]);
  ok = ok && Do(env, removed, dmsc::kWriteBack, lines[0]);
  ok = ok && Do(env, removed, dmsc::kReadOwn, lines[1]) && StoreRandom(env, removed, lines[1]);
  for (size_t i = 1; i < lines.size(); ++i) ok = ok && Do(env, other, dmsc::kReadOwn, lines[i]);
  ok = ok && Do(env, removed, dmsc::kReadShared, read_line) && Do(env, removed, dmsc::kReadOnce, shared_line);
  ok = ok && env.Quiesce(5000);
  // The WriteBack's grant is the response traffic, and the reads and snoops are counted
  const uint64_t snoops = gone.stats.snoops - snoops_before;
  const uint64_t beats = gone.stats.read_beats - beats_before;
  ok = Expect(snoops > 0 && beats > 0, "host %d got %" PRIu64 " snoops and %" PRIu64
              " read beats after it was enabled again, expected some of each", removed, snoops, beats) &&
       ok;
  TB_INFO("host %d after it was enabled again: %" PRIu64 " snoops, %" PRIu64 " read beats", removed, snoops, beats);
  return ok && env.Quiesce(5000);
}

}  // namespace tb
