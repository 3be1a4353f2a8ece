#include <cinttypes>
#include <cstdlib>
#include <fstream>
#include <set>
#include <sstream>

#include "tests.h"

namespace tb {
namespace {

constexpr uint64_t kStepLimit = 20000;

bool WaitFor(Environment& env, const std::function<bool()>& condition) {
  for (uint64_t i = 0; i < kStepLimit; ++i) {
    if (condition()) return true;
    if (Report::Get().Stopped()) return false;
    env.Step();
  }
  return condition();
}

bool Legal(HostModel& host, uint32_t op, uint64_t la) {
  return host.CanIssue(op, la) && !(op == dmsc::kWriteBack && host.HasOutstandingRead(la));
}

}  // namespace

bool RunCaseFile(Environment& env, const std::string& path) {
  std::ifstream input(path);
  if (!input) {
    TB_ERROR("cannot open case file %s", path.c_str());
    return false;
  }
  if (!BringUp(env)) return false;
  std::set<uint64_t> lines;
  int skipped = 0;
  int number = 0;
  std::string text;
  while (std::getline(input, text) && !Report::Get().Stopped()) {
    ++number;
    std::istringstream words(text);
    std::string command;
    if (!(words >> command) || command[0] == '#') continue;
    int host = 0;
    std::string op_name;
    std::string address;
    std::string value;
    uint64_t count = 0;

    if (command == "config") {
      words >> value;
      bool small = env.config.name == "small";
      if (value != "any" && value != env.config.name && !(value == "large" && !small)) {
        TB_ERROR("%s:%d: case is for the %s build", path.c_str(), number, value.c_str());
        return false;
      }
      continue;
    }
    if (command == "wait" && (words >> count)) {
      env.Run(count);
      continue;
    }
    if (command == "quiesce") {
      if (!env.Quiesce(50000)) return false;
      continue;
    }
    if (!(words >> host) || host < 0 || host >= env.Hosts()) {
      TB_ERROR("%s:%d: bad host in '%s'", path.c_str(), number, text.c_str());
      return false;
    }
    HostModel& model = env.Host(host);

    if (command == "snoop_delay" && (words >> count)) {
      model.settings.snoop_delay_min = model.settings.snoop_delay_max = static_cast<int>(count);
    } else if (command == "ack_delay" && (words >> count)) {
      model.settings.ack_delay_min = model.settings.ack_delay_max = static_cast<int>(count);
    } else if (command == "req" && (words >> op_name >> address)) {
      uint32_t op = 0;
      if (!ParseReqOp(op_name.c_str(), &op)) {
        TB_ERROR("%s:%d: unknown request %s", path.c_str(), number, op_name.c_str());
        return false;
      }
      uint64_t la = std::strtoull(address.c_str(), nullptr, 16);
      lines.insert(la);

      // A request waits while the host's own earlier request holds the line.
      WaitFor(env, [&]() { return Legal(model, op, la) || !model.Busy(la); });
      if (Legal(model, op, la)) {
        model.Issue(op, la);
      } else {
        TB_INFO("%s:%d: skipped, host %d holds line %" PRIx64 " in %s", path.c_str(), number, host, la,
                LineStateName(model.State(la)));
        ++skipped;
      }
    } else if (command == "store" && (words >> address >> value)) {
      uint64_t la = std::strtoull(address.c_str(), nullptr, 16);
      uint8_t bytes[64];
      std::memset(bytes, static_cast<int>(std::strtoul(value.c_str(), nullptr, 16)), 64);
      WaitFor(env, [&]() { return !model.HasOutstandingRead(la); });
      LineState state = model.State(la);
      bool unique = state == LineState::kUC || state == LineState::kUD;
      if (!unique || !model.Store(la, bytes)) {
        TB_INFO("%s:%d: store skipped, host %d holds line %" PRIx64 " in %s", path.c_str(), number, host, la,
                LineStateName(model.State(la)));
        ++skipped;
      }
    } else if (command == "drop" && (words >> address)) {
      uint64_t la = std::strtoull(address.c_str(), nullptr, 16);
      WaitFor(env, [&]() { return !model.HasOutstandingRead(la); });
      if (model.State(la) == LineState::kUD || !model.Drop(la)) {
        TB_INFO("%s:%d: drop skipped, host %d holds line %" PRIx64 " in %s", path.c_str(), number, host, la,
                LineStateName(model.State(la)));
        ++skipped;
      }
    } else {
      TB_ERROR("%s:%d: cannot parse '%s'", path.c_str(), number, text.c_str());
      return false;
    }
  }
  if (!env.Quiesce(50000)) return false;

  // Every line the case touched is read back once more
  int reader = 0;
  for (uint64_t la : lines) {
    for (int tries = 0; tries < env.Hosts() && !env.Host(reader).CanIssue(dmsc::kReadOnce, la); ++tries) {
      reader = (reader + 1) % env.Hosts();
    }
    if (!Do(env, reader, dmsc::kReadOnce, la)) return false;
  }
  TB_INFO("case %s: %d steps skipped, %" PRIu64 " reads checked", path.c_str(), skipped, env.scoreboard.reads_checked);
  return env.Quiesce(5000);
}

}  // namespace tb
