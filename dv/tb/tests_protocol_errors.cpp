#include <cinttypes>
#include <string>
#include <vector>

#include "maintenance.h"
#include "tests.h"

namespace tb {
namespace {

uint32_t HomeId(int slice, int tracker) {
  return (static_cast<uint32_t>(slice) << dmsc::kHomeSliceLsb) | static_cast<uint32_t>(tracker);
}

// Reads the three error counts, IRQ_STATUS and both records.
bool ReadLog(Environment& env, uint32_t counts[3], uint32_t* irq, ErrorRecord* first, ErrorRecord* last) {
  return ReadErrorCounts(env, &counts[0], &counts[1], &counts[2]) && env.ApbRead(DMSC_IRQ_STATUS, irq) &&
         ReadErrorRecord(env, true, first) && ReadErrorRecord(env, false, last);
}

// A message that no tracker expects, queued on its host's own channel.
struct StrayMessage {
  int host;
  bool data;  // snoop data beat, else a response
  uint32_t op;
  uint32_t home;
  const char* name;
};

// Sends the messages from one reset with slice 0 idle, checks that they all left their hosts in
// one cycle, and checks that each is counted as a protocol error and that both records hold one
// of them.
bool SendTogether(Environment& env, const std::vector<StrayMessage>& messages, const char* what) {
  env.ResetBlock(8);
  bool ok = env.WaitForCredits(InitBound(env.config));
  ok = ok && env.ApbWrite(DMSC_ERR_CONTROL, DMSC_ERR_CONTROL_CLEAR) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);
  env.Run(8);
  if (!ok) return false;

  std::vector<uint64_t> sent(messages.size(), 0);
  env.on_drive = [&](int host, HostDrive* drive) {
    for (size_t i = 0; i < messages.size(); ++i) {
      const StrayMessage& message = messages[i];
      if (message.host != host || sent[i] != 0) continue;
      bool valid = message.data ? drive->dat_valid && drive->dat.home == message.home
                                : drive->rsp_valid && drive->rsp.home == message.home && drive->rsp.op == message.op;
      if (valid) sent[i] = env.Cycle();
    }
  };
  for (const StrayMessage& message : messages) {
    HostModel& host = env.Host(message.host);
    host.settings.send_stall = 0;
    if (message.data) {
      DatInMsg beat;
      beat.home = message.home;
      beat.kind = dmsc::kKindSnoop;
      beat.mask = 0xffffffffu;
      host.SendStrayData(beat);
    } else {
      RspInMsg response;
      response.op = message.op;
      response.home = message.home;
      host.SendStrayResponse(response);
    }
  }
  ok = env.RunUntil(
      [&]() {
        for (uint64_t cycle : sent) {
          if (cycle == 0) return false;
        }
        return true;
      },
      100, "stray messages to leave their hosts");
  env.on_drive = nullptr;
  if (!ok) return false;
  for (size_t i = 1; i < messages.size(); ++i) {
    ok = Expect(sent[i] == sent[0], "%s: %s left host %d in cycle %" PRIu64 ", %s in cycle %" PRIu64
                ", expected one cycle", what, messages[0].name, messages[0].host, sent[0], messages[i].name,
                sent[i]) &&
         ok;
  }
  if (!ok) return false;

  // The records and counts settle within a few cycles of the slice's report
  env.Run(40);
  uint32_t counts[3] = {0, 0, 0};
  uint32_t irq = 0;
  ErrorRecord first;
  ErrorRecord last;
  if (!ReadLog(env, counts, &irq, &first, &last)) return false;
  std::string names;
  for (const StrayMessage& message : messages) {
    char part[64];
    std::snprintf(part, sizeof part, "%s%s from host %d to home 0x%03x", names.empty() ? "" : ", ", message.name,
                  message.host, message.home);
    names += part;
  }
  const uint32_t expected = static_cast<uint32_t>(messages.size());
  ok = Expect(counts[0] == 0 && counts[1] == 0 && counts[2] == expected,
              "%s: %s in cycle %" PRIu64 " with slice 0 idle; ERR_COUNT_OTHER grew by %u (corrected %u, "
              "uncorrected %u), expected %u protocol errors",
              what, names.c_str(), sent[0], counts[2], counts[0], counts[1], expected);
  for (const ErrorRecord* record : {&first, &last}) {
    ok = Expect(record->Type() == DMSC_ERR_HOST_PROTOCOL && record->Source() == 0,
                "%s: %s record info 0x%08x, expected a protocol error (type %u) of slice 0", what,
                record == &first ? "first" : "last", record->info, DMSC_ERR_HOST_PROTOCOL) &&
         ok;
  }
  ok = Expect((irq & DMSC_IRQ_PROTOCOL) != 0 && (irq & DMSC_IRQ_LOG_OVERFLOW) == 0,
              "%s: IRQ_STATUS 0x%x, expected the protocol bit and no overflow", what, irq) &&
       ok;

  // The block still serves the slice's lines
  uint64_t la = FreshLine(env);
  while (env.SliceOf(la) != 0) la = FreshLine(env);
  return ok && Do(env, 0, dmsc::kReadOwn, la) && env.Quiesce(5000);
}

// Bad messages that each host sends in a run of consecutive cycles: a response with an
// illegal opcode and a snoop data beat to an absent slice in every cycle, and with requests
// set an illegal request opcode beside them.
struct Burst {
  std::vector<int> hosts;  // in index order
  int cycles;
  bool requests;
};

constexpr uint32_t kCauseMask = 0xf;
constexpr uint32_t kCauseIllegalRequest = 1;
constexpr uint32_t kCauseLowestMessage = 2;  // causes 2 to 5 are the response and data checks
constexpr uint32_t kCauseHighestMessage = 5;

uint64_t MemoryTraffic(Environment& env) {
  uint64_t lines = 0;
  for (int port = 0; port < env.Ports(); ++port) lines += env.Port(port).stats.reads + env.Port(port).stats.writes;
  return lines;
}

std::string BurstName(const Burst& burst) {
  std::string text = std::to_string(burst.cycles) + (burst.cycles == 1 ? " cycle" : " cycles") + " from host";
  if (burst.hosts.size() > 1) text += "s";
  for (size_t i = 0; i < burst.hosts.size(); ++i) text += (i == 0 ? " " : " and ") + std::to_string(burst.hosts[i]);
  return text + (burst.requests ? " with illegal requests" : "");
}

// A record of one of the burst's hosts, of the lowest when that host must come first.
bool ExpectHostRecord(const ErrorRecord& record, const char* which, const Burst& burst, bool lowest_host,
                      const std::string& name) {
  const uint32_t lowest_cause = burst.requests ? kCauseIllegalRequest : kCauseLowestMessage;
  const uint32_t cause = record.syndrome & kCauseMask;
  std::vector<int> hosts = burst.hosts;
  if (lowest_host) hosts.resize(1);
  bool named = false;
  std::string names;
  for (int host : hosts) {
    named = named || record.Set() == static_cast<uint32_t>(host);
    names += (names.empty() ? "" : " or ") + std::to_string(host);
  }
  return Expect(record.Type() == DMSC_ERR_HOST_PROTOCOL && record.Source() == 0 && record.Way() == 0 && named &&
                    cause >= lowest_cause && cause <= kCauseHighestMessage,
                "%s: %s record info 0x%08x syndrome 0x%x, expected a protocol error (type %u, source 0, way 0) of "
                "host %s with cause %u to %u",
                name.c_str(), which, record.info, record.syndrome, DMSC_ERR_HOST_PROTOCOL, names.c_str(), lowest_cause,
                kCauseHighestMessage);
}

bool SendBurst(Environment& env, const Burst& burst) {
  const std::string name = BurstName(burst);
  const int slices = env.config.slices;
  const int trackers = env.config.trackers;
  if (!Expect(slices < (1 << (12 - dmsc::kHomeSliceLsb)), "%s: every slice field of a home ID names a slice",
              name.c_str())) {
    return false;
  }

  env.ResetBlock(8);
  bool ok = env.WaitForCredits(InitBound(env.config));
  ok = ok && env.ApbWrite(DMSC_ERR_CONTROL, DMSC_ERR_CONTROL_CLEAR) && env.ApbWrite(DMSC_IRQ_STATUS, DMSC_IRQ_ALL);
  env.Run(8);
  if (!ok) return false;
  const uint64_t memory_before = MemoryTraffic(env);

  // Cycles in which each bad message left its host
  const size_t count = burst.hosts.size();
  std::vector<std::vector<uint64_t>> responses(count);
  std::vector<std::vector<uint64_t>> beats(count);
  std::vector<std::vector<uint64_t>> requests(count);
  env.on_drive = [&](int host, HostDrive* drive) {
    for (size_t i = 0; i < count; ++i) {
      if (burst.hosts[i] != host) continue;
      if (drive->rsp_valid && drive->rsp.op > dmsc::kSnpResp) responses[i].push_back(env.Cycle());
      if (drive->dat_valid && static_cast<int>(drive->dat.home >> dmsc::kHomeSliceLsb) == slices) {
        beats[i].push_back(env.Cycle());
      }
      if (drive->req_valid && drive->req.op >= 6) requests[i].push_back(env.Cycle());
    }
  };

  // Queue the whole burst
  std::vector<std::pair<int, int>> illegal;
  for (int host : burst.hosts) {
    HostModel& model = env.Host(host);
    model.settings.send_stall = 0;
    for (int cycle = 0; cycle < burst.cycles; ++cycle) {
      RspInMsg response;
      response.op = 2 + static_cast<uint32_t>(cycle & 1);
      response.home = HomeId(cycle % slices, cycle % trackers);
      model.SendStrayResponse(response);

      DatInMsg beat;
      beat.home = HomeId(slices, cycle % trackers);
      beat.beat = static_cast<uint32_t>(cycle & 1);
      beat.kind = dmsc::kKindSnoop;
      beat.mask = 0xffffffffu;
      env.random.Fill(beat.data, sizeof beat.data);
      model.SendStrayData(beat);

      if (burst.requests) {
        illegal.push_back({host, model.IssueIllegal(6 + static_cast<uint32_t>(cycle & 1), FreshLine(env))});
      }
    }
  }
  const size_t cycles = static_cast<size_t>(burst.cycles);
  ok = env.RunUntil(
      [&]() {
        for (size_t i = 0; i < count; ++i) {
          if (responses[i].size() < cycles || beats[i].size() < cycles) return false;
          if (burst.requests && requests[i].size() < cycles) return false;
        }
        return true;
      },
      cycles + 200, "bad messages to leave their hosts");
  env.on_drive = nullptr;
  if (!ok) return false;

  // Every host sends one of each kind in every cycle of one run
  const uint64_t start = responses[0][0];
  for (size_t i = 0; i < count && ok; ++i) {
    for (size_t cycle = 0; cycle < cycles && ok; ++cycle) {
      const uint64_t due = start + cycle;
      const uint64_t request = burst.requests ? requests[i][cycle] : due;
      ok = Expect(responses[i][cycle] == due && beats[i][cycle] == due && request == due,
                  "%s: message %zu of host %d left in cycle %" PRIu64 " (response), %" PRIu64 " (data) and %" PRIu64
                  " (request), expected %" PRIu64,
                  name.c_str(), cycle, burst.hosts[i], responses[i][cycle], beats[i][cycle], request, due);
    }
  }
  if (!ok) return false;

  // Every illegal request gets its Error response, then the log settles
  for (const auto& request : illegal) ok = WaitDone(env, request.first, request.second, 2000) && ok;
  if (!ok) return false;
  env.Run(40);
  uint32_t counts[3] = {0, 0, 0};
  uint32_t irq = 0;
  ErrorRecord first;
  ErrorRecord last;
  if (!ReadLog(env, counts, &irq, &first, &last)) return false;
  const uint32_t expected = static_cast<uint32_t>(count * cycles * (burst.requests ? 3 : 2));
  TB_INFO("%s from cycle %" PRIu64 ": ERR_COUNT_OTHER %u, expected %u", name.c_str(), start, counts[2], expected);
  ok = Expect(counts[0] == 0 && counts[1] == 0 && counts[2] == expected,
              "%s: ERR_COUNT_OTHER grew by %u (corrected %u, uncorrected %u), expected %u protocol errors", name.c_str(),
              counts[2], counts[0], counts[1], expected);
  ok = ExpectHostRecord(first, "first", burst, true, name) && ok;
  ok = ExpectHostRecord(last, "last", burst, false, name) && ok;
  ok = Expect(irq == DMSC_IRQ_PROTOCOL, "%s: IRQ_STATUS 0x%x, expected the protocol bit alone", name.c_str(), irq) && ok;
  ok = Expect(MemoryTraffic(env) == memory_before, "%s: %" PRIu64 " memory lines moved while only bad messages arrived",
              name.c_str(), MemoryTraffic(env) - memory_before) &&
       ok;

  // The block still serves every slice, and nothing more is logged
  bool served = true;
  for (int host : burst.hosts) {
    for (int slice = 0; slice < slices && served; ++slice) {
      uint64_t la = FreshLine(env);
      while (env.SliceOf(la) != slice) la = FreshLine(env);
      served = Do(env, host, dmsc::kReadOwn, la);
    }
  }
  served = served && env.Quiesce(5000);
  env.Run(40);
  uint32_t later[3] = {0, 0, 0};
  served = served && ReadErrorCounts(env, &later[0], &later[1], &later[2]) &&
           Expect(later[0] == counts[0] && later[1] == counts[1] && later[2] == counts[2],
                  "%s: counts moved from %u, %u, %u to %u, %u, %u under legal traffic", name.c_str(), counts[0],
                  counts[1], counts[2], later[0], later[1], later[2]);
  return served && ok;
}

}  // namespace

// PROTOCOL ERRORS OF ONE CYCLE
// With slice 0 idle, host 0 sends in one cycle a CompAck to tracker 0 and a snoop data beat to
// tracker 1 of slice 0. Neither tracker expects anything, so each message is dropped and
// logged, and ERR_COUNT_OTHER grows by 2. A second run adds a SnpResp from host 1 to tracker
// 2 in the same cycle, and the count grows by 3.
TB_TEST(protocol_errors_same_cycle) {
  const int second = 1 % env.Hosts();
  const std::vector<StrayMessage> pair = {
      {0, false, dmsc::kCompAck, HomeId(0, 0), "CompAck"},
      {0, true, 0, HomeId(0, 1), "snoop data beat"},
  };
  bool ok = SendTogether(env, pair, "CompAck and snoop data");
  std::vector<StrayMessage> three = pair;
  three.push_back({second, false, dmsc::kSnpResp, HomeId(0, 2), "SnpResp"});
  return SendTogether(env, three, "CompAck, snoop data and SnpResp") && ok;
}


// HOST PORT ERRORS OF ONE CAUSE
// Each host sends, in every cycle of a run, a response with opcode 2 or 3 and a snoop data
// beat whose home ID names the first absent slice, and in the second half of the cases also
// a request with opcode 6 or 7. Runs of 1, 2, 6 and 32 cycles go from host 0 and then from
// the lowest and highest hosts together. Every message is an error of its own, so
// ERR_COUNT_OTHER must grow by exactly the messages sent.
TB_TEST(host_errors_same_cause) {
  const std::vector<int> one = {0};
  const std::vector<int> two = {0, env.Hosts() - 1};
  bool ok = true;
  for (bool requests : {false, true}) {
    for (const std::vector<int>& hosts : {one, two}) {
      for (int cycles : {1, 2, 6, 32}) ok = SendBurst(env, {hosts, cycles, requests}) && ok;
    }
  }
  return ok && env.Quiesce(5000);
}

}  // namespace tb
