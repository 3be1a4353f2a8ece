#include "reference_model.h"

#include <algorithm>
#include <cinttypes>

#include "messages.h"

namespace tb {

// REFERENCE MODEL
ReferenceModel::Entry& ReferenceModel::Find(uint64_t line_address) {
  auto found = lines_.find(line_address);
  if (found != lines_.end()) return found->second;
  Entry& entry = lines_[line_address];
  entry.value = InitialLine(memory_seed_, line_address);
  return entry;
}

const LineValue& ReferenceModel::Value(uint64_t line_address) { return Find(line_address).value; }

void ReferenceModel::Changed(uint64_t line_address) {
  Entry& entry = Find(line_address);
  for (uint64_t id : entry.windows) {
    Window& window = windows_.at(id);
    if (window.sealed) {
      window.values.push_back(entry.value);
    } else {
      window.values.assign(1, entry.value);
    }
  }
  if (on_change) on_change(line_address, entry.value);
}

void ReferenceModel::Order(uint64_t line_address, int host, uint32_t op, const char* event, uint64_t cycle) {
  Entry& entry = Find(line_address);
  if (entry.order.size() >= 64) entry.order.erase(entry.order.begin(), entry.order.begin() + 32);
  entry.order.push_back({cycle, host, op, event});
}

void ReferenceModel::Store(uint64_t line_address, const LineValue& value) {
  Find(line_address).value = value;
  Changed(line_address);
}

void ReferenceModel::WriteMasked(uint64_t line_address, const uint8_t* bytes, uint64_t byte_mask,
                                 uint8_t poison) {
  Entry& entry = Find(line_address);
  if (entry.poison_open) {
    TB_ERROR("line %" PRIx64 " written before a read settled whether removal poisoned it", line_address);
    entry.poison_open = false;
  }
  LineValue& value = entry.value;
  for (int i = 0; i < 64; ++i) {
    if ((byte_mask >> i) & 1) value.bytes[i] = bytes[i];
  }

  // A word's poison changes only when all eight of its bytes are written.
  for (int word = 0; word < 8; ++word) {
    if (((byte_mask >> (8 * word)) & 0xff) == 0xff) {
      value.poison = static_cast<uint8_t>((value.poison & ~(1u << word)) | (((poison >> word) & 1u) << word));
    }
  }
  Changed(line_address);
}

void ReferenceModel::PoisonAll(uint64_t line_address) {
  Entry& entry = Find(line_address);
  entry.value.poison = 0xff;
  entry.poison_open = false;
  Changed(line_address);
}

// OPEN POISON
void ReferenceModel::OpenPoison(uint64_t line_address) {
  Entry& entry = Find(line_address);
  entry.poison_open = entry.value.poison != 0xff;
}

void ReferenceModel::SettlePoison(uint64_t line_address, uint32_t first_beat_poison) {
  Entry& entry = Find(line_address);
  if (!entry.poison_open) return;
  entry.poison_open = false;
  if (first_beat_poison == 0xf) PoisonAll(line_address);
}

bool ReferenceModel::PoisonOpen(uint64_t line_address) const {
  auto found = lines_.find(line_address);
  return found != lines_.end() && found->second.poison_open;
}

bool ReferenceModel::Compare(uint64_t line_address, const LineValue& expected, int beat, const uint8_t* data,
                             uint32_t poison, std::string* difference) const {
  const uint8_t* want = expected.bytes + 32 * beat;
  uint32_t want_poison = (expected.poison >> (4 * beat)) & 0xf;
  bool match = want_poison == poison;

  // Poisoned words carry no defined data.
  for (int word = 0; word < 4; ++word) {
    if ((want_poison >> word) & 1) continue;
    if (std::memcmp(want + 8 * word, data + 8 * word, 8) != 0) match = false;
  }
  if (!match && difference) {
    char text[128];
    std::snprintf(text, sizeof text, "line %" PRIx64 " beat %d: expected poison %x data ", line_address, beat,
                  want_poison);
    *difference = text + HexBytes(want, 32) + ", seen poison " + std::to_string(poison) + " data " +
                  HexBytes(data, 32);
  }
  return match;
}

std::string ReferenceModel::History(uint64_t line_address, int depth) const {
  auto found = lines_.find(line_address);
  if (found == lines_.end()) return "no history";
  const std::vector<OrderedRequest>& order = found->second.order;
  std::string text;
  size_t start = order.size() > static_cast<size_t>(depth) ? order.size() - depth : 0;
  for (size_t i = start; i < order.size(); ++i) {
    char item[96];
    std::snprintf(item, sizeof item, "[%" PRIu64 " host %d %s %s] ", order[i].cycle, order[i].host,
                  ReqOpName(order[i].op), order[i].event);
    text += item;
  }
  return text;
}

void ReferenceModel::Resynchronize(const std::function<LineValue(uint64_t)>& memory_read) {
  windows_.clear();
  unsealed_.clear();
  for (auto& line : lines_) {
    line.second.value = memory_read(line.first);
    line.second.poison_open = false;
    line.second.order.clear();
    line.second.windows.clear();
    Changed(line.first);
  }
}

// READ WINDOWS
uint64_t ReferenceModel::OpenWindow(uint64_t line_address) {
  Entry& entry = Find(line_address);
  uint64_t id = next_window_++;
  windows_[id] = Window{line_address, false, {entry.value}};
  entry.windows.push_back(id);
  unsealed_.push_back(id);
  return id;
}

void ReferenceModel::CloseWindow(uint64_t id) {
  auto found = windows_.find(id);
  if (found == windows_.end()) return;
  std::vector<uint64_t>& list = Find(found->second.line_address).windows;
  list.erase(std::remove(list.begin(), list.end(), id), list.end());
  windows_.erase(found);
}

void ReferenceModel::EndCycle() {
  for (uint64_t id : unsealed_) {
    auto found = windows_.find(id);
    if (found != windows_.end()) found->second.sealed = true;
  }
  unsealed_.clear();
}

bool ReferenceModel::MatchesWindow(uint64_t id, const LineValue& seen, std::string* difference) const {
  auto found = windows_.find(id);
  if (found == windows_.end()) {
    if (difference) *difference = "no read window open";
    return false;
  }
  const std::vector<LineValue>& values = found->second.values;
  for (const LineValue& value : values) {
    bool match = true;
    for (int beat = 0; beat < 2 && match; ++beat) {
      match = Compare(found->second.line_address, value, beat, seen.bytes + 32 * beat, (seen.poison >> (4 * beat)) & 0xf,
                      nullptr);
    }
    if (match) return true;
  }
  if (difference) {
    char text[128];
    std::snprintf(text, sizeof text, "line %" PRIx64 ": seen poison %02x data ", found->second.line_address,
                  seen.poison);
    *difference = text + HexBytes(seen.bytes, 16) + "..., expected one of " + std::to_string(values.size()) +
                  " values from acceptance on, the first poison ";
    std::snprintf(text, sizeof text, "%02x data ", values.front().poison);
    *difference += text + HexBytes(values.front().bytes, 16) + "...";
    if (values.size() > 1) {
      std::snprintf(text, sizeof text, ", the last poison %02x data ", values.back().poison);
      *difference += text + HexBytes(values.back().bytes, 16) + "...";
    }
  }
  return false;
}

// OWNERSHIP
void OwnershipChecker::Update(uint64_t line_address, int host, bool held_before, bool writable_before,
                              bool held_after, bool writable_after) {
  if (held_before == held_after && writable_before == writable_after) return;
  Holding& holding = lines_[line_address];
  bool was_held = !holding.holders.empty();
  auto drop = [host](std::vector<int>& list) { list.erase(std::remove(list.begin(), list.end(), host), list.end()); };
  if (held_before) drop(holding.holders);
  if (writable_before) drop(holding.writers);
  if (held_after) holding.holders.push_back(host);
  if (writable_after) holding.writers.push_back(host);
  if (was_held && holding.holders.empty()) --held_lines_;
  if (!was_held && !holding.holders.empty()) ++held_lines_;
  touched_.push_back(line_address);
}

void OwnershipChecker::EndCycle() {
  std::sort(touched_.begin(), touched_.end());
  touched_.erase(std::unique(touched_.begin(), touched_.end()), touched_.end());
  for (uint64_t line_address : touched_) {
    auto found = lines_.find(line_address);
    if (found == lines_.end()) continue;
    const Holding& holding = found->second;
    if (!holding.writers.empty() && holding.holders.size() > 1) {
      TB_ERROR("single writer broken on line %" PRIx64 ": %s", line_address, Holders(line_address).c_str());
    }
    if (on_checked) on_checked(line_address, holding.holders);
    if (holding.holders.empty() && holding.writers.empty()) lines_.erase(found);
  }
  checked_.swap(touched_);
  touched_.clear();
}

void OwnershipChecker::Clear() {
  lines_.clear();
  touched_.clear();
  checked_.clear();
  held_lines_ = 0;
}

std::string OwnershipChecker::Holders(uint64_t line_address) const {
  auto found = lines_.find(line_address);
  if (found == lines_.end()) return "none";
  std::string text = "holders";
  for (int host : found->second.holders) text += " " + std::to_string(host);
  text += ", writable at";
  for (int host : found->second.writers) text += " " + std::to_string(host);
  return text;
}

}  // namespace tb
