#include <algorithm>
#include <cinttypes>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "class_model.h"
#include "prefetch.h"
#include "tests.h"

namespace tb {
namespace {

// REGISTERS
constexpr uint32_t kPrefetchEnableLow = 0x3d0;
constexpr uint32_t kPrefetchEnableHigh = 0x3d4;
constexpr uint32_t kPrefetchConfig = 0x3d8;

uint64_t HostMask(const std::vector<int>& hosts) {
  uint64_t mask = 0;
  for (int host : hosts) mask |= uint64_t{1} << host;
  return mask;
}

std::vector<int> AllHosts(Environment& env) {
  std::vector<int> hosts;
  for (int host = 0; host < env.Hosts(); ++host) hosts.push_back(host);
  return hosts;
}

bool SetEnables(Environment& env, const std::vector<int>& hosts) {
  bool ok = PrefetchEnable(env, HostMask(hosts));
  env.Run(4);
  return ok;
}

// Without a detector every enable bit reads as zero.
bool CheckEnables(Environment& env, const std::vector<int>& hosts) {
  uint64_t expected = env.config.prefetch_streams == 0 ? 0 : HostMask(hosts);
  uint32_t low = 0;
  uint32_t high = 0;
  bool ok = env.ApbRead(kPrefetchEnableLow, &low) && env.ApbRead(kPrefetchEnableHigh, &high);
  uint64_t read = static_cast<uint64_t>(high) << 32 | low;
  return ok && Expect(read == expected, "PREFETCH_ENABLE reads 0x%016" PRIx64 ", expected 0x%016" PRIx64, read,
                      expected);
}

bool Configure(Environment& env, int region, int degree, int distance) {
  uint32_t word = static_cast<uint32_t>(region) | static_cast<uint32_t>(degree) << 8 |
                  static_cast<uint32_t>(distance) << 16;
  uint32_t read = 0;
  bool ok = PrefetchConfig(env, region, degree, distance) && env.ApbRead(kPrefetchConfig, &read);
  return ok && Expect(read == word, "PREFETCH_CONFIG reads 0x%08x after a write of 0x%08x", read, word);
}

bool ClearCounts(Environment& env) {
  bool ok = env.ApbWrite(kCounterControlAddress, 1);
  env.Run(8);
  return ok;
}

// TRAINING MODEL
// The detector of one port, stepped once per accepted request in arrival order.
class Detector {
 public:
  explicit Detector(int streams) : entries_(static_cast<size_t>(std::max(streams, 0))) {}

  void Configure(int region, int degree, int distance) {
    region_ = region;
    degree_ = degree;
    distance_ = distance;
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

// The worked example of the training steps, as a check on the model itself.
bool ModelMatchesExample() {
  Detector detector(8);
  detector.Configure(0, 4, 16);
  std::vector<uint64_t> asked;
  bool ok = true;
  for (uint64_t la = 0x100; la <= 0x13f; ++la) {
    std::vector<uint64_t> lines = detector.Access(dmsc::kReadShared, la);
    if (la == 0x102) ok = ok && lines == std::vector<uint64_t>{0x103, 0x104, 0x105, 0x106};
    if (la == 0x103) ok = ok && lines == std::vector<uint64_t>{0x107, 0x108, 0x109, 0x10a};
    if (la >= 0x10c && la < 0x130) ok = ok && lines.size() == 1;
    asked.insert(asked.end(), lines.begin(), lines.end());
  }
  ok = ok && asked.size() == 0x13f - 0x103 + 1 && asked.back() == 0x13f;
  return Expect(ok, "detector model differs from the worked example of the training steps");
}

// Candidates of the enabled ports, stepped by every request that a port accepts.
class Training {
 public:
  Training(Environment& env, const std::vector<int>& hosts, int region, int degree, int distance)
      : env_(env), mask_(HostMask(hosts)) {
    for (int host = 0; host < env.Hosts(); ++host) {
      detectors_.emplace_back(env.config.prefetch_streams);
      detectors_.back().Configure(region, degree, distance);
    }
    env.on_request = [this](int host, const ReqMsg& msg) {
      if (((mask_ >> host) & 1) == 0) return;
      for (uint64_t la : detectors_[static_cast<size_t>(host)].Access(msg.op, msg.la)) {
        asked.insert(la);
        ++count;
      }
    };
  }
  ~Training() { env_.on_request = nullptr; }

  std::unordered_set<uint64_t> asked;
  uint64_t count = 0;

 private:
  Environment& env_;
  uint64_t mask_;
  std::vector<Detector> detectors_;
};

// MEMORY READS
class ReadLog {
 public:
  explicit ReadLog(Environment& env) : env_(env) {
    for (int port = 0; port < env.Ports(); ++port) {
      env.Port(port).on_accept = [this](uint64_t la, bool write) {
        if (write) return;
        cycles[la].push_back(env_.Cycle());
        ++total;
      };
    }
  }
  ~ReadLog() {
    for (int port = 0; port < env_.Ports(); ++port) env_.Port(port).on_accept = nullptr;
  }

  std::unordered_map<uint64_t, std::vector<uint64_t>> cycles;
  uint64_t total = 0;

 private:
  Environment& env_;
};

// HOST TRAFFIC
struct Stream {
  int host = 0;
  std::vector<uint64_t> lines;
  bool mixed = false;  // ReadShared and ReadOnce in turn, else ReadShared only
  size_t issued = 0;
};

Stream Strided(int host, uint64_t first, int64_t stride, uint64_t length) {
  Stream stream;
  stream.host = host;
  for (uint64_t index = 0; index < length; ++index) {
    stream.lines.push_back(first + static_cast<uint64_t>(static_cast<int64_t>(index) * stride));
  }
  return stream;
}

// Cold blocks, far apart and aligned to the largest region
uint64_t NextBlock() {
  static uint64_t next = 0x20000000ull;
  next += uint64_t{1} << 21;
  return next;
}

// A run starts between 128 and 640 lines into a 64 KiB region, counted from its low end
// going up and from its high end going down. The start moves on by the lines of the run
// before, because on the builds whose cache holds 2,048 lines every block maps to the same
// sets and the runs would otherwise pile into them.
uint64_t StreamStart(int64_t stride, uint64_t length) {
  static uint64_t offset = 0;
  uint64_t start = 128 + offset;
  offset = (offset + length + dmsc::kPrefetchDistanceMax) % 512;
  uint64_t block = NextBlock();
  return stride > 0 ? block + start : block + 1023 - start;
}

// Half of the cache's ways
uint64_t ColdBudget(Environment& env) {
  return static_cast<uint64_t>(env.config.slices) * static_cast<uint64_t>(env.config.cache_sets) *
         static_cast<uint64_t>(env.config.cache_ways) / 2;
}

// Strided reads, one a cycle per host, each line dropped silently once it arrives
class StreamTraffic {
 public:
  StreamTraffic(Environment& env, int outstanding) : env_(env), outstanding_(outstanding) {
    turn_.assign(static_cast<size_t>(env.Hosts()), 0);
  }

  void Tick() {
    for (int host = 0; host < env_.Hosts(); ++host) {
      std::vector<Stream*> own;
      bool any = false;
      for (Stream& stream : streams) {
        if (stream.host != host) continue;
        any = true;
        if (stream.issued < stream.lines.size()) own.push_back(&stream);
      }
      if (!any) continue;
      HostModel& model = env_.Host(host);
      for (uint64_t la : model.HeldLines()) {
        if (!model.Busy(la)) model.Drop(la);
      }
      if (paused || own.empty() || model.Outstanding() >= outstanding_) continue;
      Stream& stream = *own[turn_[static_cast<size_t>(host)]++ % own.size()];
      uint64_t la = stream.lines[stream.issued];
      uint32_t op = stream.mixed && stream.issued % 2 ? dmsc::kReadOnce : dmsc::kReadShared;
      if (model.Issue(op, la) < 0) continue;
      ++stream.issued;
      if (first_issue == 0) first_issue = env_.Cycle();
      demand.insert(la);
    }
  }

  bool Issued() const {
    for (const Stream& stream : streams) {
      if (stream.issued < stream.lines.size()) return false;
    }
    return true;
  }

  void Install() {
    env_.before_cycle = [this]() { Tick(); };
  }

  std::vector<Stream> streams;
  std::unordered_set<uint64_t> demand;
  uint64_t first_issue = 0;
  bool paused = false;

 private:
  Environment& env_;
  int outstanding_;
  std::vector<size_t> turn_;
};

// ONE RUN OF STREAMS
struct RunSettings {
  std::vector<int> enabled;
  int region = 4;
  int outstanding = 16;
  std::vector<Stream> streams;
  uint64_t limit = 200000;
};

struct RunResult {
  PrefetchCounters counts;
  uint64_t demand = 0;
  uint64_t candidates = 0;
  uint64_t reads = 0;
  uint64_t reads_ahead = 0;   // demand lines read from memory before their request was sent
  uint64_t undemanded = 0;    // lines read from memory that no host asked for
  uint64_t demand_asked = 0;  // demand lines that the model asked for
  uint64_t cycles = 0;
  std::unordered_map<uint64_t, std::vector<uint64_t>> read_cycles;
  std::unordered_map<uint64_t, uint64_t> sends;
  std::unordered_set<uint64_t> asked;
};

double Percent(uint64_t part, uint64_t whole) {
  return whole == 0 ? 0.0 : 100.0 * static_cast<double>(part) / static_cast<double>(whole);
}

// First demand send of each line
std::unordered_map<uint64_t, uint64_t> FirstSends(Environment& env) {
  std::unordered_map<uint64_t, uint64_t> sends;
  for (const Completion& completion : env.scoreboard.completions) {
    auto found = sends.find(completion.la);
    if (found == sends.end() || completion.send_cycle < found->second) sends[completion.la] = completion.send_cycle;
  }
  return sends;
}

// Every line read from memory is one that the model asked for, or a demand line read no
// earlier than its request was sent. Every line is new and no run fills a cache set, so no
// line is read twice.
bool CheckMemoryReads(const std::string& step, RunResult* result, const std::unordered_set<uint64_t>& demand) {
  int errors = 0;
  for (const auto& entry : result->read_cycles) {
    const uint64_t la = entry.first;
    const uint64_t first = entry.second.front();
    auto send = result->sends.find(la);
    const bool demanded = send != result->sends.end() && demand.count(la) != 0;
    if (demanded && first < send->second) ++result->reads_ahead;
    if (!demanded) ++result->undemanded;
    if (entry.second.size() > 1) {
      if (errors < 8) TB_ERROR("%s: line %" PRIx64 " read from memory %zu times", step.c_str(), la, entry.second.size());
      ++errors;
    }
    if (result->asked.count(la) != 0 || (demanded && first >= send->second)) continue;
    if (errors < 8) {
      TB_ERROR("%s: line %" PRIx64 " read from memory at cycle %" PRIu64 ", asked for by no access%s", step.c_str(), la,
               first, demanded ? " before its demand read was sent" : "");
    }
    ++errors;
  }
  return errors == 0;
}

// The counters against the model's candidates and the reads seen at the memory ports. Each
// demand line is read from memory once, by its own read or by a prefetch's.
bool CheckRun(const std::string& step, RunResult* result, const std::unordered_set<uint64_t>& demand) {
  const PrefetchCounters& counts = result->counts;
  for (uint64_t la : demand) result->demand_asked += result->asked.count(la);
  bool ok = CheckMemoryReads(step, result, demand);
  uint64_t expected_reads = result->demand - counts.useful + counts.filled;
  ok = Expect(result->reads == expected_reads,
              "%s: %" PRIu64 " memory reads, but %" PRIu64 " demand reads less PF_USEFUL plus PF_FILLED is %" PRIu64,
              step.c_str(), result->reads, result->demand, expected_reads) && ok;
  ok = Expect(counts.filled == counts.useful + counts.unused + result->undemanded,
              "%s: PF_FILLED %" PRIu64 ", but PF_USEFUL %" PRIu64 " + PF_UNUSED %" PRIu64 " + %" PRIu64
              " prefetched lines never read",
              step.c_str(), counts.filled, counts.useful, counts.unused, result->undemanded) && ok;
  return Expect(counts.useful >= result->reads_ahead && counts.useful <= result->demand_asked,
                "%s: PF_USEFUL %" PRIu64 " is outside %" PRIu64 " (demand lines read before their request) to %" PRIu64
                " (demand lines asked for)",
                step.c_str(), counts.useful, result->reads_ahead, result->demand_asked) && ok;
}

// Runs on a small cache start from a reset once the lines of the runs before could fill their
// sets, so that no line of an earlier run is evicted and counted in this one.
bool RunStreams(Environment& env, const RunSettings& settings, const std::string& step, RunResult* result) {
  static uint64_t touched = 0;
  uint64_t lines = 0;
  for (const Stream& stream : settings.streams) lines += stream.lines.size() + dmsc::kPrefetchDistanceMax;
  if (touched > 0 && touched + lines > ColdBudget(env)) {
    touched = 0;
    if (!BringUp(env)) return false;
    env.SetUnloaded();
  }
  touched += lines;
  bool ok = SetEnables(env, settings.enabled) && Configure(env, settings.region, 4, 16) && ClearCounts(env);
  env.scoreboard.keep_completions = true;
  env.scoreboard.completions.clear();
  Training training(env, settings.enabled, settings.region, 4, 16);
  ReadLog log(env);
  StreamTraffic traffic(env, settings.outstanding);
  traffic.streams = settings.streams;
  traffic.Install();
  ok = ok && env.RunUntil([&]() { return traffic.Issued() && env.AllIdle(); }, settings.limit, "stream completion");
  result->cycles = env.Cycle() - traffic.first_issue;
  env.before_cycle = nullptr;
  ok = ok && DrainPrefetches(env) && ReadPrefetchCounters(env, &result->counts);
  if (!ok) return false;

  result->demand = traffic.demand.size();
  result->candidates = training.count;
  result->reads = log.total;
  result->read_cycles = log.cycles;
  result->sends = FirstSends(env);
  result->asked = training.asked;
  TB_INFO("%s: %" PRIu64 " demand lines in %" PRIu64 " cycles, %" PRIu64 " candidates, %" PRIu64 " memory reads",
          step.c_str(), result->demand, result->cycles, result->candidates, result->reads);
  ok = CheckPrefetchIdentities(env, result->counts, static_cast<int64_t>(training.count));
  ok = CheckRun(step, result, traffic.demand) && ok;
  TB_INFO("%s: %" PRIu64 " demand lines read ahead of their request, %" PRIu64 " prefetched lines never read",
          step.c_str(), result->reads_ahead, result->undemanded);
  return ok;
}

// A build without a detector keeps every enable bit at zero and counts nothing.
bool NoDetector(Environment& env) {
  uint32_t param3 = 0;
  bool ok = env.ApbRead(kParam3Address, &param3);
  ok = ok && Expect(((param3 >> 8) & 0xff) == 0, "PARAM3 gives %u stream entries on a build without a detector",
                    (param3 >> 8) & 0xff);
  ok = ok && SetEnables(env, AllHosts(env)) && CheckEnables(env, AllHosts(env));
  RunSettings settings;
  settings.enabled = AllHosts(env);
  for (int host = 0; host < env.Hosts(); ++host) settings.streams.push_back(Strided(host, StreamStart(1, 128), 1, 128));
  RunResult result;
  ok = ok && RunStreams(env, settings, "no detector", &result);
  const PrefetchCounters& c = result.counts;
  uint64_t moved = c.issued + c.drop_port + c.drop_router + c.drop_slice + c.drop_order + c.drop_outcome + c.filled +
                   c.useful + c.unused;
  ok = ok && Expect(moved == 0, "prefetch counters moved by %" PRIu64 " on a build without a detector", moved);
  return ok && Expect(result.reads == result.demand, "%" PRIu64 " memory reads for %" PRIu64 " demand lines",
                      result.reads, result.demand);
}

// PREFETCHING FOR A WHOLE TEST
// Every host is enabled at the end of each reset, ahead of the test's own traffic. The
// writes wait for nothing and complete while the arrays initialize.
bool RunWithPrefetching(Environment& env, const char* name, bool count_candidates, PrefetchCounters* counts) {
  auto body = Tests().find(name);
  if (!Expect(body != Tests().end(), "no test named %s", name)) return false;
  env.after_reset = [&env]() {
    env.apb.Write(kPrefetchEnableLow, 0xffffffffu);
    env.apb.Write(kPrefetchEnableHigh, 0xffffffffu);
  };
  Training training(env, AllHosts(env), 0, 4, 16);
  bool ok = body->second(env);
  env.after_reset = nullptr;
  if (!CheckEnables(env, AllHosts(env)) || !DrainPrefetches(env) || !ReadPrefetchCounters(env, counts)) return false;
  TB_INFO("%s with prefetching: %" PRIu64 " candidates", name, training.count);
  return CheckPrefetchIdentities(env, *counts, count_candidates ? static_cast<int64_t>(training.count) : -1) && ok;
}

uint64_t DemandReads(Environment& env) {
  uint64_t reads = 0;
  for (int host = 0; host < env.Hosts(); ++host) {
    const HostStats& stats = env.Host(host).stats;
    reads += stats.issued[dmsc::kReadShared] + stats.issued[dmsc::kReadOwn] + stats.issued[dmsc::kReadOnce];
  }
  return reads;
}

// PROBES BESIDE A STREAM
// A probe line shares no cache or directory set of its slice with the stream's lines from 16
// before its newest to 160 past it, which covers what the stream reads and asks for while
// the probe is warmed and read. The window is cut to half of the directory sets on the
// builds that have fewer.
bool ProbeLine(Environment& env, int slice, const Stream& stream, uint64_t* line) {
  std::unordered_set<uint64_t> cache_sets;
  std::unordered_set<uint64_t> directory_sets;
  uint64_t window = std::min<uint64_t>(176, static_cast<uint64_t>(env.config.slices * env.config.dir_sets / 2));
  uint64_t from = stream.issued > 16 ? stream.issued - 16 : 0;
  for (uint64_t index = from; index < from + window && index < stream.lines.size(); ++index) {
    uint64_t la = stream.lines[index];
    if (env.SliceOf(la) != slice) continue;
    cache_sets.insert(env.CacheSet(la));
    directory_sets.insert(env.DirectorySet(la));
  }
  for (int tries = 0; tries < 100000; ++tries) {
    uint64_t la = FreshLine(env);
    if (env.SliceOf(la) != slice) continue;
    if (cache_sets.count(env.CacheSet(la)) != 0 || directory_sets.count(env.DirectorySet(la)) != 0) continue;
    *line = la;
    return true;
  }
  return Expect(false, "no line of slice %d outside the stream's cache and directory sets", slice);
}

// Stream host stopped and drained, four cycles back
bool PauseStream(Environment& env, StreamTraffic& traffic, int host) {
  traffic.paused = true;
  bool ok = env.RunUntil([&env, host]() { return env.Host(host).Unsent() == 0; }, 1000, "stream host to send");
  env.Run(4);
  return ok;
}

}  // namespace

// SEQUENTIAL STREAMS
// Each case runs once with prefetching off and once on, over lines of its own. The first
// case holds the targets and the others are reported.
TB_TEST(prefetch_stream) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  struct Case {
    const char* name;
    int64_t stride;
    int region;
  };
  const Case cases[] = {{"stride1_64k", 1, 4}, {"stride_minus1_64k", -1, 4}, {"stride2_64k", 2, 4},
                        {"stride5_64k", 5, 4}, {"stride1_4k", 1, 0}};
  const int host = 0;
  const uint64_t length = 256;
  bool ok = true;
  for (const Case& spec : cases) {
    const std::string name = std::string(spec.name) + "_" + env.config.name;
    RunSettings settings;
    settings.region = spec.region;
    settings.streams.push_back(Strided(host, StreamStart(spec.stride, length), spec.stride, length));
    RunResult off;
    bool ran = RunStreams(env, settings, std::string(spec.name) + " off", &off);
    ran = ran && Expect(off.counts.issued == 0 && off.counts.drop_port == 0,
                        "%s with prefetching off: %" PRIu64 " prefetches issued, %" PRIu64 " dropped at the port",
                        spec.name, off.counts.issued, off.counts.drop_port);
    settings.enabled = {host};
    settings.streams = {Strided(host, StreamStart(spec.stride, length), spec.stride, length)};
    RunResult on;
    ran = ran && RunStreams(env, settings, std::string(spec.name) + " on", &on);
    ok = ran && ok;
    if (!ran) continue;

    double served = Percent(on.counts.useful, on.demand);
    double rate_on = static_cast<double>(on.demand) / static_cast<double>(on.cycles);
    double rate_off = static_cast<double>(off.demand) / static_cast<double>(off.cycles);
    double speedup = rate_on / rate_off;
    Report::Get().Metric("prefetch_served_" + name, served, "percent");
    Report::Get().Metric("prefetch_read_ahead_" + name, Percent(on.reads_ahead, on.demand), "percent");
    Report::Get().Metric("prefetch_lines_per_cycle_" + name, rate_on, "lines");
    Report::Get().Metric("stream_lines_per_cycle_" + name, rate_off, "lines");
    Report::Get().Metric("prefetch_speedup_" + name, speedup, "ratio");
    if (&spec != &cases[0]) continue;
    ok = Expect(served >= 75.0, "%s: %.1f%% of demand reads served with no memory read of their own, the target is 75%%",
                spec.name, served) && ok;
    ok = Expect(speedup >= 1.5, "%s: %.2f times the lines per cycle of the stream with prefetching off, the target is 1.5",
                spec.name, speedup) && ok;
  }
  return ok;
}

// Streams over the end of a 4 KiB and of a 64 KiB region, up, down and by 5. The host keeps
// two reads outstanding, so a prefetch past the end would reach memory before the demand
// read of its line.
TB_TEST(prefetch_region_end) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  const int host = 0;
  bool ok = true;
  for (int region : {0, 4}) {
    for (int64_t stride : {int64_t{1}, int64_t{-1}, int64_t{5}}) {
      const uint64_t lines = uint64_t{64} << region;
      const uint64_t length = stride == 5 ? 24 : 48;
      const uint64_t block = NextBlock();
      const uint64_t first = stride > 0 ? block + lines - static_cast<uint64_t>(stride) * (length / 2) : block + length / 2;
      const uint64_t edge = stride > 0 ? block + lines - 1 : block;
      const std::string step = "region " + std::to_string(region) + " stride " + std::to_string(stride);
      RunSettings settings;
      settings.enabled = {host};
      settings.region = region;
      settings.outstanding = 2;
      settings.streams.push_back(Strided(host, first, stride, length));
      RunResult result;
      bool ran = RunStreams(env, settings, step, &result);
      ok = ran && ok;
      if (!ran) continue;

      // Lines past the edge are read by demand alone, after their request
      uint64_t past = 0;
      uint64_t asked_past = 0;
      for (const auto& entry : result.read_cycles) {
        if (stride > 0 ? entry.first > edge : entry.first < edge) ++past;
      }
      for (uint64_t la : result.asked) {
        if (stride > 0 ? la > edge : la < edge) ++asked_past;
      }
      TB_INFO("%s: %" PRIu64 " lines past the region's edge read, %" PRIu64 " of them asked for after the crossing",
              step.c_str(), past, asked_past);
      ok = Expect(result.counts.issued > 0, "%s: no prefetch issued", step.c_str()) && ok;
    }
  }
  return ok;
}

// One host alternates between an upward stream of stride 1 and a downward one of stride 2
// in another region. Each must be confirmed on its own and prefetched ahead of its reads.
TB_TEST(prefetch_two_streams) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  const int host = 0;
  RunSettings settings;
  settings.enabled = {host};
  settings.streams.push_back(Strided(host, StreamStart(1, 192), 1, 192));
  settings.streams.push_back(Strided(host, StreamStart(-2, 192), -2, 192));
  RunResult result;
  bool ok = RunStreams(env, settings, "two streams", &result);
  if (!ok) return false;
  for (const Stream& stream : settings.streams) {
    uint64_t ahead = 0;
    for (uint64_t la : stream.lines) {
      auto read = result.read_cycles.find(la);
      if (read != result.read_cycles.end() && read->second.front() < result.sends[la]) ++ahead;
    }
    int64_t stride = static_cast<int64_t>(stream.lines[1] - stream.lines[0]);
    TB_INFO("stride %" PRId64 ": %" PRIu64 " of %zu lines read from memory ahead of their request", stride, ahead,
            stream.lines.size());
    ok = Expect(ahead > 0, "the stream of stride %" PRId64 " was never prefetched ahead of its reads", stride) && ok;
  }
  Report::Get().Metric("prefetch_two_streams_served_" + env.config.name, Percent(result.counts.useful, result.demand),
                       "percent");
  return ok;
}

// Sixteen hosts stream at once, each through a region of its own. Each stream is 128 lines
// long, or shorter where the streams would not fit in half of the cache.
TB_TEST(prefetch_all_hosts) {
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  const int count = std::min(16, env.Hosts());
  const uint64_t length = std::min<uint64_t>(128, ColdBudget(env) / count - dmsc::kPrefetchDistanceMax);
  RunSettings settings;
  for (int index = 0; index < count; ++index) {
    int host = index * env.Hosts() / count;
    settings.enabled.push_back(host);
    settings.streams.push_back(Strided(host, StreamStart(1, length), 1, length));
  }
  settings.limit = 400000;
  RunResult result;
  if (!RunStreams(env, settings, "all hosts", &result)) return false;
  Report::Get().Metric("prefetch_all_hosts_served_" + env.config.name, Percent(result.counts.useful, result.demand),
                       "percent");
  Report::Get().Metric("prefetch_all_hosts_lines_per_cycle_" + env.config.name,
                       static_cast<double>(result.demand) / static_cast<double>(result.cycles), "lines");
  return Expect(result.counts.issued > 0, "no prefetch issued for %d streams", count);
}

// UNIFORM RANDOM READS
// The large build runs the bandwidth test's own traffic and target with every host
// prefetching. The other builds read new random lines from every host.
TB_TEST(prefetch_random) {
  if (env.config.name == "large") {
    PrefetchCounters counts;
    bool ok = RunWithPrefetching(env, "bandwidth", true, &counts);
    uint64_t reads = DemandReads(env);
    double share = Percent(counts.issued, reads);
    Report::Get().Metric("prefetch_random_issued_" + env.config.name, share, "percent");
    return Expect(share < 1.0, "%" PRIu64 " prefetches issued for %" PRIu64 " demand reads (%.2f%%), the limit is 1%%",
                  counts.issued, reads, share) && ok;
  }
  if (!BringUp(env) || !ModelMatchesExample()) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  Random random(env.options.seed + 41);
  std::unordered_set<uint64_t> used;
  const size_t lines_per_host = std::max(32, 2048 / env.Hosts());
  RunSettings settings;
  settings.enabled = AllHosts(env);
  settings.region = 0;
  for (int host = 0; host < env.Hosts(); ++host) {
    Stream stream;
    stream.host = host;
    stream.mixed = true;
    while (stream.lines.size() < lines_per_host) {
      uint64_t la = 0x10000000ull + random.Below(uint64_t{1} << 26);
      if (used.insert(la).second) stream.lines.push_back(la);
    }
    settings.streams.push_back(stream);
  }
  settings.limit = 400000;
  RunResult result;
  if (!RunStreams(env, settings, "random reads", &result)) return false;
  double share = Percent(result.counts.issued, result.demand);
  Report::Get().Metric("prefetch_random_issued_" + env.config.name, share, "percent");
  return Expect(share < 1.0, "%" PRIu64 " prefetches issued for %" PRIu64 " demand reads (%.2f%%), the limit is 1%%",
                result.counts.issued, result.demand, share);
}

// LATENCY BESIDE A STREAM
// The stream host stops sending four cycles before each probe read and resumes once the read
// completes, so that the probe meets the stream's prefetch passes and fills but none of its
// demand requests. Probe lines share no cache or directory set with the stream.
TB_TEST(prefetch_hit_latency) {
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  const int stream_host = env.Hosts() - 1;
  const int slice = 0;
  const int probes = 8;
  StreamTraffic traffic(env, 16);
  traffic.streams.push_back(Strided(stream_host, StreamStart(1, 1024), 1, 1024));
  const Stream& stream = traffic.streams.front();
  bool ok = Configure(env, 4, 4, 16);

  auto probe = [&](int index, bool beside, uint64_t* latency) {
    uint64_t la = 0;
    bool done = ProbeLine(env, slice, stream, &la) && Do(env, 0, dmsc::kReadOnce, la);
    env.Run(20);
    if (beside) done = done && PauseStream(env, traffic, stream_host);
    int reader = 1 + index % std::max(1, env.Hosts() - 2);
    int rid = Request(env, reader, index % 2 ? dmsc::kReadShared : dmsc::kReadOnce, la);
    HostModel& model = env.Host(reader);
    done = done && WaitDone(env, reader, rid);
    traffic.paused = false;
    if (done) *latency = model.ResponseCycle(rid) - model.SendCycle(rid);
    env.Run(20);
    return done;
  };

  // Without the stream
  uint64_t idle_worst = 0;
  for (int index = 0; index < probes && ok; ++index) {
    uint64_t latency = 0;
    ok = probe(index, false, &latency);
    idle_worst = std::max(idle_worst, latency);
  }

  // Beside the stream, every host prefetching
  ok = ok && SetEnables(env, AllHosts(env)) && ClearCounts(env);
  traffic.Install();
  env.Run(200);
  PrefetchCounters before;
  ok = ok && ReadPrefetchCounters(env, &before);
  std::vector<uint64_t> latencies;
  for (int index = 0; index < probes && ok; ++index) {
    uint64_t latency = 0;
    ok = probe(index, true, &latency);
    latencies.push_back(latency);
  }
  PrefetchCounters after;
  ok = ok && ReadPrefetchCounters(env, &after);
  traffic.paused = true;
  env.before_cycle = nullptr;
  PrefetchCounters end;
  ok = ok && DrainPrefetches(env) && ReadPrefetchCounters(env, &end);
  if (!ok) return false;

  uint64_t worst = latencies.empty() ? 0 : *std::max_element(latencies.begin(), latencies.end());
  uint64_t issued = after.issued - before.issued;
  Report::Get().Metric("read_hit_latency_idle_" + env.config.name, static_cast<double>(idle_worst), "cycles");
  Report::Get().Metric("prefetch_hit_latency_" + env.config.name, static_cast<double>(worst), "cycles");
  TB_INFO("%" PRIu64 " prefetches issued while the probes ran, %zu lines of the stream sent", issued, stream.issued);
  ok = CheckPrefetchIdentities(env, end) && ok;
  ok = Expect(issued > 0, "no prefetch issued while the probes ran") && ok;
  for (size_t index = 0; index < latencies.size(); ++index) {
    ok = Expect(latencies[index] <= idle_worst, "probe %zu: read hit took %" PRIu64 " cycles beside the stream, %" PRIu64
                " without it", index, latencies[index], idle_worst) && ok;
  }
  return Expect(worst <= 16, "read hit latency %" PRIu64 " cycles beside a stream, the target is 16 or fewer", worst) &&
         ok;
}

// Two hosts take ownership of a cold line while a third streams with every host
// prefetching. The stream stops sending four cycles before each pair and resumes once the
// pair completes, so that only its prefetches meet the pair. As in ownership_contention,
// each owner writes the line it receives. The same pairs beside the stream with prefetching
// off are reported only.
TB_TEST(ownership_contention_prefetch) {
  env.scoreboard.keep_completions = true;
  if (!BringUp(env)) return false;
  env.SetUnloaded();
  if (env.config.prefetch_streams == 0) return NoDetector(env);
  if (!Expect(env.Hosts() >= 3, "the test needs a third host for the stream")) return false;
  const int stream_host = env.Hosts() - 1;
  const int trials = 6;
  bool ok = Configure(env, 4, 4, 16);
  for (int host : {0, 1}) {
    env.Host(host).on_complete = [&env](int index, uint32_t) {
      HostModel& model = env.Host(index);
      for (uint64_t la : model.HeldLines()) {
        if (model.State(la) == LineState::kUC) StoreRandom(env, index, la);
      }
    };
  }

  auto pairs = [&](bool prefetching, uint64_t* worst, PrefetchCounters* counts) {
    bool done = SetEnables(env, prefetching ? AllHosts(env) : std::vector<int>{}) && ClearCounts(env);
    StreamTraffic traffic(env, 16);
    traffic.streams.push_back(Strided(stream_host, StreamStart(1, 2048), 1, 2048));
    traffic.Install();
    env.Run(200);
    for (int trial = 0; trial < trials && done; ++trial) {
      uint64_t la = FreshLine(env);
      done = PauseStream(env, traffic, stream_host);
      env.scoreboard.completions.clear();
      int first = Request(env, 0, dmsc::kReadOwn, la);
      int second = Request(env, 1, dmsc::kReadOwn, la);
      done = done && WaitDone(env, 0, first, 4000) && WaitDone(env, 1, second, 4000);
      traffic.paused = false;
      for (const Completion& completion : env.scoreboard.completions) {
        if (completion.la == la) *worst = std::max(*worst, completion.done_cycle - completion.send_cycle);
      }
      env.Run(30);
    }
    traffic.paused = true;
    env.before_cycle = nullptr;
    return done && DrainPrefetches(env) && ReadPrefetchCounters(env, counts);
  };

  uint64_t worst_off = 0;
  uint64_t worst = 0;
  PrefetchCounters off;
  PrefetchCounters counts;
  ok = ok && pairs(false, &worst_off, &off) && pairs(true, &worst, &counts);
  for (int host : {0, 1}) env.Host(host).on_complete = nullptr;
  if (!ok) return false;
  Report::Get().Metric("ownership_two_hosts_miss_stream_" + env.config.name, static_cast<double>(worst_off), "cycles");
  Report::Get().Metric("ownership_two_hosts_miss_prefetch_" + env.config.name, static_cast<double>(worst), "cycles");
  ok = CheckPrefetchIdentities(env, counts) && ok;
  ok = Expect(counts.issued > 0, "no prefetch issued beside the ReadOwn pairs") && ok;
  return Expect(worst <= 80, "two-host ReadOwn with a miss took %" PRIu64 " cycles beside a stream, bound 80", worst) &&
         ok;
}

// REGULATION WITH PREFETCHING
// The regulation tests' own bodies and bounds, with every host prefetching from reset.
// bw_accuracy clears the counters between its windows, so its candidates are not counted.
TB_TEST(bw_accuracy_prefetch) {
  PrefetchCounters counts;
  if (!RunWithPrefetching(env, "bw_accuracy", false, &counts)) return false;
  return Expect(counts.issued > 0, "the regulated streams issued no prefetch");
}

TB_TEST(wp3_wait_bound_prefetch) {
  PrefetchCounters counts;
  return RunWithPrefetching(env, "wp3_wait_bound", true, &counts);
}

}  // namespace tb
