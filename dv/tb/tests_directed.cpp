#include <cinttypes>
#include <cstring>
#include <vector>

#include "maintenance.h"
#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

int Other(const Environment& env, int index) { return index % env.config.hosts; }

// Snoops seen per host for one line.
struct SnoopLog {
  std::vector<std::vector<std::pair<uint64_t, uint32_t>>> seen;  // cycle, opcode
  uint64_t la = 0;

  void Attach(Environment& env, uint64_t line) {
    la = line;
    seen.assign(static_cast<size_t>(env.Hosts()), {});
    for (int host = 0; host < env.Hosts(); ++host) {
      env.Host(host).on_snoop = [this, &env](int index, const SnpMsg& msg) {
        if (msg.la == la) seen[static_cast<size_t>(index)].push_back({env.Cycle(), msg.op});
      };
    }
  }
  size_t Count(int host, uint32_t op) const {
    size_t count = 0;
    for (const auto& snoop : seen[static_cast<size_t>(host)]) count += snoop.second == op;
    return count;
  }
};

uint64_t PartialMask(Random& random) {
  uint64_t mask = random.Next() & 0x0ff0f0f0ff00ff0full;
  return mask == 0 ? 0x00000000ff0000f0ull : mask;
}

int WriteLine(Environment& env, int host, uint64_t la, uint64_t mask) {
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  int rid = env.Host(host).IssueWrite(la, bytes, mask);
  if (rid < 0) TB_ERROR("host %d could not issue WriteNoSnoop", host);
  return rid;
}

}  // namespace

// FLOWS
TB_TEST(read_shared) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadShared, la) && Do(env, 1, dmsc::kReadShared, la);
  ok = ok && Expect(env.Host(0).State(la) == LineState::kSC && env.Host(1).State(la) == LineState::kSC,
                    "ReadShared did not leave both hosts in SC");
  ok = ok && Do(env, Other(env, 2), dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(read_own) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la);
  ok = ok && Do(env, 1, dmsc::kReadOwn, la) && StoreRandom(env, 1, la);
  ok = ok && Expect(env.Host(0).State(la) == LineState::kI, "previous owner still holds the line");
  ok = ok && Expect(log.Count(0, dmsc::kSnpInv) == 1, "previous owner got %zu SnpInv", log.Count(0, dmsc::kSnpInv));
  ok = ok && Expect(log.Count(1, dmsc::kSnpInv) + log.Count(1, dmsc::kSnpData) == 0, "ReadOwn snooped its requester");
  ok = ok && Do(env, Other(env, 2), dmsc::kReadShared, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(read_once) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la);
  ok = ok && Do(env, 1, dmsc::kReadOnce, la);
  ok = ok && Expect(log.Count(0, dmsc::kSnpData) == 1, "owner got %zu SnpData for ReadOnce", log.Count(0, dmsc::kSnpData));
  ok = ok && Expect(env.Host(1).State(la) == LineState::kI, "ReadOnce left a copy");
  ok = ok && Do(env, 1, dmsc::kReadOnce, FreshLine(env));
  return ok && env.Quiesce(5000);
}

TB_TEST(read_once_by_owner) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);

  // ReadOwn and ReadOnce outstanding together; the owner writes before the ReadOnce is served
  env.Host(0).settings.ack_delay_min = env.Host(0).settings.ack_delay_max = 30;
  int own = Request(env, 0, dmsc::kReadOwn, la);
  int once = Request(env, 0, dmsc::kReadOnce, la);
  bool ok = env.RunUntil([&]() { return env.Host(0).State(la) == LineState::kUC; }, 5000, "ReadOwn data");
  ok = ok && StoreRandom(env, 0, la) && WaitDone(env, 0, own) && WaitDone(env, 0, once);
  ok = ok && Expect(log.Count(0, dmsc::kSnpData) == 1, "the owning requester got %zu SnpData for its ReadOnce",
                    log.Count(0, dmsc::kSnpData));
  return ok && env.Quiesce(5000);
}

TB_TEST(write_no_snoop) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  bool ok = Do(env, 0, dmsc::kReadShared, la) && Do(env, 1, dmsc::kReadShared, la);
  int writer = Other(env, 2);
  ok = ok && WaitDone(env, writer, WriteLine(env, writer, la, PartialMask(env.random)));
  ok = ok && Expect(env.Host(0).State(la) == LineState::kI && env.Host(1).State(la) == LineState::kI,
                    "a sharer kept its copy across WriteNoSnoop");
  ok = ok && Do(env, Other(env, 3), dmsc::kReadShared, la);
  ok = ok && WaitDone(env, 0, WriteLine(env, 0, la, ~uint64_t{0}));
  ok = ok && Do(env, 1, dmsc::kReadOnce, la);

  // Write-around of a line never cached, then a partial write over it
  uint64_t cold = FreshLine(env);
  ok = ok && WaitDone(env, 0, WriteLine(env, 0, cold, PartialMask(env.random)));
  ok = ok && WaitDone(env, 1, WriteLine(env, 1, cold, PartialMask(env.random)));
  ok = ok && Do(env, 0, dmsc::kReadShared, cold);
  return ok && env.Quiesce(5000);
}

TB_TEST(write_back) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la) && Do(env, 0, dmsc::kWriteBack, la);
  ok = ok && Expect(env.Host(0).stats.cancels == 0, "WriteBack from the owner was cancelled");
  ok = ok && Do(env, 1, dmsc::kReadShared, la) && Do(env, 0, dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(write_back_cancel) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la);
  env.Host(0).settings.snoop_delay_min = env.Host(0).settings.snoop_delay_max = 60;
  int reader = Request(env, 1, dmsc::kReadOwn, la);
  env.Run(16);
  int writer = Request(env, 0, dmsc::kWriteBack, la);
  ok = ok && WaitDone(env, 1, reader) && WaitDone(env, 0, writer);
  ok = ok && Expect(env.Host(0).stats.cancels == 1, "snoop crossing a WriteBack did not cancel it");
  ok = ok && Expect(env.Host(1).State(la) == LineState::kUC, "new owner does not hold UC");
  ok = ok && Do(env, 0, dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(clean_evict) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  bool ok = Do(env, 0, dmsc::kReadShared, la) && Do(env, 0, dmsc::kCleanEvict, la);
  ok = ok && Do(env, 1, dmsc::kReadOwn, la);
  ok = ok && Expect(log.seen[0].empty(), "host 0 was snooped after its CleanEvict removed its pointer");

  // CleanEvict of a unique clean line
  ok = ok && Do(env, 1, dmsc::kCleanEvict, la) && Do(env, 0, dmsc::kReadOwn, la);
  ok = ok && Expect(log.seen[1].empty(), "host 1 was snooped after its CleanEvict");
  return ok && env.Quiesce(5000);
}

TB_TEST(snoop_inv) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  int sharers = env.config.hosts - 1;
  if (sharers > env.config.pointers) sharers = env.config.pointers;
  bool ok = true;
  for (int host = 0; host < sharers && ok; ++host) ok = Do(env, host, dmsc::kReadShared, la);
  ok = ok && Do(env, sharers, dmsc::kReadOwn, la);
  for (int host = 0; host < sharers && ok; ++host) {
    ok = Expect(log.Count(host, dmsc::kSnpInv) == 1 && env.Host(host).State(la) == LineState::kI,
                "sharer %d: %zu SnpInv, state %s", host, log.Count(host, dmsc::kSnpInv),
                LineStateName(env.Host(host).State(la)));
  }
  ok = ok && StoreRandom(env, sharers, la) && Do(env, 0, dmsc::kReadShared, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(snoop_data) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  env.Host(0).settings.snoop_data_keep = 1.0;
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la);
  ok = ok && Do(env, 1, dmsc::kReadShared, la);
  if (env.config.FullMap() || env.config.pointers >= 2) {
    ok = ok && Expect(log.Count(0, dmsc::kSnpData) == 1, "owner got %zu SnpData", log.Count(0, dmsc::kSnpData));
    ok = ok && Expect(env.Host(0).State(la) == LineState::kSC && env.Host(1).State(la) == LineState::kSC,
                      "SnpData did not leave two sharers");
  } else {
    // With one pointer the owner and the reader do not both fit, so the owner is invalidated.
    ok = ok && Expect(log.Count(0, dmsc::kSnpInv) == 1 && log.Count(0, dmsc::kSnpData) == 0,
                      "owner got %zu SnpInv and %zu SnpData", log.Count(0, dmsc::kSnpInv),
                      log.Count(0, dmsc::kSnpData));
    ok = ok && Expect(env.Host(0).State(la) == LineState::kI && env.Host(1).State(la) == LineState::kSC,
                      "SnpInv did not leave the reader as the only sharer");
  }

  // Dirty data forwarded by SnpData must now be in the cache
  env.Host(0).Drop(la);
  env.Host(1).Drop(la);
  ok = ok && Do(env, Other(env, 2), dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(comp_ack) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  env.scoreboard.keep_completions = true;
  for (int host = 0; host < 2; ++host) env.Host(host).settings.ack_delay_min = env.Host(host).settings.ack_delay_max = 150;
  int first = Request(env, 0, dmsc::kReadOwn, la);
  env.Run(2);
  int second = Request(env, 1, dmsc::kReadOwn, la);
  bool ok = WaitDone(env, 0, first) && WaitDone(env, 1, second);
  if (!ok) return false;

  // The later-ordered request may start only after the earlier one's CompAck.
  bool zero_first = env.Host(0).ResponseCycle(first) < env.Host(1).ResponseCycle(second);
  int early_host = zero_first ? 0 : 1;
  int late_host = 1 - early_host;
  uint64_t ack_cycle = 0;
  for (const Completion& completion : env.scoreboard.completions) {
    if (completion.host == early_host && completion.la == la) ack_cycle = completion.done_cycle;
  }
  uint64_t late_response = env.Host(late_host).ResponseCycle(zero_first ? second : first);
  ok = Expect(late_response > ack_cycle, "second owner's data at %" PRIu64 " before first owner's CompAck at %" PRIu64,
              late_response, ack_cycle);
  ok = ok && Expect(log.seen[early_host].size() == 1 && log.seen[early_host][0].first > ack_cycle,
                    "snoop reached the first owner before its CompAck");
  return ok && env.Quiesce(5000);
}

TB_TEST(illegal_opcode) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  int rid = env.Host(0).IssueIllegal(6, la);
  bool ok = WaitDone(env, 0, rid);
  rid = env.Host(1).IssueIllegal(7, la);
  ok = ok && WaitDone(env, 1, rid);
  ok = ok && Do(env, 0, dmsc::kReadShared, la) && Do(env, 1, dmsc::kReadOwn, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(read_error_poison) {
  if (!BringUp(env)) return false;
  uint64_t slave_error = FreshLine(env);
  uint64_t decode_error = FreshLine(env);
  env.Port(env.PortOf(slave_error)).read_errors[slave_error] = dmsc::kAxiSlvErr;
  env.Port(env.PortOf(decode_error)).read_errors[decode_error] = dmsc::kAxiDecErr;
  env.scoreboard.model.PoisonAll(slave_error);
  env.scoreboard.model.PoisonAll(decode_error);
  bool ok = Do(env, 0, dmsc::kReadShared, slave_error) && Do(env, 1, dmsc::kReadOnce, decode_error);
  ok = ok && Do(env, 1, dmsc::kReadShared, slave_error) && Do(env, 0, dmsc::kReadOnce, decode_error);
  return ok && env.Quiesce(5000);
}

// DESIGN REVIEW CASES
TB_TEST(dr1_dirty_owner_drop) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la);
  ok = ok && Do(env, 1, dmsc::kReadOwn, la);
  ok = ok && Expect(env.Host(1).Drop(la), "new owner could not drop its clean copy");
  ok = ok && Do(env, Other(env, 2), dmsc::kReadShared, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(dr2_sharer_write) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  bool ok = Do(env, 0, dmsc::kReadShared, la) && Do(env, 1, dmsc::kReadShared, la);
  ok = ok && WaitDone(env, 0, WriteLine(env, 0, la, PartialMask(env.random)));
  ok = ok && Expect(log.Count(0, dmsc::kSnpInv) == 1, "WriteNoSnoop did not snoop its requester (%zu SnpInv)",
                    log.Count(0, dmsc::kSnpInv));
  ok = ok && Expect(env.Host(0).State(la) == LineState::kI, "requester kept a stale copy");
  ok = ok && Do(env, Other(env, 2), dmsc::kReadShared, la) && Do(env, 0, dmsc::kReadOwn, la);
  return ok && env.Quiesce(5000);
}

TB_TEST(dr2_owner_write) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  SnoopLog log;
  log.Attach(env, la);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la);
  ok = ok && WaitDone(env, 0, WriteLine(env, 0, la, PartialMask(env.random)));
  ok = ok && Expect(log.Count(0, dmsc::kSnpInv) == 1, "WriteNoSnoop did not snoop the owning requester");
  ok = ok && Expect(env.Host(0).State(la) == LineState::kI, "owner kept its copy across its own WriteNoSnoop");
  ok = ok && Do(env, 1, dmsc::kReadShared, la) && Do(env, 0, dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

namespace {

// Reads lines of the same cache set until memory sees a write of the target line.
bool EvictByConflict(Environment& env, int host, uint64_t la, const bool* written) {
  std::vector<uint64_t> conflicts = env.SameCacheSet(la, env.config.cache_ways * 4);
  size_t next = 0;
  return env.RunUntil(
      [&]() {
        if (*written) return true;
        HostModel& model = env.Host(host);
        if (next < conflicts.size() && model.Outstanding() < 8) {
          model.Issue(dmsc::kReadOnce, conflicts[next++]);
        }
        return false;
      },
      40000, "eviction of the dirty line");
}

}  // namespace

TB_TEST(dr3_evict_then_write_around) {
  if (!BringUp(env)) return false;
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).settings.latency = 40;
    env.Port(port).settings.jitter = 300;
  }
  uint64_t la = FreshLine(env);
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la) && Do(env, 0, dmsc::kWriteBack, la);

  // Write around the same line as soon as the eviction's AXI write is accepted
  bool written = false;
  int write_rid = -1;
  int writer = Other(env, 1);
  MemoryPort& port = env.Port(env.PortOf(la));
  port.on_accept = [&](uint64_t line, bool write) {
    if (write && line == la && !written) {
      written = true;
      write_rid = WriteLine(env, writer, la, PartialMask(env.random));
    }
  };
  ok = ok && EvictByConflict(env, 1 % env.config.hosts, la, &written);
  ok = ok && WaitDone(env, writer, write_rid);
  port.on_accept = nullptr;
  ok = ok && Do(env, Other(env, 2), dmsc::kReadShared, la);
  return ok && env.Quiesce(20000);
}

TB_TEST(dr5_same_line_ack_sweep) {
  if (!BringUp(env)) return false;
  Random chooser(env.options.seed + 5);
  TrafficSettings settings;
  settings.pool = {FreshLine(env), FreshLine(env)};
  settings.issue_rate = 0.3;
  settings.store_rate = 0.2;
  settings.evict_rate = 0.05;
  settings.max_outstanding = 3;
  RandomTraffic traffic(env, settings, env.options.seed);
  static const int kDelays[] = {0, 1, 2, 3, 4, 6, 9, 14, 20, 30};
  bool ok = true;
  for (int delay : kDelays) {
    for (int host = 0; host < env.Hosts(); ++host) {
      env.Host(host).settings.ack_delay_min = env.Host(host).settings.ack_delay_max = delay;
      env.Host(host).settings.snoop_delay_max = chooser.Range(0, 4);
    }
    traffic.Install();
    env.Run(1200);
    env.before_cycle = nullptr;
    ok = ok && env.Quiesce(20000);
    if (!ok) break;
  }
  TB_INFO("reads checked %" PRIu64, env.scoreboard.reads_checked);
  return ok && Expect(env.scoreboard.reads_checked > 50, "too few reads checked");
}

TB_TEST(dr6_bresp_poison) {
  if (!BringUp(env)) return false;
  uint64_t la = FreshLine(env);
  bool failed = false;
  MemoryPort& port = env.Port(env.PortOf(la));
  port.write_errors[la] = dmsc::kAxiSlvErr;
  port.on_write_error = [&](uint64_t line, uint32_t) {
    if (line != la) return;
    failed = true;
    env.scoreboard.model.PoisonAll(la);
  };
  bool ok = Do(env, 0, dmsc::kReadOwn, la) && StoreRandom(env, 0, la) && Do(env, 0, dmsc::kWriteBack, la);
  ok = ok && EvictByConflict(env, 1 % env.config.hosts, la, &failed);
  ok = ok && env.Quiesce(20000);
  ok = ok && Do(env, 1 % env.config.hosts, dmsc::kReadShared, la) && Do(env, 0, dmsc::kReadOnce, la);
  ok = ok && env.Quiesce(5000);

  // Logged as a memory write error with the line address, and raised as a memory interrupt
  uint32_t info = 0;
  uint32_t address = 0;
  uint32_t status = 0;
  ok = ok && env.ApbWrite(0x054, 1u << 3);
  env.Run(2);
  ok = ok && env.ApbRead(0x060, &info) && env.ApbRead(0x064, &address) && env.ApbRead(0x050, &status);
  ok = ok && Expect((info & 0xf) == 9 && address == static_cast<uint32_t>(la),
                    "first error record type %u address 0x%08x, expected type 9 at 0x%08x", info & 0xf, address,
                    static_cast<uint32_t>(la));
  ok = ok && Expect((status >> 3) & 1, "IRQ_STATUS 0x%x lacks the memory bit", status);
  uint32_t other = 0;
  ok = ok && env.ApbRead(0x088, &other) &&
       Expect(other == 1, "ERR_COUNT_OTHER %u, expected the write error counted once", other);
  ok = ok && Expect(env.Irq(), "irq low with the memory cause enabled and set");
  return ok;
}

// FAILED LINES
namespace {

// Last data of one line that a read brought to any host
struct ReadWatch {
  uint64_t la = 0;
  LineValue seen{};

  void Attach(Environment& env, uint64_t line) {
    la = line;
    seen = LineValue{};
    for (int host = 0; host < env.Hosts(); ++host) {
      env.Host(host).on_read = [this](int, uint32_t, uint64_t read_line, const LineValue& received) {
        if (read_line == la) seen = received;
      };
    }
  }
  void Detach(Environment& env) {
    for (int host = 0; host < env.Hosts(); ++host) env.Host(host).on_read = nullptr;
  }
};

bool ExpectRead(const ReadWatch& watch, int host, uint32_t op, const LineValue& expected, const char* what) {
  return Expect(SameLine(watch.seen, expected), "%s: %s by host %d of line %" PRIx64 " returned %s, expected %s", what,
                ReqOpName(op), host, watch.la, DescribeLine(watch.seen).c_str(), DescribeLine(expected).c_str());
}

// A WriteNoSnoop of the low half of an uncached line goes around the cache, and memory answers SLVERR.
bool FailHalfLine(Environment& env, int host, uint64_t la) {
  MemoryPort& port = env.Port(env.PortOf(la));
  bool failed = false;
  port.write_errors[la] = dmsc::kAxiSlvErr;
  port.on_write_error = [&](uint64_t line, uint32_t) {
    if (line != la) return;
    failed = true;
    env.scoreboard.model.PoisonAll(la);
  };
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  bool ok = WaitDone(env, host, env.Host(host).IssueWrite(la, bytes, 0x00000000ffffffffull));
  ok = ok && env.RunUntil([&]() { return failed; }, 5000, "write response of the half-line write");
  port.write_errors.erase(la);
  port.on_write_error = nullptr;
  return ok && env.Quiesce(5000);
}

LineValue Poisoned() {
  LineValue value{};
  value.poison = 0xff;
  return value;
}

}  // namespace

// FULL-LINE WRITE OF A FAILED LINE
// A half-line WriteNoSnoop written around the cache fails in memory, and reads of the line
// return every word poisoned. A full-line write by a host then ends the poisoning as a
// successful memory write would: a WriteNoSnoop with every byte that hits the cache, or a
// WriteBack of a line that its owner wrote whole. The next read returns that data unpoisoned.
TB_TEST(full_write_clears_failed) {
  if (!BringUp(env)) return false;
  const int first = 0;
  const int second = 1 % env.config.hosts;
  ReadWatch watch;
  bool ok = true;
  bool passed = true;
  for (int variant = 0; variant < 2 && ok; ++variant) {
    const bool write_back = variant == 1;
    const char* kind = write_back ? "WriteBack variant" : "WriteNoSnoop variant";
    const uint64_t la = FreshLine(env);
    MemoryPort& port = env.Port(env.PortOf(la));
    watch.Attach(env, la);
    ok = FailHalfLine(env, first, la);

    // Both hosts read the poison, and the ReadShared's copy leaves by CleanEvict
    ok = ok && Do(env, first, dmsc::kReadOnce, la) && ExpectRead(watch, first, dmsc::kReadOnce, Poisoned(), kind);
    ok = ok && Do(env, second, dmsc::kReadShared, la) &&
         ExpectRead(watch, second, dmsc::kReadShared, Poisoned(), kind);
    ok = ok && Do(env, second, dmsc::kCleanEvict, la) && env.Quiesce(5000);
    if (!ok) break;

    // The full-line write, from a cached line, with no poison
    LineValue fresh{};
    env.random.Fill(fresh.bytes, 64);
    int writes = 0;
    port.on_accept = [&](uint64_t line, bool write) { writes += line == la && write; };
    int reader = first;
    if (write_back) {
      ok = Do(env, first, dmsc::kReadOwn, la) &&
           Expect(env.Host(first).Store(la, fresh.bytes), "host %d could not write line %" PRIx64, first, la);
      ok = ok && Do(env, first, dmsc::kWriteBack, la);
      reader = second;
    } else {
      ok = WaitDone(env, second, env.Host(second).IssueWrite(la, fresh.bytes, ~uint64_t{0}));
    }
    ok = ok && env.Quiesce(5000);
    port.on_accept = nullptr;
    ok = ok && Expect(writes == 0, "%s: %d memory writes of line %" PRIx64
                      " for a full-line write of a line that a read brought into the cache", kind, writes, la);
    ok = ok && Expect(env.scoreboard.model.Value(la).poison == 0,
                      "reference model keeps poison %02x on line %" PRIx64 " after the full-line write of the %s",
                      env.scoreboard.model.Value(la).poison, la, kind);

    // The next read returns the written line unpoisoned
    const bool read = ok && Do(env, reader, dmsc::kReadOnce, la);
    passed = read && ExpectRead(watch, reader, dmsc::kReadOnce, fresh, kind) && passed;
    ok = read && env.Quiesce(5000);
  }
  watch.Detach(env);
  return ok && passed;
}

// OWNER'S DATA AFTER A FAILED WRITE
// The owner of a failed line writes all of it with no poison and gives the data back without
// a WriteBack: as snoop data for a ReadShared or a ReadOwn, to a directory eviction, or to a
// flush range. The data goes into the cache, which makes it a full-line write by the host, so
// every later read must return it unpoisoned.
namespace {

enum Handback { kSnoopShared, kSnoopOwn, kBackInvalidation, kFlushRange, kHandbacks };

const char* const kHandbackNames[kHandbacks] = {"snoop of a ReadShared", "snoop of a ReadOwn", "directory eviction",
                                                "flush range"};

// Fills the line's directory set with lines that the filler owns until an eviction takes the line's entry.
// Owned fill lines keep every entry of the set exclusive like the line's own, whatever state the victim
// choice prefers.
bool EvictEntry(Environment& env, const SnoopLog& log, int filler, int owner, const char* what) {
  const uint64_t la = log.la;
  const size_t most = 4 * static_cast<size_t>(env.config.dir_ways);

  // Fill lines come from other cache sets where the sets allow it, so no fill takes the line's cache way.
  std::vector<uint64_t> lines;
  for (uint64_t line : env.SameDirectorySet(la, 8 * env.config.dir_ways)) {
    if (env.config.cache_sets > env.config.dir_sets && env.CacheSet(line) == env.CacheSet(la)) continue;
    if (lines.size() < most) lines.push_back(line);
  }
  size_t used = 0;
  bool ok = true;
  while (ok && log.Count(owner, dmsc::kSnpInv) == 0 && used < lines.size()) {
    ok = Do(env, filler, dmsc::kReadOwn, lines[used++]) && env.Quiesce(5000);
  }
  if (!ok) return false;
  TB_INFO("%s: %zu lines of directory set %" PRIu64 " taken before the eviction", what, used, env.DirectorySet(la));
  return Expect(log.Count(owner, dmsc::kSnpInv) == 1,
                "%s: no directory eviction took line %" PRIx64 " after %zu other lines of its set, so the variant "
                "could not be set up on the %s build",
                what, la, used, env.config.name.c_str());
}

}  // namespace

TB_TEST(snoop_data_clears_failed) {
  if (!BringUp(env)) return false;
  if (!Expect(env.config.hosts >= 4, "the test needs four hosts and the %s build has %d", env.config.name.c_str(),
              env.config.hosts)) {
    return false;
  }
  const int requester = 0;  // also the failing writer
  const int owner = 1;
  const int reader = 2;
  const int other = 3;
  const uint64_t only = NumberArgument(env, "+variant=", kHandbacks);
  const uint64_t walk = WalkLimit(env);
  MaintenanceDriver maint(env);
  AxiLog axi;
  SnoopLog log;
  ReadWatch watch;
  if (!Expect(only <= kHandbacks, "no variant %" PRIu64 ", the variants are 0 to %d", only, kHandbacks - 1)) {
    return false;
  }
  bool ok = true;
  bool passed = true;
  for (int variant = 0; variant < kHandbacks && ok; ++variant) {
    if (only < kHandbacks && static_cast<uint64_t>(variant) != only) continue;
    const char* name = kHandbackNames[variant];
    const uint64_t la = FreshLine(env);
    TB_INFO("variant %d, %s, line %" PRIx64, variant, name, la);
    log.Attach(env, la);
    watch.Attach(env, la);

    // A failed half-line write, then the owner reads the poison and writes the whole line
    ok = FailHalfLine(env, requester, la);
    ok = ok && Do(env, owner, dmsc::kReadOwn, la) && ExpectRead(watch, owner, dmsc::kReadOwn, Poisoned(), name);
    LineValue written{};
    env.random.Fill(written.bytes, 64);
    ok = ok && Expect(env.Host(owner).Store(la, written.bytes), "%s: host %d could not write line %" PRIx64, name,
                      owner, la);
    ok = ok && env.Quiesce(5000);
    if (!ok) break;
    const uint64_t handed = env.Host(owner).stats.snoop_data;
    axi.Attach(env);
    axi.Clear();

    // The owner hands its data back
    int early_writes = 0;
    if (variant == kSnoopShared || variant == kSnoopOwn) {
      const uint32_t op = variant == kSnoopShared ? dmsc::kReadShared : dmsc::kReadOwn;
      ok = Do(env, requester, op, la);
      passed = ok && ExpectRead(watch, requester, op, written, name) && passed;
      const size_t snoops = log.Count(owner, dmsc::kSnpData) + log.Count(owner, dmsc::kSnpInv);
      ok = ok && Expect(snoops == 1, "%s: the owner got %zu snoops", name, snoops);
      TB_INFO("%s: the owner got %s", name, log.Count(owner, dmsc::kSnpData) ? "SnpData" : "SnpInv");
      ok = ok && Expect(variant == kSnoopShared || log.Count(owner, dmsc::kSnpInv) == 1,
                        "%s: the owner got no SnpInv", name);
    } else if (variant == kBackInvalidation) {
      ok = EvictEntry(env, log, other, owner, name);
    } else {
      ok = maint.Command(DMSC_MAINT_OP_FLUSH_RANGE, {la, la});
      ok = ok && env.RunUntil([&]() { return log.Count(owner, dmsc::kSnpData) > 0; }, walk, "SnpData of the flush");

      // This read is ordered behind the flush's snoop and should find the data in the cache.
      ok = ok && Do(env, reader, dmsc::kReadOnce, la);
      early_writes = axi.Writes(la);
      passed = ok && ExpectRead(watch, reader, dmsc::kReadOnce, written, name) && passed;
      ok = ok && maint.WaitDone(walk, "flush range");
      ok = ok && Expect(early_writes == 0,
                        "%s: line %" PRIx64 " was written to memory before the read behind the flush's snoop was "
                        "served, so the variant could not be set up on the %s build",
                        name, la, env.config.name.c_str());
    }
    ok = ok && env.Quiesce(5000);
    const uint64_t given = env.Host(owner).stats.snoop_data - handed;
    ok = ok && Expect(given == 1, "%s: the owner answered %" PRIu64 " snoops with data, expected one", name, given);
    const LineState state = env.Host(owner).State(la);
    ok = ok && Expect(state == LineState::kI || state == LineState::kSC, "%s: the owner still holds line %" PRIx64
                      " in %s", name, la, LineStateName(state));
    ok = ok && Expect(SameLine(env.scoreboard.model.Value(la), written),
                      "%s: reference model holds line %" PRIx64 " as %s, expected the owner's write with no poison",
                      name, la, DescribeLine(env.scoreboard.model.Value(la)).c_str());
    if (!ok) break;

    // Reads by other hosts, and memory written only by a flush
    ok = Do(env, reader, dmsc::kReadOnce, la);
    passed = ok && ExpectRead(watch, reader, dmsc::kReadOnce, written, name) && passed;
    ok = ok && Do(env, other, dmsc::kReadShared, la);
    passed = ok && ExpectRead(watch, other, dmsc::kReadShared, written, name) && passed;
    ok = ok && env.Quiesce(5000);
    const int writes = axi.Writes(la);
    axi.Detach(env);
    if (variant == kFlushRange) {
      const LineValue memory = env.store.Read(la);
      ok = ok && Expect(writes == 1, "%s: %d memory writes of line %" PRIx64 ", expected the flush's one", name,
                        writes, la);
      ok = ok && Expect(SameLine(memory, written), "%s: memory holds line %" PRIx64 " as %s, expected %s", name, la,
                        DescribeLine(memory).c_str(), DescribeLine(written).c_str());
    } else {
      ok = ok && Expect(writes == 0, "%s: %d memory writes of line %" PRIx64 " after the owner's data went into "
                        "the cache, expected none", name, writes, la);
    }
  }
  for (int host = 0; host < env.Hosts(); ++host) env.Host(host).on_snoop = nullptr;
  watch.Detach(env);
  axi.Detach(env);
  return ok && passed && env.Quiesce(5000);
}

}  // namespace tb
