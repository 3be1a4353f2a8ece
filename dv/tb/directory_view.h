#ifndef DMSC_TB_DIRECTORY_VIEW_H
#define DMSC_TB_DIRECTORY_VIEW_H

#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace tb {

// Shadow of every slice's directory and of the hosts its busy trackers cover, fed by the
// bound monitors through dmsc_monitor_dir_write and dmsc_monitor_cover. It answers for the
// state after the last clock edge that was evaluated.
class DirectoryView {
 public:
  // Called with the block's reset; the shadow starts empty, as the directory starts in I.
  void reset();

  // Host is named by the line's entry or covered by a busy tracker on the line.
  bool covers(uint64_t la, int host) const;
  // The line's entry is in broadcast mode.
  bool broadcast(uint64_t la) const;
  // The monitors reported at least once since the harness started, resets included.
  bool seen_any() const { return reports_ > 0; }

  // Hosts named by the line's entry, and hosts covered by its trackers, for messages.
  uint64_t named(uint64_t la) const;
  uint64_t covered(uint64_t la) const;
  std::string Describe(uint64_t la) const;

  // Lines whose entries or covering trackers changed since the last call. Overflow means
  // the list was dropped to bound its size, so every line must be taken as changed.
  void TakeChanged(std::vector<uint64_t>* lines, bool* overflow);

  void WriteEntry(const char* where, int set, int way, uint64_t la, int state, uint64_t holders);
  void Cover(const char* where, int tracker, bool busy, uint64_t la, uint64_t hosts);

 private:
  struct Entry {
    uint64_t la = 0;
    int state = 0;
    uint64_t holders = 0;
  };
  struct Tracker {
    bool busy = false;
    uint64_t la = 0;
    uint64_t hosts = 0;
  };

  int Instance(const char* where);
  static uint64_t Key(int instance, int index, int way) {
    return (static_cast<uint64_t>(instance) << 48) | (static_cast<uint64_t>(index) << 8) | static_cast<uint64_t>(way);
  }
  template <typename Map>
  static void Unlink(Map& lines, uint64_t la, uint64_t key);
  void Changed(uint64_t la);

  std::unordered_map<std::string, int> instances_;
  std::unordered_map<uint64_t, Entry> entries_;
  std::unordered_map<uint64_t, Tracker> trackers_;
  // Line address to the keys of the live entries and covering trackers of that line
  std::unordered_map<uint64_t, std::vector<uint64_t>> entry_lines_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> tracker_lines_;
  uint64_t reports_ = 0;
  static constexpr size_t kChangedLimit = 1 << 20;
  std::vector<uint64_t> changed_;
  bool changed_overflow_ = false;
};

// The one view that the monitors of the design under test report to.
DirectoryView& Directory();

}  // namespace tb

#endif
