#include <algorithm>
#include <cinttypes>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "class_model.h"
#include "tests.h"

namespace tb {
namespace {

// REGISTERS
constexpr uint32_t kPrefetchCounterBase = 0x380;
constexpr uint32_t kPrefetchEnableLow = 0x3d0;
constexpr uint32_t kPrefetchEnableHigh = 0x3d4;
constexpr uint32_t kPrefetchConfig = 0x3d8;
constexpr uint32_t kEvictions = 0x128;
constexpr int kStreams = DMSC_CFG_PREFETCH_STREAMS;

enum Counter { kIssued, kDropPort, kDropRouter, kDropSlice, kDropOrder, kDropOutcome, kFilled, kUseful, kUnused, kCounters };
const char* const kCounterNames[kCounters] = {"PF_ISSUED",    "PF_DROP_PORT",    "PF_DROP_ROUTER",
                                              "PF_DROP_SLICE", "PF_DROP_ORDER",  "PF_DROP_OUTCOME",
                                              "PF_FILLED",     "PF_USEFUL",      "PF_UNUSED"};

struct Counts {
  uint64_t value[kCounters] = {};
  uint64_t operator[](int index) const { return value[index]; }
};

bool ReadCounts(Environment& env, Counts* counts) {
  bool ok = true;
  for (int index = 0; index < kCounters && ok; ++index) {
    ok = env.ReadCounter(kPrefetchCounterBase + 8u * static_cast<uint32_t>(index), &counts->value[index]);
  }
  return ok;
}

void PrintCounts(const Counts& counts, const std::string& step) {
  std::string text;
  for (int index = 0; index < kCounters; ++index) {
    text += " " + std::string(kCounterNames[index]) + " " + std::to_string(counts[index]);
  }
  TB_INFO("%s:%s", step.c_str(), text.c_str());
}

bool ClearCounts(Environment& env) {
  bool ok = env.ApbWrite(kCounterControlAddress, 1);
  env.Run(8);
  return ok;
}

uint32_t ConfigWord(int region, int degree, int distance) {
  return static_cast<uint32_t>(region) | static_cast<uint32_t>(degree) << 8 | static_cast<uint32_t>(distance) << 16;
}

bool Configure(Environment& env, int region, int degree, int distance) {
  uint32_t word = ConfigWord(region, degree, distance);
  uint32_t read = 0;
  bool ok = env.ApbWrite(kPrefetchConfig, word) && env.ApbRead(kPrefetchConfig, &read);
  return ok && Expect(read == word, "PREFETCH_CONFIG reads 0x%08x after a write of 0x%08x", read, word);
}

std::vector<int> AllHosts(Environment& env) {
  std::vector<int> hosts;
  for (int host = 0; host < env.Hosts(); ++host) hosts.push_back(host);
  return hosts;
}

// Bits that the build keeps: none without a detector, else one per host.
void EnableWords(Environment& env, const std::vector<int>& hosts, uint32_t* low, uint32_t* high) {
  *low = 0;
  *high = 0;
  for (int host : hosts) {
    if (host < env.Hosts()) (host < 32 ? *low : *high) |= 1u << (host & 31);
  }
  if (kStreams == 0) *low = *high = 0;
}

bool SetEnables(Environment& env, const std::vector<int>& hosts) {
  uint32_t low = 0;
  uint32_t high = 0;
  EnableWords(env, hosts, &low, &high);
  bool ok = env.ApbWrite(kPrefetchEnableLow, low) && env.ApbWrite(kPrefetchEnableHigh, high);
  env.Run(4);
  return ok;
}

bool CheckEnables(Environment& env, const std::vector<int>& hosts) {
  uint32_t low = 0;
  uint32_t high = 0;
  EnableWords(env, hosts, &low, &high);
  uint32_t read_low = 0;
  uint32_t read_high = 0;
  bool ok = env.ApbRead(kPrefetchEnableLow, &read_low) && env.ApbRead(kPrefetchEnableHigh, &read_high);
  ok = ok && Expect(read_low == low, "PREFETCH_ENABLE_LO reads 0x%08x, expected 0x%08x", read_low, low);
  return ok && Expect(read_high == high, "PREFETCH_ENABLE_HI reads 0x%08x, expected 0x%08x", read_high, high);
}

bool PortsIdle(Environment& env) {
  for (int port = 0; port < env.Ports(); ++port) {
    if (!env.Port(port).Idle()) return false;
  }
  return true;
}

// Queue heads, router registers and P0 slots each give up after 16 cycles, and a prefetch
// that holds a tracker then needs only its memory read and the fill's write.
bool Drain(Environment& env) {
  bool ok = env.Quiesce(20000) && env.RunUntil([&env]() { return PortsIdle(env); }, 20000, "memory ports idle");
  env.Run(dmsc::kPrefetchAge * (dmsc::kPrefetchQueue + 2));
  ok = ok && env.RunUntil([&env]() { return PortsIdle(env); }, 20000, "memory ports idle");
  env.Run(64);
  return ok;
}

bool CheckSliceIdentity(const Counts& counts, const std::string& step) {
  uint64_t ends = counts[kDropRouter] + counts[kDropSlice] + counts[kDropOrder] + counts[kDropOutcome] + counts[kFilled];
  return Expect(counts[kIssued] == ends,
                "%s: PF_ISSUED %" PRIu64 " but router, slice, order and outcome drops and fills add up to %" PRIu64,
                step.c_str(), counts[kIssued], ends);
}

// TRAINING MODEL
// The detector of one port, stepped once per accepted request in arrival order.
class Detector {
 public:
  explicit Detector(int streams) : entries_(static_cast<size_t>(streams)) {}

  void Configure(int region, int degree, int distance) {
    region_ = region;
    degree_ = degree;
    distance_ = distance;
  }

  void Clear() {
    for (Entry& entry : entries_) entry = Entry();
    pointer_ = 0;
  }

  std::vector<uint64_t> Access(uint32_t op, uint64_t la) {
    std::vector<uint64_t> candidates;
    if (entries_.empty() || op > dmsc::kReadOnce) return candidates;
    const uint64_t lines = uint64_t{1} << (dmsc::kPrefetchRegionLinesLog2 + region_);
    const uint64_t base = la & ~(lines - 1);
    const int64_t offset = static_cast<int64_t>(la & (lines - 1));

    // Lookup
    Entry* entry = nullptr;
    int matches = 0;
    for (Entry& candidate : entries_) {
      if (candidate.valid && (candidate.last & ~(lines - 1)) == base) {
        entry = &candidate;
        ++matches;
      }
    }
    if (matches > 1) TB_ERROR("detector model: %d entries match line %" PRIx64, matches, la);

    // Miss
    if (entry == nullptr) {
      Entry& replaced = entries_[static_cast<size_t>(pointer_)];
      replaced = Entry();
      replaced.valid = true;
      replaced.last = la;
      pointer_ = (pointer_ + 1) % static_cast<int>(entries_.size());
      return candidates;
    }

    // Hit
    int64_t step = offset - static_cast<int64_t>(entry->last & (lines - 1));
    if (step == 0) return candidates;
    if (step != entry->stride) {
      entry->stride = step >= -dmsc::kPrefetchStrideMax && step <= dmsc::kPrefetchStrideMax ? step : 0;
      entry->ahead = 0;
      entry->last = la;
      return candidates;
    }
    entry->ahead = std::max(entry->ahead - 1, 0);
    entry->last = la;

    // Candidates
    int64_t from = entry->ahead > 0 ? entry->asked : offset;
    int produced = 0;
    for (int j = 0; j < dmsc::kPrefetchDegreeMax; ++j) {
      int64_t next = from + (j + 1) * entry->stride;
      if (j >= degree_ || entry->ahead + j + 1 > distance_ || next < 0 || next >= static_cast<int64_t>(lines)) break;
      candidates.push_back(base + static_cast<uint64_t>(next));
      ++produced;
    }
    entry->ahead += produced;
    if (produced > 0) entry->asked = from + produced * entry->stride;
    return candidates;
  }

 private:
  struct Entry {
    bool valid = false;
    uint64_t last = 0;
    int64_t stride = 0;
    int ahead = 0;
    int64_t asked = 0;
  };

  std::vector<Entry> entries_;
  int pointer_ = 0;
  int region_ = 0;
  int degree_ = 4;
  int distance_ = 16;
};

// The example of the training steps, as a check on the model itself.
bool ModelMatchesExample() {
  Detector detector(8);
  detector.Configure(0, 4, 16);
  std::vector<uint64_t> asked;
  for (uint64_t la = 0x100; la <= 0x13f; ++la) {
    std::vector<uint64_t> lines = detector.Access(dmsc::kReadShared, la);
    if (la == 0x102) {
      bool ok = lines == std::vector<uint64_t>{0x103, 0x104, 0x105, 0x106};
      if (!Expect(ok, "detector model: the third read of the example asked for %zu lines", lines.size())) return false;
    }
    if (la == 0x103) {
      bool ok = lines == std::vector<uint64_t>{0x107, 0x108, 0x109, 0x10a};
      if (!Expect(ok, "detector model: the fourth read of the example asked for %zu lines", lines.size())) return false;
    }
    asked.insert(asked.end(), lines.begin(), lines.end());
  }
  bool ok = !asked.empty() && asked.back() == 0x13f;
  for (uint64_t la : asked) ok = ok && la >= 0x103 && la <= 0x13f;
  return Expect(ok, "detector model: the example's stream left its region or stopped short of its end");
}

// MEMORY READS
struct ReadLog {
  std::unordered_map<uint64_t, std::vector<uint64_t>> cycles;
  uint64_t total = 0;

  void Attach(Environment& env) {
    for (int port = 0; port < env.Ports(); ++port) {
      env.Port(port).on_accept = [this, &env](uint64_t la, bool write) {
        if (write) return;
        cycles[la].push_back(env.Cycle());
        ++total;
      };
    }
  }
  void Detach(Environment& env) {
    for (int port = 0; port < env.Ports(); ++port) env.Port(port).on_accept = nullptr;
  }
  void Clear() {
    cycles.clear();
    total = 0;
  }
};

// STRIDED TRAFFIC
struct Stream {
  int host = 0;
  uint64_t first = 0;
  int64_t stride = 1;
  uint64_t length = 0;
  uint64_t issued = 0;

  uint64_t Line(uint64_t index) const { return first + static_cast<uint64_t>(static_cast<int64_t>(index) * stride); }
};

// Every host with streams runs them in turn, one request a cycle, and silently drops each
// line once it has arrived. Each accepted read steps that host's detector model.
class StreamTraffic {
 public:
  StreamTraffic(Environment& env, int outstanding, int streams = kStreams) : env_(env), outstanding_(outstanding) {
    for (int host = 0; host < env.Hosts(); ++host) detectors.emplace_back(streams);
    turn_.assign(static_cast<size_t>(env.Hosts()), 0);
  }

  void Configure(int region, int degree, int distance) {
    for (Detector& detector : detectors) detector.Configure(region, degree, distance);
  }
  void ClearModel() {
    for (Detector& detector : detectors) detector.Clear();
  }

  void Add(const Stream& stream) { streams.push_back(stream); }

  void Tick() {
    for (int host = 0; host < env_.Hosts(); ++host) {
      std::vector<size_t> own;
      for (size_t index = 0; index < streams.size(); ++index) {
        if (streams[index].host == host) own.push_back(index);
      }
      if (own.empty()) continue;
      HostModel& model = env_.Host(host);
      for (uint64_t la : model.HeldLines()) {
        if (!model.Busy(la)) model.Drop(la);
      }
      own.erase(std::remove_if(own.begin(), own.end(),
                               [this](size_t index) { return streams[index].issued >= streams[index].length; }),
                own.end());
      if (paused || own.empty() || model.Outstanding() >= outstanding_) continue;
      Stream& stream = streams[own[turn_[static_cast<size_t>(host)]++ % own.size()]];
      uint64_t la = stream.Line(stream.issued);
      if (model.Issue(op, la) < 0) continue;
      ++stream.issued;
      if (first_issue == 0) first_issue = env_.Cycle();
      demand.insert(la);
      for (uint64_t line : detectors[static_cast<size_t>(host)].Access(op, la)) {
        candidates.insert(line);
        ++candidate_count;
      }
    }
  }

  bool Issued() const {
    for (const Stream& stream : streams) {
      if (stream.issued < stream.length) return false;
    }
    return true;
  }

  void Install() {
    env_.before_cycle = [this]() { Tick(); };
  }

  uint32_t op = dmsc::kReadShared;
  bool paused = false;
  std::vector<Stream> streams;
  std::vector<Detector> detectors;
  std::unordered_set<uint64_t> demand;
  std::unordered_set<uint64_t> candidates;
  uint64_t candidate_count = 0;
  uint64_t first_issue = 0;

 private:
  Environment& env_;
  int outstanding_;
  std::vector<size_t> turn_;
};

// Runs the streams to completion and returns the cycle of the last completion.
bool RunStreams(Environment& env, StreamTraffic& traffic, uint64_t limit, uint64_t* end) {
  traffic.Install();
  bool ok = env.RunUntil([&]() { return traffic.Issued() && env.AllIdle(); }, limit, "stream completion");
  *end = env.Cycle();
  env.before_cycle = nullptr;
  return ok;
}

// Send cycle of the first demand read of each line, from the kept completions.
std::unordered_map<uint64_t, uint64_t> FirstSends(Environment& env) {
  std::unordered_map<uint64_t, uint64_t> sends;
  for (const Completion& completion : env.scoreboard.completions) {
    auto found = sends.find(completion.la);
    if (found == sends.end() || completion.send_cycle < found->second) sends[completion.la] = completion.send_cycle;
  }
  return sends;
}

// What the ports show of the prefetches of one run.
struct StreamResult {
  uint64_t demand = 0;
  uint64_t reads_ahead = 0;  // demand lines read from memory before their request was sent
  uint64_t undemanded = 0;   // lines read from memory that no host asked for
  uint64_t demand_candidates = 0;
  Counts counts;
};

// Every line read from memory is one that the model's detectors asked for, or a demand line
// read no earlier than its request was sent. No line is read twice, because every line is
// new and no run fills a cache set.
bool CheckMemoryReads(Environment& env, const StreamTraffic& traffic, const ReadLog& log, const std::string& step,
                      StreamResult* result) {
  std::unordered_map<uint64_t, uint64_t> sends = FirstSends(env);
  int errors = 0;
  result->demand = traffic.demand.size();
  for (uint64_t la : traffic.demand) result->demand_candidates += traffic.candidates.count(la);
  for (const auto& entry : log.cycles) {
    uint64_t la = entry.first;
    uint64_t first = entry.second.front();
    auto send = sends.find(la);
    bool demanded = send != sends.end() && traffic.demand.count(la) != 0;
    if (demanded && first < send->second) ++result->reads_ahead;
    if (!demanded) ++result->undemanded;
    if (entry.second.size() > 1 && errors < 8) {
      ++errors;
      TB_ERROR("%s: line %" PRIx64 " read from memory %zu times", step.c_str(), la, entry.second.size());
    }
    if (traffic.candidates.count(la) != 0 || (demanded && first >= send->second)) continue;
    if (errors < 8) {
      TB_ERROR("%s: line %" PRIx64 " read from memory at cycle %" PRIu64 ", asked for by no access%s", step.c_str(),
               la, first, demanded ? " before its demand read was sent" : "");
    }
    ++errors;
  }
  return errors == 0;
}

// The counters against the model's candidates and the memory reads seen at the ports.
bool CheckCounts(Environment& env, const StreamTraffic& traffic, const ReadLog& log, const std::string& step,
                 StreamResult* result) {
  bool ok = Drain(env) && ReadCounts(env, &result->counts);
  if (!ok) return false;
  const Counts& counts = result->counts;
  PrintCounts(counts, step);
  ok = CheckMemoryReads(env, traffic, log, step, result);
  ok = CheckSliceIdentity(counts, step) && ok;
  ok = Expect(counts[kIssued] + counts[kDropPort] == traffic.candidate_count,
              "%s: PF_ISSUED + PF_DROP_PORT is %" PRIu64 ", the training steps produced %" PRIu64 " candidates",
              step.c_str(), counts[kIssued] + counts[kDropPort], traffic.candidate_count) && ok;

  // Each demand line is read from memory once, by its own read or by a prefetch's.
  uint64_t expected_reads = result->demand - counts[kUseful] + counts[kFilled];
  ok = Expect(log.total == expected_reads,
              "%s: %" PRIu64 " memory reads, but %" PRIu64 " demand reads less PF_USEFUL plus PF_FILLED is %" PRIu64,
              step.c_str(), log.total, result->demand, expected_reads) && ok;
  ok = Expect(counts[kFilled] == counts[kUseful] + counts[kUnused] + result->undemanded,
              "%s: PF_FILLED %" PRIu64 ", PF_USEFUL %" PRIu64 " + PF_UNUSED %" PRIu64 " + %" PRIu64
              " prefetched lines never read",
              step.c_str(), counts[kFilled], counts[kUseful], counts[kUnused], result->undemanded) && ok;
  ok = Expect(counts[kUseful] >= result->reads_ahead && counts[kUseful] <= result->demand_candidates,
              "%s: PF_USEFUL %" PRIu64 " outside %" PRIu64 " (demand lines read before their request) to %" PRIu64
              " (demand lines asked for)",
              step.c_str(), counts[kUseful], result->reads_ahead, result->demand_candidates) && ok;
  return ok;
}

// A new block of lines for each run, so that every run starts cold. Blocks are aligned to
// the largest region and far apart.
uint64_t NextBlock() {
  static uint64_t next = 0x20000000ull;
  next += uint64_t{1} << 21;
  return next;
}

// ONE-HOST STREAM CASES
struct Case {
  const char* name;
  int64_t stride;
  int region;
  bool target;
};

struct CaseFigures {
  double served = 0;
  double speedup = 0;
  double lines_per_cycle_on = 0;
  double lines_per_cycle_off = 0;
};

// The first line of a run, placed so that a run of 256 lines starts a quarter into a
// region of 1024 lines, or ends there going down.
uint64_t StreamStart(int64_t stride) { return NextBlock() + (stride > 0 ? 256 : 767); }

bool RunCase(Environment& env, const Case& spec, int host, uint64_t length, bool enabled, StreamResult* result,
             double* lines_per_cycle) {
  const std::string step = std::string(spec.name) + (enabled ? " on" : " off");
  bool ok = SetEnables(env, enabled ? std::vector<int>{host} : std::vector<int>{});
  ok = ok && Configure(env, spec.region, 4, 16) && ClearCounts(env);
  env.scoreboard.completions.clear();
  ReadLog log;
  log.Attach(env);
  StreamTraffic traffic(env, 16, enabled ? kStreams : 0);
  traffic.Configure(spec.region, 4, 16);
  Stream stream;
  stream.host = host;
  stream.first = StreamStart(spec.stride);
  stream.stride = spec.stride;
  stream.length = length;
  traffic.Add(stream);
  uint64_t end = 0;
  ok = ok && RunStreams(env, traffic, 200000, &end);
  uint64_t cycles = end - traffic.first_issue;
  *lines_per_cycle = static_cast<double>(length) / static_cast<double>(cycles);
  ok = ok && CheckCounts(env, traffic, log, step, result);
  log.Detach(env);
  TB_INFO("%s: %" PRIu64 " lines in %" PRIu64 " cycles, %" PRIu64 " memory reads, %" PRIu64
          " demand lines read ahead of their request",
          step.c_str(), length, cycles, log.total, result->reads_ahead);
  return ok;
}

bool StreamCase(Environment& env, const Case& spec, CaseFigures* figures) {
  const int host = 0;
  const uint64_t length = 256;
  StreamResult off;
  StreamResult on;
  bool ok = RunCase(env, spec, host, length, false, &off, &figures->lines_per_cycle_off);
  ok = ok && Expect(off.counts[kIssued] == 0 && off.counts[kDropPort] == 0,
                    "%s with prefetching off: %" PRIu64 " prefetches issued, %" PRIu64 " dropped at the port", spec.name,
                    off.counts[kIssued], off.counts[kDropPort]);
  ok = ok && RunCase(env, spec, host, length, true, &on, &figures->lines_per_cycle_on);
  if (!ok) return false;
  figures->served = 100.0 * static_cast<double>(on.counts[kUseful]) / static_cast<double>(on.demand);
  figures->speedup = figures->lines_per_cycle_on / figures->lines_per_cycle_off;
  std::string name = std::string(spec.name) + "_" + env.config.name;
  Report::Get().Metric("prefetch_served_" + name, figures->served, "percent");
  Report::Get().Metric("prefetch_read_ahead_" + name,
                       100.0 * static_cast<double>(on.reads_ahead) / static_cast<double>(on.demand), "percent");
  Report::Get().Metric("prefetch_speedup_" + name, figures->speedup, "ratio");
  Report::Get().Metric("prefetch_lines_per_cycle_" + name, figures->lines_per_cycle_on, "lines");
  Report::Get().Metric("stream_lines_per_cycle_" + name, figures->lines_per_cycle_off, "lines");
  return true;
}

// A build without a detector keeps every enable bit at zero and counts nothing.
bool NoDetector(Environment& env) {
  uint32_t param3 = 0;
  bool ok = env.ApbRead(kParam3Address, &param3);
  ok = ok && Expect(((param3 >> 8) & 0xff) == 0, "PARAM3 gives %u stream entries on a build without a detector",
                    (param3 >> 8) & 0xff);
  ok = ok && env.ApbWrite(kPrefetchEnableLow, 0xffffffffu) && env.ApbWrite(kPrefetchEnableHigh, 0xffffffffu);
  ok = ok && CheckEnables(env, AllHosts(env)) && Configure(env, 4, 4, 16) && ClearCounts(env);
  env.scoreboard.completions.clear();
  ReadLog log;
  log.Attach(env);
  StreamTraffic traffic(env, 16);
  for (int host = 0; host < env.Hosts(); ++host) {
    Stream stream;
    stream.host = host;
    stream.first = StreamStart(1);
    stream.length = 128;
    traffic.Add(stream);
  }
  uint64_t end = 0;
  StreamResult result;
  ok = ok && RunStreams(env, traffic, 200000, &end) && CheckCounts(env, traffic, log, "no detector", &result);
  log.Detach(env);
  for (int index = 0; index < kCounters && ok; ++index) {
    ok = Expect(result.counts[index] == 0, "%s counted %" PRIu64 " on a build without a detector",
                kCounterNames[index], result.counts[index]);
  }
  return ok && Expect(log.total == result.demand, "%" PRIu64 " memory reads for %" PRIu64 " demand lines", log.total,
                      result.demand);
}

// PREFETCHING FOR A WHOLE TEST
// Enables every host from the end of each reset, ahead of the test's own traffic. The writes
// queue behind nothing and run while the arrays initialize.
void EnableAfterReset(Environment& env) {
  env.after_reset = [&env]() {
    env.apb.Write(kPrefetchEnableLow, 0xffffffffu);
    env.apb.Write(kPrefetchEnableHigh, 0xffffffffu);
  };
}

bool RunWithPrefetching(Environment& env, const char* name, Counts* counts) {
  auto body = Tests().find(name);
  if (!Expect(body != Tests().end(), "no test named %s", name)) return false;
  EnableAfterReset(env);
  bool ok = body->second(env);
  env.after_reset = nullptr;
  ok = CheckEnables(env, AllHosts(env)) && Drain(env) && ReadCounts(env, counts) && ok;
  PrintCounts(*counts, std::string(name) + " with prefetching");
  return CheckSliceIdentity(*counts, name) && ok;
}

uint64_t DemandReads(Environment& env) {
  uint64_t reads = 0;
  for (int host = 0; host < env.Hosts(); ++host) {
    const HostStats& stats = env.Host(host).stats;
    reads += stats.issued[dmsc::kReadShared] + stats.issued[dmsc::kReadOwn] + stats.issued[dmsc::kReadOnce];
  }
  return reads;
}

// Lines of a stream and the strides it may ask for beyond its end, as (slice, set) keys.
std::unordered_set<uint64_t> StreamSets(Environment& env, const Stream& stream, uint64_t lines, bool directory) {
  std::unordered_set<uint64_t> sets;
  for (uint64_t index = 0; index < lines + dmsc::kPrefetchDistanceMax; ++index) {
    uint64_t la = stream.Line(index);
    uint64_t set = directory ? env.DirectorySet(la) : env.CacheSet(la);
    sets.insert(set << 4 | static_cast<uint64_t>(env.SliceOf(la)));
  }
  return sets;
}

bool ProbeLine(Environment& env, int slice, const std::unordered_set<uint64_t>& cache_sets,
               const std::unordered_set<uint64_t>& directory_sets, uint64_t* line) {
  for (int tries = 0; tries < 100000; ++tries) {
    uint64_t la = FreshLine(env);
    if (env.SliceOf(la) != slice) continue;
    if (cache_sets.count(env.CacheSet(la) << 4 | static_cast<uint64_t>(slice)) != 0) continue;
    if (directory_sets.count(env.DirectorySet(la) << 4 | static_cast<uint64_t>(slice)) != 0) continue;
    *line = la;
    return true;
  }
  return Expect(false, "no line of slice %d outside the stream's cache and directory sets", slice);
}

}  // namespace

// SEQUENTIAL STREAMS
// The first case is the target. The other strides and the 4 KiB region are reported.
TB_TEST(prefetch_stream) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  env.scoreboard.keep_completions = true;
  if (kStreams == 0) return NoDetector(env);
  const Case cases[] = {
      {"stride1_64k", 1, 4, true}, {"stride_minus1_64k", -1, 4, false}, {"stride2_64k", 2, 4, false},
      {"stride5_64k", 5, 4, false}, {"stride1_4k", 1, 0, false},
  };
  bool ok = true;
  for (const Case& spec : cases) {
    CaseFigures figures;
    bool ran = StreamCase(env, spec, &figures);
    ok = ran && ok;
    if (!ran) continue;
    TB_INFO("%s: %.1f%% of demand reads served by prefetches, %.3f lines per cycle against %.3f off (%.2fx)",
            spec.name, figures.served, figures.lines_per_cycle_on, figures.lines_per_cycle_off, figures.speedup);
    if (!spec.target) continue;
    ok = Expect(figures.served >= 75.0, "%s: %.1f%% of demand reads served with no memory read of their own, the target is 75%%",
                spec.name, figures.served) && ok;
    ok = Expect(figures.speedup >= 1.5, "%s: %.2f times the lines per cycle of the stream with prefetching off, the target is 1.5",
                spec.name, figures.speedup) && ok;
  }
  return ok;
}

// Streams that run over the end of a 4 KiB and of a 64 KiB region, up and down. The host
// keeps two reads outstanding, so a prefetch past the end would reach memory before the
// demand read of its line.
TB_TEST(prefetch_region_end) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  env.scoreboard.keep_completions = true;
  if (kStreams == 0) return NoDetector(env);
  const int host = 0;
  bool ok = SetEnables(env, {host});
  for (int region : {0, 4}) {
    for (int64_t stride : {int64_t{1}, int64_t{-1}, int64_t{5}}) {
      const uint64_t lines = uint64_t{64} << region;
      const uint64_t length = stride == 5 ? 24 : 48;
      const uint64_t block = NextBlock();
      Stream stream;
      stream.host = host;
      stream.stride = stride;
      stream.length = length;
      stream.first = stride > 0 ? block + lines - static_cast<uint64_t>(stride) * (length / 2) : block + length / 2;
      const std::string step = "region " + std::to_string(region) + " stride " + std::to_string(stride);
      ok = ok && Configure(env, region, 4, 16) && ClearCounts(env);
      env.scoreboard.completions.clear();
      ReadLog log;
      log.Attach(env);
      StreamTraffic traffic(env, 2);
      traffic.Configure(region, 4, 16);
      traffic.Add(stream);
      uint64_t end = 0;
      StreamResult result;
      ok = ok && RunStreams(env, traffic, 100000, &end) && CheckCounts(env, traffic, log, step, &result);
      log.Detach(env);

      // The model stops at the region's edge, so the reads past it must come from demand alone.
      uint64_t edge = stride > 0 ? block + lines - 1 : block;
      uint64_t crossing = 0;
      for (const auto& entry : log.cycles) {
        bool beyond = stride > 0 ? entry.first > edge : entry.first < edge;
        if (beyond && traffic.candidates.count(entry.first) == 0) ++crossing;
      }
      TB_INFO("%s: %" PRIu64 " candidates, %" PRIu64 " lines past the region read by demand alone, %" PRIu64
              " read ahead", step.c_str(), traffic.candidate_count, crossing, result.reads_ahead);
      ok = ok && Expect(result.counts[kIssued] > 0, "%s: no prefetch issued", step.c_str());
    }
  }
  return ok;
}

// One host alternates between an upward stream of stride 1 and a downward one of stride 2
// in another region. Each must be confirmed on its own and prefetched ahead of its reads.
TB_TEST(prefetch_two_streams) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  env.scoreboard.keep_completions = true;
  if (kStreams == 0) return NoDetector(env);
  const int host = 0;
  bool ok = SetEnables(env, {host}) && Configure(env, 4, 4, 16) && ClearCounts(env);
  ReadLog log;
  log.Attach(env);
  StreamTraffic traffic(env, 16);
  traffic.Configure(4, 4, 16);
  Stream up;
  up.host = host;
  up.first = StreamStart(1);
  up.stride = 1;
  up.length = 192;
  Stream down = up;
  down.first = StreamStart(-2);
  down.stride = -2;
  traffic.Add(up);
  traffic.Add(down);
  uint64_t end = 0;
  StreamResult result;
  ok = ok && RunStreams(env, traffic, 200000, &end) && CheckCounts(env, traffic, log, "two streams", &result);
  log.Detach(env);
  if (!ok) return false;

  std::unordered_map<uint64_t, uint64_t> sends = FirstSends(env);
  for (const Stream* stream : {&up, &down}) {
    uint64_t ahead = 0;
    for (uint64_t index = 0; index < stream->length; ++index) {
      uint64_t la = stream->Line(index);
      auto read = log.cycles.find(la);
      if (read != log.cycles.end() && read->second.front() < sends[la]) ++ahead;
    }
    TB_INFO("stride %" PRId64 ": %" PRIu64 " of %" PRIu64 " lines read from memory ahead of their request",
            stream->stride, ahead, stream->length);
    ok = Expect(ahead > 0, "the stream of stride %" PRId64 " was never prefetched ahead of its reads", stream->stride) && ok;
  }
  Report::Get().Metric("prefetch_two_streams_served_" + env.config.name,
                       100.0 * static_cast<double>(result.counts[kUseful]) / static_cast<double>(result.demand),
                       "percent");
  return ok;
}

// Sixteen hosts each stream through a region of their own at once.
TB_TEST(prefetch_all_hosts) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  env.scoreboard.keep_completions = true;
  if (kStreams == 0) return NoDetector(env);
  const int streams = std::min(16, env.Hosts());
  std::vector<int> hosts;
  for (int index = 0; index < streams; ++index) hosts.push_back(index * env.Hosts() / streams);
  bool ok = SetEnables(env, hosts) && Configure(env, 4, 4, 16) && ClearCounts(env);
  ReadLog log;
  log.Attach(env);
  StreamTraffic traffic(env, 16);
  traffic.Configure(4, 4, 16);
  for (int host : hosts) {
    Stream stream;
    stream.host = host;
    stream.first = StreamStart(1);
    stream.length = 128;
    traffic.Add(stream);
  }
  uint64_t end = 0;
  StreamResult result;
  ok = ok && RunStreams(env, traffic, 400000, &end) && CheckCounts(env, traffic, log, "all hosts", &result);
  log.Detach(env);
  if (!ok) return false;
  uint64_t cycles = end - traffic.first_issue;
  double served = 100.0 * static_cast<double>(result.counts[kUseful]) / static_cast<double>(result.demand);
  Report::Get().Metric("prefetch_all_hosts_served_" + env.config.name, served, "percent");
  Report::Get().Metric("prefetch_all_hosts_lines_per_cycle_" + env.config.name,
                       static_cast<double>(result.demand) / static_cast<double>(cycles), "lines");
  return Expect(result.counts[kIssued] > 0, "no prefetch issued for %d streams", streams);
}

// UNIFORM RANDOM READS
// The large build runs the bandwidth test's traffic, with its 70% target. The other builds
// read random lines from every host under the training model.
TB_TEST(prefetch_random) {
  if (env.config.name == "large") {
    Counts counts;
    bool ok = RunWithPrefetching(env, "bandwidth", &counts);
    uint64_t reads = DemandReads(env);
    double share = 100.0 * static_cast<double>(counts[kIssued]) / static_cast<double>(std::max<uint64_t>(reads, 1));
    Report::Get().Metric("prefetch_random_issued_" + env.config.name, share, "percent");
    return Expect(share < 1.0, "%" PRIu64 " prefetches issued for %" PRIu64 " demand reads (%.2f%%), the limit is 1%%",
                  counts[kIssued], reads, share) && ok;
  }
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  env.scoreboard.keep_completions = true;
  if (kStreams == 0) return NoDetector(env);
  bool ok = SetEnables(env, AllHosts(env)) && Configure(env, 0, 4, 16) && ClearCounts(env);
  Random random(env.options.seed + 41);
  StreamTraffic traffic(env, 16);
  traffic.Configure(0, 4, 16);
  std::vector<uint64_t> lines;
  std::unordered_set<uint64_t> used;
  const uint64_t per_host = 256;
  while (lines.size() < per_host * static_cast<uint64_t>(env.Hosts())) {
    uint64_t la = 0x10000000ull + random.Below(uint64_t{1} << 26);
    if (used.insert(la).second) lines.push_back(la);
  }

  // A stream of one read per host is a line drawn at random, given as its own stride-0 run.
  std::vector<uint64_t> next(static_cast<size_t>(env.Hosts()), 0);
  env.before_cycle = [&]() {
    for (int host = 0; host < env.Hosts(); ++host) {
      HostModel& model = env.Host(host);
      for (uint64_t la : model.HeldLines()) {
        if (!model.Busy(la)) model.Drop(la);
      }
      size_t& index = next[static_cast<size_t>(host)];
      if (index >= per_host || model.Outstanding() >= 16) continue;
      uint64_t la = lines[static_cast<size_t>(host) * per_host + index];
      uint32_t op = random.Chance(0.5) ? dmsc::kReadShared : dmsc::kReadOnce;
      if (model.Issue(op, la) < 0) continue;
      ++index;
      traffic.demand.insert(la);
      for (uint64_t line : traffic.detectors[static_cast<size_t>(host)].Access(op, la)) {
        traffic.candidates.insert(line);
        ++traffic.candidate_count;
      }
    }
  };
  ReadLog log;
  log.Attach(env);
  auto all_sent = [&]() {
    for (size_t index : next) {
      if (index < per_host) return false;
    }
    return env.AllIdle();
  };
  ok = ok && env.RunUntil(all_sent, 400000, "random reads");
  env.before_cycle = nullptr;
  StreamResult result;
  ok = ok && CheckCounts(env, traffic, log, "random reads", &result);
  log.Detach(env);
  if (!ok) return false;
  double share = 100.0 * static_cast<double>(result.counts[kIssued]) / static_cast<double>(result.demand);
  Report::Get().Metric("prefetch_random_issued_" + env.config.name, share, "percent");
  return Expect(share < 1.0, "%" PRIu64 " prefetches issued for %" PRIu64 " demand reads (%.2f%%), the limit is 1%%",
                result.counts[kIssued], result.demand, share);
}

// LATENCY BESIDE A STREAM
// The stream host pauses four cycles before each probe read, so that the probe meets the
// stream's prefetch passes but none of its demand requests. Probe lines share no cache or
// directory set with the stream.
TB_TEST(prefetch_hit_latency) {
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  if (kStreams == 0) return NoDetector(env);
  const int stream_host = env.Hosts() - 1;
  const int slice = 0;
  const int probes = 8;
  Stream stream;
  stream.host = stream_host;
  stream.first = StreamStart(1);
  stream.length = 1024;
  std::unordered_set<uint64_t> cache_sets = StreamSets(env, stream, stream.length, false);
  std::unordered_set<uint64_t> directory_sets = StreamSets(env, stream, stream.length, true);
  bool ok = Configure(env, 4, 4, 16);

  auto probe = [&](int index, StreamTraffic* traffic, uint64_t* latency) {
    uint64_t la = 0;
    bool done = ProbeLine(env, slice, cache_sets, directory_sets, &la) && Do(env, 0, dmsc::kReadOnce, la);
    env.Run(20);
    if (traffic != nullptr) {
      traffic->paused = true;
      done = done && env.RunUntil([&]() { return env.Host(stream_host).Unsent() == 0; }, 1000, "stream host sent");
      env.Run(4);
    }
    int reader = 1 + index % std::max(1, env.Hosts() - 2);
    int rid = Request(env, reader, index % 2 ? dmsc::kReadShared : dmsc::kReadOnce, la);
    done = done && env.RunUntil([&]() { return env.Host(reader).SendCycle(rid) != 0 || !env.Host(reader).Active(rid); },
                                1000, "probe sent");
    if (traffic != nullptr) traffic->paused = false;
    done = done && WaitDone(env, reader, rid);
    if (done) *latency = env.Host(reader).ResponseCycle(rid) - env.Host(reader).SendCycle(rid);
    env.Run(20);
    return done;
  };

  // Without the stream
  uint64_t idle_worst = 0;
  for (int index = 0; index < probes && ok; ++index) {
    uint64_t latency = 0;
    ok = probe(index, nullptr, &latency);
    idle_worst = std::max(idle_worst, latency);
  }

  // Beside the stream, with prefetching on for every host
  ok = ok && SetEnables(env, AllHosts(env)) && ClearCounts(env);
  StreamTraffic traffic(env, 16);
  traffic.Add(stream);
  traffic.Install();
  env.Run(200);
  Counts before;
  ok = ok && ReadCounts(env, &before);
  uint64_t stream_worst = 0;
  std::vector<uint64_t> latencies;
  for (int index = 0; index < probes && ok; ++index) {
    uint64_t latency = 0;
    ok = probe(index, &traffic, &latency);
    latencies.push_back(latency);
    stream_worst = std::max(stream_worst, latency);
  }
  Counts after;
  ok = ok && ReadCounts(env, &after);
  traffic.paused = true;
  env.before_cycle = nullptr;
  ok = ok && Drain(env);
  Counts end;
  ok = ok && ReadCounts(env, &end);
  if (!ok) return false;
  PrintCounts(end, "stream beside the probes");

  uint64_t issued = after[kIssued] - before[kIssued];
  Report::Get().Metric("read_hit_latency_idle_" + env.config.name, static_cast<double>(idle_worst), "cycles");
  Report::Get().Metric("prefetch_hit_latency_" + env.config.name, static_cast<double>(stream_worst), "cycles");
  TB_INFO("%" PRIu64 " prefetches issued during the probes, %" PRIu64 " filled in all", issued, end[kFilled]);
  ok = Expect(issued > 0, "no prefetch issued while the probes ran") && ok;
  ok = CheckSliceIdentity(end, "stream beside the probes") && ok;
  for (size_t index = 0; index < latencies.size(); ++index) {
    ok = Expect(latencies[index] <= idle_worst,
                "probe %zu: read hit took %" PRIu64 " cycles beside the stream, %" PRIu64 " without it", index,
                latencies[index], idle_worst) && ok;
  }
  return Expect(stream_worst <= 16, "read hit latency %" PRIu64 " cycles beside a stream, the target is 16 or fewer",
                stream_worst) && ok;
}

// Two hosts take ownership of a cold line while a third streams with prefetching on. The
// stream pauses four cycles before each pair, as in ownership_contention, and then resumes.
TB_TEST(ownership_contention_prefetch) {
  env.scoreboard.keep_completions = true;
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  if (kStreams == 0) return NoDetector(env);
  if (!Expect(env.Hosts() >= 3, "the test needs a third host for the stream")) return false;
  const int stream_host = env.Hosts() - 1;
  const int trials = 6;
  bool ok = SetEnables(env, AllHosts(env)) && Configure(env, 4, 4, 16) && ClearCounts(env);
  for (int host : {0, 1}) {
    env.Host(host).on_complete = [&env](int index, uint32_t) {
      HostModel& model = env.Host(index);
      for (uint64_t la : model.HeldLines()) {
        if (model.State(la) == LineState::kUC) StoreRandom(env, index, la);
      }
    };
  }
  StreamTraffic traffic(env, 16);
  Stream stream;
  stream.host = stream_host;
  stream.first = StreamStart(1);
  stream.length = 8192;
  traffic.Add(stream);
  traffic.Install();
  env.Run(200);

  uint64_t worst = 0;
  for (int trial = 0; trial < trials && ok; ++trial) {
    uint64_t la = FreshLine(env);
    traffic.paused = true;
    ok = env.RunUntil([&]() { return env.Host(stream_host).Unsent() == 0; }, 1000, "stream host sent");
    env.Run(4);
    env.scoreboard.completions.clear();
    int first = Request(env, 0, dmsc::kReadOwn, la);
    int second = Request(env, 1, dmsc::kReadOwn, la);
    env.Step();
    traffic.paused = false;
    ok = ok && WaitDone(env, 0, first, 4000) && WaitDone(env, 1, second, 4000);
    for (const Completion& completion : env.scoreboard.completions) {
      if (completion.la == la) worst = std::max(worst, completion.done_cycle - completion.send_cycle);
    }
    env.Run(30);
  }
  traffic.paused = true;
  env.before_cycle = nullptr;
  for (int host : {0, 1}) env.Host(host).on_complete = nullptr;
  Counts counts;
  ok = ok && Drain(env) && ReadCounts(env, &counts);
  if (!ok) return false;
  PrintCounts(counts, "stream beside the ReadOwn pairs");
  Report::Get().Metric("ownership_two_hosts_miss_prefetch_" + env.config.name, static_cast<double>(worst), "cycles");
  ok = Expect(counts[kIssued] > 0, "no prefetch issued beside the ReadOwn pairs") && ok;
  ok = CheckSliceIdentity(counts, "stream beside the ReadOwn pairs") && ok;
  return Expect(worst <= 80, "two-host ReadOwn with a miss took %" PRIu64 " cycles beside a stream, bound 80", worst) &&
         ok;
}

// REGULATION WITH PREFETCHING
// The regulation tests' own bodies and bounds, with every host prefetching from reset.
TB_TEST(bw_accuracy_prefetch) {
  Counts counts;
  bool ok = RunWithPrefetching(env, "bw_accuracy", &counts);
  return Expect(counts[kIssued] > 0, "the regulated streams issued no prefetch") && ok;
}

TB_TEST(wp3_wait_bound_prefetch) {
  Counts counts;
  return RunWithPrefetching(env, "wp3_wait_bound", &counts);
}

}  // namespace tb
