#include "directory_check.h"

#include <algorithm>
#include <cinttypes>

#include "directory_view.h"

namespace tb {

void DirectoryCheck::CheckLine(uint64_t cycle, uint64_t line_address, const std::vector<int>& holders,
                               const OwnershipChecker& ownership) {
  const DirectoryView& view = Directory();
  uint64_t open = 0;
  if (!view.broadcast(line_address)) {
    for (int host : holders) {
      if (view.covers(line_address, host)) continue;
      ++open;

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
  }
  if (open != 0) {
    open_[line_address] = open;
    open_pairs_ += open;
  }
}

void DirectoryCheck::Cycle(uint64_t cycle, const OwnershipChecker& ownership) {
  std::vector<uint64_t> changed;
  bool overflow = false;
  Directory().TakeChanged(&changed, &overflow);
  if (!enabled) {
    current_ = false;
    return;
  }

  // Every held line, when the last cycle's answers may be stale
  if (!current_ || overflow || cycle != last_cycle_ + 1) {
    open_.clear();
    open_pairs_ = 0;
    ownership.ForEachLine([&](uint64_t line_address, const std::vector<int>& holders) {
      CheckLine(cycle, line_address, holders, ownership);
    });
  } else {
    // Lines whose holders or directory view changed
    lines_.assign(ownership.Checked().begin(), ownership.Checked().end());
    lines_.insert(lines_.end(), changed.begin(), changed.end());
    std::sort(lines_.begin(), lines_.end());
    lines_.erase(std::unique(lines_.begin(), lines_.end()), lines_.end());
    for (uint64_t line_address : lines_) {
      auto found = open_.find(line_address);
      if (found != open_.end()) {
        open_pairs_ -= found->second;
        open_.erase(found);
      }
      const std::vector<int>* holders = ownership.HoldersOf(line_address);
      if (holders != nullptr && !holders->empty()) CheckLine(cycle, line_address, *holders, ownership);
    }
  }

  // Counted as if every held line and every uncovered holder were checked again
  checks_ += ownership.HeldLines();
  misses_ += open_pairs_;
  last_cycle_ = cycle;
  current_ = true;
}

void DirectoryCheck::Reset() {
  Directory().reset();
  reported_.clear();
  open_.clear();
  open_pairs_ = 0;
  current_ = false;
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
