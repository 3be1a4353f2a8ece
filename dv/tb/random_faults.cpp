#include "random_faults.h"

namespace tb {

void QuietLines::Poison(Environment& env) {
  for (uint64_t la : failing) env.scoreboard.model.PoisonAll(la);
}

void QuietLines::Tick(Environment& env, Random& random) {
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

void Injector::Tick(const std::vector<uint64_t>& pool, const QuietLines& quiet) {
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

}  // namespace tb
