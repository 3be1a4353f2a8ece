#ifndef DMSC_TB_TRAFFIC_H
#define DMSC_TB_TRAFFIC_H

#include <cstdint>
#include <vector>

#include "common.h"
#include "environment.h"

namespace tb {

struct TrafficSettings {
  std::vector<uint64_t> pool;
  double issue_rate = 0.2;
  // ReadShared, ReadOwn, ReadOnce, WriteNoSnoop
  int weights[4] = {40, 30, 15, 15};
  double store_rate = 0.05;
  double evict_rate = 0.03;
  double clean_evict_share = 0.5;
  int capacity = 24;
  int max_outstanding = 12;
  std::vector<int> hosts;  // empty for every host
  int settling_host = -1;  // sends no CleanEvict, WriteNoSnoop or ReadOwn
};

// Random requests, stores and evictions for each host, within its obligations.
class RandomTraffic {
 public:
  RandomTraffic(Environment& environment, const TrafficSettings& settings, uint64_t seed);
  void Tick();
  void Install();
  TrafficSettings settings;

 private:
  void TickHost(int index);
  void Evict(HostModel& host, uint64_t la, bool settling);

  Environment& environment_;
  Random random_;
};

// A pool of line addresses spread over slices, with some sharing a cache set.
std::vector<uint64_t> MakePool(Environment& environment, Random& random, int lines, int same_set_groups);

}  // namespace tb

#endif
