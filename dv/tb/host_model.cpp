#include "host_model.h"

#include <algorithm>
#include <cinttypes>
#include <set>

namespace tb {

const char* LineStateName(LineState state) {
  static const char* const kNames[] = {"I", "SC", "UC", "UD"};
  return kNames[static_cast<int>(state)];
}

namespace {
bool IsRead(uint32_t op) { return op == dmsc::kReadShared || op == dmsc::kReadOwn || op == dmsc::kReadOnce; }
bool IsBlocking(uint32_t op) {
  return op == dmsc::kReadShared || op == dmsc::kReadOwn || op == dmsc::kWriteBack || op == dmsc::kCleanEvict;
}
const char* const kEgressNames[] = {"snoop", "response", "data"};
}  // namespace

HostModel::HostModel(int index, const BuildConfig& config, Scoreboard& scoreboard, uint64_t seed)
    : index_(index), config_(config), scoreboard_(scoreboard), random_(seed) {}

// RESET
void HostModel::Reset() {
  for (auto& line : lines_) {
    auto before = Holding(line.first);
    scoreboard_.ownership.Update(line.first, index_, before.first, before.second, false, false);
  }
  for (auto& buffer : buffers_) {
    if (buffer.second.dirty) scoreboard_.ownership.Update(buffer.first, index_, true, true, false, false);
  }
  lines_.clear();
  buffers_.clear();
  blocking_.clear();
  dropped_owned_.clear();
  for (Request& request : requests_) {
    if (request.window != 0) scoreboard_.model.CloseWindow(request.window);
    request = Request();
  }
  outstanding_ = 0;
  request_queue_.clear();
  snoops_.clear();
  acks_.clear();
  responses_.clear();
  data_.clear();
  for (int channel = 0; channel < 3; ++channel) {
    ingress_credits_[channel] = 0;
    credits_received_[channel] = 0;
    home_credits_[channel] = 0;
    credit_returns_[channel] = CreditQueue();
  }
  expect_beat1_rid_ = -1;
  started_ = false;
}

void HostModel::Start(uint64_t cycle, uint64_t credit_delay) {
  started_ = true;
  departed_ = false;
  fence_cycle_ = ~uint64_t{0};
  for (int channel = 0; channel < 3; ++channel) {
    for (int i = 0; i < settings.egress_credits[channel]; ++i) credit_returns_[channel].push(cycle + credit_delay);
  }
}

// OWNERSHIP
std::pair<bool, bool> HostModel::Holding(uint64_t la) const {
  bool held = false;
  bool writable = false;
  auto line = lines_.find(la);
  if (line != lines_.end() && line->second.state != LineState::kI) {
    held = true;
    writable = line->second.state == LineState::kUC || line->second.state == LineState::kUD;
  }
  auto buffer = buffers_.find(la);
  if (buffer != buffers_.end() && buffer->second.dirty) {
    held = true;
    writable = true;
  }
  return {held, writable};
}

void HostModel::Reconcile(uint64_t la, std::pair<bool, bool> before) {
  auto after = Holding(la);
  scoreboard_.ownership.Update(la, index_, before.first, before.second, after.first, after.second);
}

// STIMULUS
LineState HostModel::State(uint64_t la) const {
  auto line = lines_.find(la);
  return line == lines_.end() ? LineState::kI : line->second.state;
}

bool HostModel::HasOutstandingRead(uint64_t la) const {
  auto blocking = blocking_.find(la);
  return blocking != blocking_.end() && IsRead(requests_[blocking->second].op);
}

bool HostModel::HasActive(uint64_t la) const {
  for (const Request& request : requests_) {
    if (request.active && request.la == la) return true;
  }
  return false;
}

// No CleanEvict or WriteNoSnoop whose outcome at a fence would depend on where it waits.
bool HostModel::Settled() const {
  for (const Request& request : requests_) {
    if (!request.active || request.illegal) continue;
    if (request.op == dmsc::kCleanEvict) return false;
    if (request.op == dmsc::kWriteNoSnoop && !request.responded) return false;
    if (request.op == dmsc::kReadOwn && request.sent && request.beats != 3) return false;
  }
  return true;
}

bool HostModel::CanIssue(uint32_t op, uint64_t la) const {
  if (outstanding_ >= 250) return false;
  if (IsBlocking(op) && Busy(la)) return false;
  LineState state = State(la);
  switch (op) {
    case dmsc::kReadShared:
      return state == LineState::kI;
    case dmsc::kReadOwn:
      return state == LineState::kI || state == LineState::kSC;
    case dmsc::kReadOnce:
      return state == LineState::kI || state == LineState::kSC;
    case dmsc::kWriteNoSnoop:
      return true;
    case dmsc::kWriteBack:
      return state == LineState::kUD;
    case dmsc::kCleanEvict:
      return state == LineState::kSC || state == LineState::kUC;
    default:
      return false;
  }
}

int HostModel::AllocateRid() {
  for (int i = 0; i < 256; ++i) {
    uint32_t rid = (next_rid_ + i) & 255;
    if (!requests_[rid].active) {
      next_rid_ = (rid + 1 + static_cast<uint32_t>(random_.Below(4))) & 255;
      return static_cast<int>(rid);
    }
  }
  return -1;
}

int HostModel::Issue(uint32_t op, uint64_t la) {
  if (op == dmsc::kWriteNoSnoop) {
    uint8_t bytes[64];
    random_.Fill(bytes, 64);
    uint64_t mask = random_.Next();
    if (random_.Chance(0.25)) mask = ~uint64_t{0};
    return IssueWrite(la, bytes, mask);
  }
  if (!CanIssue(op, la)) return -1;
  int rid = AllocateRid();
  if (rid < 0) return -1;
  auto before = Holding(la);

  // Evictions leave the cache when they are issued.
  if (op == dmsc::kWriteBack) {
    Writeback& buffer = buffers_[la];
    buffer.value = lines_[la].value;
    buffer.dirty = true;
    lines_.erase(la);
  } else if (op == dmsc::kCleanEvict) {
    lines_.erase(la);
  }
  Reconcile(la, before);

  Request& request = requests_[rid];
  request = Request();
  request.active = true;
  request.op = op;
  request.opcode = op;
  request.la = la;
  request.issue_cycle = cycle_;
  if (IsBlocking(op)) blocking_[la] = static_cast<uint32_t>(rid);
  ++outstanding_;
  ++stats.issued[op];
  request_queue_.push_back(static_cast<uint32_t>(rid));
  return rid;
}

int HostModel::IssueWrite(uint64_t la, const uint8_t* bytes, uint64_t mask) {
  if (!CanIssue(dmsc::kWriteNoSnoop, la)) return -1;
  int rid = AllocateRid();
  if (rid < 0) return -1;
  Request& request = requests_[rid];
  request = Request();
  request.active = true;
  request.op = dmsc::kWriteNoSnoop;
  request.opcode = dmsc::kWriteNoSnoop;
  request.la = la;
  request.issue_cycle = cycle_;
  std::memcpy(request.write_bytes, bytes, 64);
  request.write_mask = mask;
  ++outstanding_;
  ++stats.issued[dmsc::kWriteNoSnoop];
  request_queue_.push_back(static_cast<uint32_t>(rid));
  return rid;
}

int HostModel::IssueIllegal(uint32_t opcode, uint64_t la) {
  int rid = AllocateRid();
  if (rid < 0) return -1;
  Request& request = requests_[rid];
  request = Request();
  request.active = true;
  request.illegal = true;
  request.op = opcode;
  request.opcode = opcode;
  request.la = la;
  request.issue_cycle = cycle_;
  ++outstanding_;
  request_queue_.push_back(static_cast<uint32_t>(rid));
  return rid;
}

void HostModel::SendStrayResponse(const RspInMsg& msg) {
  PendingResponse stray{};
  stray.msg = msg;
  stray.ready = cycle_;
  stray.rid = -1;
  stray.stray = true;
  responses_.push_back(stray);
}

bool HostModel::Store(uint64_t la, const uint8_t* bytes) {
  auto line = lines_.find(la);
  if (line == lines_.end()) return false;
  if (line->second.state != LineState::kUC && line->second.state != LineState::kUD) return false;
  if (line->second.value != scoreboard_.model.Value(la)) {
    TB_ERROR("host %d: unique copy of line %" PRIx64 " differs from the reference model before a store", index_,
             la);
  }
  auto before = Holding(la);
  std::memcpy(line->second.value.bytes, bytes, 64);
  line->second.value.poison = 0;
  line->second.state = LineState::kUD;
  Reconcile(la, before);
  scoreboard_.model.Store(la, line->second.value);
  ++stats.stores;
  return true;
}

bool HostModel::Drop(uint64_t la) {
  auto line = lines_.find(la);
  if (line == lines_.end()) return false;
  if (line->second.state == LineState::kUD) return false;
  auto before = Holding(la);
  if (line->second.state == LineState::kUC) dropped_owned_.insert(la);
  lines_.erase(line);
  Reconcile(la, before);
  ++stats.silent_drops;
  return true;
}

bool HostModel::Idle() const {
  return outstanding_ == 0 && snoops_.empty() && responses_.empty() && data_.empty() && acks_.empty();
}

std::vector<uint64_t> HostModel::HeldLines() const {
  std::vector<uint64_t> held;
  held.reserve(lines_.size());
  for (const auto& line : lines_) held.push_back(line.first);
  std::sort(held.begin(), held.end());
  return held;
}

void HostModel::Retire(Request& request) {
  if (!request.active) return;
  uint32_t rid = static_cast<uint32_t>(&request - requests_.data());
  auto blocking = blocking_.find(request.la);
  if (blocking != blocking_.end() && blocking->second == rid) blocking_.erase(blocking);
  if (request.window != 0) scoreboard_.model.CloseWindow(request.window);
  request.window = 0;
  request.active = false;
  --outstanding_;
  if (!request.illegal) {
    scoreboard_.Complete({index_, request.op, request.la, request.send_cycle, request.first_response_cycle, cycle_});
  }
  if (on_complete) on_complete(index_, rid);
}

// CYCLE
void HostModel::Drive(uint64_t cycle, HostDrive* drive) {
  cycle_ = cycle;
  *drive = HostDrive();
  if (!started_) return;

  // Snoop answers in arrival order
  while (!snoops_.empty() && snoops_.front().due <= cycle) {
    AnswerSnoop(snoops_.front().msg);
    snoops_.pop_front();
  }

  // CompAck after its delay
  for (size_t i = 0; i < acks_.size();) {
    if (acks_[i].first <= cycle) {
      Request& request = requests_[acks_[i].second];
      PendingResponse ack{};
      ack.msg.op = dmsc::kCompAck;
      ack.msg.home = request.home;
      ack.ready = cycle;
      ack.rid = static_cast<int>(acks_[i].second);
      responses_.push_back(ack);
      acks_.erase(acks_.begin() + i);
    } else {
      ++i;
    }
  }

  // Egress credit returns
  for (int channel = 0; channel < 3; ++channel) {
    if (!credit_returns_[channel].empty() && credit_returns_[channel].top() <= cycle) {
      credit_returns_[channel].pop();
      drive->credit[channel] = true;
      ++home_credits_[channel];
      if (home_credits_[channel] > config_.egress_credit_max) {
        TB_ERROR("host %d: testbench returned more %s credits than the specification's maximum", index_,
                 kEgressNames[channel]);
      }
    }
  }

  // Request channel
  if (!request_queue_.empty() && ingress_credits_[0] > 0 && !random_.Chance(settings.send_stall)) {
    Request& request = requests_[request_queue_.front()];
    request_queue_.pop_front();
    --ingress_credits_[0];
    request.sent = true;
    request.send_cycle = cycle;
    if (request.op == dmsc::kReadOnce && !request.illegal) request.window = scoreboard_.model.OpenWindow(request.la);
    drive->req_valid = true;
    drive->req.op = request.opcode;
    drive->req.rid = static_cast<uint32_t>(&request - requests_.data());
    drive->req.la = request.la;
  }

  // Response channel, oldest ready first
  if (ingress_credits_[1] > 0 && !random_.Chance(settings.send_stall)) {
    for (size_t i = 0; i < responses_.size(); ++i) {
      if (responses_[i].ready > cycle) continue;
      PendingResponse response = responses_[i];
      responses_.erase(responses_.begin() + i);
      --ingress_credits_[1];
      drive->rsp_valid = true;
      drive->rsp = response.msg;
      // The home stops naming a silent dropper as owner once its SnpResp or a new CompAck arrives.
      if (response.stray) {
        break;
      } else if (response.msg.op == dmsc::kCompAck) {
        dropped_owned_.erase(requests_[response.rid].la);
        Retire(requests_[response.rid]);
      } else {
        dropped_owned_.erase(response.la);
      }
      if (response.snoop_data) {
        QueueBeats(response.msg.home, dmsc::kKindSnoop, response.value, ~uint64_t{0}, -1);
        data_[data_.size() - 1].la = data_[data_.size() - 2].la = response.la;
      }
      break;
    }
  }

  // Data channel, oldest ready first
  if (ingress_credits_[2] > 0 && !random_.Chance(settings.send_stall)) {
    for (size_t i = 0; i < data_.size(); ++i) {
      if (data_[i].ready > cycle) continue;
      PendingData beat = data_[i];
      data_.erase(data_.begin() + i);
      --ingress_credits_[2];
      drive->dat_valid = true;
      drive->dat = beat.msg;
      if (beat.rid >= 0) {
        Request& request = requests_[beat.rid];
        if (--request.write_beats_left == 0) {
          if (request.op == dmsc::kWriteBack) {
            auto before = Holding(request.la);
            buffers_.erase(request.la);
            Reconcile(request.la, before);
          }
          Retire(request);
        }
      }
      break;
    }
  }
}

void HostModel::ObserveCredits(bool request, bool response, bool data) {
  const bool pulses[3] = {request, response, data};
  const int limits[3] = {config_.req_credits, config_.rsp_credits, config_.dat_credits};
  static const char* const kNames[] = {"request", "response", "data"};
  for (int channel = 0; channel < 3; ++channel) {
    if (!pulses[channel]) continue;
    if (departed_) {
      ObserveDeparted(3 + channel, kNames[channel]);
      continue;
    }
    if (!started_) {
      TB_ERROR("host %d: %s credit pulse before the host port left reset", index_, kNames[channel]);
      continue;
    }
    ++credits_received_[channel];
    if (++ingress_credits_[channel] > limits[channel]) {
      TB_ERROR("host %d: home returned more %s credits than its %d buffers", index_, kNames[channel],
               limits[channel]);
    }
  }
}

void HostModel::ConsumeEgress(Channel channel, const char* what) {
  if (home_credits_[channel] <= 0) {
    TB_ERROR("host %d: %s arrived on the %s channel without a credit", index_, what, kEgressNames[channel]);
    return;
  }
  --home_credits_[channel];
  credit_returns_[channel].push(cycle_ + 1 + Delay(settings.credit_delay_min, settings.credit_delay_max));
}

// SNOOPS
void HostModel::ObserveSnoop(const SnpMsg& msg) {
  if (departed_) return ObserveDeparted(kSnoopChannel, SnpOpName(msg.op));
  ConsumeEgress(kSnoopChannel, SnpOpName(msg.op));
  ++stats.snoops;
  if (on_snoop) on_snoop(index_, msg);
  uint64_t due = cycle_ + 1 + Delay(settings.snoop_delay_min, settings.snoop_delay_max);
  if (!snoops_.empty() && snoops_.back().due > due) due = snoops_.back().due;
  snoops_.push_back({msg, due});
}

void HostModel::AnswerSnoop(const SnpMsg& msg) {
  auto before = Holding(msg.la);
  PendingResponse response{};
  response.msg.op = dmsc::kSnpResp;
  response.msg.home = msg.home;
  response.ready = cycle_;
  response.la = msg.la;
  response.rid = -1;
  bool keep = msg.op == dmsc::kSnpData && random_.Chance(settings.snoop_data_keep);

  auto buffer = buffers_.find(msg.la);
  auto line = lines_.find(msg.la);
  response.owner = before.second;
  if (buffer != buffers_.end() && buffer->second.dirty) {
    response.msg.data = true;
    response.snoop_data = true;
    response.value = buffer->second.value;
    buffer->second.dirty = false;
  } else if (line != lines_.end()) {
    if (line->second.state == LineState::kUD) {
      response.msg.data = true;
      response.snoop_data = true;
      response.value = line->second.value;
    }
    if (keep) {
      line->second.state = LineState::kSC;
      response.msg.shared = true;
    } else {
      lines_.erase(line);
    }
  }
  if (response.snoop_data) ++stats.snoop_data;
  Reconcile(msg.la, before);
  responses_.push_back(response);
}

void HostModel::QueueBeats(uint32_t home, uint32_t kind, const LineValue& value, uint64_t mask, int rid) {
  uint64_t ready = cycle_ + static_cast<uint64_t>(Delay(settings.snoop_data_delay_min, settings.snoop_data_delay_max));
  PendingData beats[2];
  for (int beat = 0; beat < 2; ++beat) {
    beats[beat].msg.home = home;
    beats[beat].msg.beat = static_cast<uint32_t>(beat);
    beats[beat].msg.kind = kind;
    beats[beat].msg.poison = (value.poison >> (4 * beat)) & 0xf;
    beats[beat].msg.mask = static_cast<uint32_t>(mask >> (32 * beat));
    std::memcpy(beats[beat].msg.data, value.bytes + 32 * beat, 32);
    beats[beat].ready = ready;
    beats[beat].rid = rid;
  }
  bool swap = settings.shuffle_beats && random_.Chance(0.5);
  data_.push_back(beats[swap ? 1 : 0]);
  data_.push_back(beats[swap ? 0 : 1]);
}

// RESPONSES
void HostModel::ObserveResponse(const RspOutMsg& msg) {
  if (departed_) return ObserveDeparted(kResponseChannel, RspOutOpName(msg.op));
  ConsumeEgress(kResponseChannel, RspOutOpName(msg.op));
  Request& request = requests_[msg.rid & 255];
  if (!request.active || !request.sent || request.responded) {
    TB_ERROR("host %d: unexpected %s for rid %u (no request waiting for a response)", index_,
             RspOutOpName(msg.op), msg.rid);
    return;
  }
  if (request.illegal) {
    if (msg.op != dmsc::kError) {
      TB_ERROR("host %d: illegal opcode %u got %s, expected Error", index_, request.opcode, RspOutOpName(msg.op));
    }
    request.responded = true;
    Retire(request);
    return;
  }

  uint64_t la = request.la;
  bool legal = (msg.op == dmsc::kWriteGrant &&
                (request.op == dmsc::kWriteNoSnoop || request.op == dmsc::kWriteBack)) ||
               (msg.op == dmsc::kWbCancel && request.op == dmsc::kWriteBack) ||
               (msg.op == dmsc::kComp && request.op == dmsc::kCleanEvict);
  if (!legal) {
    TB_ERROR("host %d: %s for %s rid %u line %" PRIx64, index_, RspOutOpName(msg.op), ReqOpName(request.op), msg.rid,
             la);
    return;
  }
  request.responded = true;
  request.first_response_cycle = cycle_;
  request.home = msg.home;
  scoreboard_.model.Order(la, index_, request.op, RspOutOpName(msg.op), cycle_);

  if (msg.op == dmsc::kWriteGrant && request.op == dmsc::kWriteNoSnoop) {
    if (scoreboard_.ownership.HolderCount(la) != 0) {
      TB_ERROR("host %d: WriteGrant for WriteNoSnoop of line %" PRIx64 " while a host still holds it: %s", index_, la,
               scoreboard_.ownership.Holders(la).c_str());
    }
    scoreboard_.model.WriteMasked(la, request.write_bytes, request.write_mask, 0);
    LineValue value;
    std::memcpy(value.bytes, request.write_bytes, 64);
    value.poison = 0;
    request.write_beats_left = 2;
    QueueBeats(msg.home, dmsc::kKindWrite, value, request.write_mask, static_cast<int>(msg.rid));
  } else if (msg.op == dmsc::kWriteGrant) {
    auto buffer = buffers_.find(la);
    if (buffer == buffers_.end() || !buffer->second.dirty) {
      TB_ERROR("host %d: WriteGrant for WriteBack of line %" PRIx64
               " after its data went to a snoop (expected WbCancel); order %s",
               index_, la, scoreboard_.model.History(la, 6).c_str());
      request.write_beats_left = 2;
      LineValue stale = buffer == buffers_.end() ? scoreboard_.model.Value(la) : buffer->second.value;
      QueueBeats(msg.home, dmsc::kKindWrite, stale, ~uint64_t{0}, static_cast<int>(msg.rid));
      return;
    }
    if (buffer->second.value != scoreboard_.model.Value(la)) {
      TB_ERROR("host %d: dirty line %" PRIx64 " differs from the reference model at WriteGrant", index_, la);
    }
    request.write_beats_left = 2;
    QueueBeats(msg.home, dmsc::kKindWrite, buffer->second.value, ~uint64_t{0}, static_cast<int>(msg.rid));
  } else if (msg.op == dmsc::kWbCancel) {
    ++stats.cancels;
    auto buffer = buffers_.find(la);
    if (buffer != buffers_.end() && buffer->second.dirty) {
      TB_ERROR("host %d: WbCancel for line %" PRIx64 " while the host still holds its dirty data; order %s", index_,
               la, scoreboard_.model.History(la, 6).c_str());
    }
    auto before = Holding(la);
    buffers_.erase(la);
    Reconcile(la, before);
    Retire(request);
  } else {
    Retire(request);
  }
}

// READ DATA
void HostModel::ObserveData(const DatOutMsg& msg) {
  if (departed_) return ObserveDeparted(kDataChannel, "read data");
  ConsumeEgress(kDataChannel, "read data");
  ++stats.read_beats;
  ++scoreboard_.read_beats;
  Request& request = requests_[msg.rid & 255];
  if (expect_beat1_rid_ >= 0 && (static_cast<int>(msg.rid) != expect_beat1_rid_ || msg.beat != 1)) {
    TB_ERROR("host %d: data beat %u of rid %u arrived between beats 0 and 1 of rid %d", index_, msg.beat, msg.rid,
             expect_beat1_rid_);
  }
  if (!request.active || !request.sent || !IsRead(request.op) || request.illegal) {
    TB_ERROR("host %d: unexpected read data beat %u for rid %u", index_, msg.beat, msg.rid);
    expect_beat1_rid_ = -1;
    return;
  }
  uint64_t la = request.la;

  if (msg.beat == 0) {
    if (request.beats & 1) TB_ERROR("host %d: second beat 0 for rid %u", index_, msg.rid);
    static const uint32_t kGrants[] = {dmsc::kGrantSC, dmsc::kGrantUC, dmsc::kGrantI};
    if (msg.state != kGrants[request.op]) {
      TB_ERROR("host %d: %s rid %u line %" PRIx64 " granted state %u", index_, ReqOpName(request.op), msg.rid, la,
               msg.state);
    }
    request.responded = true;
    request.first_response_cycle = cycle_;
    request.home = msg.home;
    request.grant = msg.state;
    scoreboard_.model.Order(la, index_, request.op, "data", cycle_);
    request.expected = scoreboard_.model.Value(la);

    // A read served by a read that memory answered with an injected error gets every word
    // poisoned, whatever the line holds.
    if (request.op != dmsc::kReadOnce && msg.poison == 0xf && (request.expected.poison & 0xf) != 0xf &&
        ServedByInjectedRead(request, msg.data, "beat 0")) {
      request.expected.poison = 0xff;
    } else {
      scoreboard_.model.SettlePoison(la, msg.poison);
      request.expected = scoreboard_.model.Value(la);
    }
    expect_beat1_rid_ = static_cast<int>(msg.rid);
  } else {
    if (!(request.beats & 1)) TB_ERROR("host %d: beat 1 before beat 0 for rid %u", index_, msg.rid);
    if (request.beats & 2) TB_ERROR("host %d: second beat 1 for rid %u", index_, msg.rid);
    if (msg.home != request.home) TB_ERROR("host %d: beats of rid %u carry different home IDs", index_, msg.rid);
    expect_beat1_rid_ = -1;
  }
  request.beats |= 1u << msg.beat;
  std::memcpy(request.received.bytes + 32 * msg.beat, msg.data, 32);
  request.received.poison = static_cast<uint8_t>((request.received.poison & ~(0xfu << (4 * msg.beat))) |
                                                 (msg.poison << (4 * msg.beat)));

  // A ReadOnce is checked whole against its read window when its last beat arrives.
  std::string difference;
  if (request.op != dmsc::kReadOnce &&
      !scoreboard_.model.Compare(la, request.expected, static_cast<int>(msg.beat), msg.data, msg.poison,
                                 &difference)) {
    TB_ERROR("host %d: %s rid %u returned stale or wrong data, %s; order %s", index_, ReqOpName(request.op), msg.rid,
             difference.c_str(), scoreboard_.model.History(la, 8).c_str());
  }
  if (request.beats == 3) CompleteRead(request);
}

void HostModel::CompleteRead(Request& request) {
  ++scoreboard_.reads_checked;
  uint64_t la = request.la;
  uint32_t rid = static_cast<uint32_t>(&request - requests_.data());
  if (on_read) on_read(index_, request.op, la, request.received);
  if (request.op == dmsc::kReadOnce) {
    std::string difference;
    bool injected = request.received.poison == 0xff && ServedByInjectedRead(request, request.received.bytes, "ReadOnce");
    if (!injected && !scoreboard_.model.MatchesWindow(request.window, request.received, &difference)) {
      TB_ERROR("host %d: ReadOnce rid %u returned stale or wrong data, %s; order %s", index_, rid,
               difference.c_str(), scoreboard_.model.History(la, 8).c_str());
    }
    Retire(request);
    return;
  }
  auto before = Holding(la);
  Line& line = lines_[la];
  line.state = request.op == dmsc::kReadOwn ? LineState::kUC : LineState::kSC;

  // Poisoned words carry no defined data, so the copy takes the model's bytes for them.
  line.value = request.received;
  for (int word = 0; word < 8; ++word) {
    if ((request.received.poison >> word) & 1) {
      std::memcpy(line.value.bytes + 8 * word, request.expected.bytes + 8 * word, 8);
    }
  }
  Reconcile(la, before);
  acks_.push_back({cycle_ + static_cast<uint64_t>(Delay(settings.ack_delay_min, settings.ack_delay_max)), rid});
}

// The marker must name a read of this line whose R beat the block took before this beat arrived.
bool HostModel::ServedByInjectedRead(const Request& request, const uint8_t* beat, const char* when) {
  uint64_t serial = 0;
  const InjectedReads::Read* read = scoreboard_.injected_reads.Find(beat, &serial);
  if (read == nullptr) return false;
  uint32_t rid = static_cast<uint32_t>(&request - requests_.data());
  const char* fault = read->la != request.la ? "a read of another line"
                      : read->returned == 0  ? "not yet returned"
                      : read->returned >= cycle_ ? "returned in this cycle or later"
                                                 : nullptr;
  if (fault != nullptr) {
    TB_ERROR("host %d: %s rid %u line %" PRIx64 " %s carries the data of injected read %" PRIu64 " of line %" PRIx64
             " on port %d, accepted in cycle %" PRIu64 ", %s",
             index_, ReqOpName(request.op), rid, request.la, when, serial, read->la, read->port, read->accept, fault);
    return false;
  }
  ++scoreboard_.injected_reads.served;
  if (Report::Get().Verbose()) {
    TB_INFO("host %d: %s rid %u line %" PRIx64 " served by injected read %" PRIu64 " (port %d, accepted %" PRIu64
            ", returned %" PRIu64 ")",
            index_, ReqOpName(request.op), rid, request.la, serial, read->port, read->accept, read->returned);
  }
  return true;
}

// PROGRESS
void HostModel::CheckProgress(uint64_t bound) {
  for (Request& request : requests_) {
    if (!request.active || request.watchdog_reported) continue;
    uint64_t start = request.sent ? request.send_cycle : request.issue_cycle;
    if (cycle_ - start > bound) {
      request.watchdog_reported = true;
      TB_ERROR("host %d: watchdog, %s rid %u line %" PRIx64 " %s for %" PRIu64 " cycles (beats %u, responded %d)",
               index_, ReqOpName(request.opcode), static_cast<uint32_t>(&request - requests_.data()), request.la,
               request.sent ? "outstanding" : "unsent, no request credit", cycle_ - start, request.beats,
               request.responded);
    }
  }
  for (const PendingResponse& response : responses_) {
    if (response.ready < cycle_ && cycle_ - response.ready > settings.starve_bound) {
      TB_ERROR("host %d: %s waited %" PRIu64 " cycles for a response credit", index_,
               response.msg.op == dmsc::kCompAck ? "CompAck" : "SnpResp", cycle_ - response.ready);
      responses_.clear();
      break;
    }
  }
  for (const PendingData& beat : data_) {
    if (beat.ready < cycle_ && cycle_ - beat.ready > settings.starve_bound) {
      TB_ERROR("host %d: %s data waited %" PRIu64 " cycles for a data credit", index_,
               beat.msg.kind ? "snoop" : "write", cycle_ - beat.ready);
      data_.clear();
      break;
    }
  }
}

std::string HostModel::Describe() const {
  char text[192];
  std::snprintf(text, sizeof text,
                "host %d: outstanding %d, queued req %zu rsp %zu dat %zu, snoops waiting %zu, credits in %d/%d/%d, "
                "home holds %d/%d/%d",
                index_, outstanding_, request_queue_.size(), responses_.size(), data_.size(), snoops_.size(),
                ingress_credits_[0], ingress_credits_[1], ingress_credits_[2], home_credits_[0], home_credits_[1],
                home_credits_[2]);
  return text;
}

// HOST REMOVAL
Departure HostModel::Depart() {
  Departure departure;
  departure.cycle = cycle_;
  std::set<uint64_t> owned;
  std::set<uint64_t> unsettled;

  // Unique lines, those whose ReadOwn still owes its CompAck included, since the host may
  // have written them. A line this host dropped silently in UC still names it as owner,
  // whatever it asked since.
  owned.insert(dropped_owned_.begin(), dropped_owned_.end());
  departure.dropped.assign(dropped_owned_.begin(), dropped_owned_.end());
  for (const auto& line : lines_) {
    if (line.second.state != LineState::kUC && line.second.state != LineState::kUD) continue;
    owned.insert(line.first);
    auto blocking = blocking_.find(line.first);
    if (blocking != blocking_.end() && requests_[blocking->second].op == dmsc::kReadOwn) {
      departure.owed_acks.push_back(line.first);
    }
  }

  // Dirty data the home will never receive
  for (const auto& buffer : buffers_) {
    if (buffer.second.dirty) owned.insert(buffer.first);
  }
  for (const PendingResponse& response : responses_) {
    if (response.msg.op == dmsc::kSnpResp && response.owner) owned.insert(response.la);
  }
  for (const PendingData& beat : data_) {
    owned.insert(beat.rid >= 0 ? requests_[beat.rid].la : beat.la);
  }

  // Requests whose effect depends on how far they got
  for (const Request& request : requests_) {
    if (!request.active || request.illegal) continue;
    if (request.op == dmsc::kWriteNoSnoop && request.sent && !request.responded) {
      departure.pending_writes.push_back(request.la);
    } else if (request.op == dmsc::kCleanEvict) {
      unsettled.insert(request.la);
    } else if (request.op == dmsc::kReadOwn && request.sent && request.beats != 3) {
      departure.open_owns.push_back(request.la);
    }
  }
  departure.owned.assign(owned.begin(), owned.end());
  departure.unsettled.assign(unsettled.begin(), unsettled.end());

  // The host is gone: it keeps nothing and answers nothing from here on.
  int ingress[3];
  for (int channel = 0; channel < 3; ++channel) {
    ingress[channel] = ingress_credits_[channel];
    departed_home_[channel] = home_credits_[channel];
  }
  Reset();
  for (int channel = 0; channel < 3; ++channel) departed_ingress_[channel] = ingress[channel];
  departed_ = true;
  fence_cycle_ = ~uint64_t{0};
  return departure;
}

void HostModel::Rejoin(uint64_t cycle) {
  Reset();
  Start(cycle);
}

// Until the fence the home may still spend the credits the host left it and return
// ingress credits. After it the port sends nothing to the host.
void HostModel::ObserveDeparted(int channel, const char* what) {
  static const char* const kNames[] = {"snoop", "response", "data", "request credit", "response credit",
                                       "data credit"};
  if (cycle_ >= fence_cycle_) {
    TB_ERROR("host %d: %s on the %s wire %" PRIu64 " cycles after the host was fenced", index_, what, kNames[channel],
             cycle_ - fence_cycle_);
    return;
  }
  if (channel < 3) {
    if (--departed_home_[channel] < 0) {
      TB_ERROR("host %d: %s sent to the departed host without a credit", index_, what);
    }
    return;
  }
  const int limits[3] = {config_.req_credits, config_.rsp_credits, config_.dat_credits};
  if (++departed_ingress_[channel - 3] > limits[channel - 3]) {
    TB_ERROR("host %d: more %s pulses than the host's buffers after it departed", index_, kNames[channel]);
  }
}

}  // namespace tb
