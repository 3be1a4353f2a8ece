#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "class_model.h"
#include "config.h"
#include "host_model.h"
#include "memory_model.h"
#include "reference_model.h"
#include "scoreboard.h"
#include "stride_model.h"

namespace {

int failures = 0;

void Check(bool condition, const char* what) {
  if (condition) return;
  ++failures;
  std::printf("unit check failed: %s\n", what);
}

// An error the models must raise, counted against the report.
bool Raises(const std::function<void()>& action) {
  int before = tb::Report::Get().Errors();
  action();
  return tb::Report::Get().Errors() > before;
}

void TestSignals() {
  VlWide<10> wide{};
  tb::SetBits(wide, 30, 40, 0xabcdef1234ull);
  Check(tb::GetBits(wide, 30, 40) == 0xabcdef1234ull, "wide field crossing words");
  Check(tb::GetBits(wide, 0, 30) == 0, "bits below the field untouched");
  uint64_t narrow = 0;
  tb::SetBits(narrow, 60, 4, 0xf);
  Check(narrow == 0xf000000000000000ull && tb::GetBits(narrow, 60, 4) == 0xf, "narrow field at the top");
  uint8_t bytes[32];
  for (int i = 0; i < 32; ++i) bytes[i] = static_cast<uint8_t>(i * 7);
  tb::SetBytes(wide, 27, 32, bytes);
  uint8_t back[32];
  tb::GetBytes(wide, 27, 32, back);
  Check(std::memcmp(bytes, back, 32) == 0, "byte run at an odd offset");
}

void TestReferenceModel() {
  tb::ReferenceModel model(5);
  tb::LineValue initial = model.Value(0x40);
  Check(initial == tb::InitialLine(5, 0x40), "initial value matches memory");
  uint8_t bytes[64];
  for (int i = 0; i < 64; ++i) bytes[i] = static_cast<uint8_t>(0xa0 + i);
  model.PoisonAll(0x40);
  model.WriteMasked(0x40, bytes, 0x00000000000000ffull | 0x0000000000000f00ull, 0);
  const tb::LineValue& value = model.Value(0x40);
  Check(value.bytes[0] == 0xa0 && value.bytes[8] == 0xa8 && value.bytes[12] == initial.bytes[12], "masked merge");
  Check(value.poison == 0xfe, "full word write clears poison, partial keeps it");
  std::string difference;
  uint8_t beat[32];
  std::memcpy(beat, value.bytes, 32);
  Check(model.Compare(0x40, value, 0, beat, value.poison & 0xf, &difference), "beat 0 compare");
  beat[0] ^= 1;
  Check(!model.Compare(0x40, value, 0, beat, value.poison & 0xf, &difference), "corrupted beat detected");
  Check(!model.Compare(0x40, value, 0, value.bytes, 0, &difference), "missing poison detected");

  // A line that removal may or may not have poisoned takes the outcome of its first read
  model.OpenPoison(0x80);
  model.OpenPoison(0xc0);
  Check(model.PoisonOpen(0x80) && model.PoisonOpen(0xc0), "removal outcome open");
  model.SettlePoison(0x80, 0xf);
  model.SettlePoison(0xc0, 0x0);
  Check(!model.PoisonOpen(0x80) && model.Value(0x80).poison == 0xff, "poisoned read settles the line poisoned");
  Check(!model.PoisonOpen(0xc0) && model.Value(0xc0) == tb::InitialLine(5, 0xc0), "clean read settles the line");
  model.SettlePoison(0xc0, 0xf);
  Check(model.Value(0xc0).poison == 0, "a settled line is not poisoned by a later read");
}

void TestMemoryStore() {
  tb::MemoryStore store(9);
  uint8_t data[64];
  std::memset(data, 0x55, 64);
  store.Write(7, data, 0xffull << 8, 0x2);
  tb::LineValue line = store.Read(7);
  Check(line.bytes[8] == 0x55 && line.bytes[0] == tb::InitialLine(9, 7).bytes[0], "strobed write");
  Check(line.poison == 0x2, "poison from wuser on a full word");
  store.Write(7, data, 0x0full << 8, 0x0);
  Check(store.Read(7).poison == 0x2, "partial word write keeps poison");
}

// Two reads of one line through a port, the first answered with an injected error.
void TestInjectedRead() {
  tb::MemoryStore store(9);
  tb::InjectedReads injected;
  tb::MemoryPort port(0, 1, store, 3);
  port.injected_reads = &injected;
  int asked = 0;
  port.inject_read_error = [&asked](uint64_t) { return asked++ == 0 ? dmsc::kAxiSlvErr : dmsc::kAxiOkay; };
  tb::AxiSlavePins slave;
  tb::AxiMasterPins master;
  master.arvalid = true;
  master.arsize = 6;
  master.arburst = 1;
  master.araddr = 0x1240;
  uint64_t cycle = 0;
  for (uint32_t id = 0; id < 2; ++id) {
    port.Drive(++cycle, &slave);
    master.arid = id;
    while (!slave.arready) {
      port.Observe(cycle, master, false);
      port.Drive(++cycle, &slave);
    }
    port.Observe(cycle, master, false);
  }
  master.arvalid = false;
  master.rready = true;
  std::vector<tb::AxiSlavePins> beats;
  while (beats.size() < 2 && cycle < 400) {
    port.Drive(++cycle, &slave);
    if (slave.rvalid) beats.push_back(slave);
    port.Observe(cycle, master, false);
  }
  Check(beats.size() == 2 && injected.Count() == 1, "two reads, one of them injected");
  for (const tb::AxiSlavePins& beat : beats) {
    uint64_t serial = 9;
    const tb::InjectedReads::Read* read = injected.Find(beat.rdata, &serial);
    if (beat.rid == 0) {
      Check(beat.rresp == dmsc::kAxiSlvErr && read != nullptr && serial == 0 && read->la == 0x49 && read->returned != 0,
            "injected read carries its marker and error");
    } else {
      Check(beat.rresp == dmsc::kAxiOkay && read == nullptr &&
                std::memcmp(beat.rdata, tb::InitialLine(9, 0x49).bytes, 64) == 0,
            "the next read of the line returns memory's data");
    }
  }
}

void TestOwnership() {
  tb::OwnershipChecker checker;
  checker.Update(1, 0, false, false, true, true);
  checker.Update(1, 1, false, false, true, false);
  Check(Raises([&]() { checker.EndCycle(); }), "writer with a second holder");
  checker.Update(1, 1, true, false, false, false);
  Check(!Raises([&]() { checker.EndCycle(); }), "single writer alone");
}

// One host driven by scripted home messages.
void TestHost() {
  tb::BuildConfig config;
  tb::Scoreboard scoreboard(config, 3);
  tb::HostModel host(0, config, scoreboard, 11);
  host.Reset();
  host.Start(0);
  uint64_t cycle = 0;
  tb::HostDrive drive;
  auto step = [&]() { host.Drive(cycle++, &drive); };
  for (int i = 0; i < 8; ++i) host.ObserveCredits(true, true, true);
  Check(Raises([&]() { host.ObserveCredits(true, false, false); }), "ninth request credit");
  for (int i = 0; i < 4; ++i) step();

  // ReadOwn, correct data, CompAck
  int rid = host.Issue(dmsc::kReadOwn, 0x100);
  step();
  Check(drive.req_valid && drive.req.op == dmsc::kReadOwn && drive.req.rid == static_cast<uint32_t>(rid), "request sent");
  tb::LineValue value = scoreboard.model.Value(0x100);
  for (uint32_t beat = 0; beat < 2; ++beat) {
    tb::DatOutMsg data;
    data.rid = static_cast<uint32_t>(rid);
    data.home = 0x123;
    data.beat = beat;
    data.state = dmsc::kGrantUC;
    std::memcpy(data.data, value.bytes + 32 * beat, 32);
    Check(!Raises([&]() { host.ObserveData(data); }), "correct read data accepted");
  }
  Check(host.State(0x100) == tb::LineState::kUC, "ReadOwn grants UC");
  bool acked = false;
  for (int i = 0; i < 4 && !acked; ++i) {
    step();
    acked = drive.rsp_valid && drive.rsp.op == dmsc::kCompAck && drive.rsp.home == 0x123;
  }
  Check(acked, "CompAck with the home ID");

  // Store, then a snoop takes the dirty data
  uint8_t bytes[64];
  std::memset(bytes, 0x77, 64);
  Check(host.Store(0x100, bytes), "store into UC");
  tb::SnpMsg snoop;
  snoop.op = dmsc::kSnpInv;
  snoop.home = 0x200;
  snoop.la = 0x100;
  host.ObserveSnoop(snoop);
  bool response = false;
  int beats = 0;
  for (int i = 0; i < 8; ++i) {
    step();
    if (drive.rsp_valid && drive.rsp.op == dmsc::kSnpResp && drive.rsp.data && !drive.rsp.shared) response = true;
    if (drive.dat_valid && drive.dat.kind == dmsc::kKindSnoop && drive.dat.mask == 0xffffffffu &&
        drive.dat.data[0] == 0x77) {
      ++beats;
    }
  }
  Check(response && beats == 2 && host.State(0x100) == tb::LineState::kI, "dirty snoop answer with two beats");

  // Stale data, wrong grant, missing credit and an unexpected response are caught
  rid = host.Issue(dmsc::kReadShared, 0x100);
  step();
  tb::DatOutMsg stale;
  stale.rid = static_cast<uint32_t>(rid);
  stale.state = dmsc::kGrantSC;
  std::memcpy(stale.data, value.bytes, 32);
  Check(Raises([&]() { host.ObserveData(stale); }), "stale read data detected");
  tb::RspOutMsg grant;
  grant.op = dmsc::kWriteGrant;
  grant.rid = static_cast<uint32_t>(rid);
  Check(Raises([&]() { host.ObserveResponse(grant); }), "WriteGrant for a read detected");
  tb::HostModel starved(1, config, scoreboard, 12);
  starved.Reset();
  Check(Raises([&]() { starved.ObserveSnoop(snoop); }), "snoop without credit detected");
}

// A ReadOnce may return any value the line held from its acceptance to its last beat.
void TestReadOnceWindow() {
  tb::BuildConfig config;
  tb::Scoreboard scoreboard(config, 6);
  tb::HostModel host(0, config, scoreboard, 14);
  host.Reset();
  host.Start(0);
  uint64_t cycle = 0;
  tb::HostDrive drive;
  for (int i = 0; i < 8; ++i) host.ObserveCredits(true, true, true);
  for (int i = 0; i < 10; ++i) host.Drive(cycle++, &drive);

  const uint64_t la = 0x700;
  auto write = [&](uint8_t fill) {
    uint8_t bytes[64];
    std::memset(bytes, fill, 64);
    scoreboard.model.WriteMasked(la, bytes, ~uint64_t{0}, 0);
    return scoreboard.model.Value(la);
  };
  auto send = [&]() {
    int rid = host.Issue(dmsc::kReadOnce, la);
    host.Drive(cycle++, &drive);
    Check(drive.req_valid && drive.req.op == dmsc::kReadOnce, "ReadOnce sent");
    return rid;
  };
  auto deliver = [&](int rid, uint32_t beat, const tb::LineValue& value) {
    tb::DatOutMsg data;
    data.rid = static_cast<uint32_t>(rid);
    data.home = 0x140;
    data.beat = beat;
    data.state = dmsc::kGrantI;
    data.poison = (value.poison >> (4 * beat)) & 0xf;
    std::memcpy(data.data, value.bytes + 32 * beat, 32);
    return Raises([&]() { host.ObserveData(data); });
  };

  // A write seen in the cycle of acceptance was ordered before the ReadOnce
  tb::LineValue before = scoreboard.model.Value(la);
  int rid = send();
  tb::LineValue accepted = write(0x11);
  scoreboard.model.EndCycle();
  write(0x22);
  Check(!deliver(rid, 0, before) && deliver(rid, 1, before), "value from before acceptance rejected");
  rid = send();
  write(0x33);
  scoreboard.model.EndCycle();
  Check(!deliver(rid, 0, accepted) && deliver(rid, 1, accepted), "value two writes back rejected");

  // Any value from acceptance to the last beat, taken whole
  rid = send();
  scoreboard.model.EndCycle();
  tb::LineValue held = scoreboard.model.Value(la);
  write(0x44);
  Check(!deliver(rid, 0, held) && !deliver(rid, 1, held), "value at acceptance accepted");
  rid = send();
  scoreboard.model.EndCycle();
  write(0x55);
  tb::LineValue last = write(0x66);
  Check(!deliver(rid, 0, last) && !deliver(rid, 1, last), "value of the last write accepted");
  rid = send();
  scoreboard.model.EndCycle();
  tb::LineValue first = write(0x77);
  tb::LineValue second = write(0x88);
  Check(!deliver(rid, 0, first) && deliver(rid, 1, second), "beats of two values rejected");
  rid = send();
  scoreboard.model.EndCycle();
  tb::LineValue poisoned = scoreboard.model.Value(la);
  poisoned.poison = 0x10;
  Check(!deliver(rid, 0, poisoned) && deliver(rid, 1, poisoned), "poison that no write carried rejected");
  Check(scoreboard.model.OpenWindows() == 0, "every window closed");
}

// A host that stops with lines, a CompAck, snoop data and write data still owed.
void TestDeparture() {
  tb::BuildConfig config;
  tb::Scoreboard scoreboard(config, 4);
  tb::HostModel host(0, config, scoreboard, 13);
  host.Reset();
  host.Start(0);
  uint64_t cycle = 0;
  tb::HostDrive drive;
  auto step = [&]() { host.Drive(cycle++, &drive); };
  for (int i = 0; i < 8; ++i) host.ObserveCredits(true, true, true);
  for (int i = 0; i < 10; ++i) step();
  auto own = [&](uint64_t la) {
    int rid = host.Issue(dmsc::kReadOwn, la);
    step();
    tb::LineValue value = scoreboard.model.Value(la);
    for (uint32_t beat = 0; beat < 2; ++beat) {
      tb::DatOutMsg data;
      data.rid = static_cast<uint32_t>(rid);
      data.home = 0x120;
      data.beat = beat;
      data.state = dmsc::kGrantUC;
      std::memcpy(data.data, value.bytes + 32 * beat, 32);
      host.ObserveData(data);
    }
    for (int i = 0; i < 4; ++i) step();
  };
  uint8_t bytes[64];
  std::memset(bytes, 0x5a, 64);
  own(0x10);
  own(0x20);
  host.Store(0x20, bytes);
  own(0x50);

  // Silent drops in UC: one still named as owner, one answered a snoop since
  own(0x60);
  own(0x70);
  Check(host.Drop(0x60) && host.Drop(0x70), "clean unique lines dropped");
  tb::SnpMsg probe;
  probe.op = dmsc::kSnpData;
  probe.home = 0x202;
  probe.la = 0x70;
  host.ObserveSnoop(probe);
  bool answered = false;
  for (int i = 0; i < 4; ++i) {
    step();
    answered = answered || (drive.rsp_valid && drive.rsp.op == dmsc::kSnpResp && drive.rsp.home == 0x202);
  }
  Check(answered, "snoop of a dropped line answered");
  host.settings.ack_delay_min = host.settings.ack_delay_max = 1000;
  own(0x30);
  host.Store(0x30, bytes);

  // Snoop answered with data follows, beats held back
  host.settings.snoop_data_delay_min = host.settings.snoop_data_delay_max = 1000;
  tb::SnpMsg snoop;
  snoop.op = dmsc::kSnpInv;
  snoop.home = 0x201;
  snoop.la = 0x20;
  host.ObserveSnoop(snoop);
  for (int i = 0; i < 4; ++i) step();

  // WriteNoSnoop granted with its data held back, and a snoop owed as owner
  int write = host.IssueWrite(0x40, bytes, ~uint64_t{0});
  step();
  tb::RspOutMsg grant;
  grant.op = dmsc::kWriteGrant;
  grant.rid = static_cast<uint32_t>(write);
  grant.home = 0x301;
  host.ObserveResponse(grant);
  host.settings.snoop_delay_min = host.settings.snoop_delay_max = 1000;
  snoop.la = 0x50;
  host.ObserveSnoop(snoop);

  // A ReadOwn sent whose data has not arrived
  int racing = host.Issue(dmsc::kReadOwn, 0x80);
  step();
  Check(racing >= 0, "ReadOwn without data sent");

  tb::Departure departure = host.Depart();
  Check(departure.owned == std::vector<uint64_t>({0x10, 0x20, 0x30, 0x40, 0x50, 0x60}),
        "owned lines of a departed host");
  Check(departure.owed_acks == std::vector<uint64_t>({0x30}), "ReadOwn owing its CompAck counted as owned");
  Check(departure.open_owns == std::vector<uint64_t>({0x80}), "ReadOwn without its data left open");
  Check(host.Idle() && host.HeldCount() == 0, "departed host keeps nothing");

  // The home may spend the credits it still holds until the fence, and nothing after it
  snoop.la = 0x60;
  Check(!Raises([&]() { host.ObserveSnoop(snoop); }), "snoop before the fence");
  host.Fence(cycle);
  step();
  Check(Raises([&]() { host.ObserveSnoop(snoop); }), "snoop after the fence detected");
  Check(Raises([&]() { host.ObserveCredits(true, false, false); }), "credit after the fence detected");
  host.Rejoin(cycle);
  Check(!Raises([&]() { host.ObserveCredits(true, false, false); }), "credit after re-enable");
}

}  // namespace

// Class registers as the specification writes them, on the small build's four classes.
void TestClassModel() {
  tb::BuildConfig config;
  tb::ClassModel model(config);
  uint32_t param3 = static_cast<uint32_t>(config.classes | DMSC_CFG_PREFETCH_STREAMS << 8 | DMSC_CFG_PREFETCH_TRACKERS << 16);
  Check(model.Read(tb::kParam3Address) == param3, "PARAM3 holds the class count and the prefetch sizes");
  Check(model.Read(tb::HostClassAddress(0)) == 0x3210u, "host classes reset to index mod CLASSES");
  Check(model.Read(tb::BandwidthAddress(0)) == 0x00400400u, "bandwidth reset value");
  Check(model.AtResetValues(), "reset values");

  model.Write(tb::HostClassAddress(0), 0x0000f9a1u, 0xf);
  Check(model.Read(tb::HostClassAddress(0)) == 0x3211u, "out-of-range class values leave their fields");
  model.Write(tb::HostClassAddress(0), 0x00000000u, 0x2);
  Check(model.Read(tb::HostClassAddress(0)) == 0x0011u, "byte strobe of hosts 2 and 3");
  model.Write(tb::HostClassAddress(1), 0x11111111u, 0xf);
  Check(model.Read(tb::HostClassAddress(1)) == 0, "fields past the host count read zero");

  model.Write(tb::WayMaskAddress(1), 0xffffff00u, 0xf);
  Check(model.WayMask(1) == 0, "way mask bits past the way count");
  model.Write(tb::WayMaskAddress(1), 0x000000f0u, 0x1);
  Check(model.Read(tb::WayMaskAddress(1)) == 0xf0u, "way mask write");
  model.Write(tb::WayMaskAddress(5), 0x1u, 0xf);
  Check(model.Read(tb::WayMaskAddress(5)) == 0, "way mask past the class count");

  model.Write(tb::BandwidthAddress(2), tb::BandwidthWord(true, 0, 4095), 0xf);
  Check(model.Limit(2).rate == 1 && model.Limit(2).burst == 4095 && model.Limit(2).enable, "rate 0 stored as 1");
  model.Write(tb::BandwidthAddress(2), 0x000007ffu, 0x3);
  Check(model.Read(tb::BandwidthAddress(2)) == tb::BandwidthWord(true, 1024, 4095), "rate held at 1024, lanes kept");
  model.Write(tb::BandwidthAddress(9), 0x80000001u, 0xf);
  Check(model.Read(tb::BandwidthAddress(9)) == 0, "limit past the class count");

  model.Charge(1, 5);
  Check(model.Read(tb::ClassLinesAddress(1)) == 5 && model.Read(tb::ClassLinesAddress(1) + 4) == 0, "charged lines");
  model.Write(tb::kCounterControlAddress, 1, 0xe);
  Check(model.Lines(1) == 5, "clear needs byte lane 0");
  model.Write(tb::kCounterControlAddress, 1, 0x1);
  Check(model.Lines(1) == 0, "clear empties the charged lines");

  tb::BandwidthLimit limit;
  limit.rate = 4;
  limit.burst = 0;
  Check(tb::RegulatorWaitBound(limit) == 4097u * 256u + 4u, "wait bound from the debt floor");
  limit.rate = 1;
  Check(tb::RegulatorWaitBound(limit) == 4195332u, "wait bound at rate 1");
  limit.rate = 1024;
  Check(tb::RegulatorWaitBound(limit) == 4101u, "wait bound at rate 1024");
  limit.rate = 4;
  Check(tb::AccuracyBound(limit, 1024, 3) == 7.0, "accuracy bound");
  model.Reset();
  Check(model.AtResetValues(), "reset restores every class register");
}

void TestStrideModel() {
  tb::BuildConfig config;
  tb::StrideModel model(config);
  tb::PrefetchSettings settings;
  settings.host_mask = 1;
  model.Apply(settings);
  model.recording = true;

  // Three reads confirm the stream, and the fourth runs it on
  for (uint64_t la : {0x100ull, 0x101ull, 0x102ull}) model.Train(0, dmsc::kReadShared, la);
  Check(model.asked == std::vector<uint64_t>({0x103, 0x104, 0x105, 0x106}), "third read asks for 0x103 to 0x106");
  model.asked.clear();
  model.Train(0, dmsc::kReadOnce, 0x103);
  Check(model.asked == std::vector<uint64_t>({0x107, 0x108, 0x109, 0x10a}), "fourth read asks for 0x107 to 0x10a");

  // At distance 16 each read asks for one line, up to the end of the region
  for (uint64_t la = 0x104; la <= 0x13f; ++la) model.Train(0, dmsc::kReadOwn, la);
  Check(model.asked.back() == 0x13f, "no line past the region's end");
  Check(model.Candidates() == 61, "every line of the region from 0x103 on asked for once");
  std::vector<uint64_t> distinct = model.asked;
  std::sort(distinct.begin(), distinct.end());
  distinct.erase(std::unique(distinct.begin(), distinct.end()), distinct.end());
  Check(distinct.size() == model.asked.size(), "no line asked for twice");

  // Writes, a host without the enable and a repeated line train nothing
  uint64_t before = model.Candidates();
  for (uint64_t la : {0x200ull, 0x201ull, 0x202ull, 0x203ull}) model.Train(0, dmsc::kWriteNoSnoop, la);
  for (uint64_t la : {0x200ull, 0x201ull, 0x202ull, 0x203ull}) model.Train(1, dmsc::kReadShared, la);
  for (uint64_t la : {0x300ull, 0x300ull, 0x300ull}) model.Train(0, dmsc::kReadShared, la);
  Check(model.Candidates() == before, "writes, a disabled host and one line asked for nothing");

  // A downward stride of two in a 64-line region stops at offset 0
  settings.degree = 2;
  settings.distance = 3;
  model.Apply(settings);
  model.asked.clear();
  for (uint64_t la : {0x40aull, 0x408ull, 0x406ull, 0x404ull}) model.Train(0, dmsc::kReadShared, la);
  Check(model.asked == std::vector<uint64_t>({0x404, 0x402, 0x400}), "degree 2, distance 3, stride -2");
}

// Host reads tied by their marker to reads that memory answered with an injected error.
void TestInjectedTie() {
  tb::BuildConfig config;
  tb::Scoreboard scoreboard(config, 8);
  tb::HostModel host(0, config, scoreboard, 15);
  host.Reset();
  host.Start(0);
  uint64_t cycle = 0;
  tb::HostDrive drive;
  for (int i = 0; i < 8; ++i) host.ObserveCredits(true, true, true);
  for (int i = 0; i < 4; ++i) host.Drive(cycle++, &drive);
  uint64_t returned = scoreboard.injected_reads.Add(0x500, 0, 1);
  scoreboard.injected_reads.Returned(returned, 2);
  uint64_t pending = scoreboard.injected_reads.Add(0x500, 0, 3);
  uint64_t other = scoreboard.injected_reads.Add(0x540, 0, 1);
  scoreboard.injected_reads.Returned(other, 2);

  // Two beats of one read, all poisoned, carrying the given data
  auto read = [&](uint32_t op, const uint8_t* bytes) {
    int rid = host.Issue(op, 0x500);
    host.Drive(cycle++, &drive);
    return Raises([&]() {
      for (uint32_t beat = 0; beat < 2; ++beat) {
        tb::DatOutMsg data;
        data.rid = static_cast<uint32_t>(rid);
        data.beat = beat;
        data.state = op == dmsc::kReadOnce ? dmsc::kGrantI : dmsc::kGrantSC;
        data.poison = 0xf;
        std::memcpy(data.data, bytes + 32 * beat, 32);
        host.ObserveData(data);
      }
      for (int i = 0; i < 40; ++i) host.Drive(cycle++, &drive);
    });
  };
  uint8_t marker[64];
  scoreboard.injected_reads.Marker(returned, marker);
  Check(!read(dmsc::kReadShared, marker), "poisoned ReadShared tied to a returned read of its line");
  host.Drop(0x500);
  Check(!read(dmsc::kReadOnce, marker), "poisoned ReadOnce tied to a returned read of its line");
  Check(scoreboard.injected_reads.served == 2, "both reads counted as served");
  scoreboard.injected_reads.Marker(pending, marker);
  Check(read(dmsc::kReadOnce, marker), "marker of a read not yet returned");
  scoreboard.injected_reads.Marker(other, marker);
  Check(read(dmsc::kReadOnce, marker), "marker of a read of another line");
  tb::LineValue value = scoreboard.model.Value(0x500);
  Check(read(dmsc::kReadOnce, value.bytes), "poison with the line's own data");
}

int main() {
  tb::Report::Get().SetErrorLimit(1000);
  TestSignals();
  TestReferenceModel();
  TestMemoryStore();
  TestInjectedRead();
  TestOwnership();
  TestHost();
  TestReadOnceWindow();
  TestInjectedTie();
  TestDeparture();
  TestClassModel();
  TestStrideModel();
  std::printf("%s tb_unit\n", failures == 0 ? "RESULT PASS" : "RESULT FAIL");
  return failures == 0 ? 0 : 1;
}
