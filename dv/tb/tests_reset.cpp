#include <cinttypes>
#include <vector>

#include "maintenance.h"
#include "tests.h"
#include "traffic.h"

namespace tb {
namespace {

constexpr uint32_t kStrayRid = 0xa5;

// Ingress credits that each host held when the reset was raised.
struct HeldCredits {
  int request = 0;
  int response = 0;
  int data = 0;
};

bool MemoryWaiting(Environment& env, bool* read, bool* write_address, bool* write_data) {
  for (int port = 0; port < env.Ports(); ++port) {
    *read = *read || env.Port(port).ReadAddressWaiting();
    *write_address = *write_address || env.Port(port).WriteAddressWaiting();
    *write_data = *write_data || env.Port(port).WriteDataWaiting();
  }
  return *read && *write_address && *write_data;
}

}  // namespace

// MESSAGES IN THE FIRST CYCLE OF RESET
// Traffic on every host and memory port, with a read address, a write address and write data
// waiting at memory, and then rst rises. In that first cycle, before the edge that samples
// rst, every host that still holds an ingress credit sends a request, a CompAck and a snoop
// data beat on the channels it holds credits for. The block takes none of them: no credit
// pulse and no AXI valid while rst is high, no error logged and no response after the reset,
// and an APB read and a request in the first cycles after it are served.
TB_TEST(reset_first_cycle_accept) {
  env.watchdog_bound = 30000;
  env.options.check_reset_outputs = true;
  env.options.check_first_reset_cycle = true;
  if (!BringUp(env)) return false;
  Random chooser(env.options.seed * 17 + 7);
  env.SetBackpressure(chooser);
  TrafficSettings settings;
  settings.pool = MakePool(env, chooser, 96, 1);
  settings.issue_rate = 0.2;
  RandomTraffic traffic(env, settings, env.options.seed);
  traffic.Install();
  env.Run(1500);

  // Memory stops taking requests, so addresses and data wait on the ports
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).settings.arready = 0.0;
    env.Port(port).settings.awready = 0.0;
    env.Port(port).settings.wready = 0.0;
  }
  bool read = false;
  bool write_address = false;
  bool write_data = false;
  bool ok = env.RunUntil(
      [&]() {
        read = write_address = write_data = false;
        return MemoryWaiting(env, &read, &write_address, &write_data);
      },
      4000, "a read address, a write address and write data waiting at memory");
  if (!ok) {
    TB_INFO("waiting at reset: read address %d, write address %d, write data %d", read, write_address, write_data);
    return false;
  }
  env.before_cycle = nullptr;

  std::vector<HeldCredits> held(static_cast<size_t>(env.Hosts()));
  HeldCredits total;
  for (int host = 0; host < env.Hosts(); ++host) {
    held[host] = {env.Host(host).IngressCredits(0), env.Host(host).IngressCredits(1), env.Host(host).IngressCredits(2)};
    total.request += held[host].request;
    total.response += held[host].response;
    total.data += held[host].data;
  }
  ok = Expect(total.request > 0 && total.response > 0 && total.data > 0,
              "no host holds a credit of every ingress channel at the reset (request %d, response %d, data %d)",
              total.request, total.response, total.data);
  if (!ok) return false;

  // Messages in the cycle in which rst is first high
  const uint64_t stray_line = FreshLine(env);
  int senders[3] = {0, 0, 0};
  for (const HeldCredits& credits : held) {
    senders[0] += credits.request > 0;
    senders[1] += credits.response > 0;
    senders[2] += credits.data > 0;
  }
  TB_INFO("rst rises in cycle %" PRIu64 " with a read address, a write address and write data waiting at memory; in "
          "that cycle %d hosts send a ReadShared of line %" PRIx64 ", %d a CompAck to home 0x000 and %d a snoop data "
          "beat to home 0x001, each on a channel whose credit it holds",
          env.Cycle(), senders[0], stray_line, senders[1], senders[2]);
  int sent[3] = {0, 0, 0};
  env.on_drive = [&](int host, HostDrive* drive) {
    if (!env.InReset() || env.Cycle() != env.ResetStart()) return;
    if (held[host].request > 0) {
      drive->req_valid = true;
      drive->req.op = dmsc::kReadShared;
      drive->req.rid = kStrayRid;
      drive->req.la = stray_line;
      ++sent[0];
    }
    if (held[host].response > 0) {
      drive->rsp_valid = true;
      drive->rsp = RspInMsg();
      drive->rsp.op = dmsc::kCompAck;
      drive->rsp.home = 0;
      ++sent[1];
    }
    if (held[host].data > 0) {
      drive->dat_valid = true;
      drive->dat = DatInMsg();
      drive->dat.home = 1;
      drive->dat.kind = dmsc::kKindSnoop;
      drive->dat.mask = 0xffffffffu;
      ++sent[2];
    }
  };
  ApbResult* first_read = nullptr;
  env.after_reset = [&]() { first_read = env.apb.Read(DMSC_ID); };
  const uint64_t reset_cycle = env.Cycle();
  env.ResetBlock(6);
  env.after_reset = nullptr;
  env.on_drive = nullptr;
  ok = Expect(sent[0] == senders[0] && sent[1] == senders[1] && sent[2] == senders[2],
              "messages sent in the first reset cycle: %d, %d and %d, planned %d, %d and %d", sent[0], sent[1],
              sent[2], senders[0], senders[1], senders[2]);
  env.SetUnloaded();

  // A request waiting for the first credit goes out in the cycle after it
  int rid = Request(env, 0, dmsc::kReadOwn, settings.pool[0]);
  ok = ok && ExpectSentOnFirstCredit(env, 0, rid);
  ok = ok && env.RunUntil([&]() { return first_read->done; }, 100, "APB read after reset");
  ok = ok && Expect(first_read->data == DMSC_ID_VALUE && !first_read->error,
                    "ID read in the first cycle after reset returned 0x%08x, expected 0x%08x", first_read->data,
                    DMSC_ID_VALUE);
  ok = ok && WaitDone(env, 0, rid, InitBound(env.config) + 5000) && env.WaitForCredits(InitBound(env.config));

  // Nothing of the first reset cycle reached the log
  uint32_t counts[3] = {0, 0, 0};
  env.Run(50);
  ok = ok && ReadErrorCounts(env, &counts[0], &counts[1], &counts[2]) &&
       Expect(counts[0] + counts[1] + counts[2] == 0,
              "messages sent in the first cycle of the reset at cycle %" PRIu64
              " were taken: errors counted after the reset %u corrected, %u uncorrected, %u other, expected none",
              reset_cycle, counts[0], counts[1], counts[2]);
  if (!ok) return false;

  // Traffic works again
  env.SetBackpressure(chooser);
  traffic.Install();
  env.Run(1500);
  env.before_cycle = nullptr;
  ok = env.Quiesce(60000);
  for (size_t i = 0; i < settings.pool.size() && ok; i += 3) {
    int reader = static_cast<int>(i) % env.Hosts();
    if (!env.Host(reader).CanIssue(dmsc::kReadOnce, settings.pool[i])) reader = (reader + 1) % env.Hosts();
    ok = Do(env, reader, dmsc::kReadOnce, settings.pool[i]);
  }
  return ok && env.Quiesce(5000);
}

}  // namespace tb
