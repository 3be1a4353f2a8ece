#include "traffic.h"

#include <algorithm>

namespace tb {

RandomTraffic::RandomTraffic(Environment& environment, const TrafficSettings& settings_in, uint64_t seed)
    : settings(settings_in), environment_(environment), random_(seed) {}

void RandomTraffic::Install() {
  environment_.before_cycle = [this]() { Tick(); };
}

void RandomTraffic::Tick() {
  if (settings.hosts.empty()) {
    for (int index = 0; index < environment_.Hosts(); ++index) TickHost(index);
  } else {
    for (int index : settings.hosts) TickHost(index);
  }
}

void RandomTraffic::Evict(HostModel& host, uint64_t la, bool settling) {
  LineState state = host.State(la);
  if (host.Busy(la) || state == LineState::kI) return;
  if (state == LineState::kUD) {
    host.Issue(dmsc::kWriteBack, la);
  } else if (random_.Chance(settings.clean_evict_share) && !settling) {
    host.Issue(dmsc::kCleanEvict, la);
  } else {
    host.Drop(la);
  }
}

void RandomTraffic::TickHost(int index) {
  HostModel& host = environment_.Host(index);
  bool settling = index == settings.settling_host;
  if (!host.Started() || settings.pool.empty()) return;

  // Stores into unique lines
  if (random_.Chance(settings.store_rate) && host.HeldCount() > 0) {
    std::vector<uint64_t> held = host.HeldLines();
    uint64_t la = held[random_.Below(held.size())];
    LineState state = host.State(la);
    if (state == LineState::kUC || state == LineState::kUD) {
      uint8_t bytes[64];
      random_.Fill(bytes, 64);
      host.Store(la, bytes);
    }
  }

  // Evictions, forced above capacity
  bool over = static_cast<int>(host.HeldCount()) > settings.capacity;
  if ((over || random_.Chance(settings.evict_rate)) && host.HeldCount() > 0) {
    std::vector<uint64_t> held = host.HeldLines();
    Evict(host, held[random_.Below(held.size())], settling);
  }

  // New requests
  if (host.Outstanding() >= settings.max_outstanding || !random_.Chance(settings.issue_rate)) return;
  uint64_t la = settings.pool[random_.Below(settings.pool.size())];
  int total = settings.weights[0] + settings.weights[1] + settings.weights[2] + settings.weights[3];
  int pick = static_cast<int>(random_.Below(static_cast<uint64_t>(std::max(total, 1))));
  uint32_t op = dmsc::kReadShared;
  for (uint32_t candidate = 0; candidate < 4; ++candidate) {
    if (pick < settings.weights[candidate]) {
      op = candidate;
      break;
    }
    pick -= settings.weights[candidate];
  }
  // A ReadOnce behind the host's own ReadOwn of the line is left to its directed test,
  // since the specification does not yet say whether the home snoops its requester then.
  if (op == dmsc::kReadOnce && host.HasOutstandingRead(la)) return;
  if ((op == dmsc::kWriteNoSnoop || op == dmsc::kReadOwn) && settling) return;
  if (host.CanIssue(op, la)) {
    host.Issue(op, la);
  } else if (host.State(la) == LineState::kUD && random_.Chance(0.3)) {
    host.Issue(dmsc::kWriteBack, la);
  }
}

std::vector<uint64_t> MakePool(Environment& environment, Random& random, int lines, int same_set_groups) {
  std::vector<uint64_t> pool;
  uint64_t base = (random.Next() & 0xffffffull) << 8;
  for (int group = 0; group < same_set_groups && static_cast<int>(pool.size()) < lines; ++group) {
    uint64_t anchor = base + random.Below(1u << 20);
    pool.push_back(anchor);
    for (uint64_t la : environment.SameCacheSet(anchor, environment.config.cache_ways + 2)) {
      if (static_cast<int>(pool.size()) >= lines) break;
      pool.push_back(la);
    }
  }
  while (static_cast<int>(pool.size()) < lines) pool.push_back(base + random.Below(1ull << 24));
  std::sort(pool.begin(), pool.end());
  pool.erase(std::unique(pool.begin(), pool.end()), pool.end());
  return pool;
}

}  // namespace tb
