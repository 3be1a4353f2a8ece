#include <cinttypes>

#include "fault_inject.h"
#include "secded.h"
#include "tests.h"

namespace tb {
namespace {

constexpr uint32_t kIrqStatus = 0x050;
constexpr uint32_t kErrFirstInfo = 0x060;
constexpr uint32_t kErrFirstAddressLow = 0x064;
constexpr uint32_t kErrFirstAddressHigh = 0x068;
constexpr uint32_t kErrFirstSyndrome = 0x06c;
constexpr uint32_t kErrCountCorrected = 0x080;
constexpr uint32_t kErrCountUncorrected = 0x084;
constexpr uint32_t kErrControl = 0x08c;
constexpr uint32_t kPoisonedReads = 0x130;

constexpr uint32_t kIrqCorrected = 1u << 0;
constexpr uint32_t kIrqUncorrectable = 1u << 1;
constexpr uint32_t kIrqFatal = 1u << 2;

enum ErrorType : uint32_t {
  kTagCorrected = 1,
  kDataCorrected = 3,
  kTagAddressFatal = 4,
  kStateUncorrectable = 5,
  kCleanDataUncorrectable = 6,
  kDirtyDataUncorrectable = 7,
};

struct ErrorLog {
  uint32_t info = 0;
  uint64_t address = 0;
  uint32_t syndrome = 0;
  uint32_t corrected = 0;
  uint32_t uncorrected = 0;
  uint32_t irq = 0;
  uint64_t poisoned_reads = 0;

  uint32_t Type() const { return info & 0xf; }
  uint32_t Source() const { return (info >> 4) & 0xf; }
  uint32_t Way() const { return (info >> 8) & 0xf; }
  uint32_t Set() const { return info >> 16; }
};

bool ClearErrors(Environment& env) {
  bool ok = env.ApbWrite(kErrControl, 1) && env.ApbWrite(kIrqStatus, 0x7f);
  env.Run(4);
  return ok;
}

bool ReadErrors(Environment& env, ErrorLog* log) {
  // The log follows its events by three cycles.
  env.Run(6);
  uint32_t low = 0;
  uint32_t high = 0;
  bool ok = env.ApbRead(kErrFirstInfo, &log->info) && env.ApbRead(kErrFirstAddressLow, &low) &&
            env.ApbRead(kErrFirstAddressHigh, &high) && env.ApbRead(kErrFirstSyndrome, &log->syndrome) &&
            env.ApbRead(kErrCountCorrected, &log->corrected) && env.ApbRead(kErrCountUncorrected, &log->uncorrected) &&
            env.ApbRead(kIrqStatus, &log->irq) && env.ReadCounter(kPoisonedReads, &log->poisoned_reads);
  log->address = (static_cast<uint64_t>(high & 0x3ff) << 32) | low;
  return ok;
}

bool CheckRecord(const ErrorLog& log, uint32_t type, uint64_t la, const char* what) {
  bool ok = Expect(log.Type() == type, "%s: first error record type %u, expected %u", what, log.Type(), type);
  ok = Expect(log.address == la, "%s: first error record address %" PRIx64 ", expected %" PRIx64, what, log.address,
              la) &&
       ok;
  return ok;
}

// The model marks words poisoned without changing their bytes.
void PoisonWords(Environment& env, uint64_t la, uint8_t words) {
  LineValue value = env.scoreboard.model.Value(la);
  uint64_t mask = 0;
  for (int word = 0; word < 8; ++word) {
    if ((words >> word) & 1) mask |= uint64_t{0xff} << (8 * word);
  }
  env.scoreboard.model.WriteMasked(la, value.bytes, mask, static_cast<uint8_t>(value.poison | words));
}

int WriteMasked(Environment& env, int host, uint64_t la, uint64_t mask) {
  uint8_t bytes[64];
  env.random.Fill(bytes, 64);
  int rid = env.Host(host).IssueWrite(la, bytes, mask);
  if (rid < 0) TB_ERROR("host %d could not issue WriteNoSnoop of line %" PRIx64, host, la);
  return rid;
}

int Log2(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

// A line written by one host and written back, so the cache holds it dirty.
bool DirtyInCache(Environment& env, int host, uint64_t la) {
  return Do(env, host, dmsc::kReadOwn, la) && StoreRandom(env, host, la) && Do(env, host, dmsc::kWriteBack, la) &&
         env.Quiesce(5000);
}

// A line read once, so the cache holds it clean and no host holds it.
bool CleanInCache(Environment& env, int host, uint64_t la) {
  return Do(env, host, dmsc::kReadOnce, la) && env.Quiesce(5000);
}

}  // namespace

// DATA WORDS
TB_TEST(dirty_double_bit_read) {
  if (!BringUp(env)) return false;
  FaultInjector faults(env.config);
  const int hosts = env.Hosts();
  const int writer = 0;
  const int reader = 1;
  const int later = 2 % hosts;
  const int word = 5;

  // A dirty line in the cache read by another host
  uint64_t la = FreshLine(env);
  bool ok = DirtyInCache(env, writer, la) && ClearErrors(env);
  ErrorLog before;
  ok = ok && ReadErrors(env, &before);
  ok = ok && Expect(faults.flip_data(la, word, 3, 41), "no data entry for dirty line %" PRIx64, la);
  if (!ok) return false;
  PoisonWords(env, la, 1u << word);
  ok = Do(env, reader, dmsc::kReadShared, la);
  ErrorLog log;
  ok = ok && ReadErrors(env, &log);
  if (!ok) return false;
  ok = CheckRecord(log, kDirtyDataUncorrectable, la, "double-bit error in a dirty word");
  ok = Expect(log.syndrome != 0, "double-bit error logged with a zero syndrome") && ok;
  ok = Expect(log.uncorrected >= 1, "ERR_COUNT_UNCORRECTED is %u after a double-bit error", log.uncorrected) && ok;
  ok = Expect(log.irq & kIrqUncorrectable, "IRQ_STATUS 0x%x lacks the uncorrectable bit", log.irq) && ok;
  ok = Expect(log.poisoned_reads > before.poisoned_reads, "POISONED_READS did not count the poisoned read") && ok;

  // Later readers see the same poison, and a write of part of the word keeps it
  env.Host(reader).Drop(la);
  ok = ok && Do(env, later, dmsc::kReadOnce, la) && Do(env, writer, dmsc::kReadShared, la);
  env.Host(writer).Drop(la);
  uint64_t partial = ~(uint64_t{0x0f} << (8 * word)) & 0x00ffffffffffffffull;
  ok = ok && WaitDone(env, later, WriteMasked(env, later, la, partial)) && Do(env, reader, dmsc::kReadOnce, la);
  ok = ok && WaitDone(env, later, WriteMasked(env, later, la, ~uint64_t{0})) && Do(env, reader, dmsc::kReadOnce, la);
  ok = ok && Expect(env.scoreboard.model.Value(la).poison == 0, "model still poisoned after a full write");

  // The same on a clean line is served from memory without poison
  uint64_t clean = FreshLine(env);
  ok = ok && CleanInCache(env, writer, clean) && ClearErrors(env);
  ok = ok && Expect(faults.flip_data(clean, 2, 7, 60), "no data entry for clean line %" PRIx64, clean);
  ok = ok && Do(env, reader, dmsc::kReadShared, clean) && ReadErrors(env, &log);
  ok = ok && CheckRecord(log, kCleanDataUncorrectable, clean, "double-bit error in a clean word");
  ok = ok && Do(env, later, dmsc::kReadOnce, clean);
  return ok && env.Quiesce(5000);
}

TB_TEST(dirty_single_bit_read) {
  if (!BringUp(env)) return false;
  FaultInjector faults(env.config);
  const int writer = 0;
  const int reader = 1;
  const int later = 2 % env.Hosts();
  uint64_t la = FreshLine(env);
  bool ok = DirtyInCache(env, writer, la) && ClearErrors(env);
  ok = ok && Expect(faults.flip_data(la, 6, 17, -1), "no data entry for dirty line %" PRIx64, la);
  ok = ok && Do(env, reader, dmsc::kReadShared, la);
  ErrorLog log;
  ok = ok && ReadErrors(env, &log);
  if (!ok) return false;
  ok = CheckRecord(log, kDataCorrected, la, "single-bit error in a dirty word");
  ok = Expect(log.syndrome == DataColumn(CheckWidth(65), 17), "single-bit data error logged with syndrome 0x%x",
              log.syndrome) &&
       ok;
  ok = Expect(log.corrected == 1, "ERR_COUNT_CORRECTED is %u after one single-bit error", log.corrected) && ok;
  ok = Expect(log.uncorrected == 0, "ERR_COUNT_UNCORRECTED is %u after a single-bit error", log.uncorrected) && ok;
  ok = Expect(log.irq & kIrqCorrected, "IRQ_STATUS 0x%x lacks the corrected bit", log.irq) && ok;

  // The corrected word was written back, so a second read counts nothing
  ok = ok && Do(env, later, dmsc::kReadOnce, la) && ReadErrors(env, &log);
  ok = ok && Expect(log.corrected == 1, "ERR_COUNT_CORRECTED is %u after a second read of a corrected word",
                    log.corrected);
  return ok && env.Quiesce(5000);
}

// TAG ENTRIES
TB_TEST(tag_bit_errors) {
  if (!BringUp(env)) return false;
  FaultInjector faults(env.config);
  const int writer = 0;
  const int reader = 1;
  ErrorLog log;
  bool ok = true;

  // Single-bit errors in either code are corrected in place. Bit 2 is a data bit of the
  // address code and the first check bit of the state code, whose data is the 2-bit state.
  const int address_bits =
      dmsc::TagBits(static_cast<uint32_t>(env.config.slices), static_cast<uint32_t>(env.config.cache_sets));
  for (tag_field part : {tag_field::address, tag_field::state}) {
    const char* name = part == tag_field::address ? "address tag" : "tag state";
    const uint32_t syndrome = part == tag_field::address ? DataColumn(CheckWidth(address_bits), 2) : 1u;
    uint64_t la = FreshLine(env);
    ok = ok && DirtyInCache(env, writer, la) && ClearErrors(env);
    ok = ok && Expect(faults.flip_tag(la, part, 2, -1), "no tag entry for line %" PRIx64, la);
    ok = ok && Do(env, reader, dmsc::kReadOnce, la) && Do(env, writer, dmsc::kReadOnce, la) && ReadErrors(env, &log);
    if (!ok) return false;
    ok = Expect(log.Type() == kTagCorrected, "single-bit %s error logged as type %u", name, log.Type());
    ok = Expect(log.syndrome == syndrome, "single-bit %s error logged with syndrome 0x%x, expected 0x%x", name,
                log.syndrome, syndrome) &&
         ok;
    ok = Expect(log.corrected == 1, "ERR_COUNT_CORRECTED is %u after a single-bit %s error and two reads",
                log.corrected, name) &&
         ok;
    ok = Expect(log.irq & kIrqCorrected, "IRQ_STATUS 0x%x lacks the corrected bit", log.irq) && ok;
  }

  // A double-bit state error writes the line back as dirty, clean or not
  for (bool dirty : {false, true}) {
    uint64_t la = FreshLine(env);
    ok = ok && (dirty ? DirtyInCache(env, writer, la) : CleanInCache(env, writer, la)) && ClearErrors(env);
    bool written = false;
    MemoryPort& port = env.Port(env.PortOf(la));
    port.on_accept = [&](uint64_t line, bool write) { written = written || (write && line == la); };
    ok = ok && Expect(faults.flip_tag(la, tag_field::state, 1, 4), "no tag entry for line %" PRIx64, la);
    ok = ok && Do(env, reader, dmsc::kReadShared, la) && env.Quiesce(5000);
    env.Run(200);
    port.on_accept = nullptr;
    ok = ok && ReadErrors(env, &log);
    if (!ok) return false;
    ok = Expect(log.Type() == kStateUncorrectable, "double-bit tag state error on a %s line logged as type %u",
                dirty ? "dirty" : "clean", log.Type());
    ok = Expect(written, "double-bit tag state error on a %s line wrote nothing to memory", dirty ? "dirty" : "clean") &&
         ok;
    ok = Expect(log.irq & kIrqUncorrectable, "IRQ_STATUS 0x%x lacks the uncorrectable bit", log.irq) && ok;
    env.Host(reader).Drop(la);
    ok = ok && Do(env, writer, dmsc::kReadOnce, la);
  }

  // A double-bit address error drops the entry and is fatal; the clean line comes from memory
  uint64_t la = FreshLine(env);
  ok = ok && CleanInCache(env, writer, la) && ClearErrors(env);
  int way = faults.CacheWay(la);
  ok = ok && Expect(faults.flip_tag(la, tag_field::address, 0, 9), "no tag entry for line %" PRIx64, la);
  ok = ok && Do(env, reader, dmsc::kReadShared, la) && ReadErrors(env, &log);
  if (!ok) return false;
  ok = Expect(log.Type() == kTagAddressFatal, "double-bit address tag error logged as type %u", log.Type());
  ok = Expect(log.Source() == static_cast<uint32_t>(env.SliceOf(la)), "fatal tag error logged from slice %u, line in %d",
              log.Source(), env.SliceOf(la)) &&
       ok;
  ok = Expect(log.Set() == env.CacheSet(la), "fatal tag error logged at set %u, line in set %" PRIu64, log.Set(),
              env.CacheSet(la)) &&
       ok;
  ok = Expect(static_cast<int>(log.Way()) == way, "fatal tag error logged at way %u, line in way %d", log.Way(), way) &&
       ok;
  ok = Expect(log.irq & kIrqFatal, "IRQ_STATUS 0x%x lacks the fatal bit", log.irq) && ok;
  ok = ok && Do(env, writer, dmsc::kReadOnce, la);
  return ok && env.Quiesce(5000);
}

}  // namespace tb
