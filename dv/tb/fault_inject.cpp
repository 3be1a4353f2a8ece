#include "fault_inject.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "common.h"
#include "dmsc_defs.h"
#include "Vdmsc_top__Dpi.h"
#include "svdpi.h"

namespace tb {

namespace {

constexpr int kLineStateBits = 2;
constexpr int kDirStateBits = 2;
constexpr int kWordBits = 64 + 1 + 8;  // data, poison, check

int Log2(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

// Hamming bits plus one overall parity bit, as in the RTL's SECDED include
int CheckBits(int data_bits) {
  int hamming = 1;
  while ((1 << hamming) < data_bits + hamming + 1) ++hamming;
  return hamming + 1;
}

// One single-port RAM wrapper, reached through the exports of its simulation model
class Ram {
 public:
  explicit Ram(const std::string& path) {
    scope_ = svGetScopeFromName(path.c_str());
    if (scope_ == nullptr) {
      TB_ERROR("fault injection: no RAM wrapper %s", path.c_str());
      return;
    }
    svSetScope(scope_);
    width_ = dmsc_ram_sp_width();
  }
  bool Valid() const { return scope_ != nullptr; }
  int Width() const { return width_; }

  uint64_t Field(int row, int lsb, int width) const {
    uint64_t value = 0;
    svSetScope(scope_);
    for (int bit = 0; bit < width;) {
      int position = lsb + bit;
      int take = std::min(width - bit, 32 - position % 32);
      uint64_t chunk = dmsc_ram_sp_read(row, position / 32) >> (position % 32);
      value |= (chunk & ((1ull << take) - 1)) << bit;
      bit += take;
    }
    return value;
  }

  void Flip(int row, int position) const {
    svSetScope(scope_);
    dmsc_ram_sp_flip(row, position);
  }

 private:
  svScope scope_ = nullptr;
  int width_ = 0;
};

}  // namespace

FaultInjector::FaultInjector(const BuildConfig& config) : config_(config) {
  cache_.set_bits = Log2(config.cache_sets);
  const uint32_t slices = static_cast<uint32_t>(config.slices);
  cache_.tag_bits = dmsc::TagBits(slices, static_cast<uint32_t>(config.cache_sets));
  cache_.tag_check = CheckBits(cache_.tag_bits);
  cache_.payload_bits = kLineStateBits;
  cache_.payload_check = CheckBits(kLineStateBits);
  cache_.entry_bits = cache_.tag_bits + cache_.tag_check + cache_.payload_bits + cache_.payload_check;

  int host_bits = config.hosts > 1 ? Log2(config.hosts) : 1;
  int pointer_bits = config.FullMap() ? config.hosts : config.pointers * (host_bits + 1);
  dir_.set_bits = Log2(config.dir_sets);
  dir_.tag_bits = dmsc::TagBits(slices, static_cast<uint32_t>(config.dir_sets));
  dir_.tag_check = CheckBits(dir_.tag_bits);
  dir_.payload_bits = pointer_bits + kDirStateBits;
  dir_.payload_check = CheckBits(dir_.payload_bits);
  dir_.entry_bits = dir_.tag_bits + dir_.tag_check + dir_.payload_bits + dir_.payload_check;

  data_banks_ = config.cache_sets >= 8 ? 8 : config.cache_sets;
}

std::string FaultInjector::SlicePath(uint64_t la) const {
  char path[64];
  std::snprintf(path, sizeof(path), "top.dmsc_top.g_slice[%u].u_slice",
                dmsc::SliceOf(la, static_cast<uint32_t>(config_.slices)));
  return path;
}

int FaultInjector::SetIndex(uint64_t la, int sets) const {
  return static_cast<int>(dmsc::SetOf(la, static_cast<uint32_t>(config_.slices), static_cast<uint32_t>(sets)));
}

uint64_t FaultInjector::Tag(uint64_t la, int sets) const {
  return dmsc::TagOf(la, static_cast<uint32_t>(config_.slices), static_cast<uint32_t>(sets));
}

int FaultInjector::TagFieldWidth(tag_field field) const {
  return field == tag_field::address ? cache_.tag_bits + cache_.tag_check : cache_.payload_bits + cache_.payload_check;
}

int FaultInjector::DirFieldWidth(dir_field field) const {
  return field == dir_field::address ? dir_.tag_bits + dir_.tag_check : dir_.payload_bits + dir_.payload_check;
}

// An entry is {payload check, payload, tag check, tag}, and a payload's state is its low bits.
bool FaultInjector::FindEntry(const std::string& ram_path, int row, const Layout& layout, int ways, int state_lsb,
                              uint64_t tag, int* way) {
  Ram ram(ram_path);
  if (!ram.Valid()) return false;
  if (ram.Width() != ways * layout.entry_bits) {
    TB_ERROR("fault injection: %s is %d bits wide, expected %d ways of %d", ram_path.c_str(), ram.Width(), ways,
             layout.entry_bits);
    return false;
  }
  for (int candidate = 0; candidate < ways; ++candidate) {
    int base = candidate * layout.entry_bits;
    if (ram.Field(row, base, layout.tag_bits) == tag && ram.Field(row, base + state_lsb, 2) != 0) {
      *way = candidate;
      return true;
    }
  }
  return false;
}

bool FaultInjector::Flip(const std::string& ram_path, int row, int offset, int bit_a, int bit_b, int width) {
  if (bit_a < 0 || bit_a >= width || bit_b >= width || bit_a == bit_b) return false;
  Ram ram(ram_path);
  if (!ram.Valid() || offset + width > ram.Width()) return false;
  ram.Flip(row, offset + bit_a);
  if (bit_b >= 0) ram.Flip(row, offset + bit_b);
  return true;
}

int FaultInjector::CacheWay(uint64_t la) {
  int set = SetIndex(la, config_.cache_sets);
  std::string ram = SlicePath(la) + ".u_tag_pipe.u_arrays.g_bank[" + std::to_string(set % config_.tag_banks) +
                       "].u_tag_ram";
  int way = -1;
  int state_lsb = cache_.tag_bits + cache_.tag_check;
  uint64_t tag = Tag(la, config_.cache_sets);
  if (!FindEntry(ram, set / config_.tag_banks, cache_, config_.cache_ways, state_lsb, tag, &way)) {
    return -1;
  }
  return way;
}

int FaultInjector::DirWay(uint64_t la) {
  int set = SetIndex(la, config_.dir_sets);
  std::string ram = SlicePath(la) + ".u_tag_pipe.u_arrays.g_bank[" + std::to_string(set % config_.tag_banks) +
                       "].u_dir_ram";
  int way = -1;
  int state_lsb = dir_.tag_bits + dir_.tag_check;
  uint64_t tag = Tag(la, config_.dir_sets);
  if (!FindEntry(ram, set / config_.tag_banks, dir_, config_.dir_ways, state_lsb, tag, &way)) {
    return -1;
  }
  return way;
}

int FaultInjector::CacheState(uint64_t la) {
  int way = CacheWay(la);
  if (way < 0) return 0;
  int set = SetIndex(la, config_.cache_sets);
  Ram ram(SlicePath(la) + ".u_tag_pipe.u_arrays.g_bank[" + std::to_string(set % config_.tag_banks) + "].u_tag_ram");
  int state_lsb = way * cache_.entry_bits + cache_.tag_bits + cache_.tag_check;
  return static_cast<int>(ram.Field(set / config_.tag_banks, state_lsb, kLineStateBits));
}

uint64_t FaultInjector::CountCacheState(int state) {
  uint64_t count = 0;
  int rows = config_.cache_sets / config_.tag_banks;
  for (int slice = 0; slice < config_.slices; ++slice) {
    for (int bank = 0; bank < config_.tag_banks; ++bank) {
      char path[96];
      std::snprintf(path, sizeof(path), "top.dmsc_top.g_slice[%d].u_slice.u_tag_pipe.u_arrays.g_bank[%d].u_tag_ram",
                    slice, bank);
      Ram ram(path);
      if (!ram.Valid()) return count;
      for (int row = 0; row < rows; ++row) {
        for (int way = 0; way < config_.cache_ways; ++way) {
          int state_lsb = way * cache_.entry_bits + cache_.tag_bits + cache_.tag_check;
          if (static_cast<int>(ram.Field(row, state_lsb, kLineStateBits)) == state) ++count;
        }
      }
    }
  }
  return count;
}

std::string FaultInjector::DataRam(uint64_t la, int way, int* row) const {
  int set = SetIndex(la, config_.cache_sets);
  *row = ((set / data_banks_) << Log2(config_.cache_ways)) + way;  // {set row, way}
  return SlicePath(la) + ".u_data_array.g_bank[" + std::to_string(set % data_banks_) + "].u_ram";
}

bool FaultInjector::flip_data(uint64_t la, int word, int bit_a, int bit_b) {
  if (word < 0 || word >= dmsc::kLineWords) return false;
  int way = CacheWay(la);
  if (way < 0) return false;
  int row = 0;
  std::string ram = DataRam(la, way, &row);
  return Flip(ram, row, word * kWordBits, bit_a, bit_b, kWordBits);
}

bool FaultInjector::ReadDataWord(uint64_t la, int word, uint64_t* data, bool* poison, uint32_t* check) {
  if (word < 0 || word >= dmsc::kLineWords) return false;
  int way = CacheWay(la);
  if (way < 0) return false;
  int row = 0;
  Ram ram(DataRam(la, way, &row));
  if (!ram.Valid()) return false;
  int base = word * kWordBits;
  *data = ram.Field(row, base, 64);
  *poison = ram.Field(row, base + 64, 1) != 0;
  *check = static_cast<uint32_t>(ram.Field(row, base + 65, kWordBits - 65));
  return true;
}

bool FaultInjector::flip_tag(uint64_t la, tag_field field, int bit_a, int bit_b) {
  int way = CacheWay(la);
  if (way < 0) return false;
  int set = SetIndex(la, config_.cache_sets);
  std::string ram = SlicePath(la) + ".u_tag_pipe.u_arrays.g_bank[" + std::to_string(set % config_.tag_banks) +
                       "].u_tag_ram";
  int offset = way * cache_.entry_bits + (field == tag_field::address ? 0 : cache_.tag_bits + cache_.tag_check);
  return Flip(ram, set / config_.tag_banks, offset, bit_a, bit_b, TagFieldWidth(field));
}

bool FaultInjector::flip_directory(uint64_t la, dir_field field, int bit_a, int bit_b) {
  int way = DirWay(la);
  if (way < 0) return false;
  int set = SetIndex(la, config_.dir_sets);
  std::string ram = SlicePath(la) + ".u_tag_pipe.u_arrays.g_bank[" + std::to_string(set % config_.tag_banks) +
                       "].u_dir_ram";
  int row = set / config_.tag_banks;
  int offset = way * dir_.entry_bits + (field == dir_field::address ? 0 : dir_.tag_bits + dir_.tag_check);
  return Flip(ram, row, offset, bit_a, bit_b, DirFieldWidth(field));
}

}  // namespace tb
