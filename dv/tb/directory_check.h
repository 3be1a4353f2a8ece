#ifndef DMSC_TB_DIRECTORY_CHECK_H
#define DMSC_TB_DIRECTORY_CHECK_H

#include <cstdint>
#include <set>
#include <unordered_map>
#include <utility>
#include <vector>

#include "reference_model.h"

namespace tb {

// Every host that a host model may hold a line in must be covered by the line's
// directory entry or a busy tracker on the line, unless the entry is in broadcast mode.
// A line's answer changes only when its holders or its view change, so each cycle checks
// those lines again and carries the rest over. After a reset or a skipped cycle every held
// line is checked.
class DirectoryCheck {
 public:
  void Cycle(uint64_t cycle, const OwnershipChecker& ownership);
  void Reset();

  // Fails a test in which hosts held lines while the directory view reported nothing.
  bool Finish();

  uint64_t Checks() const { return checks_; }

  bool enabled = true;

 private:
  void CheckLine(uint64_t cycle, uint64_t line_address, const std::vector<int>& holders,
                 const OwnershipChecker& ownership);

  uint64_t checks_ = 0;
  uint64_t misses_ = 0;
  uint64_t uncovered_ = 0;
  static constexpr uint64_t kDetailed = 16;
  std::set<std::pair<uint64_t, int>> reported_;

  // Uncovered holders of each line after the last check
  std::unordered_map<uint64_t, uint64_t> open_;
  uint64_t open_pairs_ = 0;
  uint64_t last_cycle_ = 0;
  bool current_ = false;
  std::vector<uint64_t> lines_;
};

}  // namespace tb

#endif
