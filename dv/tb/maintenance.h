#ifndef DMSC_TB_MAINTENANCE_H
#define DMSC_TB_MAINTENANCE_H

#include <cstdint>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "../../sw/dmsc_regs.h"
#include "environment.h"

namespace tb {

// Both ends inclusive, as in MAINT_START and MAINT_END.
struct LineRange {
  uint64_t first = 0;
  uint64_t last = 0;
  bool Contains(uint64_t la) const { return la >= first && la <= last; }
};

// MAINT_CMD and MAINT_STATUS through the APB driver.
class MaintenanceDriver {
 public:
  explicit MaintenanceDriver(Environment& env) : env_(env) {}

  bool SetRange(const LineRange& range);
  bool Start(uint32_t op, int host = 0);
  bool Command(uint32_t op, const LineRange& range, int host = 0) { return SetRange(range) && Start(op, host); }
  bool Status(uint32_t* status) { return env_.ApbRead(DMSC_MAINT_STATUS, status); }
  bool WaitDone(uint64_t limit, const char* what);
  bool Run(uint32_t op, const LineRange& range, uint64_t limit, const char* what) {
    return Command(op, range) && WaitDone(limit, what);
  }

  // The engine takes maint_start in start_cycle and raises the fence in the next cycle. The
  // port registers the fence and acts on it one cycle later, so its outputs to the host are
  // quiet from the cycle after that.
  uint64_t FenceCycle() const { return start_cycle + 3; }

  uint64_t start_cycle = 0;  // first cycle after the edge that accepted the command
  uint64_t done_cycle = 0;   // setup cycle of the first MAINT_STATUS read that showed it ended
  uint32_t last_status = 0;

 private:
  Environment& env_;
};

// Walk of every set, with room for the actions and the trackers it waits on.
uint64_t WalkLimit(const Environment& env);

// Memory reads and writes per line, from the AXI ports.
class AxiLog {
 public:
  void Attach(Environment& env);
  void Detach(Environment& env);
  void Clear() { reads.clear(), writes.clear(); }
  int Reads(uint64_t la) const { return Count(reads, la); }
  int Writes(uint64_t la) const { return Count(writes, la); }

  std::unordered_map<uint64_t, int> reads;
  std::unordered_map<uint64_t, int> writes;

 private:
  static int Count(const std::unordered_map<uint64_t, int>& map, uint64_t la) {
    auto found = map.find(la);
    return found == map.end() ? 0 : found->second;
  }
};

// Every value a line has held in the reference model since a command was written, so
// that memory can be checked against the value at the command's place in the line's order.
class ValueHistory {
 public:
  void Attach(Environment& env);
  void Detach(Environment& env);
  void Open(Environment& env, const std::vector<uint64_t>& lines);
  bool MemoryHoldsOne(Environment& env, uint64_t la, std::string* seen) const;

 private:
  std::unordered_map<uint64_t, std::vector<LineValue>> values_;
};

// Memory value equal to the expected one in poison and in every word not poisoned.
bool SameLine(const LineValue& seen, const LineValue& expected);
std::string DescribeLine(const LineValue& value);

// Cycle of the first response of the last ReadShared or ReadOwn by which host took la,
// or zero when none has completed. Needs keep_completions.
uint64_t LastGrant(const Environment& env, int host, uint64_t la);

// A ReadOnce by the first of hosts, from start on, that may send one.
bool ReadOnceBy(Environment& env, const std::vector<int>& hosts, size_t start, uint64_t la);

// Lines of one slice that share la's directory set.
std::vector<uint64_t> SameDirectorySet(const Environment& env, uint64_t la, int count);

// Reference model side of a host removal: lines the home poisons and lines that a
// ReadOwn racing the fence may poison, applied when the host stops.
void ApplyDeparture(Environment& env, int host, const Departure& departure);

// Error log and counter reads
struct ErrorRecord {
  uint32_t info = 0;
  uint64_t address = 0;
  uint32_t syndrome = 0;
  uint32_t Type() const { return info & DMSC_ERR_INFO_TYPE_MASK; }
  uint32_t Source() const { return (info & DMSC_ERR_INFO_SOURCE_MASK) >> DMSC_ERR_INFO_SOURCE_SHIFT; }
  uint32_t Way() const { return (info & DMSC_ERR_INFO_WAY_MASK) >> DMSC_ERR_INFO_WAY_SHIFT; }
  uint32_t Set() const { return (info & DMSC_ERR_INFO_SET_MASK) >> DMSC_ERR_INFO_SET_SHIFT; }
};
bool ReadErrorRecord(Environment& env, bool first, ErrorRecord* record);
bool ReadErrorCounts(Environment& env, uint32_t* corrected, uint32_t* uncorrected, uint32_t* other);

}  // namespace tb

#endif
