#include "directory_check.h"

#include <cinttypes>

#include "directory_view.h"

namespace tb {

void DirectoryCheck::Cycle(uint64_t cycle, const OwnershipChecker& ownership) {
  if (!enabled) return;
  const DirectoryView& view = Directory();
  ownership.ForEachLine([&](uint64_t line_address, const std::vector<int>& holders) {
    ++checks_;
    if (view.broadcast(line_address)) return;
    for (int host : holders) {
      if (view.covers(line_address, host)) continue;
      ++misses_;

      // One report per line and host, since a stale entry stays stale for many cycles. Only the
      // first is an error at once, so the test runs on to its other checks and fails at the end.
      if (!reported_.insert({line_address, host}).second) continue;
      ++uncovered_;
      if (uncovered_ > kDetailed) continue;
      const char* format =
          "directory invariant: cycle %" PRIu64 " line %" PRIx64 " host %d may hold it, entry %s, holders %s";
      if (uncovered_ == 1) {
        TB_ERROR(format, cycle, line_address, host, view.Describe(line_address).c_str(),
                 ownership.Holders(line_address).c_str());
      } else {
        TB_INFO(format, cycle, line_address, host, view.Describe(line_address).c_str(),
                ownership.Holders(line_address).c_str());
      }
    }
  });
}

void DirectoryCheck::Reset() {
  Directory().reset();
  reported_.clear();
}

bool DirectoryCheck::Finish() {
  if (!enabled) return true;

  // A line that reached a host cache went through the directory, so a silent view is broken.
  if (checks_ > 0 && !Directory().seen_any()) {
    TB_ERROR("directory invariant not checked: hosts held lines but the directory view saw no entry");
    return false;
  }
  TB_INFO("directory invariant: %" PRIu64 " line checks, %" PRIu64 " uncovered holders", checks_, misses_);
  if (uncovered_ > 1) {
    TB_ERROR("directory invariant: %" PRIu64 " line and host pairs uncovered in %" PRIu64 " checks", uncovered_, misses_);
  }
  return misses_ == 0;
}

}  // namespace tb
