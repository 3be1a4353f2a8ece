#ifndef DMSC_TB_STRIDE_MODEL_H
#define DMSC_TB_STRIDE_MODEL_H

#include <cstdint>
#include <vector>

#include "config.h"

namespace tb {

struct PrefetchSettings {
  uint64_t host_mask = 0;
  int region = 0;
  int degree = 4;
  int distance = 16;
};

// Candidates of every port's detector, from the training steps taken one access at a time.
// It is exact only while every change of the settings falls in a gap in the traffic.
class StrideModel {
 public:
  explicit StrideModel(const BuildConfig& config);

  void Apply(const PrefetchSettings& settings);
  void Train(int host, uint32_t op, uint64_t la);
  void Clear(int host);
  uint64_t Candidates() const { return candidates_; }

  // Lines asked for, kept only while recording is on
  bool recording = false;
  std::vector<uint64_t> asked;

 private:
  struct Stream {
    bool valid = false;
    uint64_t last = 0;
    int stride = 0;
    int ahead = 0;
    int64_t last_asked = 0;
  };
  struct Port {
    std::vector<Stream> streams;
    int pointer = 0;
  };

  std::vector<Port> ports_;
  PrefetchSettings settings_;
  uint64_t candidates_ = 0;
};

}  // namespace tb

#endif
