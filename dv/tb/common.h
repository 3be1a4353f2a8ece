#ifndef DMSC_TB_COMMON_H
#define DMSC_TB_COMMON_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>

namespace tb {

// LINE VALUE
// Bit i of poison covers bytes 8i to 8i+7.
struct LineValue {
  uint8_t bytes[64];
  uint8_t poison;

  bool operator==(const LineValue& other) const {
    return poison == other.poison && std::memcmp(bytes, other.bytes, 64) == 0;
  }
  bool operator!=(const LineValue& other) const { return !(*this == other); }
};

// Memory content before any write, shared by the memory model and the reference model.
LineValue InitialLine(uint64_t seed, uint64_t line_address);

std::string HexBytes(const uint8_t* bytes, int count);

// RANDOM
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t Next() { return engine_(); }
  uint64_t Below(uint64_t limit) { return limit <= 1 ? 0 : Next() % limit; }
  int Range(int low, int high) { return high <= low ? low : low + static_cast<int>(Below(high - low + 1)); }
  bool Chance(double probability) { return probability > 0 && std::uniform_real_distribution<double>(0, 1)(engine_) < probability; }
  void Fill(uint8_t* bytes, int count) {
    for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(Next());
  }

 private:
  std::mt19937_64 engine_;
};

// REPORTING
class Report {
 public:
  static Report& Get();
  void SetCycle(uint64_t cycle) { cycle_ = cycle; }
  uint64_t Cycle() const { return cycle_; }
  void Error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void Info(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void Metric(const std::string& name, double value, const std::string& unit);
  int Errors() const { return errors_; }
  void SetVerbose(bool verbose) { verbose_ = verbose; }
  bool Verbose() const { return verbose_; }
  void SetErrorLimit(int limit) { error_limit_ = limit; }
  bool Stopped() const { return errors_ >= error_limit_; }

 private:
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int error_limit_ = 8;
  bool verbose_ = false;
};

#define TB_ERROR(...) ::tb::Report::Get().Error(__VA_ARGS__)
#define TB_INFO(...) ::tb::Report::Get().Info(__VA_ARGS__)

}  // namespace tb

#endif
