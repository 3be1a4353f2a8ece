#include "environment.h"

#include <cinttypes>

#include "Vdmsc_top.h"
#include "verilated.h"

namespace tb {

namespace {
uint64_t MemorySeed(uint64_t seed) { return seed * 0x2545f4914f6cdd1dull + 0x1234567; }
}  // namespace

Environment::Environment(const Options& options_in)
    : options(options_in),
      scoreboard(config, MemorySeed(options_in.seed)),
      store(MemorySeed(options_in.seed)),
      random(options_in.seed ^ 0x5bd1e995) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<const char*> arguments;
  arguments.push_back("dmsc_tb");
  for (const std::string& argument : options.simulator_arguments) arguments.push_back(argument.c_str());
  context_->commandArgs(static_cast<int>(arguments.size()), arguments.data());
  top_ = std::make_unique<Vdmsc_top>(context_.get(), "top");

  for (int host = 0; host < config.hosts; ++host) {
    hosts_.push_back(std::make_unique<HostModel>(host, config, scoreboard, options.seed * 977 + host));
  }
  for (int port = 0; port < config.mem_ports; ++port) {
    ports_.push_back(std::make_unique<MemoryPort>(port, config.mem_ports, store, options.seed * 131 + port));
    ports_.back()->injected_reads = &scoreboard.injected_reads;
  }
  apb.on_write = [this](uint32_t address, uint32_t data, uint32_t strobe) {
    scoreboard.classes.Write(address, data, strobe);
  };
  top_->clk = 0;
  top_->rst = 1;
  top_->eval();
}

Environment::~Environment() { top_->final(); }

// ADDRESSES
int Environment::SliceOf(uint64_t la) const {
  return static_cast<int>(dmsc::SliceOf(la, static_cast<uint32_t>(config.slices)));
}

int Environment::PortOf(uint64_t la) const {
  return static_cast<int>(dmsc::PortOf(la, static_cast<uint32_t>(config.mem_ports)));
}

uint64_t Environment::CacheSet(uint64_t la) const {
  return dmsc::SetOf(la, static_cast<uint32_t>(config.slices), static_cast<uint32_t>(config.cache_sets));
}

uint64_t Environment::DirectorySet(uint64_t la) const {
  return dmsc::SetOf(la, static_cast<uint32_t>(config.slices), static_cast<uint32_t>(config.dir_sets));
}

std::vector<uint64_t> Environment::SameCacheSet(uint64_t la, int count) const {
  return SameSet(la, config.cache_sets, count);
}

std::vector<uint64_t> Environment::SameDirectorySet(uint64_t la, int count) const {
  return SameSet(la, config.dir_sets, count);
}

// Lines of la's slice in la's set: each step up the bits above the set tries every value of the
// slice bits below it.
std::vector<uint64_t> Environment::SameSet(uint64_t la, int sets, int count) const {
  std::vector<uint64_t> lines;
  int slice = SliceOf(la);
  int low_bits = dmsc::SliceBits(static_cast<uint32_t>(config.slices));
  uint64_t low_mask = (1ull << low_bits) - 1;
  uint64_t step = static_cast<uint64_t>(sets) << low_bits;
  for (uint64_t k = 1; static_cast<int>(lines.size()) < count && k < (1u << 20); ++k) {
    uint64_t upper = (la + k * step) & ~low_mask;
    for (uint64_t low = 0; low <= low_mask && static_cast<int>(lines.size()) < count; ++low) {
      uint64_t candidate = upper | ((la + low) & low_mask);
      if (SliceOf(candidate) == slice) lines.push_back(candidate);
    }
  }
  return lines;
}

// SETTINGS
void Environment::SetBackpressure(Random& chooser) {
  for (auto& host : hosts_) {
    HostSettings& settings = host->settings;
    settings.snoop_delay_min = 0;
    settings.snoop_delay_max = chooser.Range(0, 40);
    settings.ack_delay_max = chooser.Range(0, 30);
    settings.credit_delay_max = chooser.Range(0, 12);
    settings.snoop_data_delay_max = chooser.Range(0, 6);
    for (int channel = 0; channel < 3; ++channel) settings.egress_credits[channel] = chooser.Range(2, 6);
    settings.send_stall = 0.2;
    settings.shuffle_beats = true;
  }
  for (auto& port : ports_) {
    MemorySettings& settings = port->settings;
    settings.latency = chooser.Range(30, 60);
    settings.jitter = chooser.Range(0, 120);
    settings.load_cycles = 0.5;
    settings.awready = 0.6;
    settings.wready = 0.6;
    settings.arready = 0.6;
  }
}

void Environment::SetUnloaded() {
  for (auto& host : hosts_) host->settings = HostSettings();
  for (auto& port : ports_) port->settings = MemorySettings();
}

// HOST SIGNALS
void Environment::Trace(int index, const HostDrive& drive) const {
  if (drive.req_valid) {
    TB_INFO("host %d -> %s rid %u line %" PRIx64, index, ReqOpName(drive.req.op), drive.req.rid, drive.req.la);
  }
  if (drive.rsp_valid) {
    TB_INFO("host %d -> %s home %03x shared %d data %d", index, drive.rsp.op == dmsc::kCompAck ? "CompAck" : "SnpResp",
            drive.rsp.home, drive.rsp.shared, drive.rsp.data);
  }
  if (drive.dat_valid) {
    TB_INFO("host %d -> %s data home %03x beat %u mask %08x", index, drive.dat.kind ? "snoop" : "write", drive.dat.home,
            drive.dat.beat, drive.dat.mask);
  }
}

void Environment::DriveHosts() {
  Vdmsc_top& top = *top_;
  for (int index = 0; index < Hosts(); ++index) {
    HostDrive drive;
    hosts_[index]->Drive(cycle_, &drive);
    if (on_drive) on_drive(index, &drive);
    SetBit(top.s_req_valid, index, drive.req_valid);
    SetBit(top.s_rsp_valid, index, drive.rsp_valid);
    SetBit(top.s_dat_valid, index, drive.dat_valid);
    SetBit(top.m_snp_credit, index, drive.credit[kSnoopChannel]);
    SetBit(top.m_rsp_credit, index, drive.credit[kResponseChannel]);
    SetBit(top.m_dat_credit, index, drive.credit[kDataChannel]);

    // Idle message buses carry junk so that a message taken without valid shows up.
    if (options.verbose) Trace(index, drive);
    if (drive.req_valid) {
      Encode(top.s_req_msg, index, drive.req);
      if (on_request && !in_reset_) on_request(index, drive.req);
    } else if (scramble_idle) {
      SetBits(top.s_req_msg, index * dmsc::kReqWidth, dmsc::kReqWidth, random.Next());
    }
    if (drive.rsp_valid) {
      Encode(top.s_rsp_msg, index, drive.rsp);
    } else if (scramble_idle) {
      SetBits(top.s_rsp_msg, index * dmsc::kRspInWidth, dmsc::kRspInWidth, random.Next());
    }
    if (drive.dat_valid) {
      Encode(top.s_dat_msg, index, drive.dat);
    } else if (scramble_idle && (cycle_ & 7) == static_cast<uint64_t>(index & 7)) {
      SetBits(top.s_dat_msg, index * dmsc::kDatInWidth, 50, random.Next());
    }
  }
}

void Environment::ObserveHosts() {
  Vdmsc_top& top = *top_;
  for (int index = 0; index < Hosts(); ++index) {
    HostModel& host = *hosts_[index];
    bool request_credit = GetBit(top.s_req_credit, index);
    bool response_credit = GetBit(top.s_rsp_credit, index);
    bool data_credit = GetBit(top.s_dat_credit, index);
    bool snoop = GetBit(top.m_snp_valid, index);
    bool response = GetBit(top.m_rsp_valid, index);
    bool data = GetBit(top.m_dat_valid, index);
    if (in_reset_) {
      bool first = cycle_ == reset_start_;
      bool egress = snoop || response || data;
      if (ResetCycleChecked() && (request_credit || response_credit || data_credit || (!first && egress))) {
        TB_ERROR("host port %d: %s during reset%s", index, first ? "credit pulse" : "credit or egress message",
                 first ? ", in the cycle in which rst rose" : "");
      }
      continue;
    }
    if (request_credit || response_credit || data_credit) {
      if (options.verbose && host.CreditsFull() == false && cycle_ > reset_start_ + 2) {
        TB_INFO("host %d <- credit%s%s%s", index, request_credit ? " req" : "", response_credit ? " rsp" : "",
                data_credit ? " dat" : "");
      }
      host.ObserveCredits(request_credit, response_credit, data_credit);
    }
    if (snoop) {
      SnpMsg msg = DecodeSnp(top.m_snp_msg, index);
      if (options.verbose) TB_INFO("host %d <- %s home %03x line %" PRIx64, index, SnpOpName(msg.op), msg.home, msg.la);
      host.ObserveSnoop(msg);
    }
    if (response) {
      RspOutMsg msg = DecodeRsp(top.m_rsp_msg, index);
      if (options.verbose) TB_INFO("host %d <- %s rid %u home %03x", index, RspOutOpName(msg.op), msg.rid, msg.home);
      host.ObserveResponse(msg);
    }
    if (data) {
      DatOutMsg msg = DecodeDat(top.m_dat_msg, index);
      if (options.verbose) {
        TB_INFO("host %d <- data rid %u home %03x beat %u state %u poison %x", index, msg.rid, msg.home, msg.beat,
                msg.state, msg.poison);
      }
      host.ObserveData(msg);
    }
  }
}

// MEMORY SIGNALS
void Environment::DrivePorts() {
  Vdmsc_top& top = *top_;
  for (int index = 0; index < Ports(); ++index) {
    AxiSlavePins pins;
    ports_[index]->Drive(cycle_, &pins);
    SetBit(top.m_axi_awready, index, pins.awready);
    SetBit(top.m_axi_wready, index, pins.wready);
    SetBit(top.m_axi_arready, index, pins.arready);
    SetBit(top.m_axi_bvalid, index, pins.bvalid);
    SetBits(top.m_axi_bid, index * 8, 8, pins.bid);
    SetBits(top.m_axi_bresp, index * 2, 2, pins.bresp);
    SetBit(top.m_axi_rvalid, index, pins.rvalid);
    SetBits(top.m_axi_rid, index * 8, 8, pins.rid);
    SetBits(top.m_axi_rresp, index * 2, 2, pins.rresp);
    SetBit(top.m_axi_rlast, index, pins.rlast);
    SetBits(top.m_axi_ruser, index * 8, 8, pins.ruser);
    if (pins.rvalid) SetBytes(top.m_axi_rdata, index * 512, 64, pins.rdata);
  }
}

void Environment::ObservePorts() {
  Vdmsc_top& top = *top_;
  for (int index = 0; index < Ports(); ++index) {
    AxiMasterPins pins;
    pins.awvalid = GetBit(top.m_axi_awvalid, index);
    pins.wvalid = GetBit(top.m_axi_wvalid, index);
    pins.arvalid = GetBit(top.m_axi_arvalid, index);
    pins.bready = GetBit(top.m_axi_bready, index);
    pins.rready = GetBit(top.m_axi_rready, index);
    if (pins.awvalid) {
      pins.awid = static_cast<uint32_t>(GetBits(top.m_axi_awid, index * 8, 8));
      pins.awaddr = GetBits(top.m_axi_awaddr, index * 48, 48);
      pins.awlen = static_cast<uint32_t>(GetBits(top.m_axi_awlen, index * 8, 8));
      pins.awsize = static_cast<uint32_t>(GetBits(top.m_axi_awsize, index * 3, 3));
      pins.awburst = static_cast<uint32_t>(GetBits(top.m_axi_awburst, index * 2, 2));
    }
    if (pins.wvalid) {
      GetBytes(top.m_axi_wdata, index * 512, 64, pins.wdata);
      pins.wstrb = GetBits(top.m_axi_wstrb, index * 64, 64);
      pins.wlast = GetBit(top.m_axi_wlast, index);
      pins.wuser = static_cast<uint32_t>(GetBits(top.m_axi_wuser, index * 8, 8));
    }
    if (pins.arvalid) {
      pins.arid = static_cast<uint32_t>(GetBits(top.m_axi_arid, index * 8, 8));
      pins.araddr = GetBits(top.m_axi_araddr, index * 48, 48);
      pins.arlen = static_cast<uint32_t>(GetBits(top.m_axi_arlen, index * 8, 8));
      pins.arsize = static_cast<uint32_t>(GetBits(top.m_axi_arsize, index * 3, 3));
      pins.arburst = static_cast<uint32_t>(GetBits(top.m_axi_arburst, index * 2, 2));
    }
    bool check = !in_reset_ || ResetCycleChecked();

    // The first cycle of a reset in mid-run is checked for the request valids alone.
    if (in_reset_ && cycle_ == reset_start_) {
      pins.bready = false;
      pins.rready = false;
    }
    if (options.verbose && !in_reset_) {
      if (pins.arvalid) TB_INFO("port %d AR%s id %u line %" PRIx64, index, GetBit(top.m_axi_arready, index) ? "" : " (stall)", pins.arid, pins.araddr >> 6);
      if (pins.awvalid) TB_INFO("port %d AW%s id %u line %" PRIx64, index, GetBit(top.m_axi_awready, index) ? "" : " (stall)", pins.awid, pins.awaddr >> 6);
      if (GetBit(top.m_axi_rvalid, index) && pins.rready) TB_INFO("port %d R id %u", index, static_cast<uint32_t>(GetBits(top.m_axi_rid, index * 8, 8)));
      if (GetBit(top.m_axi_bvalid, index) && pins.bready) TB_INFO("port %d B id %u", index, static_cast<uint32_t>(GetBits(top.m_axi_bid, index * 8, 8)));
    }
    if (check) ports_[index]->Observe(cycle_, pins, in_reset_);
  }
}

// CLOCKING
// Outputs are defined only after the first edge of the reset at power-up, so that edge is
// never checked. A reset in mid-run starts from defined state, and its first cycle is checked
// when a test asks for it. Tests that check the ports during reset turn the checks on.
bool Environment::ResetCycleChecked() const {
  if (!in_reset_ || !options.check_reset_outputs) return false;
  if (cycle_ > reset_start_) return true;
  return options.check_first_reset_cycle && reset_start_ > 0;
}

void Environment::Step() {
  Report::Get().SetCycle(cycle_);
  for (auto& host : hosts_) host->SetCycle(cycle_);
  if (before_cycle && !in_reset_) before_cycle();

  DriveHosts();
  DrivePorts();
  ApbPins apb_pins;
  apb.Drive(&apb_pins);
  top_->s_apb_psel = apb_pins.psel;
  top_->s_apb_penable = apb_pins.penable;
  top_->s_apb_pwrite = apb_pins.pwrite;
  top_->s_apb_paddr = apb_pins.paddr;
  top_->s_apb_pwdata = apb_pins.pwdata;
  top_->s_apb_pstrb = apb_pins.pstrb;
  top_->s_apb_pprot = apb_pins.pprot;
  top_->rst = in_reset_;
  top_->clk = 0;
  top_->eval();

  context_->assertOn(!in_reset_ || ResetCycleChecked());

  ObserveHosts();
  ObservePorts();
  if (in_reset_ && options.check_reset_outputs && cycle_ > reset_start_ && top_->s_apb_pready) {
    TB_ERROR("s_apb_pready high during reset");
  }
  apb.Observe(top_->s_apb_pready, top_->s_apb_prdata, top_->s_apb_pslverr);

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  scoreboard.ownership.EndCycle();
  scoreboard.model.EndCycle();
  if (!in_reset_) directory_check.Cycle(cycle_, scoreboard.ownership);
  if ((cycle_ & 255) == 0) {
    for (auto& host : hosts_) host->CheckProgress(watchdog_bound);
  }
}

void Environment::Run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !Report::Get().Stopped(); ++i) Step();
}

bool Environment::RunUntil(const std::function<bool()>& condition, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (condition()) return true;
    if (Report::Get().Stopped()) return false;
    Step();
  }
  if (condition()) return true;
  TB_ERROR("timed out after %" PRIu64 " cycles waiting for %s", limit, what);
  return false;
}

void Environment::ResetBlock(int cycles) {
  if (cycle_ > 0) TB_INFO("reset for %d cycles", cycles);
  in_reset_ = true;
  reset_start_ = cycle_;
  for (auto& host : hosts_) host->Reset();
  for (auto& port : ports_) port->BlockReset();
  apb.Reset();
  scoreboard.classes.Reset();
  scoreboard.ownership.Clear();
  directory_check.Reset();
  scoreboard.model.Resynchronize([this](uint64_t la) { return store.Read(la); });
  for (int i = 0; i < cycles; ++i) Step();
  in_reset_ = false;
  for (auto& host : hosts_) host->Start(cycle_, static_cast<uint64_t>(options.credit_start_delay));
  if (after_reset) after_reset();
}

bool Environment::WaitForCredits(uint64_t limit) {
  // Initialization clears one set per cycle, so the bound follows the largest array.
  return RunUntil(
      [this]() {
        for (auto& host : hosts_) {
          if (!host->CreditsFull()) return false;
        }
        return true;
      },
      limit, "initial ingress credits");
}

bool Environment::AllIdle() const {
  for (const auto& host : hosts_) {
    if (!host->Idle()) return false;
  }
  return apb.Idle();
}

bool Environment::Quiesce(uint64_t limit) {
  std::function<void()> saved = before_cycle;
  before_cycle = nullptr;
  bool done = RunUntil([this]() { return AllIdle(); }, limit, "quiescence");
  before_cycle = saved;
  if (!done) {
    for (auto& host : hosts_) {
      if (!host->Idle()) TB_INFO("%s", host->Describe().c_str());
    }
  }
  return done;
}

// REGISTERS
bool Environment::Irq() const { return top_->irq != 0; }

bool Environment::ApbRead(uint32_t address, uint32_t* data) {
  ApbResult* result = apb.Read(address);
  if (!RunUntil([result]() { return result->done; }, 1000, "APB read")) return false;
  *data = result->data;
  if (result->error) TB_ERROR("APB read of 0x%03x returned pslverr", address);
  return !result->error;
}

bool Environment::ApbWrite(uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult* result = apb.Write(address, data, strobe);
  if (!RunUntil([result]() { return result->done; }, 1000, "APB write")) return false;
  if (result->error) TB_ERROR("APB write of 0x%03x returned pslverr", address);
  return !result->error;
}

bool Environment::ReadCounter(uint32_t address, uint64_t* value) {
  uint32_t low = 0;
  uint32_t high = 0;
  if (!ApbRead(address, &low) || !ApbRead(address + 4, &high)) return false;
  *value = (static_cast<uint64_t>(high & 0xffff) << 32) | low;
  return true;
}

}  // namespace tb
