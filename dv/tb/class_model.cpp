#include "class_model.h"

namespace tb {

namespace {

uint32_t LaneMask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if ((strobe >> lane) & 1) mask |= 0xffu << (8 * lane);
  }
  return mask;
}

uint32_t Merge(uint32_t old_value, uint32_t data, uint32_t strobe) {
  uint32_t mask = LaneMask(strobe);
  return (old_value & ~mask) | (data & mask);
}

uint32_t LimitWord(const BandwidthLimit& limit) { return BandwidthWord(limit.enable, limit.rate, limit.burst); }

}  // namespace

ClassModel::ClassModel(const BuildConfig& config) : config_(config) { Reset(); }

void ClassModel::Reset() {
  host_class_.assign(config_.hosts, 0);
  for (int host = 0; host < config_.hosts; ++host) host_class_[host] = host % config_.classes;
  way_mask_.assign(config_.classes, AllWays());
  limit_.assign(config_.classes, BandwidthLimit());
  lines_.assign(config_.classes, 0);
}

uint32_t ClassModel::AllWays() const {
  return config_.cache_ways >= 32 ? ~0u : (1u << config_.cache_ways) - 1;
}

bool ClassModel::AtResetValues() const {
  for (int host = 0; host < config_.hosts; ++host) {
    if (host_class_[host] != host % config_.classes) return false;
  }
  for (int cls = 0; cls < config_.classes; ++cls) {
    if (way_mask_[cls] != AllWays() || LimitWord(limit_[cls]) != LimitWord(BandwidthLimit())) return false;
  }
  return true;
}

bool ClassModel::Covers(uint32_t address) const {
  if (address == kParam3Address) return true;
  if (address >= kHostClassBase && address < kHostClassBase + 4 * kHostClassWords) return true;
  if (address >= kClassWayMaskBase && address < kClassBandwidthBase + 4 * kClassSlots) return true;
  return address >= kClassLinesBase && address < kClassLinesBase + 8 * kClassSlots;
}

void ClassModel::Write(uint32_t address, uint32_t data, uint32_t strobe) {
  // Counter clear
  if (address == kCounterControlAddress) {
    if ((strobe & 1) && (data & 1)) {
      lines_.assign(config_.classes, 0);
      ++clears;
    }
    return;
  }

  // Host class fields, a value past the last class leaving the field as it was
  if (address >= kHostClassBase && address < kHostClassBase + 4 * kHostClassWords) {
    int word = static_cast<int>((address - kHostClassBase) / 4);
    for (int field = 0; field < 8; ++field) {
      int host = 8 * word + field;
      if (host >= config_.hosts || !((strobe >> (field / 2)) & 1)) continue;
      int value = static_cast<int>((data >> (4 * field)) & 0xf);
      if (value < config_.classes) host_class_[host] = value;
    }
    return;
  }

  // Way masks
  if (address >= kClassWayMaskBase && address < kClassWayMaskBase + 4 * kClassSlots) {
    int cls = static_cast<int>((address - kClassWayMaskBase) / 4);
    if (cls < config_.classes) way_mask_[cls] = Merge(way_mask_[cls], data, strobe) & AllWays();
    return;
  }

  // Bandwidth limits, the rate held between 1 and 1024
  if (address >= kClassBandwidthBase && address < kClassBandwidthBase + 4 * kClassSlots) {
    int cls = static_cast<int>((address - kClassBandwidthBase) / 4);
    if (cls >= config_.classes) return;
    uint32_t word = Merge(LimitWord(limit_[cls]), data, strobe);
    BandwidthLimit& limit = limit_[cls];
    int rate = static_cast<int>(word & 0x7ff);
    limit.rate = rate == 0 ? 1 : rate > kRateOne ? kRateOne : rate;
    limit.burst = static_cast<int>((word >> 16) & 0xfff);
    limit.enable = (word >> 31) & 1;
  }
}

uint32_t ClassModel::Read(uint32_t address) const {
  if (address == kParam3Address) {
    return static_cast<uint32_t>(config_.classes | DMSC_CFG_PREFETCH_STREAMS << 8 | DMSC_CFG_PREFETCH_TRACKERS << 16);
  }
  if (address >= kHostClassBase && address < kHostClassBase + 4 * kHostClassWords) {
    int word = static_cast<int>((address - kHostClassBase) / 4);
    uint32_t value = 0;
    for (int field = 0; field < 8; ++field) {
      int host = 8 * word + field;
      if (host < config_.hosts) value |= static_cast<uint32_t>(host_class_[host]) << (4 * field);
    }
    return value;
  }
  if (address >= kClassWayMaskBase && address < kClassWayMaskBase + 4 * kClassSlots) {
    int cls = static_cast<int>((address - kClassWayMaskBase) / 4);
    return cls < config_.classes ? way_mask_[cls] : 0;
  }
  if (address >= kClassBandwidthBase && address < kClassBandwidthBase + 4 * kClassSlots) {
    int cls = static_cast<int>((address - kClassBandwidthBase) / 4);
    return cls < config_.classes ? LimitWord(limit_[cls]) : 0;
  }
  if (address >= kClassLinesBase && address < kClassLinesBase + 8 * kClassSlots) {
    int cls = static_cast<int>((address - kClassLinesBase) / 8);
    if (cls >= config_.classes) return 0;
    uint64_t lines = lines_[cls] & ((uint64_t{1} << 48) - 1);
    return (address & 4) ? static_cast<uint32_t>(lines >> 32) : static_cast<uint32_t>(lines);
  }
  return 0;
}

double AccuracyBound(const BandwidthLimit& limit, uint64_t window, uint64_t lines_in_flight) {
  return static_cast<double>(limit.rate) * static_cast<double>(window) / kRateOne + limit.burst +
         static_cast<double>(lines_in_flight);
}

uint64_t LinesInFlight(uint64_t most_outstanding, uint64_t hosts) { return 3 * most_outstanding + 12 * hosts; }

uint64_t RegulatorWaitBound(const BandwidthLimit& limit) {
  uint64_t rate = static_cast<uint64_t>(limit.rate);
  return ((static_cast<uint64_t>(kDebtFloorLines) + 1) * kRateOne + rate - 1) / rate + 4;
}

uint64_t OfferToAcceptBound(const BuildConfig& config) { return static_cast<uint64_t>(config.hosts); }

}  // namespace tb
