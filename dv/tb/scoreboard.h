#ifndef DMSC_TB_SCOREBOARD_H
#define DMSC_TB_SCOREBOARD_H

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "config.h"
#include "reference_model.h"

namespace tb {

// Latency of one completed request, in cycles from its send on s_req_valid.
struct Completion {
  int host;
  uint32_t op;
  uint64_t la;
  uint64_t send_cycle;
  uint64_t first_response_cycle;
  uint64_t done_cycle;
};

class Scoreboard {
 public:
  Scoreboard(const BuildConfig& config, uint64_t memory_seed) : config(config), model(memory_seed) {
    ownership.on_checked = [this](uint64_t line_address, const std::vector<int>& holders) {
      CheckDirectory(line_address, holders);
    };
  }

  void Complete(const Completion& completion) {
    ++completed;
    if (keep_completions) completions.push_back(completion);
  }

  // DIRECTORY INVARIANT
  // The specification names the directory entry and the trackers' snoop targets and
  // pending pointers, which are internal. A probe that reads them from the design can
  // be installed here; until then the invariant is not checked.
  struct DirectoryView {
    bool broadcast = false;
    std::vector<int> named;
  };
  std::function<bool(uint64_t line_address, DirectoryView* view)> directory_probe;

  void CheckDirectory(uint64_t line_address, const std::vector<int>& holders) {
    DirectoryView view;
    if (!directory_probe || !directory_probe(line_address, &view) || view.broadcast) return;
    for (int host : holders) {
      if (std::find(view.named.begin(), view.named.end(), host) == view.named.end()) {
        TB_ERROR("directory invariant: host %d holds line %" PRIx64 " but is not named", host, line_address);
      }
    }
  }

  const BuildConfig& config;
  ReferenceModel model;
  OwnershipChecker ownership;
  uint64_t reads_checked = 0;
  uint64_t completed = 0;
  uint64_t read_beats = 0;
  bool keep_completions = false;
  std::vector<Completion> completions;
};

}  // namespace tb

#endif
