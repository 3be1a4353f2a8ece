#include <algorithm>
#include <cinttypes>
#include <string>
#include <unordered_map>
#include <vector>

#include "tests.h"

namespace tb {

// SLICE INTERLEAVE
// One host takes every line of a stream and another reads it, so that each line's slice shows
// in the home ID of the snoop. Every line must be in the slice the harness computes from the
// address hash, and every stream must reach every slice. An aligned sequential stream must
// give every slice the same share when the slice count is a power of two.
TB_TEST(slice_spread) {
  if (!BringUp(env)) return false;
  const int slices = env.config.slices;
  const int owner = 0;
  const int reader = 1 % env.Hosts();
  const bool power_of_two = (slices & (slices - 1)) == 0;
  const int count = std::max(32, 8 * slices);
  std::unordered_map<uint64_t, int> seen;
  env.Host(owner).on_snoop = [&seen](int, const SnpMsg& msg) {
    seen[msg.la] = static_cast<int>(msg.home >> dmsc::kHomeSliceLsb);
  };

  struct Stream {
    const char* name;
    uint64_t stride;
  };
  const Stream streams[] = {
      {"sequential", 1},
      {"two-line stride", 2},
      {"page stride", 64},
      {"8192-line stride", 8192},
  };
  bool ok = true;
  for (const Stream& stream : streams) {
    uint64_t base = FreshLine(env) & ~static_cast<uint64_t>(slices - 1);
    std::vector<uint64_t> lines;
    for (int i = 0; i < count; ++i) lines.push_back(base + static_cast<uint64_t>(i) * stream.stride);

    // Owner first, then the reads that snoop it
    bool served = true;
    for (int host : {owner, reader}) {
      const uint32_t op = host == owner ? dmsc::kReadOwn : dmsc::kReadShared;
      std::vector<int> rids;
      for (uint64_t la : lines) rids.push_back(Request(env, host, op, la));
      for (int rid : rids) served = WaitDone(env, host, rid) && served;
    }
    if (!(served && env.Quiesce(5000))) return false;

    std::vector<int> shares(static_cast<size_t>(slices), 0);
    std::string wrong;
    for (uint64_t la : lines) {
      auto found = seen.find(la);
      if (found == seen.end() || found->second != env.SliceOf(la)) {
        char text[64];
        std::snprintf(text, sizeof text, " %" PRIx64 " in %d, expected %d;", la,
                      found == seen.end() ? -1 : found->second, env.SliceOf(la));
        if (wrong.size() < 300) wrong += text;
      } else {
        ++shares[static_cast<size_t>(found->second)];
      }
    }
    ok = Expect(wrong.empty(), "%s stream from %" PRIx64 ": lines in the wrong slice or not snooped:%s", stream.name,
                base, wrong.c_str()) &&
         ok;

    std::string spread;
    bool even = true;
    for (int slice = 0; slice < slices; ++slice) {
      spread += " " + std::to_string(shares[static_cast<size_t>(slice)]);
      even = even && shares[static_cast<size_t>(slice)] == count / slices;
    }
    TB_INFO("%s stream of %d lines, lines per slice:%s", stream.name, count, spread.c_str());
    const bool reached = std::find(shares.begin(), shares.end(), 0) == shares.end();
    ok = Expect(reached, "%s stream of %d lines from %" PRIx64 " leaves a slice unused, lines per slice:%s",
                stream.name, count, base, spread.c_str()) &&
         ok;
    if (stream.stride == 1 && power_of_two) {
      ok = Expect(even, "aligned sequential stream of %d lines is not spread evenly, lines per slice:%s", count,
                  spread.c_str()) &&
           ok;
    }
    for (uint64_t la : lines) {
      env.Host(owner).Drop(la);
      env.Host(reader).Drop(la);
    }
  }
  env.Host(owner).on_snoop = nullptr;
  return ok && env.Quiesce(5000);
}

}  // namespace tb
