#!/bin/sh
# Lints the memory side and register units alone at several parameter sets.
set -e
cd "$(dirname "$0")/../../.."

lint() {
  list=$1
  top=$2
  shift 2
  verilator --lint-only -Wall --quiet +incdir+rtl -f rtl/common/common.f -f $list \
    --top-module $top "$@"
  slang -q -Wextra -Werror +incdir+rtl -f rtl/common/common.f -f $list --top $top \
    $(echo "$@" | sed 's/-G\([A-Z_]*\)=/-G \1=/g')
}

for sizes in "8 8" "2 2" "1 1" "16 16" "2 3" "5 7" "16 1"; do
  set -- $sizes
  lint rtl/mem/mem.f dmsc_mem_xbar_read -GSLICES=$1 -GMEM_PORTS=$2
  lint rtl/mem/mem.f dmsc_mem_xbar_write -GSLICES=$1 -GMEM_PORTS=$2
done
for sizes in "8 128 128" "16 256 256" "3 5 3" "1 1 1" "2 100 7"; do
  set -- $sizes
  lint rtl/mem/mem.f dmsc_axi_master -GSLICES=$1 -GAXI_READS=$2 -GAXI_WRITES=$3
done
for sizes in "16 8 8" "4 2 2" "64 2 2" "2 1 1" "6 16 16" "5 3 3"; do
  set -- $sizes
  lint rtl/regs/regs.f dmsc_regs -GHOSTS=$1 -GSLICES=$2 -GMEM_PORTS=$3
done
echo "lint mem and regs: clean"
