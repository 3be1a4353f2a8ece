#ifndef DMSC_TB_ENVIRONMENT_H
#define DMSC_TB_ENVIRONMENT_H

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "common.h"
#include "config.h"
#include "directory_check.h"
#include "host_model.h"
#include "memory_model.h"
#include "scoreboard.h"

class Vdmsc_top;
class VerilatedContext;

namespace tb {

struct Options {
  std::string test;
  std::string case_file;
  uint64_t seed = 1;
  bool verbose = false;
  bool check_reset_outputs = false;
  bool check_first_reset_cycle = false;  // of a reset in mid-run, with check_reset_outputs
  bool directory_view = true;  // off for a netlist, which has no monitors
  int credit_start_delay = 0;
  std::vector<std::string> simulator_arguments;
};

class Environment {
 public:
  explicit Environment(const Options& options);
  ~Environment();

  // CLOCKING
  void Step();
  void Run(uint64_t cycles);
  bool RunUntil(const std::function<bool()>& condition, uint64_t limit, const char* what);
  void ResetBlock(int cycles);
  bool WaitForCredits(uint64_t limit);
  bool Quiesce(uint64_t limit);
  bool AllIdle() const;
  uint64_t Cycle() const { return cycle_; }
  bool InReset() const { return in_reset_; }
  uint64_t ResetStart() const { return reset_start_; }
  bool Irq() const;

  // REGISTERS
  bool ApbRead(uint32_t address, uint32_t* data);
  bool ApbWrite(uint32_t address, uint32_t data, uint32_t strobe = 0xf);
  bool ReadCounter(uint32_t address, uint64_t* value);

  // SETTINGS FOR ALL HOSTS AND PORTS
  void SetBackpressure(Random& random);
  void SetUnloaded();

  // ADDRESSES
  int SliceOf(uint64_t la) const;
  int PortOf(uint64_t la) const;
  uint64_t CacheSet(uint64_t la) const;
  uint64_t DirectorySet(uint64_t la) const;
  std::vector<uint64_t> SameCacheSet(uint64_t la, int count) const;
  std::vector<uint64_t> SameDirectorySet(uint64_t la, int count) const;
  std::vector<uint64_t> SameSet(uint64_t la, int sets, int count) const;

  HostModel& Host(int index) { return *hosts_[index]; }
  MemoryPort& Port(int index) { return *ports_[index]; }
  int Hosts() const { return static_cast<int>(hosts_.size()); }
  int Ports() const { return static_cast<int>(ports_.size()); }

  BuildConfig config;
  Options options;
  Scoreboard scoreboard;
  DirectoryCheck directory_check;
  MemoryStore store;
  ApbDriver apb;
  Random random;
  uint64_t watchdog_bound = 20000;
  bool scramble_idle = true;
  std::function<void()> before_cycle;
  std::function<void()> after_reset;
  std::function<void(int host, const ReqMsg& msg)> on_request;
  // Sees and may change what each host drives, in reset cycles too
  std::function<void(int host, HostDrive* drive)> on_drive;

 private:
  void Trace(int index, const HostDrive& drive) const;
  bool ResetCycleChecked() const;
  void DriveHosts();
  void ObserveHosts();
  void DrivePorts();
  void ObservePorts();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdmsc_top> top_;
  std::vector<std::unique_ptr<HostModel>> hosts_;
  std::vector<std::unique_ptr<MemoryPort>> ports_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  uint64_t reset_start_ = 0;
};

}  // namespace tb

#endif
