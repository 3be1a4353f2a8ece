#include "directory_check.h"

#include <cinttypes>

#if __has_include("directory_view.h")
#include "directory_view.h"
#define DMSC_TB_HAS_DIRECTORY_VIEW 1
#else
#define DMSC_TB_HAS_DIRECTORY_VIEW 0
#endif

namespace tb {

// VIEW ACCESS
namespace {

#if DMSC_TB_HAS_DIRECTORY_VIEW
bool ViewCovers(uint64_t line_address, int host) { return DirectoryView::Get().covers(line_address, host); }
bool ViewBroadcast(uint64_t line_address) { return DirectoryView::Get().broadcast(line_address); }
bool ViewSeenAny() { return DirectoryView::Get().seen_any(); }
void ViewReset() { DirectoryView::Get().reset(); }
#else
bool ViewCovers(uint64_t, int) { return false; }
bool ViewBroadcast(uint64_t) { return false; }
bool ViewSeenAny() { return false; }
void ViewReset() {}
#endif

}  // namespace

bool DirectoryCheck::ViewAvailable() { return DMSC_TB_HAS_DIRECTORY_VIEW != 0; }

// CHECK
std::string DirectoryCheck::Entry(uint64_t line_address, int hosts) const {
  if (ViewBroadcast(line_address)) return "broadcast";
  std::string text = "covers";
  for (int host = 0; host < hosts; ++host) {
    if (ViewCovers(line_address, host)) text += " " + std::to_string(host);
  }
  return text == "covers" ? "covers no host" : text;
}

void DirectoryCheck::Cycle(uint64_t cycle, const OwnershipChecker& ownership, int hosts) {
  if (!enabled || !ViewAvailable()) return;
  ownership.ForEachLine([&](uint64_t line_address, const std::vector<int>& holders) {
    ++checks_;
    if (ViewBroadcast(line_address)) return;
    for (int host : holders) {
      if (ViewCovers(line_address, host)) continue;
      ++misses_;

      // One report per line and host, since a stale entry stays stale for many cycles.
      if (!reported_.insert({line_address, host}).second) continue;
      TB_ERROR("directory invariant: cycle %" PRIu64 " line %" PRIx64 " host %d may hold it, entry %s, holders %s",
               cycle, line_address, host, Entry(line_address, hosts).c_str(), ownership.Holders(line_address).c_str());
    }
  });
}

void DirectoryCheck::Reset() {
  ViewReset();
  reported_.clear();
}

bool DirectoryCheck::Finish(bool moved_data) {
  if (!enabled) return true;
  if (!ViewAvailable()) {
    if (!moved_data) return true;
    TB_ERROR("directory invariant not checked: the testbench was built without a directory view");
    return false;
  }
  if (moved_data && !ViewSeenAny()) {
    TB_ERROR("directory invariant not checked: the directory view saw no entry in a test that moved data");
    return false;
  }
  TB_INFO("directory invariant: %" PRIu64 " line checks, %" PRIu64 " uncovered holders", checks_, misses_);
  return misses_ == 0;
}

}  // namespace tb
