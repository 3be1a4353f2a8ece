#ifndef DMSC_TB_SCOREBOARD_H
#define DMSC_TB_SCOREBOARD_H

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "config.h"
#include "class_model.h"
#include "memory_model.h"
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
  Scoreboard(const BuildConfig& config, uint64_t memory_seed) : config(config), model(memory_seed), classes(config) {}

  void Complete(const Completion& completion) {
    ++completed;
    if (keep_completions) completions.push_back(completion);
  }

  const BuildConfig& config;
  ReferenceModel model;
  ClassModel classes;
  OwnershipChecker ownership;
  InjectedReads injected_reads;
  uint64_t reads_checked = 0;
  uint64_t completed = 0;
  uint64_t read_beats = 0;
  bool keep_completions = false;
  std::vector<Completion> completions;
};

}  // namespace tb

#endif
