#include <cinttypes>
#include <cstdlib>
#include <cstring>
#include <set>

#include "fault_inject.h"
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

namespace {

// Lines that are only ever read, some behind a memory read error. Their value never
// changes, so errors injected into them have an outcome the model can predict.
struct QuietLines {
  std::vector<uint64_t> lines;
  std::set<uint64_t> failing;

  void Poison(Environment& env) {
    for (uint64_t la : failing) env.scoreboard.model.PoisonAll(la);
  }
  void Tick(Environment& env, Random& random) {
    if (lines.empty() || !random.Chance(0.05)) return;
    uint64_t la = lines[random.Below(lines.size())];
    HostModel& host = env.Host(static_cast<int>(random.Below(static_cast<uint64_t>(env.Hosts()))));
    if (host.Outstanding() >= 8 || host.Busy(la)) return;
    if (host.State(la) != LineState::kI) {
      if (random.Chance(0.5)) {
        host.Issue(dmsc::kCleanEvict, la);
      } else {
        host.Drop(la);
      }
    } else {
      host.Issue(random.Chance(0.5) ? dmsc::kReadShared : dmsc::kReadOnce, la);
    }
  }
};

// Flips one bit of an entry that was not flipped before, so two flips never meet in one code word.
class Injector {
 public:
  Injector(Environment& env, Random& random) : faults_(env.config), random_(random) {}

  void Tick(const std::vector<uint64_t>& pool, const QuietLines& quiet) {
    if (!random_.Chance(0.004)) return;
    bool double_bit = random_.Chance(0.3) && !quiet.lines.empty();
    const std::vector<uint64_t>& lines = double_bit ? quiet.lines : pool;
    uint64_t la = lines[random_.Below(lines.size())];
    int kind = double_bit ? 0 : static_cast<int>(random_.Below(3));
    if (!flipped_.insert({la, kind}).second) return;
    int bit = static_cast<int>(random_.Below(16));
    int second = double_bit ? bit + 1 + static_cast<int>(random_.Below(20)) : -1;
    bool hit = false;
    if (kind == 0) {
      hit = faults_.flip_data(la, static_cast<int>(random_.Below(8)), bit, second);
    } else if (kind == 1) {
      hit = random_.Chance(0.5) ? faults_.flip_tag(la, tag_field::address, bit % 8)
                                : faults_.flip_tag(la, tag_field::state, bit % 2);
    } else {
      hit = random_.Chance(0.5) ? faults_.flip_directory(la, dir_field::address, bit % 8)
                                : faults_.flip_directory(la, dir_field::payload, bit % 2);
    }
    if (hit) ++injected;
  }
  void Forget() { flipped_.clear(); }

  uint64_t injected = 0;

 private:
  FaultInjector faults_;
  Random& random_;
  std::set<std::pair<uint64_t, int>> flipped_;
};

}  // namespace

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
  bool ok = true;
  for (int segment = 0; segment < segments && ok; ++segment) {
    if (segment > 0) {
      env.before_cycle = nullptr;
      env.ResetBlock(4 + static_cast<int>(chooser.Below(4)));
      quiet.Poison(env);
      injector.Forget();
      ok = env.WaitForCredits(InitBound(env.config));
    }
    env.before_cycle = [&]() {
      traffic.Tick();
      quiet.Tick(env, chooser);
      injector.Tick(settings.pool, quiet);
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
  ok = ok && env.Quiesce(20000);
  TB_INFO("soak: %d segments, %" PRIu64 " reads checked, %" PRIu64 " bit flips injected", segments,
          env.scoreboard.reads_checked, injector.injected);
  ok = ok && Expect(env.scoreboard.reads_checked > 100, "too few reads checked");
  return ok && Expect(injector.injected > 0, "no bit flip was injected");
}

}  // namespace tb
