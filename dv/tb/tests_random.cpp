#include <cinttypes>

#include "prefetch.h"
#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

uint64_t RunLength(const Environment& env, uint64_t base) {
  // Wide builds cost more per cycle, so they run fewer cycles.
  uint64_t length = base;
  if (env.config.hosts >= 16) length /= 2;
  if (env.config.hosts >= 64) length /= 2;
  return length * NumberArgument(env, "+run_scale=", 1);
}

// Every pool line read once more after the traffic stops, by a host that does not own it.
bool Sweep(Environment& env, const std::vector<uint64_t>& pool) {
  bool ok = true;
  for (size_t i = 0; i < pool.size() && ok; ++i) {
    int host = static_cast<int>(i % static_cast<size_t>(env.config.hosts));
    if (!env.Host(host).CanIssue(dmsc::kReadOnce, pool[i])) host = (host + 1) % env.config.hosts;
    ok = Do(env, host, dmsc::kReadOnce, pool[i]);
  }
  return ok;
}

bool RandomRun(Environment& env, int pool_lines, int groups, double issue_rate, uint64_t cycles) {
  Random chooser(env.options.seed * 7 + 3);
  env.SetBackpressure(chooser);
  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, pool_lines, groups);
  settings.issue_rate = issue_rate;
  RandomTraffic traffic(env, settings, env.options.seed);
  RandomPrefetch prefetch(env, cycles);
  bool ok = prefetch.Start();
  env.before_cycle = [&]() {
    traffic.Tick();
    prefetch.Tick();
  };
  env.Run(cycles);
  env.before_cycle = nullptr;
  ok = ok && env.Quiesce(60000) && Sweep(env, settings.pool) && env.Quiesce(20000) && prefetch.Finish();
  TB_INFO("reads checked %" PRIu64 ", requests completed %" PRIu64, env.scoreboard.reads_checked,
          env.scoreboard.completed);
  return ok && Expect(env.scoreboard.reads_checked > 100, "too few reads checked");
}

}  // namespace

TB_TEST(random_mix) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  return RandomRun(env, 96, 2, 0.15, RunLength(env, 12000));
}

TB_TEST(random_hot) {
  env.watchdog_bound = 30000;
  if (!BringUp(env)) return false;
  return RandomRun(env, 4, 0, 0.25, RunLength(env, 8000));
}

TB_TEST(reset_idle) {
  env.options.check_reset_outputs = true;
  if (!BringUp(env)) return false;
  bool ok = Do(env, 0, dmsc::kReadShared, FreshLine(env));
  ApbResult* first_read = nullptr;
  env.after_reset = [&]() { first_read = env.apb.Read(0x000); };
  env.ResetBlock(3);
  env.after_reset = nullptr;
  ok = env.RunUntil([&]() { return first_read->done; }, 100, "APB read after reset") && ok;
  ok = ok && Expect(first_read->data == 0x444D5343, "ID read in the first cycle after reset returned 0x%08x",
                    first_read->data);
  ok = ok && env.WaitForCredits(InitBound(env.config)) && Do(env, 1, dmsc::kReadOwn, FreshLine(env));
  return ok && env.Quiesce(5000);
}

TB_TEST(random_reset) {
  env.watchdog_bound = 30000;
  env.options.check_reset_outputs = true;
  if (!BringUp(env)) return false;
  Random chooser(env.options.seed * 11 + 1);
  env.SetBackpressure(chooser);
  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, 64, 1);
  settings.issue_rate = 0.2;
  RandomTraffic traffic(env, settings, env.options.seed);
  RandomPrefetch prefetch(env, RunLength(env, 3000));
  bool ok = prefetch.Start();
  auto tick = [&]() {
    traffic.Tick();
    prefetch.Tick();
  };
  env.before_cycle = tick;
  env.Run(RunLength(env, 3000) + chooser.Below(500));

  // Reset in mid-traffic, with an APB read and credit returns in the first cycle after it
  ApbResult* first_read = nullptr;
  env.after_reset = [&]() { first_read = env.apb.Read(0x000); };
  env.before_cycle = nullptr;
  env.ResetBlock(4 + static_cast<int>(chooser.Below(4)));
  env.after_reset = nullptr;
  prefetch.Forget();

  // A request waiting for the first credit goes out in the cycle after it
  int rid = Request(env, 0, dmsc::kReadShared, settings.pool[0]);
  ok = env.RunUntil([&]() { return first_read->done; }, 100, "APB read after reset") && ok;
  ok = ok && Expect(first_read->data == 0x444D5343 && !first_read->error,
                    "ID read in the first cycle after reset returned 0x%08x", first_read->data);
  ok = ok && WaitDone(env, 0, rid, InitBound(env.config) + 5000);
  ok = ok && env.WaitForCredits(InitBound(env.config));

  // The reset cleared the enables, so the settings are drawn again.
  ok = ok && prefetch.Start();
  env.before_cycle = tick;
  env.Run(RunLength(env, 3000));
  env.before_cycle = nullptr;
  ok = ok && env.Quiesce(60000) && Sweep(env, settings.pool) && env.Quiesce(20000) && prefetch.Finish();
  TB_INFO("reads checked %" PRIu64, env.scoreboard.reads_checked);
  return ok;
}

}  // namespace tb
