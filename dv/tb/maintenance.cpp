#include "maintenance.h"

#include <cinttypes>

#include "tests.h"

namespace tb {

// DRIVER
bool MaintenanceDriver::SetRange(const LineRange& range) {
  return env_.ApbWrite(DMSC_MAINT_START_LO, static_cast<uint32_t>(range.first)) &&
         env_.ApbWrite(DMSC_MAINT_START_HI, static_cast<uint32_t>(range.first >> 32) & DMSC_MAINT_LA_HI_MASK) &&
         env_.ApbWrite(DMSC_MAINT_END_LO, static_cast<uint32_t>(range.last)) &&
         env_.ApbWrite(DMSC_MAINT_END_HI, static_cast<uint32_t>(range.last >> 32) & DMSC_MAINT_LA_HI_MASK);
}

bool MaintenanceDriver::Start(uint32_t op, int host) {
  bool ok = env_.ApbWrite(DMSC_MAINT_CMD, DMSC_MAINT_CMD_WORD(op, host));
  start_cycle = env_.Cycle();
  return ok;
}

bool MaintenanceDriver::WaitDone(uint64_t limit, const char* what) {
  uint64_t deadline = env_.Cycle() + limit;
  while (env_.Cycle() < deadline && !Report::Get().Stopped()) {
    uint64_t setup = env_.Cycle();
    if (!Status(&last_status)) return false;
    if (!(last_status & DMSC_MAINT_STATUS_BUSY) && (last_status & DMSC_MAINT_STATUS_DONE)) {
      done_cycle = setup;
      return true;
    }
  }
  TB_ERROR("%s did not end within %" PRIu64 " cycles of its command (MAINT_STATUS 0x%x)", what, limit,
           last_status);
  return false;
}

uint64_t WalkLimit(const Environment& env) {
  return 8 * static_cast<uint64_t>(env.config.cache_sets + env.config.dir_sets) + 40000;
}

// AXI LOG
void AxiLog::Attach(Environment& env) {
  for (int port = 0; port < env.Ports(); ++port) {
    env.Port(port).on_accept = [this](uint64_t la, bool write) { ++(write ? writes : reads)[la]; };
  }
}

void AxiLog::Detach(Environment& env) {
  for (int port = 0; port < env.Ports(); ++port) env.Port(port).on_accept = nullptr;
}

// VALUE HISTORY
void ValueHistory::Attach(Environment& env) {
  env.scoreboard.model.on_change = [this](uint64_t la, const LineValue& value) {
    auto found = values_.find(la);
    if (found != values_.end()) found->second.push_back(value);
  };
}

void ValueHistory::Detach(Environment& env) { env.scoreboard.model.on_change = nullptr; }

void ValueHistory::Open(Environment& env, const std::vector<uint64_t>& lines) {
  values_.clear();
  for (uint64_t la : lines) values_[la] = {env.scoreboard.model.Value(la)};
}

bool ValueHistory::MemoryHoldsOne(Environment& env, uint64_t la, std::string* seen) const {
  LineValue memory = env.store.Read(la);
  auto found = values_.find(la);
  if (found == values_.end()) return false;
  for (const LineValue& value : found->second) {
    if (SameLine(memory, value)) return true;
  }
  *seen = DescribeLine(memory) + ", expected " + DescribeLine(found->second.front());
  if (found->second.size() > 1) *seen += " or one of " + std::to_string(found->second.size() - 1) + " later values";
  return false;
}

// LINES
bool SameLine(const LineValue& seen, const LineValue& expected) {
  if (seen.poison != expected.poison) return false;
  for (int word = 0; word < 8; ++word) {
    if ((expected.poison >> word) & 1) continue;
    if (std::memcmp(seen.bytes + 8 * word, expected.bytes + 8 * word, 8) != 0) return false;
  }
  return true;
}

std::string DescribeLine(const LineValue& value) {
  char poison[16];
  std::snprintf(poison, sizeof poison, "poison %02x ", value.poison);
  return poison + HexBytes(value.bytes, 16) + "...";
}

uint64_t LastGrant(const Environment& env, int host, uint64_t la) {
  const std::vector<Completion>& completions = env.scoreboard.completions;
  for (auto it = completions.rbegin(); it != completions.rend(); ++it) {
    if (it->host == host && it->la == la && (it->op == dmsc::kReadShared || it->op == dmsc::kReadOwn)) {
      return it->first_response_cycle;
    }
  }
  return 0;
}

bool ReadOnceBy(Environment& env, const std::vector<int>& hosts, size_t start, uint64_t la) {
  for (size_t i = 0; i < hosts.size(); ++i) {
    int host = hosts[(start + i) % hosts.size()];
    if (env.Host(host).CanIssue(dmsc::kReadOnce, la)) return Do(env, host, dmsc::kReadOnce, la);
  }
  TB_ERROR("no host may read line %" PRIx64 " once", la);
  return false;
}

std::vector<uint64_t> SameDirectorySet(const Environment& env, uint64_t la, int count) {
  return env.SameSet(la, env.config.dir_sets, count);
}

// REMOVAL IN THE REFERENCE MODEL
void ApplyDeparture(Environment& env, int host, const Departure& departure) {
  ReferenceModel& model = env.scoreboard.model;
  for (uint64_t la : departure.owned) {
    model.PoisonAll(la);
    model.Order(la, host, dmsc::kReadOwn, "poisoned by removal", departure.cycle);
  }

  // A ReadOwn decided before the fence poisons its line, one decided after it does not.
  for (uint64_t la : departure.open_owns) {
    model.OpenPoison(la);
    model.Order(la, host, dmsc::kReadOwn, "poisoned by removal if decided before the fence", departure.cycle);
  }
}

// ERROR LOG
bool ReadErrorRecord(Environment& env, bool first, ErrorRecord* record) {
  uint32_t base = first ? DMSC_ERR_FIRST_INFO : DMSC_ERR_LAST_INFO;
  uint32_t low = 0;
  uint32_t high = 0;
  bool ok = env.ApbRead(base, &record->info) && env.ApbRead(base + 4, &low) && env.ApbRead(base + 8, &high) &&
            env.ApbRead(base + 12, &record->syndrome);
  record->address = (static_cast<uint64_t>(high & DMSC_ERR_ADDR_HI_MASK) << 32) | low;
  return ok;
}

bool ReadErrorCounts(Environment& env, uint32_t* corrected, uint32_t* uncorrected, uint32_t* other) {
  return env.ApbRead(DMSC_ERR_COUNT_CORRECTED, corrected) && env.ApbRead(DMSC_ERR_COUNT_UNCORRECTED, uncorrected) &&
         env.ApbRead(DMSC_ERR_COUNT_OTHER, other);
}

}  // namespace tb
