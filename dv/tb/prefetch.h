#ifndef DMSC_TB_PREFETCH_H
#define DMSC_TB_PREFETCH_H

#include <cstdint>
#include <vector>

#include "environment.h"
#include "stride_model.h"

namespace tb {

struct PrefetchCounters {
  uint64_t issued = 0;
  uint64_t drop_port = 0;
  uint64_t drop_router = 0;
  uint64_t drop_slice = 0;
  uint64_t drop_order = 0;
  uint64_t drop_outcome = 0;
  uint64_t filled = 0;
  uint64_t useful = 0;
  uint64_t unused = 0;
};

// REGISTERS
bool PrefetchEnable(Environment& env, uint64_t host_mask);
bool PrefetchConfig(Environment& env, int region, int degree, int distance);
bool ApplyPrefetch(Environment& env, const PrefetchSettings& settings);
bool ReadPrefetchCounters(Environment& env, PrefetchCounters* counters);

// Turns every detector off and waits until no prefetch can still be in a router register or
// a slice: 16 cycles in a register, 16 at P0, then its memory read and one pass. Hosts must
// have stopped sending.
bool DrainPrefetches(Environment& env, uint64_t limit = 20000);

// The accounting identities of a drained block. Candidates is the count of lines the
// detectors asked for, or negative when the test does not know it.
bool CheckPrefetchIdentities(Environment& env, const PrefetchCounters& counters, int64_t candidates = -1);

// Settings drawn within the register ranges, with an enable mask that is never empty.
PrefetchSettings DrawPrefetch(const Environment& env, Random& random);

// Prefetching in the random suite, on odd seeds: drawn settings from the start, and new ones
// written under traffic at drawn cycles without waiting for the writes.
class RandomPrefetch {
 public:
  RandomPrefetch(Environment& env, uint64_t cycles);

  bool on() const { return on_; }
  bool Start();
  void Tick();
  void Forget() { writes_.clear(); }
  bool Finish();

 private:
  Environment& env_;
  Random random_;
  bool on_;
  std::vector<uint64_t> change_cycles_;
  std::vector<ApbResult*> writes_;
};

}  // namespace tb

#endif
