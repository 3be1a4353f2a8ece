#include "memory_model.h"

#include <cinttypes>

#include "dmsc_defs.h"

namespace tb {

// STORE
LineValue MemoryStore::Read(uint64_t la) const {
  auto found = lines_.find(la);
  return found == lines_.end() ? InitialLine(seed_, la) : found->second;
}

void MemoryStore::Write(uint64_t la, const uint8_t* data, uint64_t strobes, uint32_t poison) {
  auto found = lines_.find(la);
  if (found == lines_.end()) found = lines_.emplace(la, InitialLine(seed_, la)).first;
  LineValue& line = found->second;
  for (int i = 0; i < 64; ++i) {
    if ((strobes >> i) & 1) line.bytes[i] = data[i];
  }

  // A word's poison is replaced only by a write of all its bytes.
  for (int word = 0; word < 8; ++word) {
    uint64_t word_strobes = (strobes >> (8 * word)) & 0xff;
    bool poisoned = (poison >> word) & 1;
    if (word_strobes == 0xff) {
      line.poison = static_cast<uint8_t>((line.poison & ~(1u << word)) | (poisoned ? 1u << word : 0));
    } else if (word_strobes != 0 && poisoned) {
      line.poison |= static_cast<uint8_t>(1u << word);
    }
  }
}

// INJECTED READS
namespace {
constexpr uint64_t kMarkerTag = 0x494e4a4543544544ull;

void PutWord(uint8_t* bytes, uint64_t value) {
  for (int i = 0; i < 8; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

uint64_t GetWord(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 8; ++i) value |= static_cast<uint64_t>(bytes[i]) << (8 * i);
  return value;
}
}  // namespace

uint64_t InjectedReads::Add(uint64_t la, int port, uint64_t cycle) {
  reads_.push_back({la, port, cycle, 0});
  return reads_.size() - 1;
}

void InjectedReads::Returned(uint64_t serial, uint64_t cycle) {
  if (serial < reads_.size()) reads_[serial].returned = cycle;
}

void InjectedReads::Marker(uint64_t serial, uint8_t* bytes) const {
  PutWord(bytes, kMarkerTag);
  PutWord(bytes + 8, reads_[serial].la);
  PutWord(bytes + 16, serial);
  for (int word = 3; word < 8; ++word) PutWord(bytes + 8 * word, ~(serial * 0x9e3779b97f4a7c15ull + word));
}

bool InjectedReads::InFlight(uint64_t la) const {
  for (const Read& read : reads_) {
    if (read.la == la && read.returned == 0) return true;
  }
  return false;
}

const InjectedReads::Read* InjectedReads::Find(const uint8_t* beat, uint64_t* serial) const {
  if (GetWord(beat) != kMarkerTag) return nullptr;
  uint64_t index = GetWord(beat + 16);
  if (index >= reads_.size() || reads_[index].la != GetWord(beat + 8)) return nullptr;
  if (serial) *serial = index;
  return &reads_[index];
}

// PORT
MemoryPort::MemoryPort(int index, int ports, MemoryStore& store, uint64_t seed)
    : index_(index), ports_(ports), store_(store), random_(seed) {}

uint64_t MemoryPort::Latency() {
  double load = settings.load_cycles * static_cast<double>(reads_.size() + writes_.size());
  return static_cast<uint64_t>(settings.latency + random_.Range(0, settings.jitter) + static_cast<int>(load));
}

bool MemoryPort::Idle() const {
  return reads_.empty() && writes_.empty() && write_addresses_.empty() && write_data_.empty() && !read_presented_ &&
         !write_presented_;
}

void MemoryPort::BlockReset() {
  // The controller shares the block's reset. Accepted writes have landed, and no read data or
  // write response outstanding at the reset is ever returned.
  write_addresses_.clear();
  write_data_.clear();
  for (Write& write : writes_) {
    if (!write.applied) Complete(write);
  }
  writes_.clear();
  reads_.clear();
  read_presented_ = false;
  write_presented_ = false;
  writes_by_line_.clear();
  last_aw_stalled_ = false;
  last_w_stalled_ = false;
  last_ar_stalled_ = false;
}

void MemoryPort::Complete(Write& write) {
  store_.Write(write.la, write.data, write.strobes, write.poison);
  write.applied = true;
}

void MemoryPort::Drive(uint64_t cycle, AxiSlavePins* pins) {
  cycle_ = cycle;
  drive_.awready = random_.Chance(settings.awready);
  drive_.wready = random_.Chance(settings.wready);
  drive_.arready = random_.Chance(settings.arready) && static_cast<int>(reads_.size()) < settings.max_reads;
  if (static_cast<int>(writes_.size()) >= settings.max_writes) {
    drive_.awready = false;
    drive_.wready = false;
  }

  // Writes land in memory when their latency expires, in any order across IDs.
  for (Write& write : writes_) {
    if (!write.applied && write.ready <= cycle) Complete(write);
  }

  // Read data, oldest per ID, random across IDs
  if (!read_presented_ && !reads_.empty()) {
    IdSet seen;
    std::vector<size_t>& eligible = eligible_;
    eligible.clear();
    for (size_t i = 0; i < reads_.size(); ++i) {
      if (!seen.Insert(reads_[i].id)) continue;
      if (reads_[i].ready <= cycle) eligible.push_back(i);
    }
    if (!eligible.empty()) {
      size_t pick = eligible[random_.Below(eligible.size())];
      presented_read_ = reads_[pick];
      reads_.erase(reads_.begin() + static_cast<long>(pick));
      read_presented_ = true;
      LineValue value = store_.Read(presented_read_.la);
      auto error = read_errors.find(presented_read_.la);
      drive_.rid = presented_read_.id;
      drive_.rresp = error == read_errors.end() ? dmsc::kAxiOkay : error->second;
      drive_.rlast = true;
      std::memcpy(drive_.rdata, value.bytes, 64);
      drive_.ruser = value.poison;
      if (presented_read_.error != dmsc::kAxiOkay) {
        drive_.rresp = presented_read_.error;
        injected_reads->Marker(presented_read_.serial, drive_.rdata);
      }
    }
  }
  drive_.rvalid = read_presented_;

  // Write responses, oldest per ID, random across IDs
  if (!write_presented_ && !writes_.empty()) {
    IdSet seen;
    std::vector<size_t>& eligible = eligible_;
    eligible.clear();
    for (size_t i = 0; i < writes_.size(); ++i) {
      if (!seen.Insert(writes_[i].id)) continue;
      if (writes_[i].applied) eligible.push_back(i);
    }
    if (!eligible.empty()) {
      size_t pick = eligible[random_.Below(eligible.size())];
      presented_write_ = writes_[pick];
      writes_.erase(writes_.begin() + static_cast<long>(pick));
      write_presented_ = true;
      auto error = write_errors.find(presented_write_.la);
      drive_.bid = presented_write_.id;
      drive_.bresp = error == write_errors.end() ? dmsc::kAxiOkay : error->second;
    }
  }
  drive_.bvalid = write_presented_;
  *pins = drive_;
}

void MemoryPort::CheckStable(uint64_t cycle, const AxiMasterPins& pins) {
  if (last_aw_stalled_ && (!pins.awvalid || pins.awid != last_.awid || pins.awaddr != last_.awaddr)) {
    TB_ERROR("memory port %d: AW changed or dropped while valid and not ready", index_);
  }
  if (last_w_stalled_ && (!pins.wvalid || pins.wstrb != last_.wstrb || pins.wuser != last_.wuser ||
                          std::memcmp(pins.wdata, last_.wdata, 64) != 0)) {
    TB_ERROR("memory port %d: W changed or dropped while valid and not ready", index_);
  }
  if (last_ar_stalled_ && (!pins.arvalid || pins.arid != last_.arid || pins.araddr != last_.araddr)) {
    TB_ERROR("memory port %d: AR changed or dropped while valid and not ready", index_);
  }
  (void)cycle;
}

void MemoryPort::Observe(uint64_t cycle, const AxiMasterPins& pins, bool in_reset) {
  cycle_ = cycle;
  if (in_reset) {
    if (pins.bready || pins.rready) TB_ERROR("memory port %d: bready or rready high during reset", index_);
    if (pins.awvalid || pins.wvalid || pins.arvalid) {
      TB_ERROR("memory port %d: AXI request during reset (arvalid %d, awvalid %d, wvalid %d)", index_, pins.arvalid,
               pins.awvalid, pins.wvalid);
    }
    last_aw_stalled_ = last_w_stalled_ = last_ar_stalled_ = false;
    return;
  }
  CheckStable(cycle, pins);

  // Read address
  if (pins.arvalid && drive_.arready) {
    uint64_t la = pins.araddr >> 6;
    if (pins.arlen != 0 || pins.arsize != 6 || pins.arburst != 1 || (pins.araddr & 63) != 0) {
      TB_ERROR("memory port %d: AR id %u addr %" PRIx64 " len %u size %u burst %u is not one aligned line", index_,
               pins.arid, pins.araddr, pins.arlen, pins.arsize, pins.arburst);
    }
    if (static_cast<int>(dmsc::PortOf(la, static_cast<uint32_t>(ports_))) != index_) {
      TB_ERROR("memory port %d: read of line %" PRIx64 " belongs to port %u", index_, la,
               dmsc::PortOf(la, static_cast<uint32_t>(ports_)));
    }
    if (writes_by_line_.count(la)) {
      TB_ERROR("memory port %d: read of line %" PRIx64 " issued while a write of it is outstanding", index_, la);
    }
    Read read{pins.arid, la, cycle, cycle + Latency(), dmsc::kAxiOkay, 0};
    if (inject_read_error && injected_reads) {
      read.error = inject_read_error(la);
      if (read.error != dmsc::kAxiOkay) read.serial = injected_reads->Add(la, index_, cycle);
    }
    reads_.push_back(read);
    ++stats.reads;
    if (on_accept) on_accept(la, false);
  }

  // Write address and data
  if (pins.awvalid && drive_.awready) {
    uint64_t la = pins.awaddr >> 6;
    if (pins.awlen != 0 || pins.awsize != 6 || pins.awburst != 1 || (pins.awaddr & 63) != 0) {
      TB_ERROR("memory port %d: AW id %u addr %" PRIx64 " is not one aligned line", index_, pins.awid, pins.awaddr);
    }
    if (static_cast<int>(dmsc::PortOf(la, static_cast<uint32_t>(ports_))) != index_) {
      TB_ERROR("memory port %d: write of line %" PRIx64 " belongs to port %u", index_, la,
               dmsc::PortOf(la, static_cast<uint32_t>(ports_)));
    }
    write_addresses_.push_back({pins.awid, la});
  }
  if (pins.wvalid && drive_.wready) {
    if (!pins.wlast) TB_ERROR("memory port %d: W beat without wlast on a single-beat burst", index_);
    WriteData data;
    std::memcpy(data.data, pins.wdata, 64);
    data.strobes = pins.wstrb;
    data.poison = pins.wuser;
    write_data_.push_back(data);
  }
  PairWrites(cycle);

  // Responses
  if (read_presented_ && pins.rready) {
    stats.read_latency_total += cycle - presented_read_.accept;
    if (presented_read_.error != dmsc::kAxiOkay) injected_reads->Returned(presented_read_.serial, cycle);
    read_presented_ = false;
  }
  if (write_presented_ && pins.bready) {
    auto line = writes_by_line_.find(presented_write_.la);
    if (line != writes_by_line_.end() && --line->second == 0) writes_by_line_.erase(line);
    if (drive_.bresp != dmsc::kAxiOkay && on_write_error) on_write_error(presented_write_.la, drive_.bresp);
    write_presented_ = false;
  }
  if (read_presented_ || !reads_.empty()) ++stats.busy_read_cycles;

  last_ = pins;
  last_aw_stalled_ = pins.awvalid && !drive_.awready;
  last_w_stalled_ = pins.wvalid && !drive_.wready;
  last_ar_stalled_ = pins.arvalid && !drive_.arready;
}

void MemoryPort::PairWrites(uint64_t cycle) {
  while (!write_addresses_.empty() && !write_data_.empty()) {
    WriteAddress address = write_addresses_.front();
    WriteData data = write_data_.front();
    write_addresses_.pop_front();
    write_data_.pop_front();
    if (writes_by_line_.count(address.la)) {
      TB_ERROR("memory port %d: second write of line %" PRIx64 " while one is outstanding", index_, address.la);
    }
    ++writes_by_line_[address.la];
    Write write{};
    write.id = address.id;
    write.la = address.la;
    write.ready = cycle + Latency();
    std::memcpy(write.data, data.data, 64);
    write.strobes = data.strobes;
    write.poison = data.poison;
    writes_.push_back(write);
    ++stats.writes;
    if (on_accept) on_accept(address.la, true);
  }
}

}  // namespace tb
