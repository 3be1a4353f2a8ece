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
  ok = ReadErrorCounts(env, &counts[0], &counts[1], &counts[2]) && env.ApbRead(DMSC_IRQ_STATUS, &irq) &&
       ReadErrorRecord(env, true, &first) && ReadErrorRecord(env, false, &last);
  if (!ok) return false;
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

}  // namespace tb
