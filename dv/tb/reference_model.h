#ifndef DMSC_TB_REFERENCE_MODEL_H
#define DMSC_TB_REFERENCE_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "common.h"

namespace tb {

// One request as seen at its first response.
struct OrderedRequest {
  uint64_t cycle;
  int host;
  uint32_t op;
  const char* event;
};

// Value of every line in coherence order. Stores by a unique holder and merged writes
// change the value; memory errors poison it; reads are predicted from it.
class ReferenceModel {
 public:
  explicit ReferenceModel(uint64_t memory_seed) : memory_seed_(memory_seed) {}

  const LineValue& Value(uint64_t line_address);
  void Order(uint64_t line_address, int host, uint32_t op, const char* event, uint64_t cycle);
  void Store(uint64_t line_address, const LineValue& value);
  void WriteMasked(uint64_t line_address, const uint8_t* bytes, uint64_t byte_mask, uint8_t poison);
  void PoisonAll(uint64_t line_address);

  // Where the specification lets a line end either unchanged or poisoned in every word, the
  // first read of it decides. Its first beat settles the line before it is compared.
  void OpenPoison(uint64_t line_address);
  void SettlePoison(uint64_t line_address, uint32_t first_beat_poison);
  bool PoisonOpen(uint64_t line_address) const;
  bool Compare(uint64_t line_address, const LineValue& expected, int beat, const uint8_t* data,
               uint32_t poison, std::string* difference) const;
  std::string History(uint64_t line_address, int depth) const;
  size_t Lines() const { return lines_.size(); }

  // After a reset the cache is empty and every line holds what memory holds.
  void Resynchronize(const std::function<LineValue(uint64_t)>& memory_read);

  // A read window collects every value a line takes from a request's acceptance on.
  // Its first value is the line's value at the end of the cycle the window was opened,
  // because a request is accepted at that cycle's clock edge.
  uint64_t OpenWindow(uint64_t line_address);
  void CloseWindow(uint64_t window);
  void EndCycle();
  bool MatchesWindow(uint64_t window, const LineValue& seen, std::string* difference) const;
  size_t OpenWindows() const { return windows_.size(); }

  // Called after every change of a line's value, for checks that need its history.
  std::function<void(uint64_t line_address, const LineValue& value)> on_change;

 private:
  struct Entry {
    LineValue value;
    bool poison_open = false;
    std::vector<OrderedRequest> order;
    std::vector<uint64_t> windows;
  };
  struct Window {
    uint64_t line_address;
    bool sealed;
    std::vector<LineValue> values;
  };
  Entry& Find(uint64_t line_address);
  void Changed(uint64_t line_address);

  uint64_t memory_seed_;
  std::unordered_map<uint64_t, Entry> lines_;
  std::unordered_map<uint64_t, Window> windows_;
  std::vector<uint64_t> unsealed_;
  uint64_t next_window_ = 1;
};

// Who may hold each line, checked at the end of every cycle.
class OwnershipChecker {
 public:
  std::function<void(uint64_t line_address, const std::vector<int>& holders)> on_checked;

  void Update(uint64_t line_address, int host, bool held_before, bool writable_before, bool held_after,
              bool writable_after);
  void EndCycle();
  void Clear();
  std::string Holders(uint64_t line_address) const;
  void ForEachLine(const std::function<void(uint64_t line_address, const std::vector<int>& holders)>& visit) const {
    for (const auto& line : lines_) {
      if (!line.second.holders.empty()) visit(line.first, line.second.holders);
    }
  }
  size_t HolderCount(uint64_t line_address) const {
    auto found = lines_.find(line_address);
    return found == lines_.end() ? 0 : found->second.holders.size();
  }

  const std::vector<int>* HoldersOf(uint64_t line_address) const {
    auto found = lines_.find(line_address);
    return found == lines_.end() ? nullptr : &found->second.holders;
  }

  // Lines with at least one holder, and the lines the last EndCycle checked
  size_t HeldLines() const { return held_lines_; }
  const std::vector<uint64_t>& Checked() const { return checked_; }

 private:
  struct Holding {
    std::vector<int> holders;
    std::vector<int> writers;
  };
  std::unordered_map<uint64_t, Holding> lines_;
  std::vector<uint64_t> touched_;
  std::vector<uint64_t> checked_;
  size_t held_lines_ = 0;
};

}  // namespace tb

#endif
