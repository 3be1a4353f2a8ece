#ifndef DMSC_TB_MEMORY_MODEL_H
#define DMSC_TB_MEMORY_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <unordered_map>
#include <vector>

#include "common.h"

namespace tb {

// AXI PINS OF ONE PORT
struct AxiMasterPins {
  bool awvalid = false;
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint32_t awlen = 0;
  uint32_t awsize = 0;
  uint32_t awburst = 0;
  bool wvalid = false;
  uint8_t wdata[64] = {};
  uint64_t wstrb = 0;
  bool wlast = false;
  uint32_t wuser = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint32_t arlen = 0;
  uint32_t arsize = 0;
  uint32_t arburst = 0;
  bool rready = false;
};

struct AxiSlavePins {
  bool awready = false;
  bool wready = false;
  bool arready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;
  bool rvalid = false;
  uint32_t rid = 0;
  uint32_t rresp = 0;
  bool rlast = false;
  uint8_t rdata[64] = {};
  uint32_t ruser = 0;
};

struct MemorySettings {
  int latency = 40;
  int jitter = 0;
  double load_cycles = 0.0;  // extra latency per request already in flight on the port
  double awready = 1.0;
  double wready = 1.0;
  double arready = 1.0;
  int max_reads = 256;
  int max_writes = 256;
};

// Contents of memory, shared by every port.
class MemoryStore {
 public:
  explicit MemoryStore(uint64_t seed) : seed_(seed) {}
  LineValue Read(uint64_t la) const;
  void Write(uint64_t la, const uint8_t* data, uint64_t strobes, uint32_t poison);

 private:
  uint64_t seed_;
  std::unordered_map<uint64_t, LineValue> lines_;
};

// Reads answered with an injected error, one entry per read. Memory returns a marker that
// names the read in place of the line's data, so the poisoned line that a host receives tells
// which AXI read served it.
class InjectedReads {
 public:
  struct Read {
    uint64_t la;
    int port;
    uint64_t accept;
    uint64_t returned;  // zero until the R beat is taken
  };

  uint64_t Add(uint64_t la, int port, uint64_t cycle);
  void Returned(uint64_t serial, uint64_t cycle);
  void Marker(uint64_t serial, uint8_t* bytes) const;

  // The read whose marker begins the beat, or null
  const Read* Find(const uint8_t* beat, uint64_t* serial = nullptr) const;
  size_t Count() const { return reads_.size(); }
  bool InFlight(uint64_t la) const;
  uint64_t served = 0;  // host reads tied to one of these reads

 private:
  std::vector<Read> reads_;
};

struct MemoryStats {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_latency_total = 0;
  uint64_t busy_read_cycles = 0;
};

// One DDR5 controller behind one AXI port.
class MemoryPort {
 public:
  MemoryPort(int index, int ports, MemoryStore& store, uint64_t seed);

  void Drive(uint64_t cycle, AxiSlavePins* pins);
  void Observe(uint64_t cycle, const AxiMasterPins& pins, bool in_reset);
  void BlockReset();
  bool Idle() const;
  size_t InFlight() const { return reads_.size() + writes_.size(); }
  size_t ReadsInFlight() const { return reads_.size() + (read_presented_ ? 1 : 0); }
  // Valid without ready on a channel in the last cycle observed
  bool ReadAddressWaiting() const { return last_ar_stalled_; }
  bool WriteAddressWaiting() const { return last_aw_stalled_; }
  bool WriteDataWaiting() const { return last_w_stalled_; }

  MemorySettings settings;
  MemoryStats stats;
  std::unordered_map<uint64_t, uint32_t> read_errors;   // line address to RRESP
  std::unordered_map<uint64_t, uint32_t> write_errors;  // line address to BRESP
  std::function<void(uint64_t la, uint32_t resp)> on_write_error;
  std::function<void(uint64_t la, bool write)> on_accept;

  // Asked at each read's acceptance for an RRESP of that read alone
  std::function<uint32_t(uint64_t la)> inject_read_error;
  InjectedReads* injected_reads = nullptr;

 private:
  struct Read {
    uint32_t id;
    uint64_t la;
    uint64_t accept;
    uint64_t ready;
    uint32_t error;
    uint64_t serial;
  };
  struct Write {
    uint32_t id;
    uint64_t la;
    uint64_t ready;
    bool applied;
    uint8_t data[64];
    uint64_t strobes;
    uint32_t poison;
  };
  struct WriteAddress {
    uint32_t id;
    uint64_t la;
  };
  struct WriteData {
    uint8_t data[64];
    uint64_t strobes;
    uint32_t poison;
  };

  // AXI IDs already passed in one scan, as a bitmap since the ports' IDs are 8 bits wide
  struct IdSet {
    uint64_t words[4] = {0, 0, 0, 0};
    bool Insert(uint32_t id) {
      uint64_t bit = uint64_t{1} << (id & 63);
      uint64_t& word = words[(id >> 6) & 3];
      bool fresh = (word & bit) == 0;
      word |= bit;
      return fresh;
    }
  };

  uint64_t Latency();
  void CheckStable(uint64_t cycle, const AxiMasterPins& pins);
  void PairWrites(uint64_t cycle);
  void Complete(Write& write);

  int index_;
  int ports_;
  MemoryStore& store_;
  Random random_;
  uint64_t cycle_ = 0;

  std::vector<Read> reads_;
  std::vector<Write> writes_;
  std::deque<WriteAddress> write_addresses_;
  std::deque<WriteData> write_data_;
  std::unordered_map<uint64_t, int> writes_by_line_;
  std::vector<size_t> eligible_;

  AxiSlavePins drive_;
  bool read_presented_ = false;
  Read presented_read_{};
  bool write_presented_ = false;
  Write presented_write_{};
  AxiMasterPins last_;
  bool last_aw_stalled_ = false;
  bool last_w_stalled_ = false;
  bool last_ar_stalled_ = false;
};

}  // namespace tb

#endif
