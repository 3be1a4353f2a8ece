#ifndef DMSC_TB_RANDOM_FAULTS_H
#define DMSC_TB_RANDOM_FAULTS_H

#include <cstdint>
#include <set>
#include <utility>
#include <vector>

#include "environment.h"
#include "fault_inject.h"

namespace tb {

// Lines that are only ever read, some behind a memory read error. Their value never
// changes, so errors injected into them have an outcome the model can predict.
struct QuietLines {
  std::vector<uint64_t> lines;
  std::set<uint64_t> failing;

  void Poison(Environment& env);
  void Tick(Environment& env, Random& random);
};

// Flips one bit of an entry that was not flipped before, so two flips never meet in one code word.
class Injector {
 public:
  Injector(Environment& env, Random& random) : faults_(env.config), random_(random) {}

  void Tick(const std::vector<uint64_t>& pool, const QuietLines& quiet);
  void Forget() { flipped_.clear(); }

  uint64_t injected = 0;

 private:
  FaultInjector faults_;
  Random& random_;
  std::set<std::pair<uint64_t, int>> flipped_;
};

}  // namespace tb

#endif
