#include "directory_view.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "Vdmsc_top__Dpi.h"
#include "dmsc_defs.h"

namespace tb {

DirectoryView& Directory() {
  static DirectoryView view;
  return view;
}

void DirectoryView::reset() {
  entries_.clear();
  trackers_.clear();
  entry_lines_.clear();
  tracker_lines_.clear();
  changed_.clear();
  changed_overflow_ = true;
}

void DirectoryView::Changed(uint64_t la) {
  if (changed_overflow_) return;
  if (changed_.size() >= kChangedLimit) {
    changed_.clear();
    changed_overflow_ = true;
    return;
  }
  changed_.push_back(la);
}

void DirectoryView::TakeChanged(std::vector<uint64_t>* lines, bool* overflow) {
  lines->swap(changed_);
  changed_.clear();
  *overflow = changed_overflow_;
  changed_overflow_ = false;
}

int DirectoryView::Instance(const char* where) {
  auto found = instances_.find(where);
  if (found != instances_.end()) return found->second;
  int id = static_cast<int>(instances_.size());
  instances_.emplace(where, id);
  return id;
}

template <typename Map>
void DirectoryView::Unlink(Map& lines, uint64_t la, uint64_t key) {
  auto line = lines.find(la);
  if (line == lines.end()) return;
  auto& keys = line->second;
  keys.erase(std::remove(keys.begin(), keys.end(), key), keys.end());
  if (keys.empty()) lines.erase(line);
}

void DirectoryView::WriteEntry(const char* where, int set, int way, uint64_t la, int state, uint64_t holders) {
  ++reports_;
  uint64_t key = Key(Instance(where), set, way);
  Entry& entry = entries_[key];
  if (entry.state != dmsc::kDirI) {
    Unlink(entry_lines_, entry.la, key);
    Changed(entry.la);
  }
  entry.la = la;
  entry.state = state;
  entry.holders = holders;
  if (state != dmsc::kDirI) {
    entry_lines_[la].push_back(key);
    Changed(la);
  }
}

void DirectoryView::Cover(const char* where, int tracker, bool busy, uint64_t la, uint64_t hosts) {
  ++reports_;
  uint64_t key = Key(Instance(where), tracker, 0);
  Tracker& entry = trackers_[key];
  if (entry.busy && entry.hosts != 0) {
    Unlink(tracker_lines_, entry.la, key);
    Changed(entry.la);
  }
  entry.busy = busy;
  entry.la = la;
  entry.hosts = hosts;
  if (busy && hosts != 0) {
    tracker_lines_[la].push_back(key);
    Changed(la);
  }
}

uint64_t DirectoryView::named(uint64_t la) const {
  uint64_t hosts = 0;
  auto line = entry_lines_.find(la);
  if (line == entry_lines_.end()) return 0;
  for (uint64_t key : line->second) hosts |= entries_.at(key).holders;
  return hosts;
}

uint64_t DirectoryView::covered(uint64_t la) const {
  uint64_t hosts = 0;
  auto line = tracker_lines_.find(la);
  if (line == tracker_lines_.end()) return 0;
  for (uint64_t key : line->second) hosts |= trackers_.at(key).hosts;
  return hosts;
}

bool DirectoryView::covers(uint64_t la, int host) const {
  if (host < 0 || host >= 64) return false;
  return (((named(la) | covered(la)) >> host) & 1) != 0;
}

bool DirectoryView::broadcast(uint64_t la) const {
  auto line = entry_lines_.find(la);
  if (line == entry_lines_.end()) return false;
  for (uint64_t key : line->second) {
    if (entries_.at(key).state == dmsc::kDirBroadcast) return true;
  }
  return false;
}

std::string DirectoryView::Describe(uint64_t la) const {
  char text[160];
  std::snprintf(text, sizeof(text), "line %" PRIx64 ": entry names %" PRIx64 "%s, trackers cover %" PRIx64, la,
                named(la), broadcast(la) ? " (broadcast)" : "", covered(la));
  return text;
}

}  // namespace tb

// DPI IMPORTS OF THE MONITORS
void dmsc_monitor_dir_write(const char* where, int set, int way, unsigned long long la, int state,
                            unsigned long long holders) {
  tb::Directory().WriteEntry(where, set, way, la, state, holders);
}

void dmsc_monitor_cover(const char* where, int tracker, svBit busy, unsigned long long la, unsigned long long hosts) {
  tb::Directory().Cover(where, tracker, busy != 0, la, hosts);
}
