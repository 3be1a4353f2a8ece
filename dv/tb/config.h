#ifndef DMSC_TB_CONFIG_H
#define DMSC_TB_CONFIG_H

#include <string>

// Generated from the shipped Verilog configuration by the make fragment.
#include "dmsc_config_gen.h"

namespace tb {

struct BuildConfig {
  std::string name;
  int hosts = DMSC_CFG_HOSTS;
  int pointers = DMSC_CFG_POINTERS;
  int slices = DMSC_CFG_SLICES;
  int cache_ways = DMSC_CFG_CACHE_WAYS;
  int cache_sets = DMSC_CFG_CACHE_SETS;
  int dir_ways = DMSC_CFG_DIR_WAYS;
  int dir_sets = DMSC_CFG_DIR_SETS;
  int trackers = DMSC_CFG_TRACKERS;
  int evict_trackers = DMSC_CFG_EVICT_TRACKERS;
  int maint_trackers = DMSC_CFG_MAINT_TRACKERS;
  int mem_ports = DMSC_CFG_MEM_PORTS;
  int tag_banks = DMSC_CFG_TAG_BANKS;
  int victim_lines = DMSC_CFG_VICTIM_LINES;
  int write_table = DMSC_CFG_WRITE_TABLE;
  int failed_table = DMSC_CFG_FAILED_TABLE;
  int axi_reads = DMSC_CFG_AXI_READS;
  int axi_writes = DMSC_CFG_AXI_WRITES;
  int req_credits = DMSC_CFG_REQ_CREDITS;
  int rsp_credits = DMSC_CFG_RSP_CREDITS;
  int dat_credits = DMSC_CFG_DAT_CREDITS;
  int egress_credit_max = DMSC_CFG_EGRESS_CREDIT_MAX;
  int snoop_table = DMSC_CFG_SNOOP_TABLE;
  int classes = DMSC_CFG_CLASSES;
  int prefetch_streams = DMSC_CFG_PREFETCH_STREAMS;
  int prefetch_trackers = DMSC_CFG_PREFETCH_TRACKERS;

  BuildConfig() {
#if defined(DMSC_BUILD_SMALL)
    name = "small";
#elif defined(DMSC_BUILD_PNR)
    name = "pnr";
#elif defined(DMSC_BUILD_WIDE)
    name = "wide";
#elif defined(DMSC_BUILD_FULLMAP)
    name = "fullmap";
#elif defined(DMSC_BUILD_ONESLICE)
    name = "oneslice";
#elif defined(DMSC_BUILD_MANYSLICE)
    name = "manyslice";
#else
    name = "large";
#endif
  }

  bool FullMap() const { return pointers >= hosts; }
};

}  // namespace tb

#endif
