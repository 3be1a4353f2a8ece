#ifndef DMSC_TB_HOST_MODEL_H
#define DMSC_TB_HOST_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <queue>
#include <set>
#include <unordered_map>
#include <vector>

#include "common.h"
#include "config.h"
#include "messages.h"
#include "scoreboard.h"

namespace tb {

enum class LineState : uint8_t { kI, kSC, kUC, kUD };
const char* LineStateName(LineState state);

enum Channel { kSnoopChannel = 0, kResponseChannel = 1, kDataChannel = 2 };

struct HostSettings {
  int snoop_delay_min = 0;
  int snoop_delay_max = 0;
  int ack_delay_min = 0;
  int ack_delay_max = 0;
  int credit_delay_min = 0;
  int credit_delay_max = 0;
  int egress_credits[3] = {8, 8, 8};
  int snoop_data_delay_min = 0;
  int snoop_data_delay_max = 0;
  double send_stall = 0.0;
  double snoop_data_keep = 0.7;
  bool shuffle_beats = false;
  uint64_t starve_bound = 4000;
};

// What a host puts on its ingress channels and credit wires in one cycle.
struct HostDrive {
  bool req_valid = false;
  ReqMsg req;
  bool rsp_valid = false;
  RspInMsg rsp;
  bool dat_valid = false;
  DatInMsg dat;
  bool credit[3] = {false, false, false};
};

// What a host left behind when it stopped, as the home will find it at the fence.
struct Departure {
  std::vector<uint64_t> owned;                               // lines the removal poisons
  std::vector<uint64_t> owed_acks;                           // owned, the ReadOwn still owing its CompAck
  std::vector<uint64_t> pending_writes;                      // WriteNoSnoop sent and not yet granted
  std::vector<uint64_t> unsettled;                           // outcome depends on where the request was
  std::vector<uint64_t> open_owns;                           // ReadOwn sent, data not all received
  std::vector<uint64_t> dropped;                             // owned lines dropped silently in UC
  uint64_t cycle = 0;
};

struct HostStats {
  uint64_t issued[8] = {};
  uint64_t snoops = 0;
  uint64_t snoop_data = 0;
  uint64_t read_beats = 0;
  uint64_t cancels = 0;
  uint64_t stores = 0;
  uint64_t silent_drops = 0;
};

class HostModel {
 public:
  HostModel(int index, const BuildConfig& config, Scoreboard& scoreboard, uint64_t seed);

  // RESET
  void Reset();
  void Start(uint64_t cycle, uint64_t credit_delay = 0);

  // STIMULUS
  bool CanIssue(uint32_t op, uint64_t la) const;
  int Issue(uint32_t op, uint64_t la);
  int IssueWrite(uint64_t la, const uint8_t* bytes, uint64_t mask);
  int IssueIllegal(uint32_t opcode, uint64_t la);
  // A response that no request of this host asked for, sent when a credit allows.
  void SendStrayResponse(const RspInMsg& msg);
  bool Store(uint64_t la, const uint8_t* bytes);
  bool Drop(uint64_t la);
  LineState State(uint64_t la) const;
  bool Busy(uint64_t la) const { return blocking_.count(la) != 0; }
  bool WritebackPending(uint64_t la) const { return buffers_.count(la) != 0; }
  bool HasOutstandingRead(uint64_t la) const;
  bool HasActive(uint64_t la) const;
  bool Settled() const;
  int Outstanding() const { return outstanding_; }
  int Unsent() const { return static_cast<int>(request_queue_.size()); }
  bool Idle() const;
  bool Started() const { return started_; }
  bool Active(int rid) const { return rid >= 0 && requests_[rid & 255].active; }
  uint64_t SendCycle(int rid) const { return requests_[rid & 255].send_cycle; }
  uint64_t ResponseCycle(int rid) const { return requests_[rid & 255].first_response_cycle; }
  const LineValue* Copy(uint64_t la) const {
    auto line = lines_.find(la);
    return line == lines_.end() ? nullptr : &line->second.value;
  }
  int IngressCredits(int channel) const { return ingress_credits_[channel]; }
  int CreditsReceived(int channel) const { return credits_received_[channel]; }
  bool CreditsFull() const {
    return ingress_credits_[0] == config_.req_credits && ingress_credits_[1] == config_.rsp_credits &&
           ingress_credits_[2] == config_.dat_credits;
  }
  // Every initial credit has arrived since the host started, though it may have spent some.
  bool InitialCreditsReceived() const {
    return credits_received_[0] >= config_.req_credits && credits_received_[1] >= config_.rsp_credits &&
           credits_received_[2] >= config_.dat_credits;
  }
  void SetCycle(uint64_t cycle) { cycle_ = cycle; }
  std::vector<uint64_t> HeldLines() const;
  size_t HeldCount() const { return lines_.size(); }

  // CYCLE
  void Drive(uint64_t cycle, HostDrive* drive);
  void ObserveCredits(bool request, bool response, bool data);
  void ObserveSnoop(const SnpMsg& msg);
  void ObserveResponse(const RspOutMsg& msg);
  void ObserveData(const DatOutMsg& msg);
  void CheckProgress(uint64_t bound);
  std::string Describe() const;

  // HOST REMOVAL
  Departure Depart();
  void Fence(uint64_t cycle) { fence_cycle_ = cycle; }
  void Rejoin(uint64_t cycle);
  bool Departed() const { return departed_; }

  HostSettings settings;
  HostStats stats;
  std::function<void(int host, uint32_t rid)> on_complete;
  std::function<void(int host, const SnpMsg& msg)> on_snoop;
  // Both beats of a read as they arrived, poisoned words included
  std::function<void(int host, uint32_t op, uint64_t la, const LineValue& received)> on_read;

 private:
  struct Line {
    LineState state = LineState::kI;
    LineValue value;
  };
  struct Writeback {
    LineValue value;
    bool dirty = true;
  };
  struct Request {
    bool active = false;
    bool sent = false;
    bool responded = false;
    bool illegal = false;
    bool watchdog_reported = false;
    uint32_t op = 0;
    uint32_t opcode = 0;
    uint64_t la = 0;
    uint64_t issue_cycle = 0;
    uint64_t send_cycle = 0;
    uint64_t first_response_cycle = 0;
    uint32_t beats = 0;
    uint32_t home = 0;
    uint32_t grant = 0;
    LineValue expected;
    LineValue received;
    uint8_t write_bytes[64];
    uint64_t write_mask = 0;
    int write_beats_left = 0;
    uint64_t window = 0;  // ReadOnce values from acceptance on
  };
  struct PendingSnoop {
    SnpMsg msg;
    uint64_t due;
  };
  struct PendingResponse {
    RspInMsg msg;
    uint64_t ready;
    bool snoop_data;
    uint64_t la;
    LineValue value;
    int rid;
    bool owner = false;
    bool stray = false;
  };
  struct PendingData {
    DatInMsg msg;
    uint64_t ready;
    int rid;
    uint64_t la = 0;
  };

  int AllocateRid();
  void Retire(Request& request);
  void AnswerSnoop(const SnpMsg& msg);
  void SendSnoopData(uint32_t home, const LineValue& value);
  void QueueBeats(uint32_t home, uint32_t kind, const LineValue& value, uint64_t mask, int rid);
  void CompleteRead(Request& request);
  bool ServedByInjectedRead(const Request& request, const uint8_t* beat, const char* when);
  void ConsumeEgress(Channel channel, const char* what);
  int Delay(int low, int high) { return random_.Range(low, high); }
  void ObserveDeparted(int channel, const char* what);

  // Ownership bookkeeping around every change of what this host holds.
  std::pair<bool, bool> Holding(uint64_t la) const;
  void Reconcile(uint64_t la, std::pair<bool, bool> before);

  int index_;
  const BuildConfig& config_;
  Scoreboard& scoreboard_;
  Random random_;
  uint64_t cycle_ = 0;
  bool started_ = false;

  std::unordered_map<uint64_t, Line> lines_;
  std::unordered_map<uint64_t, Writeback> buffers_;
  std::unordered_map<uint64_t, uint32_t> blocking_;
  std::set<uint64_t> dropped_owned_;  // dropped silently in UC, still the named owner
  std::array<Request, 256> requests_;
  int outstanding_ = 0;
  uint32_t next_rid_ = 0;

  std::deque<uint32_t> request_queue_;
  std::deque<PendingSnoop> snoops_;
  std::vector<std::pair<uint64_t, uint32_t>> acks_;
  std::vector<PendingResponse> responses_;
  std::vector<PendingData> data_;

  int ingress_credits_[3] = {0, 0, 0};   // request, response, data
  int credits_received_[3] = {0, 0, 0};  // pulses since the host started
  int home_credits_[3] = {0, 0, 0};      // snoop, response, data held by the home
  using CreditQueue = std::priority_queue<uint64_t, std::vector<uint64_t>, std::greater<uint64_t>>;
  CreditQueue credit_returns_[3];
  int expect_beat1_rid_ = -1;

  // Removal
  bool departed_ = false;
  uint64_t fence_cycle_ = ~uint64_t{0};
  int departed_ingress_[3] = {0, 0, 0};
  int departed_home_[3] = {0, 0, 0};
};

}  // namespace tb

#endif
