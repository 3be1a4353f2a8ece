#include "stride_model.h"

#include <algorithm>

#include "dmsc_defs.h"

namespace tb {

StrideModel::StrideModel(const BuildConfig& config) : ports_(static_cast<size_t>(config.hosts)) {
  for (Port& port : ports_) port.streams.resize(static_cast<size_t>(std::max(config.prefetch_streams, 0)));
}

void StrideModel::Apply(const PrefetchSettings& settings) {
  for (size_t host = 0; host < ports_.size(); ++host) Clear(static_cast<int>(host));
  settings_ = settings;
}

void StrideModel::Clear(int host) {
  Port& port = ports_[static_cast<size_t>(host)];
  for (Stream& stream : port.streams) stream = Stream();
  port.pointer = 0;
}

void StrideModel::Train(int host, uint32_t op, uint64_t la) {
  Port& port = ports_[static_cast<size_t>(host)];
  if (port.streams.empty() || !((settings_.host_mask >> host) & 1)) return;
  if (op != dmsc::kReadShared && op != dmsc::kReadOwn && op != dmsc::kReadOnce) return;
  int64_t lines = int64_t{1} << (dmsc::kPrefetchRegionLinesLog2 + settings_.region);
  uint64_t base = la & ~static_cast<uint64_t>(lines - 1);
  int64_t offset = static_cast<int64_t>(la - base);

  // Lookup, and a new stream on a miss
  Stream* stream = nullptr;
  for (Stream& entry : port.streams) {
    if (entry.valid && (entry.last & ~static_cast<uint64_t>(lines - 1)) == base) stream = &entry;
  }
  if (stream == nullptr) {
    port.streams[static_cast<size_t>(port.pointer)] = Stream{true, la, 0, 0, offset};
    port.pointer = (port.pointer + 1) % static_cast<int>(port.streams.size());
    return;
  }

  int64_t delta = offset - static_cast<int64_t>(stream->last - base);
  if (delta == 0) return;
  bool confirmed = delta == stream->stride;
  if (confirmed) {
    stream->ahead = std::max(stream->ahead - 1, 0);
  } else {
    stream->stride = (delta >= -dmsc::kPrefetchStrideMax && delta <= dmsc::kPrefetchStrideMax) ? static_cast<int>(delta) : 0;
    stream->ahead = 0;
  }
  stream->last = la;
  if (!confirmed) return;

  // Candidates
  int64_t from = stream->ahead > 0 ? stream->last_asked : offset;
  int produced = 0;
  for (int j = 0; j < dmsc::kPrefetchDegreeMax; ++j) {
    int64_t candidate = from + (j + 1) * static_cast<int64_t>(stream->stride);
    if (j >= settings_.degree || stream->ahead + j + 1 > settings_.distance || candidate < 0 || candidate >= lines) {
      break;
    }
    ++produced;
    stream->last_asked = candidate;
    if (recording) asked.push_back(base + static_cast<uint64_t>(candidate));
  }
  stream->ahead += produced;
  candidates_ += static_cast<uint64_t>(produced);
}

}  // namespace tb
