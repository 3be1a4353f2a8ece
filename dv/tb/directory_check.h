#ifndef DMSC_TB_DIRECTORY_CHECK_H
#define DMSC_TB_DIRECTORY_CHECK_H

#include <cstdint>
#include <set>
#include <utility>

#include "reference_model.h"

namespace tb {

// Every host that a host model may hold a line in must be covered by the line's
// directory entry or a busy tracker on the line, unless the entry is in broadcast mode.
class DirectoryCheck {
 public:
  void Cycle(uint64_t cycle, const OwnershipChecker& ownership);
  void Reset();

  // Fails a test in which hosts held lines while the directory view reported nothing.
  bool Finish();

  uint64_t Checks() const { return checks_; }

  bool enabled = true;

 private:
  uint64_t checks_ = 0;
  uint64_t misses_ = 0;
  uint64_t uncovered_ = 0;
  static constexpr uint64_t kDetailed = 16;
  std::set<std::pair<uint64_t, int>> reported_;
};

}  // namespace tb

#endif
