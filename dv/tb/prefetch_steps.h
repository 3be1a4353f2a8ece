#ifndef DMSC_TB_PREFETCH_STEPS_H
#define DMSC_TB_PREFETCH_STEPS_H

#include <cstdint>
#include <initializer_list>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "dmsc_defs.h"
#include "environment.h"
#include "fault_inject.h"
#include "maintenance.h"
#include "prefetch.h"

namespace tb {

// COUNTERS
enum PrefetchCounter {
  kPfIssued,
  kPfDropPort,
  kPfDropRouter,
  kPfDropSlice,
  kPfDropOrder,
  kPfDropOutcome,
  kPfFilled,
  kPfUseful,
  kPfUnused,
  kPfCounterCount
};

struct PrefetchCounts {
  uint64_t value[kPfCounterCount] = {};
  uint64_t& operator[](int counter) { return value[counter]; }
  uint64_t operator[](int counter) const { return value[counter]; }
  uint64_t Drops() const {
    return value[kPfDropRouter] + value[kPfDropSlice] + value[kPfDropOrder] + value[kPfDropOutcome];
  }
};

PrefetchCounts operator-(const PrefetchCounts& after, const PrefetchCounts& before);
PrefetchCounts Counts(std::initializer_list<std::pair<PrefetchCounter, uint64_t>> values);
const char* PrefetchCounterName(int counter);
std::string DescribeCounts(const PrefetchCounts& counts);

bool ReadPrefetchCounts(Environment& env, PrefetchCounts* counts);

// Every counter must have moved by exactly the expected amount.
bool ExpectCounts(const PrefetchCounts& seen, const PrefetchCounts& expected, const char* step);

// PF_ISSUED must equal the drops past the port plus PF_FILLED, and PF_FILLED the useful and
// unused lines plus those still PREFETCHED and those lost to an uncorrectable tag, which the
// test counts. Valid only once no prefetch is in a router register or a slice.
bool CheckIdentities(FaultInjector& faults, const PrefetchCounts& counts, uint64_t lost_tags, const char* step);

// REGISTERS
// The configuration is read back, so a test never runs with a clamped value it did not ask for.
bool SetPrefetchConfig(Environment& env, int region, int degree, int distance);
// Degree and distance alone, written without byte lane 0 so that no stream table is cleared.
bool SetPrefetchShape(Environment& env, int degree, int distance);
bool SetPrefetchEnable(Environment& env, const std::vector<int>& hosts);
bool SetHostClassTo(Environment& env, int host, int cls);
bool SetClassMask(Environment& env, int cls, uint32_t mask);
bool ClearEventCounters(Environment& env);

// Brings the block up unloaded, with one-line prefetches (degree 1, distance 1, 4 KiB
// regions) for the listed hosts, so each confirmed read asks for exactly the next line.
bool PrefetchBringUp(Environment& env, const std::vector<int>& hosts);

// STREAMS
// A line at offset 32 of a 4 KiB region that no earlier call returned a line of.
uint64_t StreamTarget(Environment& env);
// A line of la's slice and set, of a cache or directory with this many sets, at an offset
// of its region that leaves room below it for three training reads in other sets. The
// last of them can be asked to fall in another slice than la.
uint64_t TargetBeside(Environment& env, uint64_t la, int sets, bool last_read_elsewhere = false);
// Reads of la - 3, la - 2 and la - 1 in that order. With the one-line settings the third
// confirms a stride of one and asks for la. Returns the rid of the third read.
int Train(Environment& env, int host, uint64_t la, uint32_t op = dmsc::kReadOnce);
bool TrainAndWait(Environment& env, int host, uint64_t la, uint32_t op = dmsc::kReadOnce);

// Hosts idle, memory ports idle, and time for the counters to show the last events.
bool Settle(Environment& env, uint64_t limit = 20000);

// Memory latency of every port, returning the old one.
int SetMemoryLatency(Environment& env, int latency);

// Cycles the host model waits before it answers snoops.
void SetSnoopDelay(Environment& env, int host, int delay);

// Snoops sent to any host for the line since the call.
class LineSnoops {
 public:
  void Attach(Environment& env);
  void Detach(Environment& env);
  int Snoops(uint64_t la) const;

 private:
  std::vector<std::pair<int, uint64_t>> seen_;
};

// One prefetch case at a time, each checked against the counters it should move.
class PrefetchBench {
 public:
  explicit PrefetchBench(Environment& env);
  ~PrefetchBench();

  bool Begin() { return ReadPrefetchCounts(env, &mark_); }
  // Settles the block and gives how far every counter moved since Begin.
  bool Moved(PrefetchCounts* moved);
  bool End(const std::string& step, const PrefetchCounts& expected);
  bool Identities(const std::string& step) { return CheckIdentities(faults, total_, lost_tags, step.c_str()); }
  bool ExpectState(uint64_t la, int state, const std::string& step);
  bool ExpectReads(uint64_t la, int reads, const std::string& step);

  // The prefetch is past P2 and waits for its fill once the third training read has been
  // sent this long ago, since a prefetch takes only idle cycles at the router and at P0.
  bool WaitPrefetchOrdered(int host, int third);

  Environment& env;
  FaultInjector faults;
  AxiLog axi;
  uint64_t lost_tags = 0;

 private:
  PrefetchCounts mark_;
  PrefetchCounts total_;
};

// Cycles from a request's send to its completion, from the completion list.
uint64_t CompletionLatency(const Environment& env, int host, uint64_t la);

}  // namespace tb

#endif
