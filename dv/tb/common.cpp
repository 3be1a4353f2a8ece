#include "common.h"

#include <cinttypes>

namespace tb {

LineValue InitialLine(uint64_t seed, uint64_t line_address) {
  LineValue line;
  uint64_t state = seed ^ (line_address * 0x9e3779b97f4a7c15ull);
  for (int i = 0; i < 64; i += 8) {
    state += 0x9e3779b97f4a7c15ull;
    uint64_t mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 0xbf58476d1ce4e5b9ull;
    mixed = (mixed ^ (mixed >> 27)) * 0x94d049bb133111ebull;
    mixed ^= mixed >> 31;
    std::memcpy(line.bytes + i, &mixed, 8);
  }
  line.poison = 0;
  return line;
}

std::string HexBytes(const uint8_t* bytes, int count) {
  static const char kDigits[] = "0123456789abcdef";
  std::string text;
  for (int i = count - 1; i >= 0; --i) {
    text += kDigits[bytes[i] >> 4];
    text += kDigits[bytes[i] & 15];
  }
  return text;
}

Report& Report::Get() {
  static Report report;
  return report;
}

void Report::Error(const char* format, ...) {
  ++errors_;
  if (errors_ > error_limit_) return;
  std::printf("ERROR @%" PRIu64 ": ", cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Report::Info(const char* format, ...) {
  std::printf("INFO @%" PRIu64 ": ", cycle_);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

void Report::Metric(const std::string& name, double value, const std::string& unit) {
  std::printf("METRIC %s %.3f %s\n", name.c_str(), value, unit.c_str());
  std::fflush(stdout);
}

}  // namespace tb
