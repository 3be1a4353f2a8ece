#include <cinttypes>
#include <cstdlib>
#include <cstring>

#include "prefetch.h"
#include "random_faults.h"
#include "tests.h"
#include "traffic.h"

namespace tb {

uint64_t NumberArgument(const Environment& env, const char* name, uint64_t fallback) {
  size_t length = std::strlen(name);
  for (const std::string& argument : env.options.simulator_arguments) {
    if (argument.compare(0, length, name) == 0) return std::strtoull(argument.c_str() + length, nullptr, 0);
  }
  return fallback;
}

// Everything at once, for long runs on many seeds outside CI
TB_TEST(random_soak) {
  env.watchdog_bound = 40000;
  env.options.check_reset_outputs = true;
  if (!BringUp(env)) return false;
  Random chooser(env.options.seed * 17 + 9);
  env.SetBackpressure(chooser);
  for (int host = 0; host < env.Hosts(); ++host) {
    if (chooser.Chance(0.3)) env.Host(host).settings.snoop_delay_max = chooser.Range(100, 400);
  }

  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, 48 + static_cast<int>(chooser.Below(64)), 2);
  settings.issue_rate = 0.15 + 0.1 * static_cast<double>(chooser.Below(3));
  settings.weights[0] = 35;
  settings.weights[1] = 25;
  settings.weights[2] = 15;
  settings.weights[3] = 25;
  settings.clean_evict_share = 0.7;
  settings.evict_rate = 0.05;
  RandomTraffic traffic(env, settings, env.options.seed);

  QuietLines quiet;
  for (int i = 0; i < 8; ++i) {
    uint64_t la = FreshLine(env);
    quiet.lines.push_back(la);
    if (i % 2 == 0) {
      quiet.failing.insert(la);
      env.Port(env.PortOf(la)).read_errors[la] = dmsc::kAxiSlvErr;
    }
  }
  quiet.Poison(env);
  Injector injector(env, chooser);

  uint64_t scale = NumberArgument(env, "+run_scale=", 1);
  uint64_t length = (env.config.hosts >= 64 ? 3000 : env.config.hosts >= 16 ? 6000 : 12000) * scale;
  int segments = 1 + static_cast<int>(chooser.Below(3));
  RandomPrefetch prefetch(env, length);
  bool ok = true;
  for (int segment = 0; segment < segments && ok; ++segment) {
    if (segment > 0) {
      env.before_cycle = nullptr;
      env.ResetBlock(4 + static_cast<int>(chooser.Below(4)));
      quiet.Poison(env);
      injector.Forget();
      prefetch.Forget();
      ok = env.WaitForCredits(InitBound(env.config));
    }
    ok = ok && prefetch.Start();
    env.before_cycle = [&]() {
      traffic.Tick();
      quiet.Tick(env, chooser);
      injector.Tick(settings.pool, quiet);
      prefetch.Tick();
    };
    env.Run(length / static_cast<uint64_t>(segments));
  }
  env.before_cycle = nullptr;
  ok = ok && env.Quiesce(60000);

  // Every line read once more
  std::vector<uint64_t> all = settings.pool;
  all.insert(all.end(), quiet.lines.begin(), quiet.lines.end());
  for (size_t i = 0; i < all.size() && ok; ++i) {
    int host = static_cast<int>(i % static_cast<size_t>(env.Hosts()));
    if (!env.Host(host).CanIssue(dmsc::kReadOnce, all[i])) host = (host + 1) % env.Hosts();
    ok = Do(env, host, dmsc::kReadOnce, all[i]);
  }
  ok = ok && env.Quiesce(20000) && prefetch.Finish();
  TB_INFO("soak: %d segments, %" PRIu64 " reads checked, %" PRIu64 " bit flips injected", segments,
          env.scoreboard.reads_checked, injector.injected);
  ok = ok && Expect(env.scoreboard.reads_checked > 100, "too few reads checked");
  return ok && Expect(injector.injected > 0, "no bit flip was injected");
}

}  // namespace tb
